import csv
import pathlib
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from admit_ref import PICK_LAG, WINDOW, AdmissionReference, ServiceHistory, general_sweep
from model.sharing import window_floor


def unpack(value, width, count):
    word = int(value)
    return [(word >> (index * width)) & ((1 << width) - 1) for index in range(count)]


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


def report(bench, errors):
    """Keeps the first few mismatches of each kind (levels, kept, epochs, pick, charge)."""
    for error in errors:
        bench.error_count += 1
        kind = error.split(":", 1)[1].split()[0]
        if sum(1 for seen in bench.errors if seen.split(":", 1)[1].split()[0] == kind) < 8:
            bench.errors.append(error)


class UnitProbe:
    """Compares the level and kept registers, the epochs and the pick of one unit with the
    reference in every cycle."""

    def __init__(self, admit, epoch, carriers, reference, name):
        self.admit = admit
        self.epoch = epoch
        self.carriers = carriers
        self.reference = reference
        self.name = name
        self.level_w = len(admit.level_q.value) // carriers
        self.epoch_w = len(epoch.value) // carriers
        self.cycles = 0

    def check(self, cycle, pick_valid, pick):
        ref = self.reference
        errors = []
        level = unpack(self.admit.level_q.value, self.level_w, self.carriers)
        kept = [bool(bit) for bit in unpack(self.admit.kept_q.value, 1, self.carriers)]
        epoch = unpack(self.epoch.value, self.epoch_w, self.carriers)
        where = f"cycle {cycle} {self.name}:"
        if level != ref.level:
            errors.append(f"{where} levels {level}, expected {ref.level}")
        if kept != ref.kept:
            errors.append(f"{where} kept {kept}, expected {ref.kept}")
        if epoch != ref.epoch:
            errors.append(f"{where} epochs {epoch}, expected {ref.epoch}")
        if bool(pick_valid) != ref.pick_valid or (ref.pick_valid and pick != ref.pick):
            seen = pick if pick_valid else "none"
            expected = ref.pick if ref.pick_valid else "none"
            errors.append(f"{where} pick {seen}, expected {expected} from levels {ref.level}")
        self.cycles += 1
        return errors


def idle_join(dut):
    """Holds the two four-carrier units of the harness idle."""
    for name in ("join_backlog_i", "join_share_i", "join_gain_i", "join_charge_i"):
        getattr(dut, name).value = 0


REPLAY_PORTS = ("backlog", "share", "gain", "gain_entry", "charge", "refund", "refund_entry",
                "refund_steps", "skip", "skip_entry", "skip_cycles", "drop", "drop_entry")


def idle_replay(dut):
    """Holds the two models of the replayed cases idle."""
    for name in REPLAY_PORTS:
        getattr(dut, f"replay_{name}_i").value = 0


