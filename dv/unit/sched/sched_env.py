import random
from collections import deque

from cocotb.triggers import FallingEdge, ReadOnly

RES_WEIGHTS, RES_SINGULAR, RES_STALE = 1, 2, 3
CAUSE_NONE, CAUSE_DEADLINE, CAUSE_WINDOW, CAUSE_BUS, CAUSE_DISABLE = 0, 1, 2, 3, 4
PATH_SERIES, PATH_EXACT = 0, 1
NSUB_MAX = 69
CTX_PER_CAR = 4
PAGE = 4096
ADDR_W = 40
PAGE_W = ADDR_W - 12


class Build:
    """Sizes read from the harness, and the pass lengths of the architecture."""

    def __init__(self, dut):
        self.cars = int(dut.num_car_o.value)
        self.layers = int(dut.num_layer_o.value)
        self.ants = int(dut.num_ant_o.value)
        self.lanes = int(dut.num_lane_o.value)
        k, segs = self.layers, self.ants // self.lanes
        self.g_cycles = k * (k + 1) // 2 * segs
        self.s_cycles = k * k // (self.lanes // k)
        self.p_cycles = k * k * segs
        self.cost4 = self.g_cycles + 3 * self.s_cycles + self.p_cycles
        self.sub_bytes = self.ants * k * 4

    def cost(self, path, terms):
        if path == PATH_EXACT:
            return self.g_cycles + self.p_cycles
        return self.g_cycles + (terms - 1) * self.s_cycles + self.p_cycles


def overlap(a, b):
    """Ranges (base, size) overlap; ranges that only touch do not."""
    return a[0] < b[0] + b[1] and b[0] < a[0] + a[1]


def descriptor_ok(build, desc, cfg, weights=(), banks=None):
    """Validation rules of the specification, written independently of the RTL. The weight
    ranges (base, size) of the carrier's other job and of the held bank come in weights. banks
    holds the carrier's bank select at the intake (sel), the held bank's range (held) and the
    ranges of the other job's bank 0 and bank 1 (other), each None while it does not exist."""
    nsub = cfg["nsub"]
    if nsub == 0 or nsub > NSUB_MAX:
        return False
    if desc["h_base"] % 4096 or cfg["bank0"] % 4096 or cfg["bank1"] % 4096:
        return False
    if desc["exp_base"] % 128 or desc["stat_base"] % 16:
        return False
    lo, hi = cfg["win_base"] * PAGE, cfg["win_limit"] * PAGE
    ranges = [
        (desc["h_base"], nsub * build.sub_bytes),
        (desc["exp_base"], 128),
        (desc["stat_base"], 16 * nsub),
        (cfg["bank0"], 4096 + nsub * build.sub_bytes),
        (cfg["bank1"], 4096 + nsub * build.sub_bytes),
    ]
    if not all(base >= lo and base + size <= hi for base, size in ranges):
        return False
    stat_lo, stat_hi = desc["stat_base"], desc["stat_base"] + 16 * nsub
    for base, size in ranges[3:] + list(weights):
        if stat_lo < base + size and base < stat_hi:
            return False

    # the bank that the job will write against the banks held while it writes, and the job's
    # two banks against each other
    if overlap(ranges[3], ranges[4]):
        return False
    if banks is not None:
        sel = banks["sel"]
        own = [ranges[3], ranges[4]]
        if banks["held"] is not None and overlap(own[1 - sel], banks["held"]):
            return False
        if banks["other"] is not None and overlap(own[sel], banks["other"][1 - sel]):
            return False
    return True


class Job:
    def __init__(self, car, jslot, desc, cfg, order):
        self.car, self.jslot, self.desc, self.cfg, self.order = car, jslot, desc, cfg, order
        self.nsub = cfg["nsub"]
        self.results = {}
        self.ended = False
        self.end_cycle = None
        self.flipped = None
        self.end_cause = None
        self.finished = False
        self.fetched = set()
        self.admitted = []


