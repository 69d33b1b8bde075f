from cocotb.triggers import RisingEdge

from model import sharing

# Array clients and the packed layouts of the hand-off types, as bzf_pkg declares them
CLIENT_GRAM = 0
CLIENT_NEU = 1
CLIENT_PROD = 2
SUB_BITS = 7
AGE_BITS = 8
CAUSE_BITS = 3
EXP_BITS = 8


def field_width(count):
    return max(1, (count - 1).bit_length())


def read(handle):
    return int(handle.value)


class Backlog:
    """Admissions to one shared resource with the backlogged carriers between them."""

    def __init__(self, carriers):
        self.carriers = carriers
        self.admissions = []
        self.cycles = {c: [] for c in range(carriers)}
        self.busy = [0] * carriers
        self.starts = [0] * carriers
        self.previous = set()
        self.steady = set(range(carriers))
        self.settings = []

    def sample(self, backlogged):
        for c in backlogged:
            self.busy[c] += 1
            self.starts[c] += c not in self.previous
        self.previous = backlogged
        self.steady &= backlogged

    def admit(self, cycle, carrier, counts, shares=None, epoch=0):
        self.admissions.append(sharing.Admission(cycle=cycle, carrier=carrier, issued=tuple(counts),
                                                 backlogged=frozenset(self.previous | {carrier}),
                                                 steady=frozenset(self.steady), shares=shares, epoch=epoch,
                                                 settings=tuple(self.settings)))
        self.cycles[carrier].append(cycle)
        self.steady = set(range(self.carriers))
        self.settings = [] if shares is None else [shares]