class AdmitEnv:
    """Drives the proof's model of the work in flight by its rules and checks each cycle.

    The harness passes a return to the unit only while the entry's current bit is set, so the
    reference takes the returns that the unit receives. The testbench keeps its own copy of
    each entry (carrier, stored share sum, epoch, product pass outstanding) from the reference.
    """

    def __init__(self, dut, seed):
        self.dut = dut
        self.model = dut.u_model
        self.random = random.Random(seed)
        self.carriers = len(dut.backlog_i)
        self.entries = 1 << len(dut.gain_entry_i)
        self.g_steps = int(dut.gram_cycles_o.value)
        self.s_steps = int(dut.step_cycles_o.value)
        self.p_steps = int(dut.product_cycles_o.value)
        self.cost = self.g_steps + 3 * self.s_steps + self.p_steps
        self.after_gram = self.cost - self.g_steps
        self.car_w = max(1, (self.carriers - 1).bit_length())
        self.owed_w = self.cost.bit_length()
        self.reference = AdmissionReference(self.carriers, self.cost, self.entries)
        self.probe = None
        self.history = ServiceHistory(self.carriers)
        self.errors = []
        self.error_count = 0
        self.admissions = [0] * self.carriers
        self.order = []
        self.late = [0] * self.carriers  # returned cycles of settled entries per carrier
        self.cycle = 0

        self.backlog = [0] * self.carriers
        self.share = [0] * self.carriers
        self.charge_chance = 0.5
        self.issue_chance = 0.9
        self.refund_chance = 0.5
        self.decide_steps = None  # refund steps at the path decision, None for random
        self.series_full = False  # passes after Gram issue without a path decision
        self.singular_chance = 0.2
        self.abort_chance = 0.0
        self.singular_carriers = None  # carriers whose subbands may go singular, None for all
        self.after_choose = None
        self.entries_now = []
        self.window_start = 0
        self.shadow = [None] * self.entries  # per entry: dict of the charge
        self.withheld = 0  # returns of entries whose current bit had dropped
        self.current = None
        self.last_charge = None

    async def reset(self):
        cocotb.start_soon(Clock(self.dut.clk_i, 2.5, unit="ns").start())
        self.dut.rst_ni.value = 0
        self.drive_idle()
        for _ in range(3):
            await RisingEdge(self.dut.clk_i)
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        self.probe = UnitProbe(self.model.u_admit, self.model.epoch, self.carriers,
                               self.reference, "unit")
        self.report(self.probe.check(0, 0, 0))
        try:
            self.current = self.model.entry_current_q
        except AttributeError:
            self.dut._log.warning("the harness has no current bits and passes every return")
        self.reference.step(list(self.backlog), list(self.share))
        self.history.record(self.backlog, self.share)

    def drive_idle(self):
        idle_join(self.dut)
        idle_replay(self.dut)
        self.driven = {}
        for name in ("gain_i", "gain_entry_i", "charge_valid_i", "refund_valid_i",
                     "refund_entry_i", "refund_steps_i", "skip_valid_i", "skip_entry_i",
                     "skip_cycles_i", "drop_valid_i", "drop_entry_i", "window_start_i"):
            self.drive(name, 0)
        self.drive("backlog_i", pack(self.backlog, 1))
        self.drive("share_i", pack(self.share, 8))

    def drive(self, name, value):
        """Writes an input only when it changes, because each write costs a simulator call."""
        if self.driven.get(name) != value:
            getattr(self.dut, name).value = value
            self.driven[name] = value

    def report(self, errors):
        report(self, errors)

    def read_entries(self):
        model = self.model
        valid = int(model.entry_valid_q.value)
        decided = int(model.entry_decided_q.value)
        owed = unpack(model.entry_owed_q.value, self.owed_w, self.entries)
        gram = unpack(model.entry_gram_q.value, self.g_steps.bit_length(), self.entries)
        return [{"valid": (valid >> e) & 1, "decided": (decided >> e) & 1, "owed": owed[e],
                 "gram": gram[e]} for e in range(self.entries)]

    def choose(self, entries):
        """Picks this cycle's legal actions on the entries, one action per entry."""
        busy = set()
        actions = {"gain": None, "refund": None, "skip": None, "drop": None}
        order = list(range(self.entries))
        self.random.shuffle(order)

        for e in order:
            entry = entries[e]
            if entry["valid"] and entry["owed"] == 0:
                actions["drop"] = e
                busy.add(e)
                break

        for e in order:
            entry = entries[e]
            if e in busy or not entry["valid"] or entry["decided"]:
                continue
            if entry["gram"] == 0 and self.random.random() < self.refund_chance:
                steps = self.decide_steps or self.random.randint(1, 3)
                if entry["owed"] >= steps * self.s_steps:
                    actions["refund"] = (e, steps)
                    busy.add(e)
                    break

        for e in order:
            entry = entries[e]
            if e in busy or not entry["valid"] or not entry["decided"]:
                continue
            singular_here = (self.singular_carriers is None
                             or self.shadow[e]["carrier"] in self.singular_carriers)
            if (entry["owed"] == self.p_steps and singular_here
                    and self.random.random() < self.singular_chance):
                actions["skip"] = (e, self.p_steps)
                busy.add(e)
                break
            if 0 < entry["owed"] <= self.after_gram and self.random.random() < self.abort_chance:
                actions["skip"] = (e, entry["owed"])
                busy.add(e)
                break

        if self.random.random() < self.issue_chance:
            # the oldest work first: Gram of every entry, then passes after their decision
            for e in range(self.entries):
                entry = entries[e]
                if e in busy or not entry["valid"] or entry["owed"] == 0:
                    continue
                if entry["gram"] or entry["decided"] or self.series_full:
                    actions["gain"] = e
                    break
        return actions

    def check_harness(self):
        """The harness's copy of the last charge against the testbench's."""
        model = self.model
        if self.last_charge is not None:
            e = self.last_charge
            stored = unpack(model.entry_sum_q.value, (self.carriers * 255).bit_length(),
                            self.entries)[e]
            epoch = unpack(model.entry_epoch_q.value, 4, self.entries)[e]
            if stored != self.shadow[e]["sum"]:
                self.report([f"cycle {self.cycle}: charge stored share sum {stored}, expected "
                             f"the kept share sum {self.shadow[e]['sum']}"])
            if epoch != self.shadow[e]["epoch"]:
                self.report([f"cycle {self.cycle}: charge stored epoch {epoch}, expected "
                             f"{self.shadow[e]['epoch']}"])
            self.last_charge = None

    def give_back(self, e, cycles_back, current):
        """A return of an entry: the reference's event if the harness passes it on."""
        entry = self.shadow[e]
        if not (current >> e) & 1:
            self.withheld += 1
            return None
        return (entry["carrier"], cycles_back * entry["sum"], entry["epoch"])

    def allowance(self, entries):
        """Product cycles per carrier charged and not yet issued or returned."""
        owed = [0] * self.carriers
        for e, entry in enumerate(self.shadow):
            if entry is not None and not entry["product_back"]:
                owed[entry["carrier"]] += min(self.p_steps, entries[e]["owed"])
        return owed

    async def run(self, cycles, stimulus=None):
        dut = self.dut
        model = self.model
        ref = self.reference
        for _ in range(cycles):
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            pick_valid = int(model.pick_valid.value)
            pick = int(model.pick_idx.value)
            self.report(self.probe.check(self.cycle, pick_valid, pick))
            entries = self.read_entries()
            self.check_harness()
            current = int(self.current.value) if self.current is not None else -1

            if stimulus is not None:
                stimulus(self)
            actions = self.choose(entries)
            self.entries_now = entries
            if self.after_choose is not None:
                self.after_choose(self, actions)

            charge = bool(pick_valid and self.backlog[pick]
                          and self.random.random() < self.charge_chance
                          and not int(model.charge_prev_q.value)
                          and int(model.free_found.value) and int(model.gram_done.value))
            share = list(self.share)

            drive = self.drive
            drive("backlog_i", pack(self.backlog, 1))
            drive("share_i", pack(share, 8))
            drive("charge_valid_i", int(charge))
            drive("window_start_i", self.window_start)
            drive("gain_i", int(actions["gain"] is not None))
            drive("gain_entry_i", actions["gain"] or 0)
            drive("drop_valid_i", int(actions["drop"] is not None))
            drive("drop_entry_i", actions["drop"] or 0)
            returns = []
            if actions["refund"] is not None:
                e, steps = actions["refund"]
                drive("refund_valid_i", 1)
                drive("refund_entry_i", e)
                drive("refund_steps_i", steps)
                returns.append(self.give_back(e, steps * self.s_steps, current))
            else:
                drive("refund_valid_i", 0)
            if actions["skip"] is not None:
                e, cycles_back = actions["skip"]
                drive("skip_valid_i", 1)
                drive("skip_entry_i", e)
                drive("skip_cycles_i", cycles_back)
                returns.append(self.give_back(e, cycles_back, current))
                self.shadow[e]["product_back"] = True
                self.shadow[e]["late"] += cycles_back
            else:
                drive("skip_valid_i", 0)

            # the testbench's copy of the entries follows the harness
            if actions["drop"] is not None:
                self.late[self.shadow[actions["drop"]]["carrier"]] += (
                    self.shadow[actions["drop"]]["late"])
                self.shadow[actions["drop"]] = None
            issued = None
            if actions["gain"] is not None:
                issued = self.shadow[actions["gain"]]["carrier"]
                entries[actions["gain"]]["owed"] -= 1
            self.history.record(self.backlog, share, issued)
            if charge:
                e = int(model.free_entry.value)
                self.admissions[pick] += 1
                self.order.append(pick)
                self.shadow[e] = {"carrier": pick, "sum": ref.charge_sum(self.backlog, share),
                                  "epoch": ref.epoch[pick], "product_back": False, "late": 0}
                entries[e]["owed"] = self.cost
                self.history.admit(pick, self.allowance(entries))
                self.last_charge = e

            ref.step(list(self.backlog), share, actions["gain"] is not None,
                     pick if charge else None, [event for event in returns if event])

    def finish(self):
        assert self.probe.cycles > 100, "too few cycles were compared"
        assert not self.errors, (f"{self.error_count} mismatches, the first:\n"
                                 + "\n".join(self.errors))

    def window_misses(self, checked, least_windows=1):
        misses, windows, margins = self.history.windows(self.cost)
        self.dut._log.info("windows checked per carrier %s, smallest margin per carrier %s",
                           windows, {c: round(m) for c, m in margins.items()})
        for c in checked:
            assert windows[c] >= least_windows, f"carrier {c}: {windows[c]} windows checked"
        return [miss for miss in misses if int(miss.split("carrier ")[1].split()[0]) in checked]


async def start(dut, seed):
    env = AdmitEnv(dut, seed)
    await env.reset()
    return env


@cocotb.test()
async def test_random_traffic(dut):
    """Random backlog, share writes, path decisions, skips and aborts; every cycle is exact."""
    env = await start(dut, seed=11)
    env.abort_chance = 0.05

    def stimulus(env):
        for c in range(env.carriers):
            if env.random.random() < 0.02:
                env.backlog[c] ^= 1
        if env.random.random() < 0.002:
            c = env.random.randrange(env.carriers)
            env.share[c] = env.random.choice([0, 1, 7, 64, 128, 255])

    env.share = [env.random.randint(1, 255) for _ in range(env.carriers)]
    env.backlog = [1] * env.carriers
    await env.run(70 * env.cost, stimulus)
    ref = env.reference
    dut._log.info("admissions %s, joins %d, leaves %d, returns landed %d, on a leaver or "
                  "joiner %d, withheld %d", env.admissions, ref.joins, ref.leaves,
                  ref.returns_landed, ref.returns_off, env.withheld)
    assert sum(env.admissions) > 50, f"only {sum(env.admissions)} admissions"
    assert ref.returns_landed > 5 and ref.leaves > 20, "too little traffic"
    env.finish()


@cocotb.test()
async def test_share_write_before_each_admission(dut):
    """Shares drop to zero in the cycle before each pick and return, so every carrier leaves
    and joins again at zero around the admissions that follow."""
    env = await start(dut, seed=12)
    env.backlog = [1] * env.carriers
    full = [255] * env.carriers

    def stimulus(env):
        ready = int(env.model.pick_valid.value) and not int(env.model.charge_prev_q.value)
        env.share = [0] * env.carriers if ready and env.random.random() < 0.5 else full
        env.charge_chance = 1.0 if env.share == full else 0.0

    env.share = full
    await env.run(25 * env.cost, stimulus)
    assert sum(env.admissions) > 20, f"admissions {env.admissions}"
    assert env.reference.leaves > 20, f"only {env.reference.leaves} leaves"
    env.finish()