class SchedEnv:
    def __init__(self, dut, seed, fetch_latency=12, chol_latency=300, dom_latency=20,
                 strobe_period=400):
        self.dut = dut
        self.rng = random.Random(seed)
        self.build = Build(dut)
        self.cycle = 0
        self.errors = []
        nc = self.build.cars
        self.cfg = [dict(enable=0, win_base=0x100 * (c + 1), win_limit=0x100 * (c + 1) + 0x100,
                         bank0=0, bank1=0, nsub=4, share_a=1, share_e=1, sigma2=0)
                    for c in range(nc)]
        # the banks stay apart at 69 subbands of the large build (0x46000 bytes)
        for c in range(nc):
            base = self.cfg[c]["win_base"] * PAGE
            self.cfg[c]["bank0"] = base + 0x40000
            self.cfg[c]["bank1"] = base + 0x90000
        self.ring = [deque() for _ in range(nc)]
        self.popped = [deque() for _ in range(nc)]
        self.cfg_driven = [dict(c) for c in self.cfg]
        self.heads_driven = [None] * nc
        self.intake_prev = {}
        self.fetch_latency = fetch_latency
        self.chol_latency = chol_latency
        self.dom_latency = dom_latency
        self.strobe_period = strobe_period
        self.hold_flip = [False] * nc
        self.bank_sel = [0] * nc
        self.held = [[] for _ in range(nc)]     # (flip cycle, base, size) of each held bank
        self.fill_ready_prob = 1.0
        self.abort_seen = {}
        self.prev_fill_valid = 0
        self.rec_ready_prob = 1.0

        # hooks
        self.fill_cause = lambda job, sub: CAUSE_NONE
        self.path_of = lambda job, sub: (PATH_SERIES, 3)
        self.singular_of = lambda job, sub: False

        # scoreboard
        self.jobs = []
        self.live = {}
        self.takes = []
        self.rejects = []
        self.deadline_pulses = []
        self.flushes = []
        self.admissions = []
        self.ctx_owner = {}
        self.stale_owed = {}
        self.tag_next = 1

        # unit models
        self.fetch_q = []
        self.array_pending = []
        self.array_pass = None
        self.gram = None
        self.gram_done = False
        self.dom = None
        self.neu = None
        self.chol = []
        self.prod = None
        self.wr_due = deque()
        self.job_end_q = deque()
        self.pulses = {}
        self.err_bus = [0] * nc
        self.fires = 0
        self.backlog_trace = []
        self.backlog_hist = deque(maxlen=3)
        self.prev_g_valid = 0
        self.g_decision = frozenset()
        self._last = {}

    # DRIVING
    def _set(self, name, value):
        if self._last.get(name) != value:
            getattr(self.dut, name).value = value
            self._last[name] = value

    @staticmethod
    def _pack(values, width):
        word = 0
        for i, v in enumerate(values):
            word |= (v & ((1 << width) - 1)) << (i * width)
        return word

    def _drive_cfg(self):
        nc = self.build.cars
        self.cfg_driven = [dict(c) for c in self.cfg]
        self._set("enable_i", self._pack([self.cfg[c]["enable"] for c in range(nc)], 1))
        self._set("win_base_i", self._pack([self.cfg[c]["win_base"] for c in range(nc)], PAGE_W))
        self._set("win_limit_i", self._pack([self.cfg[c]["win_limit"] for c in range(nc)], PAGE_W))
        self._set("bank0_i", self._pack([self.cfg[c]["bank0"] for c in range(nc)], ADDR_W))
        self._set("bank1_i", self._pack([self.cfg[c]["bank1"] for c in range(nc)], ADDR_W))
        self._set("nsub_i", self._pack([self.cfg[c]["nsub"] for c in range(nc)], 7))
        self._set("share_array_i", self._pack([self.cfg[c]["share_a"] for c in range(nc)], 8))
        self._set("share_exact_i", self._pack([self.cfg[c]["share_e"] for c in range(nc)], 8))
        self._set("sigma2_i", self._pack([self.cfg[c]["sigma2"] for c in range(nc)], 16))

    def _drive_ring(self):
        nc = self.build.cars
        heads = [self.ring[c][0] if self.ring[c] else None for c in range(nc)]
        self.heads_driven = heads

        def field(key):
            return [h[key] if h else 0 for h in heads]

        self._set("ring_valid_i", self._pack([1 if h else 0 for h in heads], 1))
        self._set("ring_h_base_i", self._pack(field("h_base"), ADDR_W))
        self._set("ring_exp_base_i", self._pack(field("exp_base"), ADDR_W))
        self._set("ring_stat_base_i", self._pack(field("stat_base"), ADDR_W))
        self._set("ring_deadline_i", self._pack(field("deadline"), 32))
        self._set("ring_tag_i", self._pack(field("tag"), 32))

    def fail(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")

    # DESCRIPTORS
    def descriptor(self, car, deadline=None, **over):
        base = self.cfg[car]["win_base"] * PAGE
        desc = dict(h_base=base, exp_base=base + 0x3f000, stat_base=base + 0x3e000,
                    deadline=(deadline if deadline is not None else 0x7fff0000),
                    tag=self.tag_next)
        self.tag_next += 1
        desc.update(over)
        return desc

    def push(self, car, desc):
        self.ring[car].append(desc)

    # START
    async def reset(self):
        d = self.dut
        d.rst_ni.value = 0
        for name in ("fill_ready_i", "fill_done_valid_i", "fill_done_ctx_i", "fill_done_exp_i",
                     "fill_done_cause_i", "g_ready_i", "arr_issue_fire_i", "dec_valid_i",
                     "dec_ctx_i", "dec_path_i", "dec_terms_i", "dec_ratio_i", "dec_tshift_i",
                     "s_done_valid_i", "s_done_ctx_i", "c_ready_i", "c_done_valid_i",
                     "c_done_ctx_i", "c_singular_i", "p_ready_i", "p_done_valid_i",
                     "p_done_ctx_i", "rec_ready_i", "job_end_valid_i", "job_end_car_i",
                     "job_end_jslot_i", "job_end_flipped_i", "job_end_cause_i", "err_wr_bus_i",
                     "time_i"):
            getattr(d, name).value = 0
        d.fetch_idle_i.value = (1 << self.build.cars) - 1
        d.wr_idle_i.value = (1 << self.build.cars) - 1
        self._drive_cfg()
        self._drive_ring()
        for _ in range(5):
            await FallingEdge(d.clk_i)
        d.rst_ni.value = 1

    def stop(self):
        self.stopped = True

    async def run(self):
        self.stopped = False
        while not self.stopped:
            await FallingEdge(self.dut.clk_i)
            self.cycle += 1
            self._step()
            await ReadOnly()
            intake = self._intake_view()
            self._on_pops(int(self.dut.ring_pop_o.value), intake["slots"])
            self.intake_prev = intake

    # INTAKE
    def _intake_view(self):
        """Job slot copies in this cycle, and the carriers whose ring head can be taken in it,
        each with the state that a take copies and validates against: the driven head and
        configuration, and the weight ranges and write banks of this cycle."""
        nc = self.build.cars
        tags = self._read("job_tag_o")
        nsubs = self._read("job_nsub_o")
        sigmas = self._read("job_sigma2_o")
        slots = {}
        for c in range(nc):
            for s in range(2):
                i = 2 * c + s
                slots[(c, s)] = dict(tag=tags >> (32 * i) & 0xFFFFFFFF,
                                     nsub=nsubs >> (7 * i) & 0x7F,
                                     sigma2=sigmas >> (16 * i) & 0xFFFF)
        heads = {}
        for c in range(nc):
            head = self.heads_driven[c]
            live = sum(1 for car, _ in self.live if car == c)
            if head is None or not self.cfg_driven[c]["enable"] or self.popped[c] or live == 2:
                continue
            heads[c] = dict(desc=head, cfg=dict(self.cfg_driven[c]), cycle=self.cycle,
                            weights=self.weight_ranges(c), banks=self.write_banks(c))
        return dict(slots=slots, heads=heads)

    def _on_pops(self, pops, slots):
        """A pop comes in the cycle after its take, which copies the head into a job slot at the
        same edge. The ring must still hold that head, or it was taken twice."""
        for c in range(self.build.cars):
            if not pops >> c & 1:
                continue
            take = self.intake_prev.get("heads", {}).get(c)
            if take is None:
                self.fail(f"pop of ring {c} without a take in the cycle before")
                continue
            if not self.ring[c]:
                self.fail(f"pop of empty ring {c}")
                continue
            desc, cfg = take["desc"], take["cfg"]
            if self.ring[c][0] is not desc:
                self.fail(f"head tag {desc['tag']} of ring {c} taken again before its pop")
                continue
            before = self.intake_prev["slots"]
            copies = [s for s in range(2) if slots[(c, s)]["tag"] == desc["tag"]
                      and before[(c, s)]["tag"] != desc["tag"]]
            if len(copies) != 1:
                self.fail(f"pop of ring {c} tag {desc['tag']} not one cycle after its take")
            elif (slots[(c, copies[0])]["nsub"], slots[(c, copies[0])]["sigma2"]) != \
                    (cfg["nsub"] & 0x7F, cfg["sigma2"] & 0xFFFF):
                self.fail(f"job slot {c}/{copies[0]} copy {slots[(c, copies[0])]} differs from "
                          f"the configuration of the take cycle")
            self.ring[c].popleft()
            desc["take_cycle"] = take["cycle"]
            desc["pop_cycle"] = self.cycle
            self.popped[c].append((desc, cfg, take["weights"], take["banks"]))

    def weight_ranges(self, car):
        """Banks of the carrier's jobs in their slots in this cycle, a job ending now included,
        and the bank that the apply datapath held before this cycle."""
        size = lambda job: PAGE + job.nsub * self.build.sub_bytes
        ranges = []
        for job in self.jobs:
            if job.car == car and (not job.ended or job.end_cycle == self.cycle):
                ranges += [(job.cfg["bank0"], size(job)), (job.cfg["bank1"], size(job))]
        held = [h for h in self.held[car] if h[0] < self.cycle]
        if held:
            ranges.append(held[-1][1:])
        return ranges

    def write_banks(self, car):
        """Bank select, held bank and the other job's banks as the intake sees them in this
        cycle. A flip in this cycle toggles the select at the next edge, so the select counts
        the flips before this cycle, and the flipping job is still the other job."""
        size = lambda job: PAGE + job.nsub * self.build.sub_bytes
        held = [h for h in self.held[car] if h[0] < self.cycle]
        other = None
        for job in self.jobs:
            if job.car == car and (not job.ended or job.end_cycle == self.cycle):
                other = ((job.cfg["bank0"], size(job)), (job.cfg["bank1"], size(job)))
        return dict(sel=len(held) % 2, held=held[-1][1:] if held else None, other=other)

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk_i)

    async def wait_for(self, predicate, limit, text):
        for _ in range(limit):
            await FallingEdge(self.dut.clk_i)
            if predicate():
                return True
        self.fail(f"timed out waiting for {text}")
        return False

    # ONE CYCLE
    def _read(self, name):
        return int(getattr(self.dut, name).value)

    def _job_state(self):
        d = self
        nc = self.build.cars
        valid = d._read("job_valid_o")
        running = d._read("job_running_o")
        aborted = d._read("job_aborted_o")
        cause = d._read("job_cause_o")
        self.hw_jobs = {}
        for c in range(nc):
            for s in range(2):
                i = 2 * c + s
                self.hw_jobs[(c, s)] = dict(valid=valid >> i & 1, running=running >> i & 1,
                                            aborted=aborted >> i & 1, cause=cause >> (3 * i) & 7)

    def _check_fill_not_aborted(self, car, jslot):
        """A fill raised two cycles or more after its job's abort breaks the abort rule."""
        since = self.abort_seen.get((car, jslot))
        if since is not None and self.cycle - since >= 2:
            self.fail(f"fill requested for carrier {car} slot {jslot} "
                      f"{self.cycle - since} cycles after its job was aborted")

    def _step(self):
        d = self.dut
        b = self.build
        nc = b.cars
        self._job_state()
        for key, job in self.hw_jobs.items():
            if job["aborted"] and job["valid"]:
                self.abort_seen.setdefault(key, self.cycle)
            else:
                self.abort_seen.pop(key, None)

        # the state behind a G pick is two samples older than the raised valid
        g_valid = self._read("g_valid_o")
        if g_valid and not self.prev_g_valid:
            self.g_decision = self.backlog_hist[-2] if len(self.backlog_hist) > 1 else frozenset()
        self.prev_g_valid = g_valid

        # events of the scheduler in this cycle
        if self._read("job_take_valid_o"):
            self._on_take(self._read("job_take_car_o"), self._read("job_take_jslot_o"),
                          self._read("job_take_tag_o"))
        rejected = self._read("err_rejected_o")
        deadline = self._read("err_deadline_o")
        flush = self._read("ring_flush_o")
        if self._read("err_other_o"):
            self.fail("scheduler raised a window, bus or ring error")
        for c in range(nc):
            if rejected >> c & 1:
                self._on_reject(c)
            if deadline >> c & 1:
                self.deadline_pulses.append((self.cycle, c))
            if flush >> c & 1:
                self.flushes.append((self.cycle, c))
                self.ring[c].clear()
                self.popped[c].clear()

        # unit models produce their pulses
        out = dict(fill_done=None, fire=0, dec=None, s_done=None, c_done=None, p_done=None,
                   job_end=None)
        self._fetch_step(out)
        self._array_step(out)
        self._gram_step(out)
        self._chol_step(out)
        self._prod_step(out)
        self._wr_step(out)
        self._trace_backlog()

        # readies
        fill_ready = 1 if self.rng.random() < self.fill_ready_prob else 0
        g_ready = 1 if self.gram is None else 0
        c_ready = 1 if len(self.chol) < 2 else 0
        p_ready = 1 if self.prod is None else 0
        rec_ready = 1 if self.rng.random() < self.rec_ready_prob else 0

        # transfers at the next edge
        fill_valid = self._read("fill_valid_o")
        if fill_valid and not self.prev_fill_valid:
            self._check_fill_not_aborted(self._read("fill_car_o"), self._read("fill_jslot_o"))
        self.prev_fill_valid = fill_valid and not fill_ready
        if fill_valid and fill_ready:
            self._on_fill(self._read("fill_ctx_o"), self._read("fill_car_o"),
                          self._read("fill_jslot_o"), self._read("fill_sub_o"))
        if self._read("g_valid_o") and g_ready:
            self._on_g(self._read("g_ctx_o"), self._read("g_car_o"), self._read("g_jslot_o"),
                       self._read("g_sub_o"), self._read("g_age_o"), self._read("g_exp_o"))
        if self._read("c_valid_o") and c_ready:
            self._on_c(self._read("c_ctx_o"), self._read("c_car_o"), self._read("c_jslot_o"),
                       self._read("c_sub_o"))
        if self._read("p_valid_o") and p_ready:
            self._on_p(dict(ctx=self._read("p_ctx_o"), car=self._read("p_car_o"),
                            jslot=self._read("p_jslot_o"), sub=self._read("p_sub_o"),
                            age=self._read("p_age_o"), zero=self._read("p_zero_o"),
                            result=self._read("p_result_o"), path=self._read("p_path_o"),
                            terms=self._read("p_terms_o"), ratio=self._read("p_ratio_o"),
                            tshift=self._read("p_tshift_o")))
        if self._read("rec_valid_o") and rec_ready:
            self._on_rec(dict(car=self._read("rec_car_o"), jslot=self._read("rec_jslot_o"),
                              sub=self._read("rec_sub_o"), result=self._read("rec_result_o"),
                              path=self._read("rec_path_o"), terms=self._read("rec_terms_o"),
                              cause=self._read("rec_cause_o"), ratio=self._read("rec_ratio_o")))

        # drive
        self._set("time_i", self.cycle & 0xFFFFFFFF)
        self._drive_cfg()
        self._drive_ring()
        self._set("fill_ready_i", fill_ready)
        self._set("g_ready_i", g_ready)
        self._set("c_ready_i", c_ready)
        self._set("p_ready_i", p_ready)
        self._set("rec_ready_i", rec_ready)
        self._set("arr_issue_fire_i", out["fire"])
        fd = out["fill_done"]
        self._set("fill_done_valid_i", 1 if fd else 0)
        if fd:
            self._set("fill_done_ctx_i", fd[0])
            self._set("fill_done_exp_i", fd[1])
            self._set("fill_done_cause_i", fd[2])
        dec = out["dec"]
        self._set("dec_valid_i", 1 if dec else 0)
        if dec:
            self._set("dec_ctx_i", dec["ctx"])
            self._set("dec_path_i", dec["path"])
            self._set("dec_terms_i", dec["terms"])
            self._set("dec_ratio_i", dec["ratio"])
            self._set("dec_tshift_i", dec["tshift"])
        self._set("s_done_valid_i", 1 if out["s_done"] is not None else 0)
        if out["s_done"] is not None:
            self._set("s_done_ctx_i", out["s_done"])
        cd = out["c_done"]
        self._set("c_done_valid_i", 1 if cd else 0)
        if cd:
            self._set("c_done_ctx_i", cd[0])
            self._set("c_singular_i", cd[1])
        self._set("p_done_valid_i", 1 if out["p_done"] is not None else 0)
        if out["p_done"] is not None:
            self._set("p_done_ctx_i", out["p_done"])
        je = out["job_end"]
        self._set("job_end_valid_i", 1 if je else 0)
        if je:
            self._set("job_end_car_i", je.car)
            self._set("job_end_jslot_i", je.jslot)
            self._set("job_end_flipped_i", 1 if je.flipped else 0)
            self._set("job_end_cause_i", je.end_cause)
        self._set("err_wr_bus_i", self._pack(self.err_bus, 1))
        self.err_bus = [0] * nc
        fetch_busy = set(f["car"] for f in self.fetch_q)
        self._set("fetch_idle_i", self._pack([0 if c in fetch_busy else 1 for c in range(nc)], 1))
        wr_busy = set(w[1] for w in self.wr_due)
        self._set("wr_idle_i", self._pack([0 if c in wr_busy else 1 for c in range(nc)], 1))

    # SCOREBOARD EVENTS
    def _on_take(self, car, jslot, tag):
        if not self.popped[car]:
            self.fail(f"job take on carrier {car} without a popped descriptor")
            return
        desc, cfg, weights, banks = self.popped[car].popleft()
        if not descriptor_ok(self.build, desc, cfg, weights, banks):
            self.fail(f"descriptor tag {desc['tag']} accepted but breaks a validation rule")
        if desc["tag"] != tag:
            self.fail(f"job take tag {tag} differs from descriptor tag {desc['tag']}")
        if (car, jslot) in self.live:
            self.fail(f"job slot {car}/{jslot} reused before its job ended")
        job = Job(car, jslot, desc, cfg, len(self.jobs))
        job.take_cycle = self.cycle
        self.jobs.append(job)
        self.live[(car, jslot)] = job
        self.takes.append((self.cycle, car, jslot, tag))

    def _on_reject(self, car):
        if not self.popped[car]:
            self.fail(f"reject on carrier {car} without a popped descriptor")
            return
        desc, cfg, weights, banks = self.popped[car].popleft()
        if descriptor_ok(self.build, desc, cfg, weights, banks):
            self.fail(f"valid descriptor tag {desc['tag']} rejected")
        self.rejects.append((self.cycle, car, desc["tag"]))

    def _job(self, car, jslot, what):
        job = self.live.get((car, jslot))
        if job is None:
            self.fail(f"{what} for carrier {car} slot {jslot} without a live job")
        return job

    def _on_fill(self, ctx, car, jslot, sub):
        job = self._job(car, jslot, "fill")
        if ctx // CTX_PER_CAR != car:
            self.fail(f"fill of carrier {car} into context {ctx} of another carrier")
        owner = self.ctx_owner.get(ctx)
        if owner is not None:
            hw = self.hw_jobs[(owner[0].car, owner[0].jslot)]
            if hw["aborted"] and owner[2] in ("stale", "held", "cwait", "pwait"):
                self.stale_owed[(id(owner[0]), owner[1])] = owner
                del self.ctx_owner[ctx]
            else:
                self.fail(f"fill into busy context {ctx}")
        if job is None:
            return
        if sub >= job.nsub or sub in job.fetched:
            self.fail(f"fill of subband {sub} of job {job.desc['tag']} out of range or repeated")
        job.fetched.add(sub)
        self.ctx_owner[ctx] = (job, sub, "fill")
        self.fetch_q.append(dict(ctx=ctx, car=car, job=job, sub=sub,
                                 due=self.cycle + self.fetch_latency + self.rng.randrange(4)))

    def _on_g(self, ctx, car, jslot, sub, age, exp):
        job = self._job(car, jslot, "G admission")
        owner = self.ctx_owner.get(ctx)
        if job is None or owner is None or owner[0] is not job or owner[1] != sub:
            self.fail(f"G admission of context {ctx} that does not hold subband {sub}")
            return
        if owner[2] != "held":
            self.fail(f"G admission of context {ctx} in state {owner[2]}")
        earlier = [j for j in self.jobs if j.car == car and j.order < job.order and not j.ended]
        if earlier:
            self.fail(f"job {job.desc['tag']} admitted before the previous job of carrier {car} ended")
        if exp != (sub * 3) & 0xFF:
            self.fail(f"G exponent {exp} of subband {sub} differs from its fill")
        backlog = self.g_decision
        self.ctx_owner[ctx] = (job, sub, "gram")
        path, terms = self.path_of(job, sub)
        job.admitted.append(sub)
        self.admissions.append(dict(cycle=self.cycle, car=car, cost=self.build.cost(path, terms),
                                    backlog=backlog))
        self.gram = dict(ctx=ctx, job=job, sub=sub, age=age, path=path, terms=terms)
        self.array_pending.append(dict(client="gram", age=age, cycles=self.build.g_cycles,
                                       owner=self.gram))

    def _on_c(self, ctx, car, jslot, sub):
        owner = self.ctx_owner.get(ctx)
        if owner is None or owner[2] != "cwait" or owner[1] != sub:
            self.fail(f"chol admission of context {ctx} not waiting for chol")
            return
        self.ctx_owner[ctx] = (owner[0], sub, "chol", owner[3])
        self.chol.append(dict(ctx=ctx, job=owner[0], sub=sub,
                              due=self.cycle + self.chol_latency + self.rng.randrange(50)))

    def _on_p(self, p):
        owner = self.ctx_owner.get(p["ctx"])
        if owner is None or owner[2] != "pwait" or owner[1] != p["sub"]:
            self.fail(f"P dispatch of context {p['ctx']} without X")
            return
        job, sub = owner[0], owner[1]
        info = owner[3]
        if p["zero"] != (1 if info["singular"] else 0):
            self.fail(f"P zero flag {p['zero']} for subband {sub}")
        want_result = RES_SINGULAR if info["singular"] else RES_WEIGHTS
        if (p["result"], p["path"], p["terms"], p["ratio"], p["tshift"]) != (
                want_result, info["path"], info["terms"], info["ratio"], info["tshift"]):
            self.fail(f"P start info of subband {sub} wrong: {p}")
        self.ctx_owner[p["ctx"]] = (job, sub, "prod", info)
        self.prod = dict(ctx=p["ctx"], job=job, sub=sub, info=info, age=p["age"])
        if p["zero"]:
            self.prod["due"] = self.cycle + 8
        else:
            self.array_pending.append(dict(client="prod", age=p["age"],
                                           cycles=self.build.p_cycles, owner=self.prod))

    def _on_rec(self, r):
        job = self._job(r["car"], r["jslot"], "record")
        if job is None:
            return
        if r["result"] != RES_STALE:
            self.fail(f"record request with result {r['result']}")
        hw = self.hw_jobs[(job.car, job.jslot)]
        if not hw["aborted"] or r["cause"] != hw["cause"]:
            self.fail(f"stale record of subband {r['sub']} with cause {r['cause']}, "
                      f"job aborted {hw['aborted']} cause {hw['cause']}")
        want = (0, 0, 0)
        owners = list(self.ctx_owner.values())
        owners += [self.stale_owed.pop((id(job), r["sub"]))] if (id(job), r["sub"]) in \
            self.stale_owed else []
        for owner in owners:
            if owner[0] is job and owner[1] == r["sub"] and len(owner) > 3:
                want = (owner[3]["path"], owner[3]["terms"], owner[3]["ratio"])
        if (r["path"], r["terms"], r["ratio"]) != want:
            self.fail(f"stale record of subband {r['sub']} reports {r}, expected {want}")
        self._result(job, r["sub"], RES_STALE, r["cause"], "sched", r)

    def _result(self, job, sub, result, cause, source, info=None):
        if sub >= job.nsub:
            self.fail(f"result for subband {sub} beyond nsub {job.nsub}")
        if sub in job.results:
            self.fail(f"second result for subband {sub} of job {job.desc['tag']}")
        job.results[sub] = dict(result=result, cause=cause, source=source, info=info,
                                cycle=self.cycle)
        for ctx, owner in list(self.ctx_owner.items()):
            if owner[0] is job and owner[1] == sub and source == "sched":
                del self.ctx_owner[ctx]

    # UNIT MODELS
    def _fetch_step(self, out):
        due = [f for f in self.fetch_q if f["due"] <= self.cycle]
        if not due:
            return
        f = due[0]
        self.fetch_q.remove(f)
        cause = self.fill_cause(f["job"], f["sub"])
        hw = self.hw_jobs[(f["job"].car, f["job"].jslot)]
        if cause == CAUSE_NONE and hw["aborted"]:
            cause = hw["cause"]
        out["fill_done"] = (f["ctx"], (f["sub"] * 3) & 0xFF, cause)
        self.ctx_owner[f["ctx"]] = (f["job"], f["sub"], "held" if cause == CAUSE_NONE else "stale")

    def _array_step(self, out):
        if self.array_pass is None and self.array_pending:
            best = self.array_pending[0]
            for p in self.array_pending[1:]:
                if ((p["age"] - best["age"]) & 0xFF) >= 0x80:
                    best = p
            self.array_pending.remove(best)
            self.array_pass = dict(best)
        if self.array_pass is not None:
            out["fire"] = 1
            self.fires += 1
            self.array_pass["cycles"] -= 1
            if self.array_pass["cycles"] == 0:
                self.array_pass["owner"]["pass_done"] = True
                self.array_pass = None

    def _gram_step(self, out):
        n = self.neu
        if n is not None:
            if n.get("pass_done"):
                n["steps"] -= 1
                n["pass_done"] = False
                n["issued"] = False
            if n["steps"] == 0:
                job = n["job"]
                aborted = self.hw_jobs[(job.car, job.jslot)]["aborted"]
                out["s_done"] = n["ctx"]
                self.ctx_owner[n["ctx"]] = (job, n["sub"], "stale" if aborted else "pwait",
                                            n["info"])
                self.neu = None
            elif not n.get("issued"):
                n["issued"] = True
                self.array_pending.append(dict(client="neu", age=n["age"],
                                               cycles=self.build.s_cycles, owner=n))
        g = self.gram
        if g is not None and g.get("pass_done") and self.dom is None:
            self.dom = dict(g, due=self.cycle + self.dom_latency)
            self.gram = None
        dm = self.dom
        if dm is None or self.cycle < dm["due"]:
            return
        if dm["path"] == PATH_SERIES and self.neu is not None:
            return
        ratio = (dm["sub"] * 37 + dm["job"].desc["tag"]) & 0xFFFF
        tshift = (dm["sub"] + 1) & 0x3F
        out["dec"] = dict(ctx=dm["ctx"], path=dm["path"], terms=dm["terms"], ratio=ratio,
                          tshift=tshift)
        job = dm["job"]
        known = not self.hw_jobs[(job.car, job.jslot)]["aborted"]
        info = dict(path=dm["path"] if known else 0,
                    terms=(dm["terms"] if dm["path"] == PATH_SERIES else 0) if known else 0,
                    ratio=ratio if known else 0, tshift=tshift, singular=False)
        # The rows of a series subband are already with neu when the decision comes, so
        # an aborted one still goes through neu before its stale record.
        if dm["path"] == PATH_SERIES:
            nxt = "series"
        else:
            nxt = "cwait" if known else "stale"
        self.ctx_owner[dm["ctx"]] = (job, dm["sub"], nxt, info)
        if nxt == "series":
            self.neu = dict(dm, steps=dm["terms"] - 1, info=info, pass_done=False)
        self.dom = None

    def _chol_step(self, out):
        due = [c for c in self.chol if c["due"] <= self.cycle]
        if not due:
            return
        c = due[0]
        self.chol.remove(c)
        singular = self.singular_of(c["job"], c["sub"])
        out["c_done"] = (c["ctx"], 1 if singular else 0)
        job = c["job"]
        aborted = self.hw_jobs[(job.car, job.jslot)]["aborted"]
        owner = self.ctx_owner[c["ctx"]]
        info = dict(owner[3], singular=singular)
        self.ctx_owner[c["ctx"]] = (job, c["sub"], "stale" if aborted else "pwait", info)

    def _prod_step(self, out):
        p = self.prod
        if p is None:
            return
        if p.get("pass_done") or ("due" in p and self.cycle >= p["due"]):
            out["p_done"] = p["ctx"]
            del self.ctx_owner[p["ctx"]]
            self.wr_due.append((self.cycle + 6, p["job"].car, p))
            self.prod = None

    def _wr_step(self, out):
        while self.wr_due and self.wr_due[0][0] <= self.cycle:
            _, _, p = self.wr_due.popleft()
            job = p["job"]
            hw = self.hw_jobs[(job.car, job.jslot)]
            if hw["aborted"]:
                self._result(job, p["sub"], RES_STALE, hw["cause"], "wr")
            else:
                result = RES_SINGULAR if p["info"]["singular"] else RES_WEIGHTS
                self._result(job, p["sub"], result, CAUSE_NONE, "prod")
        strobe = self.strobe_period and self.cycle % self.strobe_period == 0
        for job in list(self.live.values()):
            if job.ended or getattr(job, "finished_queued", False):
                continue
            if len(job.results) < job.nsub:
                continue
            hw = self.hw_jobs[(job.car, job.jslot)]
            if hw["aborted"]:
                job.flipped = False
                job.end_cause = hw["cause"]
            elif strobe and not self.hold_flip[job.car]:
                earlier = [j for j in self.jobs if j.car == job.car and j.order < job.order
                           and not j.ended]
                if earlier or ((job.desc["deadline"] - self.cycle) & 0xFFFFFFFF) >= 0x80000000 \
                        or job.desc["deadline"] == self.cycle:
                    continue
                job.flipped = True
                job.end_cause = CAUSE_NONE
            else:
                continue
            job.finished_queued = True
            self.job_end_q.append(job)
        if self.job_end_q:
            job = self.job_end_q.popleft()
            out["job_end"] = job
            job.ended = True
            job.end_cycle = self.cycle
            if job.flipped:
                # the job wrote the bank that its flip makes active
                self.bank_sel[job.car] ^= 1
                self.held[job.car].append((self.cycle, job.cfg[f"bank{self.bank_sel[job.car]}"],
                                           PAGE + job.nsub * self.build.sub_bytes))
            del self.live[(job.car, job.jslot)]

    # BACKLOG SEEN FROM OUTSIDE
    def _backlog_now(self):
        held = set()
        for ctx, owner in self.ctx_owner.items():
            job = owner[0]
            if owner[2] != "held":
                continue
            earlier = [j for j in self.jobs if j.car == job.car and j.order < job.order
                       and not j.ended]
            hw = self.hw_jobs[(job.car, job.jslot)]
            if not earlier and not hw["aborted"]:
                held.add(job.car)
        return held

    def _trace_backlog(self):
        now = frozenset(self._backlog_now())
        self.backlog_hist.append(now)
        if not self.backlog_trace or self.backlog_trace[-1][1] != now:
            self.backlog_trace.append((self.cycle, now))

    # FINAL CHECKS
    def check_results(self, jobs=None):
        for job in (jobs if jobs is not None else self.jobs):
            if not job.ended:
                self.fail(f"job {job.desc['tag']} of carrier {job.car} never ended")
                continue
            if sorted(job.results) != list(range(job.nsub)):
                self.fail(f"job {job.desc['tag']} results {sorted(job.results)} "
                          f"for nsub {job.nsub}")
            last = max((r["cycle"] for r in job.results.values()), default=0)
            if job.end_cycle < last:
                self.fail(f"job {job.desc['tag']} ended before its last result")