class ShareMonitor:
    """Counts the array's issue cycles per carrier and logs every admission to the array.

    This is a white-box probe: it reads the array's issue signals and the stage
    hand-offs inside bzf_top. The carrier of each array pass is the oldest subband
    that the pass holder has taken and not finished. Admissions to the exact path
    are logged the same way, counted in subbands.
    """

    def __init__(self, env):
        self.env = env
        self.top = env.dut.u_top
        build = env.build
        self.carriers = build.carriers
        self.car_bits = field_width(build.carriers)
        self.ctx_bits = field_width(4 * build.carriers)
        self.sb_bits = self.car_bits + 1 + self.ctx_bits + SUB_BITS + AGE_BITS
        self.issued = [0] * self.carriers
        self.unattributed = {}
        self.array = Backlog(self.carriers)
        self.exact = Backlog(self.carriers)
        self.exact_taken = [0] * self.carriers
        self.admitted_at = {}
        self.late = []
        self.exact_pending = [0] * self.carriers
        self.exact_waiting = {}
        self.dropped = set()
        self.holders = {CLIENT_GRAM: [], CLIENT_NEU: [], CLIENT_PROD: []}
        self.ctx_job = {}
        self.fetched = {}
        self.active_slot = {}
        self.array_shares = None
        self.exact_shares = None
        self.epoch = 0
        self.running = True

    # SHARE CHANGES
    # A write that changes a share is bracketed by these two calls, so that no window
    # is held across the cycle in which it takes effect.

    def shares_changing(self):
        self.epoch += 1

    def shares_changed(self, array_shares, exact_shares):
        self.array_shares = dict(array_shares)
        self.exact_shares = dict(exact_shares)
        self.array.settings.append(self.array_shares)
        self.exact.settings.append(self.exact_shares)
        self.epoch += 2 - self.epoch % 2

    # FIELD DECODING

    def _token(self, value, width):
        """car, jslot, ctx of the sb_t at the top of a packed hand-off."""
        sb = value >> (width - self.sb_bits)
        car = sb >> (self.sb_bits - self.car_bits)
        jslot = sb >> (self.sb_bits - self.car_bits - 1) & 1
        ctx = sb >> (SUB_BITS + AGE_BITS) & ((1 << self.ctx_bits) - 1)
        return car, jslot, ctx

    def _below_token(self, value, width):
        return value >> (width - self.sb_bits - 1) & 1

    # BACKLOG

    def backlogged(self, carrier):
        """A fetched subband of the running job waits for admission to the Gram stage."""
        slot = self.active_slot.get(carrier)
        return slot is not None and self.fetched.get((carrier, slot), 0) > 0

    def drop(self, carrier, slots=None):
        """Forgets the subbands of an aborted job, which may no longer be computed.

        The running job is dropped unless slots names the job slots. A dropped job stays
        out of the backlog until its slot takes a new job, because subbands that were in
        fetch, Gram or dom at the abort still report their fill and path decision.
        """
        if slots is None:
            slot = self.active_slot.get(carrier)
            slots = (0, 1) if slot is None else (slot,)
        for slot in slots:
            self.fetched[(carrier, slot)] = 0
            self.exact_waiting[(carrier, slot)] = 0
            self.dropped.add((carrier, slot))
        self._count_exact(carrier)

    def _count_exact(self, carrier):
        self.exact_pending[carrier] = sum(self.exact_waiting.get((carrier, slot), 0) for slot in (0, 1))

    def _finish(self, client, car, ctx):
        holders = self.holders[client]
        for index, entry in enumerate(holders):
            if entry == (car, ctx):
                del holders[index]
                return

    # SAMPLING

    async def run(self):
        top = self.top
        fill_width = len(top.fill)
        g_width = len(top.g_sb)
        dec_width = len(top.dec)
        p_width = len(top.p_start)
        done_width = len(top.s_done)
        c_width = len(top.c_sb)
        while self.running:
            await RisingEdge(self.env.dut.clk_i)
            if self.env.cycle < 0:
                continue

            # Fetch and admission
            if read(top.fill_valid) and read(top.fill_ready):
                value = read(top.fill)
                sub = value & ((1 << SUB_BITS) - 1)
                jslot = value >> SUB_BITS & 1
                car = value >> (SUB_BITS + 1) & ((1 << self.car_bits) - 1)
                ctx = value >> (SUB_BITS + 1 + self.car_bits)
                self.ctx_job[ctx] = (car, jslot)
                if sub == 0:
                    self.fetched[(car, jslot)] = 0
                    self.exact_waiting[(car, jslot)] = 0
                    self.dropped.discard((car, jslot))
                    self._count_exact(car)
            if read(top.fill_done_valid):
                value = read(top.fill_done)
                if value & ((1 << CAUSE_BITS) - 1) == 0:
                    job = self.ctx_job.get(value >> (CAUSE_BITS + EXP_BITS))
                    if job is not None and job not in self.dropped:
                        self.fetched[job] = self.fetched.get(job, 0) + 1
            admitted = None
            if read(top.g_valid) and read(top.g_ready):
                car, jslot, ctx = self._token(read(top.g_sb), g_width)
                self.fetched[(car, jslot)] = max(0, self.fetched.get((car, jslot), 0) - 1)
                self.active_slot[car] = jslot
                self.holders[CLIENT_GRAM].append((car, ctx))
                self.admitted_at[(car, ctx)] = len(self.array.admissions)
                admitted = car

            # Path decision, series, exact path and product hand-offs
            if read(top.dec_valid):
                value = read(top.dec)
                car, jslot, ctx = self._token(value, dec_width)
                if self._below_token(value, dec_width) == 0:
                    self.holders[CLIENT_NEU].append((car, ctx))
                elif (car, jslot) not in self.dropped:
                    self.exact_waiting[(car, jslot)] = self.exact_waiting.get((car, jslot), 0) + 1
                    self._count_exact(car)
            exact_admitted = None
            if read(top.c_valid) and read(top.c_ready):
                car, jslot, _ = self._token(read(top.c_sb), c_width)
                self.exact_waiting[(car, jslot)] = max(0, self.exact_waiting.get((car, jslot), 0) - 1)
                self._count_exact(car)
                exact_admitted = car
            if read(top.p_valid) and read(top.p_ready):
                value = read(top.p_start)
                car, _, ctx = self._token(value, p_width)
                if not self._below_token(value, p_width):
                    self.holders[CLIENT_PROD].append((car, ctx))
                elif (car, ctx) in self.admitted_at:
                    # A singular subband's product pass, returned by now at the latest
                    self.late.append(sharing.LateReturn(self.admitted_at[(car, ctx)], self.env.cycle, car))

            # Issue cycles go to the carrier of the pass holder
            if read(top.issue_fire):
                client = read(top.pass_gnt).bit_length() - 1
                holders = self.holders.get(client)
                if holders:
                    self.issued[holders[0][0]] += 1
                else:
                    self.unattributed[client] = self.unattributed.get(client, 0) + 1

            # Passes and stages that end
            if read(top.pass_done) >> CLIENT_GRAM & 1 and self.holders[CLIENT_GRAM]:
                self.holders[CLIENT_GRAM].pop(0)
            if read(top.s_done_valid):
                car, _, ctx = self._token(read(top.s_done), done_width)
                self._finish(CLIENT_NEU, car, ctx)
            if read(top.p_done_valid):
                car, _, ctx = self._token(read(top.p_done), done_width)
                self._finish(CLIENT_PROD, car, ctx)

            # Backlog as it stands at an admission, where the admitted carrier was backlogged
            array_backlog = {c for c in range(self.carriers) if self.backlogged(c)}
            exact_backlog = {c for c in range(self.carriers) if self.exact_pending[c] > 0}
            self.array.sample(array_backlog | ({admitted} if admitted is not None else set()))
            self.exact.sample(exact_backlog | ({exact_admitted} if exact_admitted is not None else set()))
            if admitted is not None:
                self.array.admit(self.env.cycle, admitted, self.issued, self.array_shares, self.epoch)
            if exact_admitted is not None:
                self.exact.admit(self.env.cycle, exact_admitted, self.exact_taken, self.exact_shares, self.epoch)
                self.exact_taken[exact_admitted] += 1

    def report(self, array_shares, exact_shares, required=("array", "exact path"), must_hold=None, least=1,
               across_changes=False, label=""):
        """Checks every 32-subband window of both resources against the isolation window and logs the margins.

        Carriers 1 to C-1 are held where they stay backlogged in every cycle of
        the window: to s/S of the issue cycles less one subband and the product
        passes of their own singular subbands returned late on the array, and to
        s/S of the 32 subbands less one on the exact path. Carrier 0, which
        carries the faulting traffic, is measured and logged, not held. The
        margins over the isolation window, whose array allowance is the product
        passes of all four contexts whether owed or not, and the margins with
        backlog taken only at the admissions are logged. On a required resource
        every carrier of must_hold must be held in at least least windows, or
        by default some carrier in one. With across_changes, windows over share
        changes are held to the least favourable setting, which the testbench
        derives.
        """
        env = self.env
        env.log.info("%sissue cycles per carrier %s, not attributed per client %s, exact subbands per carrier %s",
                     label, self.issued, self.unattributed, self.exact_taken)
        results = {}
        env.log.info("%s%d singular subbands returned their product pass", label, len(self.late))
        owed = sharing.owed_product_cycles(env.build)
        for name, backlog, shares, one_subband, unit, late, allowance in (
                ("array", self.array, array_shares, sharing.subband_cycles(env.build), "issue cycles", self.late,
                 owed),
                ("exact path", self.exact, exact_shares, 1, "subbands", (), 0)):
            env.log.info("%s%s: %d admissions, cycles backlogged per carrier %s, in %s spells", label, name,
                         len(backlog.admissions), backlog.busy, backlog.starts)
            isolation = sharing.check_windows(backlog.admissions, shares, one_subband,
                                              across_changes=across_changes, allowance=allowance)
            for c, margin in sorted(isolation.worst_margins().items()):
                env.log.info("%s%s, isolation window: carrier %d worst margin %.1f %s over s/S less %d and %d%s",
                             label, name, c, margin, unit, one_subband, allowance,
                             ", logged only" if c == 0 else "")
            for at_admission in (False, True):
                result = sharing.check_windows(backlog.admissions, shares, one_subband, at_admission=at_admission,
                                               across_changes=across_changes, late=late,
                                               pass_cycles=sharing.product_pass_cycles(env.build))
                kind = "backlog taken at admissions" if at_admission else "backlog held in every cycle"
                env.log.info("%s%s, %s: %d windows of %d with a carrier held, %d with none, %d across a share"
                             " change; windows held per carrier %s", label, name, kind, len(result.checked),
                             sharing.WINDOW_SUBBANDS, result.skipped, result.unsettled,
                             dict(sorted(result.held().items())))
                for c, margin in sorted(result.worst_margins().items()):
                    env.log.info("%s%s, %s: carrier %d worst window margin %.1f %s (one subband is %d)%s", label,
                                 name, kind, c, margin, unit, one_subband, ", logged only" if c == 0 else "")
                misses = result.misses()
                if misses:
                    short = {}
                    for _, c, _ in misses:
                        short[c] = short.get(c, 0) + 1
                    env.log.info("%s%s, %s: windows short of a share per carrier %s, worst %s", label, name, kind,
                                 dict(sorted(short.items())), describe(min(misses, key=lambda miss: miss[2]), unit))
                if at_admission:
                    continue
                for miss in [miss for miss in misses if miss[1] != 0][:20]:
                    env.error(f"{label}{name}: {describe(miss, unit)}")
                if name in required:
                    held = result.held()
                    if must_hold is None:
                        env.check(len(result.checked) > 0,
                                  f"{label}{name}: no carrier stayed backlogged over 32 admissions")
                    for c in must_hold or ():
                        count = held.get(c, 0)
                        env.check(count >= least, f"{label}{name}: carrier {c} stayed backlogged over {count} runs"
                                                  f" of 32 admissions, fewer than {least}")
                results[name] = result
        missing = sum(self.unattributed.values())
        env.check(missing == 0, f"{label}{missing} issue cycles with no pass holder known")
        return results


def describe(miss, unit):
    window, c, margin = miss
    return (f"carrier {c} short by {-margin:.1f} {unit} in the window of cycles {window.first} to {window.last}:"
            f" received {window.received[c]} of {window.total} with shares {window.shares}")