@cocotb.test()
async def test_leave_after_each_admission(dut):
    """The last carrier leaves after each admission and joins before the next, so the share
    sum of every charge is larger than the shares that gain."""
    env = await start(dut, seed=13)
    env.share = [200] + [1] * (env.carriers - 2) + [255]
    env.backlog = [1] * env.carriers
    last = env.carriers - 1

    def stimulus(env):
        if int(env.model.charge_prev_q.value):
            env.backlog[last] = 0
        elif not env.backlog[last] and env.random.random() < 0.3:
            env.backlog[last] = 1

    await env.run(70 * env.cost, stimulus)
    assert sum(env.admissions) > 50, f"admissions {env.admissions}"
    env.finish()


@cocotb.test()
async def test_leave_to_clear_own_charge(dut):
    """After each of its admissions carrier 0 leaves as soon as another carrier's charge has
    brought a level down to its own, and joins again before its refund. The leave clears its
    level and drops its returns, so it only loses by it."""
    env = await start(dut, seed=14)
    env.share = [128] * env.carriers
    env.backlog = [1] * env.carriers
    ref = env.reference
    seen = [0]
    waiting = [False]  # carrier 0 charged and has not left since
    other = [None]  # input cycle of the first charge of another carrier after it

    def stimulus(env):
        if not env.backlog[0]:
            env.backlog[0] = 1
            return
        if len(env.order) > seen[0]:
            seen[0] = len(env.order)
            if env.order[-1] == 0:
                waiting[0], other[0] = True, None
            elif waiting[0] and other[0] is None:
                other[0] = ref.cycle - 1
        if other[0] is None or ref.cycle < ref.landing(other[0]) + 2:
            return

        # Carrier 0 is held instead of cleared while it is below every other kept carrier,
        # so the leave also waits for a level at or below its own.
        others = [ref.level[c] for c in range(1, env.carriers) if ref.kept[c]]
        refund_due = any(entry is not None and entry["carrier"] == 0
                         and not env.entries_now[e]["decided"]
                         for e, entry in enumerate(env.shadow))
        if refund_due and ref.kept[0] and not ref.held[0] and others and ref.level[0] >= min(others):
            env.backlog[0] = 0
            waiting[0], other[0] = False, None

    await env.run(70 * env.cost, stimulus)
    others = sum(env.admissions[1:])
    dut._log.info("admissions %s, leaves %d, held updates %d, withheld %d", env.admissions,
                  ref.leaves, ref.held_updates, env.withheld)
    assert others * 2 >= env.admissions[0], f"admissions {env.admissions}"
    assert env.withheld > 0, "no return of a cleared charge was withheld"
    env.finish()


async def start_window(dut, seed, singular_chance):
    """Shares 254 and 53 on the first two carriers, every subband on the exact path (refund of
    three steps) and singular with the given chance per cycle, window at the first admission."""
    env = await start(dut, seed)
    env.share = [254, 53] + [0] * (env.carriers - 2)
    env.backlog = [1, 1] + [0] * (env.carriers - 2)
    env.decide_steps = 3
    env.singular_chance = singular_chance
    env.charge_chance = 1.0
    env.window_start = 1
    return env


@cocotb.test()
async def test_window_singular_exact_path(dut):
    """The trace of the 32-subband window counterexample: every subband takes the exact path
    and is singular, and its product pass comes back as soon as it may."""
    env = await start_window(dut, seed=15, singular_chance=1.0)
    await env.run(3000 + 40 * env.cost)
    assert min(env.admissions[:2]) > 0, f"admissions {env.admissions}"
    misses = env.window_misses([0, 1])
    assert not misses, f"{len(misses)} short windows:\n" + "\n".join(misses[:20])
    env.finish()


@cocotb.test()
async def test_window_late_skips(dut):
    """As above, but the product pass of each singular subband comes back long after its
    admission, as chol reports it, so the returns of several subbands are in flight when the
    picks are made. Every window of both carriers is checked with the carrier's own skipped
    passes allowed on top."""
    env = await start_window(dut, seed=16, singular_chance=0.01)
    await env.run(400 * env.cost)
    env.charge_chance = 0.0
    await env.run(40 * env.cost)
    misses = env.window_misses([0, 1], least_windows=100)
    assert not misses, f"{len(misses)} short windows:\n" + "\n".join(misses[:20])
    env.finish()


@cocotb.test()
async def test_window_late_skips_other_carriers(dut):
    """The scenario of test_window_late_skips with the singular subbands on carrier 0 alone.
    The other carrier keeps its share less one subband over every 32-subband window, while the
    returns of carrier 0 are in flight and during its catch-up after them."""
    env = await start_window(dut, seed=16, singular_chance=0.01)
    env.singular_carriers = {0}
    env.window_start = 0
    await env.run(400 * env.cost)
    env.charge_chance = 0.0  # drain, so that every admission has issued or returned its cycles
    await env.run(40 * env.cost)

    unsettled = [e for e in range(env.entries) if env.shadow[e] is not None]
    assert not unsettled, f"entries {unsettled} still owe cycles"
    assert env.late[0] >= 20 * env.p_steps and env.late[1] == 0, f"returned {env.late}"
    misses = env.window_misses([1], least_windows=100)
    assert not misses, f"{len(misses)} short windows:\n" + "\n".join(misses[:20])
    env.finish()


@cocotb.test()
async def test_share_zero_and_back(dut):
    """Carrier 1's share is written to 0 for a few cycles and back, at random points between
    its admissions, returns and issue cycles. It leaves, its level clears and its epoch moves
    on, and it joins again at zero."""
    env = await start(dut, seed=17)
    env.abort_chance = 0.02
    value = 150
    env.share = [90, value] + [60] * (env.carriers - 2)
    env.backlog = [1] * env.carriers
    episodes = [0]

    def stimulus(env):
        if env.share[1] and env.random.random() < 0.002:
            env.share[1] = 0
            episodes[0] += 1
        elif not env.share[1] and env.random.random() < 0.3:
            env.share[1] = value

    await env.run(80 * env.cost, stimulus)
    dut._log.info("%d writes to 0, admissions %s, withheld returns %d", episodes[0],
                  env.admissions, env.withheld)
    assert episodes[0] > 20 and env.admissions[1] > 5, f"admissions {env.admissions}"
    env.finish()


@cocotb.test()
async def test_all_tied(dut):
    """Every carrier has the same share and no subband returns a pass, so the levels are equal
    whenever a pick is made and the picks go round in the order of reset."""
    env = await start(dut, seed=18)
    env.share = [77] * env.carriers
    env.backlog = [1] * env.carriers
    env.refund_chance = 0.0
    env.singular_chance = 0.0
    env.series_full = True
    env.charge_chance = 1.0
    await env.run(24 * env.cost)
    expected = [index % env.carriers for index in range(len(env.order))]
    assert len(env.order) > 12, f"admissions {env.admissions}"
    assert env.order == expected, f"picks {env.order[:40]}"
    env.finish()


@cocotb.test()
async def test_returns_of_cleared_charges(dut):
    """Carrier 0 leaves for one to three cycles in the cycle of a refund or skip of its own or
    one or two cycles before it, and in the select cycle that may clear it or the cycle
    before, a subband of carrier 0 is aborted where it may be. Returns of cleared charges
    are withheld by the current bit, dropped by the clear bits in stage 2 or by meeting a
    leaver, and a return before the leave lands ahead of the clear."""
    env = await start(dut, seed=19)
    env.share = [120, 80] + [40] * (env.carriers - 2)
    env.backlog = [1] * env.carriers
    env.singular_chance = 0.1
    env.abort_chance = 0.05
    plan = {"leave": None, "back": None, "left": None, "abort": None}

    def leave(env):
        env.backlog[0] = 0
        plan["left"] = env.cycle
        plan["back"] = env.cycle + env.random.randint(1, 3)
        plan["abort"] = env.reference.deciding_select(env.cycle) - env.random.randint(0, 1)

    def stimulus(env):
        if plan["back"] is not None and env.cycle >= plan["back"]:
            env.backlog[0] = 1
            plan["back"] = None
        if plan["leave"] is not None and env.cycle >= plan["leave"]:
            plan["leave"] = None
            leave(env)

    def abort_after_leave(env, actions):
        busy = {actions["gain"], actions["drop"]}
        if actions["refund"] is not None:
            busy.add(actions["refund"][0])
        for e, entry in enumerate(env.entries_now):
            if (e not in busy and entry["valid"] and env.shadow[e]["carrier"] == 0
                    and entry["owed"] > entry["gram"]):
                actions["skip"] = (e, entry["owed"] - entry["gram"])
                return

    def after_choose(env, actions):
        if plan["left"] is not None and env.cycle - plan["left"] <= 3:
            if env.cycle == plan["abort"] and actions["skip"] is None:
                abort_after_leave(env, actions)
            return
        if plan["leave"] is not None or plan["back"] is not None:
            return
        for kind in ("refund", "skip"):
            if actions[kind] is not None and env.shadow[actions[kind][0]]["carrier"] == 0:
                offset = env.random.choice([0, 0, 1, 2])
                if offset == 0:
                    leave(env)
                else:
                    plan["leave"] = env.cycle + offset
                return

    env.after_choose = after_choose
    await env.run(60 * env.cost, stimulus)
    ref = env.reference
    dut._log.info("returns landed %d, on a leaver or joiner %d, stale epoch %d, withheld %d",
                  ref.returns_landed, ref.returns_off, ref.returns_stale, env.withheld)
    assert ref.returns_off > 0 and env.withheld > 0 and ref.returns_landed > 0
    assert ref.returns_stale > 0, "no return was dropped by its epoch"
    env.finish()


@cocotb.test()
async def test_leave_rejoin_before_issue(dut):
    """The carrier just admitted leaves and joins again before its subband issues a cycle,
    after zero to six cycles and for one to three, so its pick, its charge, its clear and its
    join meet in every order in the pipeline."""
    env = await start(dut, seed=20)
    env.share = [100, 180] + [30] * (env.carriers - 2)
    env.backlog = [1] * env.carriers
    plan = {"car": None, "leave": None, "back": None}
    episodes = [0]

    def stimulus(env):
        model = env.model
        if plan["car"] is None and int(model.charge_prev_q.value) and env.random.random() < 0.5:
            plan["car"] = env.order[-1]
            plan["leave"] = env.cycle + env.random.randint(0, 6)
        car = plan["car"]
        if car is None:
            env.issue_chance = 0.9
            return
        env.issue_chance = 0.0
        if plan["leave"] is not None and env.cycle >= plan["leave"]:
            env.backlog[car] = 0
            plan["leave"] = None
            plan["back"] = env.cycle + env.random.randint(1, 3)
        elif plan["back"] is not None and env.cycle >= plan["back"]:
            env.backlog[car] = 1
            plan["car"] = plan["back"] = None
            episodes[0] += 1

    await env.run(50 * env.cost, stimulus)
    dut._log.info("%d leaves and joins before issue, admissions %s, withheld returns %d",
                  episodes[0], env.admissions, env.withheld)
    assert episodes[0] > 20, f"only {episodes[0]} episodes"
    env.finish()


# FOUR CARRIERS ON ONE BUDGET

JOIN_SHARES = [40, 20, 20, 20]
ARRAY = 0  # budget index of the harness's four-carrier units
EXACT = 1
CHOL_CYCLES = (900, 1300)  # a chol subband from start to X, two at a time


class JoinBench:
    """Four carriers on one budget's unit, backlogged from the first cycle unless steer says
    otherwise, checked in every cycle against the reference, with the shares written again
    every rewrite cycles."""

    def __init__(self, dut, budget, rng, shares=JOIN_SHARES, rewrite=None):
        self.dut = dut
        self.budget = budget
        self.rng = rng
        self.shares = list(shares)
        self.rewrite = rewrite
        self.gram = int(dut.gram_cycles_o.value)
        self.cost = (self.gram + 3 * int(dut.step_cycles_o.value)
                     + int(dut.product_cycles_o.value))
        self.contexts = int(dut.join_in_flight_o.value)
        unit_cost = self.cost if budget == ARRAY else 1
        self.reference = AdmissionReference(4, unit_cost, self.contexts)
        self.history = ServiceHistory(4, "issued" if budget == ARRAY else "admissions")
        self.product = int(dut.product_cycles_o.value)
        self.backlog = [1] * 4
        self.steer = None
        self.admissions = []
        self.errors = []
        self.error_count = 0
        self.writes = 0
        self.cycle = 0
        self.probe = None

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 2.5, unit="ns").start())
        dut.rst_ni.value = 0
        idle_join(dut)
        AdmitEnv(dut, 0).drive_idle()
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        unit = dut.g_join[self.budget]
        self.probe = UnitProbe(unit.u_admit, unit.epoch, 4, self.reference,
                               "array unit" if self.budget == ARRAY else "exact unit")
        self.reference.step([0] * 4, [0] * 4)
        self.history.record([0] * 4, [0] * 4)

    def pick(self):
        dut = self.dut
        valid = (int(dut.join_pick_valid_o.value) >> self.budget) & 1
        return valid, (int(dut.join_pick_o.value) >> (2 * self.budget)) & 3

    def drive(self, gain, charge):
        dut = self.dut
        dut.join_backlog_i.value = pack(self.backlog, 1) << (4 * self.budget)
        dut.join_gain_i.value = int(gain) << self.budget
        dut.join_charge_i.value = int(charge) << self.budget
        if self.cycle == 1 or (self.rewrite and self.cycle % self.rewrite == 0):
            dut.join_share_i.value = pack([pack(self.shares, 8)] * 2, 32)
            self.writes += 1

    def work(self, charge_ready, pick):
        """One cycle of the work in flight: (gain, charge, carrier that issued)."""
        raise NotImplementedError

    def allowance(self):
        return [0] * 4

    def owed(self):
        return [0] * 4

    def in_flight(self):
        return 0

    async def run(self, count):
        while len(self.admissions) < count:
            await FallingEdge(self.dut.clk_i)
            self.cycle += 1
            pick_valid, pick = self.pick()
            report(self, self.probe.check(self.cycle, pick_valid, pick))
            if self.steer is not None:
                self.steer(self)
            ready = bool(pick_valid) and bool(self.backlog[pick])
            gain, charge, issued = self.work(ready, pick)
            self.drive(gain, charge)
            self.history.record(self.backlog, self.shares, issued)
            if charge:
                self.admissions.append(pick)
                self.history.admit(pick, self.allowance(), self.owed(), self.in_flight())
            self.reference.step(list(self.backlog), self.shares, gain,
                                pick if charge else None)

    def check(self, name, least_windows=3 * WINDOW, checked=range(4)):
        dut = self.dut
        one_subband = self.cost if self.budget == ARRAY else 1
        misses, windows, margins = self.history.windows(one_subband)
        counts = [self.admissions.count(c) for c in range(4)]
        dut._log.info("%s: first %d picks %s, admissions %s, %d share writes, windows checked "
                      "%s, smallest margins %s", name, WINDOW, self.admissions[:WINDOW], counts,
                      self.writes, windows, {c: round(m, 1) for c, m in margins.items()})
        assert min(windows[c] for c in checked) >= least_windows, (
            f"{name}: windows checked {windows}")
        assert not misses, f"{name}: {len(misses)} short windows:\n" + "\n".join(misses[:20])
        assert not self.errors, (f"{name}: {self.error_count} mismatches, the first:\n"
                                 + "\n".join(self.errors))
        return counts


class JoinArray(JoinBench):
    """Every subband takes the four-term series, so it issues exactly one subband's cycles.
    The array serves the oldest pass that is ready, and the passes after Gram are ready after
    a random wait for the path decision and the series unit, so that newer Gram passes go
    ahead of them. The next admission waits for the Gram pass before it and for a free
    context."""

    def __init__(self, dut, rng, **options):
        super().__init__(dut, ARRAY, rng, **options)
        self.items = []  # [cycles left, cycle from which the passes after Gram are ready, carrier]
        self.charged_last = False

    def ready(self, item):
        return item[0] > self.cost - self.gram or self.cycle >= item[1]

    def allowance(self):
        owed = [0] * 4
        for left, _, carrier in self.items:
            owed[carrier] += min(left, self.product)
        return owed

    def owed(self):
        owed = [0] * 4
        for left, _, carrier in self.items:
            owed[carrier] += left
        return owed

    def work(self, pick_valid, pick):
        gram_done = not self.items or self.items[-1][0] <= self.cost - self.gram
        charge = (pick_valid and not self.charged_last and gram_done
                  and len(self.items) < self.contexts)
        ready = [item for item in self.items if self.ready(item)]
        issued = None
        if ready:
            item = ready[0]
            item[0] -= 1
            issued = item[2]
            if item[0] == self.cost - self.gram:
                item[1] = self.cycle + self.rng.randint(0, 2 * self.gram)
            self.items = [item for item in self.items if item[0] > 0]
        if charge:
            self.items.append([self.cost, 0, pick])
        self.charged_last = charge
        return bool(ready), charge, issued


class JoinExact(JoinBench):
    """One unit a subband. chol holds two subbands at a time, each for a random time in
    CHOL_CYCLES, and every subband it finishes is the gain of the exact levels."""

    def __init__(self, dut, rng, **options):
        super().__init__(dut, EXACT, rng, **options)
        self.slots = []  # cycles left per subband in chol
        self.finished = 0  # subbands finished and not yet counted as a gain
        self.counted = []  # cycles of the last gains, which the picks do not see yet
        self.charged_last = False

    def in_flight(self):
        unseen = sum(1 for cycle in self.counted if cycle > self.cycle - PICK_LAG)
        return len(self.slots) + self.finished + unseen

    def work(self, pick_valid, pick):
        self.slots = [left - 1 for left in self.slots]
        self.finished += self.slots.count(0)
        gain = self.finished > 0
        self.finished -= gain
        if gain:
            self.counted = [cycle for cycle in self.counted if cycle > self.cycle - PICK_LAG]
            self.counted.append(self.cycle)
        self.slots = [left for left in self.slots if left > 0]
        charge = pick_valid and not self.charged_last and len(self.slots) < 2
        if charge:
            self.slots.append(self.rng.randint(*CHOL_CYCLES))
        self.charged_last = charge
        return gain, charge, None


@cocotb.test()
async def test_join_four_array(dut):
    """Four carriers at 40/20/20/20 join in one cycle on the array budget. Every 32-subband
    window from the first admission holds the share less one subband of each."""
    bench = JoinArray(dut, random.Random(21))
    await bench.start()
    await bench.run(4 * WINDOW)
    bench.check("array")


@cocotb.test()
async def test_join_four_exact(dut):
    """Four carriers at 40/20/20/20 join in one cycle on the exact budget, behind a chol that
    holds two subbands. Every 32-subband window from the first admission holds the share less
    one subband of each."""
    bench = JoinExact(dut, random.Random(22))
    await bench.start()
    await bench.run(4 * WINDOW)
    bench.check("exact path")


async def share_rewrites(dut, bench, name):
    await bench.start()
    await bench.run(4 * WINDOW)
    counts = bench.check(name)
    total = sum(counts)
    for c, count in enumerate(counts):
        fair = JOIN_SHARES[c] / sum(JOIN_SHARES)
        assert abs(count / total - fair) < 0.1, f"{name}: admissions {counts}"


@cocotb.test()
async def test_share_rewrite_every_10(dut):
    """SHARES is written with the same 40/20/20/20 every 10 cycles while four carriers stay
    backlogged on the array budget. Every window holds and the admissions follow the shares."""
    await share_rewrites(dut, JoinArray(dut, random.Random(23), rewrite=10), "array, every 10")


@cocotb.test()
async def test_share_rewrite_every_100(dut):
    """As test_share_rewrite_every_10, every 100 cycles."""
    await share_rewrites(dut, JoinArray(dut, random.Random(24), rewrite=100), "array, every 100")


@cocotb.test()
async def test_all_tied_four(dut):
    """Four carriers with equal shares on the array budget are picked in the order of reset,
    and again in that order for as long as the levels stay tied."""
    bench = JoinArray(dut, random.Random(26), shares=[50] * 4)
    await bench.start()
    await bench.run(2 * WINDOW)
    bench.check("array, tied", least_windows=WINDOW)
    assert bench.admissions[:8] == [0, 1, 2, 3] * 2, f"picks {bench.admissions[:16]}"


@cocotb.test()
async def test_leave_after_own_charge_four(dut):
    """Carrier 0 of four at 40/20/20/20 leaves the backlog for two cycles as soon as each of its
    charges has landed. It is held while it owes and so keeps its debt, carriers 1 to 3 keep
    every window, and carrier 0 takes no more than its share of the admissions."""
    bench = JoinArray(dut, random.Random(28))
    episodes = [0]

    def steer(bench):
        admissions = bench.history.admissions
        since = bench.cycle - bench.reference.landing(admissions[-1][1]) if admissions else None
        away = bool(admissions) and admissions[-1][0] == 0 and since in (0, 1)
        episodes[0] += since == 0 and away
        bench.backlog[0] = 0 if away else 1

    bench.steer = steer
    await bench.start()
    await bench.run(4 * WINDOW)
    counts = bench.check("array, carrier 0 leaving", checked=[1, 2, 3])
    ref = bench.reference
    dut._log.info("%d held updates, %d leaves", ref.held_updates, ref.leaves)
    assert episodes[0] >= 20 and ref.held_updates > 0, f"admissions {counts}"
    assert counts[0] / sum(counts) < 0.5, f"admissions {counts}"


class ShareGames(JoinBench):
    """The exact budget with a chol that takes one subband at a time and finishes it four
    cycles after its admission. Every share is 1 in the cycle of each admission and in the
    cycle before it, and carrier 0's share is 255 in the others, so carrier 0 is charged
    little and gains much."""

    PERIOD = 8

    def __init__(self, dut, rng):
        super().__init__(dut, EXACT, rng, shares=[1] * 4, rewrite=1)

    def work(self, pick_valid, pick):
        phase = self.cycle % self.PERIOD
        self.shares = [1] * 4 if phase in (self.PERIOD - 1, 0) else [255, 1, 1, 1]
        charge = phase == 0 and pick_valid
        gain = phase == 4 and bool(self.admissions)
        return gain, charge, None


@cocotb.test()
async def test_share_games_hold_at_cap(dut):
    """Shares written low around each admission and high in between push carrier 0's level to
    CAP of the exact budget, where the hold keeps it. A level never passes CAP and the others
    stay exact."""
    bench = ShareGames(dut, random.Random(27))
    ref = bench.reference
    await bench.start()
    await bench.run(ref.cap // 200 + 100)
    dut._log.info("cap %d, %d held updates in %d cycles, admissions %s", ref.cap, ref.holds,
                  bench.cycle, [bench.admissions.count(c) for c in range(4)])
    assert ref.holds > 100, f"the level reached {max(ref.level)} of {ref.cap}"
    assert not bench.errors, (f"{bench.error_count} mismatches, the first:\n"
                              + "\n".join(bench.errors))


# GENERAL WINDOW

GENERAL_SHARES = (1, 2, 3, 5, 20, 40, 80, 128, 255)


@cocotb.test()
async def test_general_window_model(dut):
    """The general window over random carriers, shares, costs and backlog patterns on the
    reference with a model of the work in flight, with fixed seeds. Every window of every held
    carrier must reach its floor."""
    misses, windows, smallest, used = general_sweep(seed=31, runs=160)
    dut._log.info("%d runs with a window held, %d carrier windows, smallest margin %.2f subband",
                  used, windows, smallest)
    assert used >= 150 and windows >= 15_000, f"{used} runs and {windows} windows held"
    assert not misses, f"{len(misses)} short windows:\n" + "\n".join(misses[:20])


def steer_joins(rng, checked, join_after):
    """Carrier checked joins in the cycle of the admission after join_after admissions. Each
    other carrier leaves after a third of its own admissions and comes back at an admission or
    one to six cycles later."""
    away = {}

    def steer(bench):
        admissions = bench.history.admissions
        admitted = admissions[-1][0] if admissions and admissions[-1][1] == bench.cycle - 1 else None
        if bench.cycle == 1:
            bench.backlog[checked] = 0
        if not bench.backlog[checked] and admitted is not None and len(admissions) > join_after:
            bench.backlog[checked] = 1
        for c in range(4):
            if c == checked:
                continue
            if bench.backlog[c] and admitted == c and rng.random() < 0.3:
                bench.backlog[c] = 0
                away[c] = (bench.cycle, rng.choice(["admission", rng.randint(1, 6)]))
            elif not bench.backlog[c]:
                since, back = away[c]
                if back == "admission" and admitted is not None or back != "admission" and bench.cycle - since > back:
                    bench.backlog[c] = 1
    return steer


async def general_four(dut, bench_type, seed):
    rng = random.Random(seed)
    shares = [rng.choice(GENERAL_SHARES) for _ in range(4)]
    checked = rng.randrange(4)
    bench = bench_type(dut, rng, shares=shares)
    bench.steer = steer_joins(rng, checked, rng.randint(0, 6))
    await bench.start()
    await bench.run(4 * WINDOW)
    cost = bench.cost if bench.budget == ARRAY else 1
    misses, windows, margins = bench.history.general_windows(cost)
    counts = [bench.admissions.count(c) for c in range(4)]
    dut._log.info("shares %s, carrier %d joining, admissions %s, windows held %s, smallest margins "
                  "%s", shares, checked, counts, windows, {c: round(m, 1) for c, m in margins.items()})
    assert windows[checked] >= WINDOW, f"carrier {checked}: {windows[checked]} windows held"
    assert not misses, f"{len(misses)} short windows:\n" + "\n".join(misses[:20])
    assert not bench.errors, (f"{bench.error_count} mismatches, the first:\n"
                              + "\n".join(bench.errors))


@cocotb.test()
async def test_general_window_four_array(dut):
    """Four carriers at random shares on the array budget, one joining in the cycle after
    another's admission and the others leaving after their own admissions. Every cycle is
    checked against the reference and every window of a held carrier against the general
    window."""
    await general_four(dut, JoinArray, seed=41)


@cocotb.test()
async def test_general_window_four_array_again(dut):
    """As test_general_window_four_array with another seed."""
    await general_four(dut, JoinArray, seed=42)


@cocotb.test()
async def test_general_window_four_exact(dut):
    """As test_general_window_four_array on the exact budget, counted in admissions with the
    subbands in chol."""
    await general_four(dut, JoinExact, seed=43)


@cocotb.test()
async def test_general_window_four_exact_again(dut):
    """As test_general_window_four_exact with another seed."""
    await general_four(dut, JoinExact, seed=44)


# GAPS IN THE BACKLOG AROUND A FOLD

async def gaps_around_folds(dut, bench_type, seed):
    """The carrier with the most credit leaves for one to three cycles and comes back in the
    first or the second input cycle of a fold, so that a pick could reach it before its leave
    or its join is in the levels. The pick is checked against the backlog in every cycle."""
    rng = random.Random(seed)
    bench = bench_type(dut, rng, shares=[40, 20, 20, 20])
    episodes = {(gap, first): 0 for gap in ("one cycle", "longer") for first in (True, False)}
    early = []  # cycles whose pick names a carrier not kept in each of the six cycles before
    state = {"carrier": None, "back": None, "quiet": 0}

    def steer(bench):
        cycle = bench.cycle
        valid, pick = bench.pick()
        seen = bench.history.backlog[max(0, cycle - 6):cycle]
        if valid and (len(seen) < 6 or not all(backlog[pick] for backlog in seen)):
            early.append(cycle)

        if state["back"] is not None:
            if cycle >= state["back"]:
                bench.backlog[state["carrier"]] = 1
                state["back"] = None
                state["quiet"] = cycle + rng.randint(8, 24)
            return
        ref = bench.reference
        kept = [c for c in range(4) if ref.kept[c] and bench.backlog[c]]
        if cycle < state["quiet"] or len(kept) < 2:
            return
        carrier = max(kept, key=lambda c: ref.level[c])
        length = rng.choice([1, 1, 2, 3])
        first = rng.random() < 0.5  # back in the first input cycle of a fold
        if ref.level[carrier] == 0 or ((cycle + length) % 2 == 1) != first:
            return
        bench.backlog[carrier] = 0
        state.update(carrier=carrier, back=cycle + length)
        episodes[("one cycle" if length == 1 else "longer", first)] += 1

    bench.steer = steer
    await bench.start()
    await bench.run(3 * WINDOW)
    ref = bench.reference
    counts = [bench.admissions.count(c) for c in range(4)]
    dut._log.info("episodes %s, admissions %s, joins %d, leaves %d, held %d", episodes, counts,
                  ref.joins, ref.leaves, ref.held_updates)
    assert min(episodes.values()) >= 5, f"episodes {episodes}"
    assert not early, f"picks before six backlogged cycles in cycles {early[:10]}"
    assert ref.charges_on_joiners == 0, f"{ref.charges_on_joiners} charges landed on joiners"
    assert not bench.errors, (f"{bench.error_count} mismatches, the first:\n"
                              + "\n".join(bench.errors))


@cocotb.test()
async def test_gaps_around_folds_array(dut):
    """A carrier with credit misses one cycle, or leaves for two or three, and comes back in
    either input cycle of a fold on the array budget. It is not offered before its leave and
    its join are in the levels, so no charge lands on a joiner and no pick reads credit that a
    clear is about to take."""
    await gaps_around_folds(dut, JoinArray, seed=51)


@cocotb.test()
async def test_gaps_around_folds_exact(dut):
    """As test_gaps_around_folds_array on the exact budget."""
    await gaps_around_folds(dut, JoinExact, seed=52)


# CASES REPLAYED AT THE PROOF SIZES

CASES = pathlib.Path(__file__).resolve().parents[2] / "tests" / "cases"
REPLAY_WIDTHS = {"backlog": 2, "share": 16, "refund_steps": 2, "skip_cycles": 3}
REPLAY_COST = {ARRAY: 5, EXACT: 1}  # Gram, three steps and product of one cycle each


def read_case(name):
    with open(CASES / name, newline="") as handle:
        return [{key: int(value) for key, value in row.items()}
                for row in csv.DictReader(handle)]


class CaseReplay:
    """Drives a case into the two-carrier model of one budget, one row a cycle from the first
    cycle after reset. The testbench keeps its own entries (carrier, share sum, epoch, cycles
    owed, current bit) to pass the reference the returns the unit takes and to give every
    issue cycle to its carrier."""

    def __init__(self, dut, budget, rows):
        self.dut = dut
        self.budget = budget
        self.rows = rows
        self.model = dut.g_replay[budget].u_model
        self.cost = REPLAY_COST[budget]
        self.reference = AdmissionReference(2, self.cost, 2, epoch_bits=2, share_max=3)
        self.entries = [None, None]
        self.log = []  # per cycle: kept, shares, issuing carrier, admitted carrier, passes owed
        self.errors = []
        self.error_count = 0
        self.broken = []  # cycles whose row breaks a rule of the model

    def drive(self, row):
        dut = self.dut
        values = {"backlog": row["backlog_0"] | row["backlog_1"] << 1,
                  "share": row["share_0"] | row["share_1"] << 8}
        for name in REPLAY_PORTS:
            width = REPLAY_WIDTHS.get(name, 1)
            value = values.get(name, row.get(name)) << (width * self.budget)
            getattr(dut, f"replay_{name}_i").value = value

    def follow(self, row, pick_valid, pick):
        """One cycle of the testbench's entries and of the reference."""
        ref = self.reference
        backlog = [row["backlog_0"], row["backlog_1"]]
        share = [row["share_0"], row["share_1"]]
        charge = pick if row["charge"] and pick_valid else None

        # passes and cycles owed before the edge
        owed = [0, 0]
        owed_all = [0, 0]
        in_flight = 0
        if charge is not None:
            owed[charge] += 1
            owed_all[charge] += self.cost
            in_flight += 1
        for entry in self.entries:
            if entry is not None:
                owed[entry["carrier"]] += min(entry["owed"], 1)
                owed_all[entry["carrier"]] += entry["owed"]
                in_flight += entry["owed"] > 0
        issued = None
        if row["gain"] and self.entries[row["gain_entry"]] is not None:
            issued = self.entries[row["gain_entry"]]["carrier"]
        self.log.append({"kept": [bool(backlog[c] and share[c]) for c in range(2)],
                         "share": tuple(share), "issued": issued, "admitted": charge,
                         "owed": owed, "owed_all": owed_all, "in_flight": in_flight})

        # returns the unit takes
        returns = []
        for kind, cycles in (("refund", row["refund_steps"]), ("skip", row["skip_cycles"])):
            entry = self.entries[row[f"{kind}_entry"]] if row[kind] else None
            if entry is not None and entry["current"]:
                returns.append((entry["carrier"], cycles * entry["sum"], entry["epoch"]))
        charge_sum = ref.charge_sum(backlog, share)
        free = self.entries.index(None) if None in self.entries else None
        epoch = list(ref.epoch)
        ref.step(backlog, share, bool(row["gain"]), charge, returns)
        cleared = [ref.epoch[c] != epoch[c] for c in range(2)]

        for entry in self.entries:
            if entry is not None and cleared[entry["carrier"]]:
                entry["current"] = False
        for kind, cycles in (("gain", 1), ("refund", row["refund_steps"]),
                             ("skip", row["skip_cycles"])):
            if row[kind] and self.entries[row[f"{kind}_entry"]] is not None:
                self.entries[row[f"{kind}_entry"]]["owed"] -= cycles
        if row["drop"]:
            self.entries[row["drop_entry"]] = None
        if charge is not None:
            self.entries[free] = {"carrier": charge, "sum": charge_sum, "epoch": epoch[charge],
                                  "owed": self.cost, "current": not cleared[charge]}

    async def run(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 2.5, unit="ns").start())
        dut.rst_ni.value = 0
        AdmitEnv(dut, 0).drive_idle()
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        probe = UnitProbe(self.model.u_admit, self.model.epoch, 2, self.reference,
                          "array model" if self.budget == ARRAY else "exact model")
        for cycle, row in enumerate(self.rows):
            assert row["cycle"] == cycle, f"row {cycle} is numbered {row['cycle']}"
            if cycle:
                await FallingEdge(dut.clk_i)
            pick_valid = int(self.model.pick_valid.value)
            pick = int(self.model.pick_idx.value)
            report(self, probe.check(cycle, pick_valid, pick))
            self.drive(row)
            await ReadOnly()
            if not int(self.model.rules_kept.value):
                self.broken.append(cycle)
            self.follow(row, pick_valid, pick)
        await FallingEdge(dut.clk_i)
        report(self, probe.check(len(self.rows), int(self.model.pick_valid.value),
                                 int(self.model.pick_idx.value)))
        idle_replay(dut)

    def windows(self):
        """Every window of WINDOW admissions and each carrier held in it: (first cycle, last
        cycle, carrier, own issue cycles, all issue cycles, own admissions, own cycles owed at
        the last admission, subbands in flight then or counted too late for its pick, share, sum
        of the shares). Issue cycles
        are counted from the cycle of the first admission to that of the last, both
        included."""
        admitted = [(cycle, item["admitted"]) for cycle, item in enumerate(self.log)
                    if item["admitted"] is not None]
        found = []
        for start in range(len(admitted) - WINDOW + 1):
            run = admitted[start:start + WINDOW]
            first, last = run[0][0], run[-1][0]
            span = self.log[first:last + 1]
            share = span[0]["share"]
            if any(item["share"] != share for item in span):
                continue
            issued = [item["issued"] for item in span if item["issued"] is not None]
            for c in range(2):
                if share[c] and all(item["kept"][c] for item in span):
                    unseen = sum(1 for item in self.log[last - PICK_LAG + 1:last]
                                 if item["issued"] is not None)
                    found.append((first, last, c, issued.count(c), len(issued),
                                  sum(1 for _, carrier in run if carrier == c),
                                  self.log[last]["owed_all"][c],
                                  self.log[last]["in_flight"] + unseen, share[c], sum(share)))
        return found


def window_misses(replay):
    """The windows that miss the general window. A held carrier must receive s/S of the issue
    cycles less (2 - s/S) subbands and its own cycles owed at the last admission. The exact
    path is also held by its admissions, s/S of the window less (2 - s/S) subbands and s/S of
    the subbands in flight at the last admission."""
    misses = []
    margins = {}
    for first, last, c, own, total, admitted, owed, in_flight, share, weight in replay.windows():
        floor = window_floor(share, weight, total, replay.cost, owed)
        margins[c] = min(margins.get(c, own - floor), own - floor)
        where = f"cycles {first} to {last}, carrier {c} at share {share} of {weight}"
        if own < floor:
            misses.append(f"{where}: {own} of {total} issue cycles against a floor of "
                          f"{floor:.2f}")
        if replay.budget == EXACT:
            floor = window_floor(share, weight, WINDOW, 1, 0, in_flight)
            margins[c] = min(margins[c], admitted - floor)
            if admitted < floor:
                misses.append(f"{where}: {admitted} of {WINDOW} admissions against a floor of "
                              f"{floor:.2f}")
    return misses, margins


def isolation_window_misses(replay):
    """The windows that miss the isolation configuration's window, taken at these sizes for a
    carrier whose share is not above any other nonzero share: s/S of the issue cycles less
    one subband and its own product passes still owed at the last admission."""
    misses = []
    margins = {}
    for first, last, c, own, total, admitted, owed, in_flight, share, weight in replay.windows():
        others = [s for index, s in enumerate(replay.log[last]["share"]) if index != c and s]
        if any(share > s for s in others):
            continue
        floor = share * total / weight - replay.cost - replay.log[last]["owed"][c]
        margins[c] = min(margins.get(c, own - floor), own - floor)
        if own < floor:
            misses.append(f"cycles {first} to {last}, carrier {c} at share {share} of {weight}: {own} of"
                          f" {total} issue cycles against a floor of {floor:.2f}")
    return misses, margins


async def replay_window_case(dut, budget, name, rule=window_misses):
    replay = CaseReplay(dut, budget, read_case(name))
    await replay.run()
    admitted = [item["admitted"] for item in replay.log if item["admitted"] is not None]
    checked = replay.windows()
    misses, margins = rule(replay)
    dut._log.info("%s: %d cycles, admissions %s, %d carrier windows held, smallest margins %s",
                  name, len(replay.rows), [admitted.count(c) for c in range(2)], len(checked),
                  {c: round(m, 2) for c, m in margins.items()})
    assert not replay.broken, f"{name}: rows of cycles {replay.broken[:10]} break a model rule"
    assert not replay.errors, (f"{name}: {replay.error_count} mismatches, the first:\n"
                               + "\n".join(replay.errors))
    assert checked, f"{name}: no window holds a carrier"
    assert not misses, f"{name}: {len(misses)} short windows:\n" + "\n".join(misses)


@cocotb.test()
async def test_window_joiner_array(dut):
    """Two carriers at shares 1 and 2 on the array budget. Carrier 1 joins in the cycle of
    carrier 0's first admission and enters at zero when that charge lands, so the floor
    absorbs the charge, and carrier 0 leaves for a cycle after some of its admissions. Every
    window of the case is held to the general window."""
    await replay_window_case(dut, ARRAY, "admit_window_joiner_array_folded.csv")


@cocotb.test()
async def test_window_joiner_exact(dut):
    """The same joiner on the exact-path budget at shares 1 and 3, with carrier 0 out of the
    backlog for one cycle after its first admission and again later."""
    await replay_window_case(dut, EXACT, "admit_window_joiner_exact_folded.csv")


@cocotb.test()
async def test_window_equal_array(dut):
    """Shares 3 and 3 on the array budget, a case found by a random probe of the reference at
    the proof sizes. Carrier 1 joins in the cycle of carrier 0's second admission. Every window
    of the case is held to the general window."""
    await replay_window_case(dut, ARRAY, "admit_window_equal_array_folded.csv")


@cocotb.test()
async def test_window_zero_share_array(dut):
    """Shares 0 and 1 on the array budget: the share-0 carrier's subbands admitted around
    carrier 1's join take part of its window. Every window is held to the general window."""
    await replay_window_case(dut, ARRAY, "admit_window_zero_share_array_folded.csv")


@cocotb.test()
async def test_isolation_window_equal_array(dut):
    """The same case held to the isolation configuration's window of one subband and the
    carrier's own passes owed, which held at 40/20/20/20 and the build sizes where measured,
    but not at these sizes."""
    await replay_window_case(dut, ARRAY, "admit_window_equal_array_folded.csv", isolation_window_misses)


@cocotb.test()
async def test_isolation_window_zero_share_array(dut):
    """The share-0 case held to the isolation configuration's window of one subband."""
    await replay_window_case(dut, ARRAY, "admit_window_zero_share_array_folded.csv", isolation_window_misses)


# RETURN FROM AN OWN ABORT

class AbortReplay(CaseReplay):
    """A replay that also keeps the reference's kept and held bits of every cycle."""

    def __init__(self, dut, budget, rows):
        super().__init__(dut, budget, rows)
        self.states = []

    def follow(self, row, pick_valid, pick):
        super().follow(row, pick_valid, pick)
        self.states.append((list(self.reference.kept), list(self.reference.held)))


def backlog_gaps(rows, carrier):
    """(cycle the carrier leaves the backlog, cycle it is back) for every gap."""
    gaps = []
    for previous, row in zip(rows, rows[1:]):
        if previous[f"backlog_{carrier}"] and not row[f"backlog_{carrier}"]:
            gaps.append([row["cycle"], None])
        elif not previous[f"backlog_{carrier}"] and row[f"backlog_{carrier}"]:
            gaps[-1][1] = row["cycle"]
    return gaps


@cocotb.test()
async def test_window_own_abort_exact(dut):
    """Carrier 0 at share 2 of 3 on the exact-path budget leaves the backlog four times while
    a subband of its own is still in chol, as its own abort leaves it, and comes back. Twice it
    leaves right after its own charge and is held in debt, once coming back before that subband
    finishes and once after. Once it stays out until the other carrier's admissions have
    cleared it, and once it leaves with credit and is cleared at once. Every window is held to
    the general window, and each return opens a window of carrier 0."""
    name = "admit_window_own_abort_exact.csv"
    replay = AbortReplay(dut, EXACT, read_case(name))
    await replay.run()
    assert not replay.broken, f"{name}: rows of cycles {replay.broken[:10]} break a model rule"
    assert not replay.errors, (f"{name}: {replay.error_count} mismatches, the first:\n"
                               + "\n".join(replay.errors))

    misses, margins = window_misses(replay)
    checked = replay.windows()
    admissions = [cycle for cycle, item in enumerate(replay.log) if item["admitted"] is not None]
    kinds = set()
    for leave, back in backlog_gaps(replay.rows, 0):
        assert back is not None, f"{name}: carrier 0 leaves at cycle {leave} and never comes back"
        label = f"{name}: carrier 0 out of the backlog from cycle {leave} to {back}"
        assert replay.log[leave]["owed"][0], f"{label} owes no subband when it leaves"

        # The reference shows whether the carrier was held or cleared while it was out
        states = replay.states[leave:back + PICK_LAG]
        held = any(held[0] for _, held in states)
        cleared = any(not kept[0] for kept, _ in states)
        if not held:
            kinds.add("cleared at once")
        else:
            kinds.add("held, then cleared" if cleared else "held to its return")
        kinds.add("back with its own subband in chol" if replay.log[back]["owed"][0]
                  else "back after its own subbands finished")

        first = next(cycle for cycle in admissions if cycle >= back)
        opened = [window for window in checked if window[2] == 0 and window[0] == first]
        assert opened, (f"{label}: no window of carrier 0 opens at its first admission after the "
                        f"return (cycle {first})")
        dut._log.info("%s: %s, window from cycle %d receives %d of %d admissions", label,
                      "held" if held else "not held", first, opened[0][5], WINDOW)
    expected = {"cleared at once", "held, then cleared", "held to its return",
                "back with its own subband in chol", "back after its own subbands finished"}
    assert kinds == expected, f"{name}: the case covers {sorted(kinds)}, not {sorted(expected)}"
    dut._log.info("%s: %d carrier windows held, smallest margins %s", name, len(checked),
                  {c: round(m, 2) for c, m in margins.items()})
    assert not misses, f"{name}: {len(misses)} short windows:\n" + "\n".join(misses)
