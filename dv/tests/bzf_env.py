import logging
import random
import warnings
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge
from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db
from cocotbext.axi import AxiBus, AxiLiteBus, AxiLiteMaster, AxiRam
from cocotbext.axi.sparse_memory import SparseMemory

from model import engine, regmap as rm
from model.build import MAX_SUBBANDS, PAGE, Build

CLOCK_NS = 2.5
ADDRESS_SPACE = 1 << 40
MAX_BURST = 16
MAX_READS = 16
CACHE_VALUE = 0b0011
BURST_INCR = 1

# Per-carrier memory plan, in pages from the carrier's own window base.
# Even carriers sit above 4 GiB so that the upper address words are used.
WINDOW_PAGES = 1024
CARRIER_PAGES = 0x1000
FIRST_CARRIER_PAGE = 0x400
HIGH_PAGES = 0x8000000
H_PAGE = 0
H_STRIDE = 72
EXP_PAGE = 800
STAT_PAGE = 820
BANK0_PAGE = 600
BANK1_PAGE = 700


class FaultyMemory(SparseMemory):
    """Sparse memory whose bus accesses to pages marked bad get SLVERR.

    The AXI model reaches the memory through slicing, so only that path is
    refused and the testbench can still fill and read the bad pages.
    """

    def __init__(self, size):
        super().__init__(size)
        self.bad_pages = set()

    def _refuse(self, key):
        if isinstance(key, slice) and key.start // PAGE in self.bad_pages:
            raise ValueError("bad page")

    def __getitem__(self, key):
        self._refuse(key)
        return super().__getitem__(key)

    def __setitem__(self, key, value):
        self._refuse(key)
        super().__setitem__(key, value)


def random_pauses(seed, probability):
    rng = random.Random(seed)
    while True:
        yield rng.random() < probability


def long_stalls(seed, probability, shortest, longest):
    """Mostly ready, with occasional stalls of shortest..longest cycles."""
    rng = random.Random(seed)
    while True:
        if rng.random() < probability:
            for _ in range(rng.randint(shortest, longest)):
                yield True
        yield False


# COVERAGE

@CoverPoint("top.record.result", xf=lambda record: record.result, bins=[1, 2, 3])
@CoverPoint("top.record.terms", xf=lambda record: record.terms, bins=[0, 2, 3, 4])
@CoverPoint("top.record.cause", xf=lambda record: record.cause, bins=[0, 1, 2, 3, 4])
@CoverCross("top.record.result_by_terms", items=["top.record.result", "top.record.terms"])
def cover_record(record):
    pass


@CoverPoint("top.threshold.equal", xf=lambda which: which, bins=[1, 2, 3])
def cover_threshold(which):
    pass


@CoverPoint("top.reject.reason", xf=lambda reason: reason,
            bins=["num_sub", "page alignment", "exponent alignment", "record alignment", "window"])
def cover_reject(reason):
    pass


@CoverPoint("top.deadline.case", xf=lambda case: case, bins=["before", "at", "after", "none"])
def cover_deadline(case):
    pass


@dataclass
class CarrierPlan:
    """Addresses that one carrier's jobs use inside its own window."""
    index: int
    build: Build

    @property
    def base_page(self):
        high = HIGH_PAGES if self.index % 2 == 0 else 0
        return high + FIRST_CARRIER_PAGE + CARRIER_PAGES * self.index

    @property
    def window(self):
        return (self.base_page, self.base_page + WINDOW_PAGES)

    @property
    def banks(self):
        return ((self.base_page + BANK0_PAGE) * PAGE, (self.base_page + BANK1_PAGE) * PAGE)

    def descriptor(self, job, deadline, tag):
        return engine.Descriptor(h_base=(self.base_page + H_PAGE + H_STRIDE * job) * PAGE,
                                 exp_base=(self.base_page + EXP_PAGE) * PAGE + 128 * job,
                                 stat_base=(self.base_page + STAT_PAGE + 2 * job) * PAGE,
                                 deadline=deadline, tag=tag)


@dataclass
class Job:
    """A submitted job with everything the model expects of it."""
    carrier: int
    desc: engine.Descriptor
    cfg: engine.JobConfig
    expect: list = field(default_factory=list)
    bank: int = None


class Env:
    def __init__(self, dut, watchdog_cycles):
        self.dut = dut
        self.log = logging.getLogger("cocotb.bzf_env")
        for name in ("s_axil", "m_axi"):
            logging.getLogger(f"cocotb.{dut._name}.{name}").setLevel(logging.WARNING)
        warnings.filterwarnings("ignore", category=DeprecationWarning)
        self.errors = []
        self.cycle = -1
        self.total_cycles = 0
        self.watchdog_cycles = watchdog_cycles
        self.data_width = len(dut.m_axi_wdata)
        self.carriers = len(dut.bank_sel_o)
        self.build = None
        self.memory = FaultyMemory(ADDRESS_SPACE)
        self.allowed = {}
        self.held_bank = {}
        self.bank_ranges = {}
        self.reads_outstanding = 0
        self.reads_peak = 0
        self.writes_pending = []
        self.w_beats_left = 0
        self.ar_log = []
        self.aw_log = []
        self.strobes = []
        self.slot = 0
        self.monitoring = True
        self.last_b_cycle = -1
        self.b_count = 0
        self.bank_value = 0
        self.bank_changes = []
        self.reset_edges = 0

        dut.rst_ni.value = 0
        dut.slot_strobe_i.value = 0
        dut.slot_num_i.value = 0
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk_i, dut.rst_ni,
                                  reset_active_level=False)
        self.ram = AxiRam(AxiBus.from_prefix(dut, "m_axi"), dut.clk_i, dut.rst_ni,
                          reset_active_level=False, mem=self.memory)
        # The memory model accepts two addresses by default, which would cap the outstanding reads
        self.ram.read_if.ar_channel.queue_occupancy_limit = 4 * MAX_READS
        self.ram.write_if.aw_channel.queue_occupancy_limit = 4 * MAX_READS
        cocotb.start_soon(self._monitor())
        cocotb.start_soon(self._watchdog())

    # CHECKS

    def error(self, text):
        if len(self.errors) < 50:
            self.log.error(text)
        self.errors.append(text)

    def check(self, condition, text):
        if not condition:
            self.error(text)
        return condition

    def finish(self):
        self.log.info("peak read bursts outstanding: %d", self.reads_peak)
        for name in sorted(coverage_db):
            item = coverage_db[name]
            if isinstance(item, (CoverPoint, CoverCross)):
                self.log.info("cover %s: %d of %d bins", name, item.coverage, item.size)
        coverage_db.export_to_xml(filename="coverage.xml")
        assert not self.errors, f"{len(self.errors)} check(s) failed, first: {self.errors[0]}"

    # CLOCK AND RESET

    async def reset(self, cycles=8):
        self.dut.rst_ni.value = 0
        self.dut.slot_strobe_i.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk_i)
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        await RisingEdge(self.dut.clk_i)
        await FallingEdge(self.dut.clk_i)

    async def start(self):
        await self.reset()
        value, _ = await self.read(rm.BUILD)
        self.build = Build.from_register(value)
        self.check(self.build.data_width == self.data_width and self.build.carriers == self.carriers,
                   f"BUILD {value:#x} disagrees with the port widths")
        self.log.info("build %s: %s", self.build.name, self.build)

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk_i)

    async def _watchdog(self):
        while True:
            await RisingEdge(self.dut.clk_i)
            if self.total_cycles > self.watchdog_cycles:
                self.error(f"watchdog: {self.watchdog_cycles} cycles passed")
                raise AssertionError(f"cycle watchdog expired after {self.watchdog_cycles} cycles")

    # REGISTER ACCESS

    async def read(self, address):
        response = await self.axil.read(address, 4)
        return int.from_bytes(response.data, "little"), int(response.resp)

    async def write(self, address, value, strobe=0xF):
        """Writes the strobed bytes; a strobe with gaps takes one access per run."""
        response = rm.RESP_OKAY
        data = (value & 0xFFFFFFFF).to_bytes(4, "little")
        byte = 0
        while byte < 4:
            if not strobe >> byte & 1:
                byte += 1
                continue
            end = byte
            while end < 4 and strobe >> end & 1:
                end += 1
            result = await self.axil.write(address + byte, data[byte:end])
            response = max(response, int(result.resp))
            byte = end
        return response

    async def read_ok(self, address):
        value, response = await self.read(address)
        self.check(response == rm.RESP_OKAY, f"read {address:#x} answered {response}")
        return value

    async def write_ok(self, address, value, strobe=0xF):
        response = await self.write(address, value, strobe)
        self.check(response == rm.RESP_OKAY, f"write {address:#x} answered {response}")

    # BUS MONITOR

    def allow(self, carrier, window):
        """Pages [base, limit) that carrier traffic may touch."""
        self.allowed[carrier] = window

    def watch_banks(self, carrier, banks):
        size = PAGE + MAX_SUBBANDS * self.build.subband_bytes
        ranges = self.bank_ranges.setdefault(carrier, [set(), set()])
        for index, base in enumerate(banks):
            ranges[index].add((base, base + size))

    def _owner(self, low, high):
        for carrier, (base, limit) in self.allowed.items():
            if base * PAGE <= low and high <= limit * PAGE:
                return carrier
        return None

    def _check_burst(self, kind, address, length, size, burst, lock, cache, prot, ident):
        beat = self.data_width // 8
        nbytes = (length + 1) * beat
        where = f"{kind} {address:#x} len {length}"
        self.check(length < MAX_BURST, f"{where}: longer than 16 beats")
        self.check(1 << size == beat, f"{where}: size {size} is not the full beat")
        self.check(burst == BURST_INCR, f"{where}: burst type {burst}")
        self.check(lock == 0 and cache == CACHE_VALUE and prot == 0 and ident == 0,
                   f"{where}: lock {lock} cache {cache} prot {prot} id {ident}")
        self.check(address % beat == 0, f"{where}: not beat aligned")
        self.check(address // PAGE == (address + nbytes - 1) // PAGE, f"{where}: crosses 4 KiB")
        owner = self._owner(address, address + nbytes)
        self.check(owner is not None, f"{where}: outside every carrier window")
        return owner, nbytes

    async def _monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            self.total_cycles += 1
            if not int(dut.rst_ni.value):
                self.cycle = -1
                self.ar_log = []
                self.aw_log = []
                self.b_count = 0
                self.reads_outstanding = 0
                self.writes_pending = []
                self.w_beats_left = 0
                self.bank_value = 0
                for c in range(self.carriers):
                    self.held_bank[c] = 0
                # The first edge in reset may come before the reset has reached the flops
                self.reset_edges += 1
                if self.reset_edges > 1:
                    self._check_reset_outputs()
                continue
            self.reset_edges = 0
            self.cycle += 1
            if not self.monitoring:
                continue

            if int(dut.m_axi_rvalid.value) or self.reads_outstanding:
                self.check(int(dut.m_axi_rready.value) == 1, f"cycle {self.cycle}: RREADY low with reads outstanding")

            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
                self.last_b_cycle = self.cycle
                self.b_count += 1
            bank = int(dut.bank_sel_o.value)
            if bank != self.bank_value:
                self.bank_changes.append((self.cycle, bank))
                self.bank_value = bank

            # Apply datapath: the bank is sampled in the cycle after the strobe
            if self.strobes and self.strobes[-1][0] == self.cycle - 1:
                value = int(dut.bank_sel_o.value)
                for c in range(self.carriers):
                    self.held_bank[c] = value >> c & 1
            if int(dut.slot_strobe_i.value):
                self.strobes.append((self.cycle, int(dut.slot_num_i.value)))

            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
                address = int(dut.m_axi_araddr.value)
                length = int(dut.m_axi_arlen.value)
                self._check_burst("read", address, length, int(dut.m_axi_arsize.value),
                                  int(dut.m_axi_arburst.value), int(dut.m_axi_arlock.value),
                                  int(dut.m_axi_arcache.value), int(dut.m_axi_arprot.value),
                                  int(dut.m_axi_arid.value))
                self.ar_log.append((self.cycle, address, length))
                self.reads_outstanding += 1
                self.reads_peak = max(self.reads_peak, self.reads_outstanding)
                self.check(self.reads_outstanding <= MAX_READS,
                           f"cycle {self.cycle}: {self.reads_outstanding} read bursts outstanding")
            if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value) and int(dut.m_axi_rlast.value):
                self.reads_outstanding -= 1

            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
                address = int(dut.m_axi_awaddr.value)
                length = int(dut.m_axi_awlen.value)
                owner, nbytes = self._check_burst("write", address, length, int(dut.m_axi_awsize.value),
                                                  int(dut.m_axi_awburst.value), int(dut.m_axi_awlock.value),
                                                  int(dut.m_axi_awcache.value), int(dut.m_axi_awprot.value),
                                                  int(dut.m_axi_awid.value))
                self._check_held_bank(address, nbytes)
                self.aw_log.append((self.cycle, address, length))
                self.writes_pending.append(length + 1)
            if int(dut.m_axi_wvalid.value):
                self.check(self.w_beats_left > 0 or self.writes_pending,
                           f"cycle {self.cycle}: write data before its address")
            if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value):
                if self.w_beats_left == 0 and self.writes_pending:
                    self.w_beats_left = self.writes_pending.pop(0)
                self.w_beats_left -= 1
                self.check(int(dut.m_axi_wlast.value) == (self.w_beats_left == 0),
                           f"cycle {self.cycle}: WLAST does not match AWLEN")

    def _check_held_bank(self, address, nbytes):
        for carrier, ranges in self.bank_ranges.items():
            for low, high in ranges[self.held_bank.get(carrier, 0)]:
                if address < high and address + nbytes > low:
                        self.error(f"cycle {self.cycle}: write {address:#x} into bank {self.held_bank[carrier]}"
                               f" that carrier {carrier} applies")

    def _check_reset_outputs(self):
        dut = self.dut
        names = ["s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_arready", "s_axil_rvalid",
                 "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "m_axi_arvalid", "m_axi_rready",
                 "bank_sel_o", "irq_o"]
        for name in names:
            value = getattr(dut, name).value
            if not value.is_resolvable or int(value) != 0:
                self.error(f"{name} is {value} in reset")

    # SLOT STROBE

    async def strobe_at(self, time):
        """One strobe sampled at the edge where TIME equals time."""
        while self.cycle < time - 1:
            await RisingEdge(self.dut.clk_i)
        self.check(self.cycle == time - 1, f"strobe for TIME {time} requested at {self.cycle}")
        self.dut.slot_strobe_i.value = 1
        self.dut.slot_num_i.value = self.slot
        await RisingEdge(self.dut.clk_i)
        self.dut.slot_strobe_i.value = 0
        self.slot = (self.slot + 1) & 0xFFFF

    async def strobe_every(self, period, count=None):
        issued = 0
        while count is None or issued < count:
            await self.strobe_at(self.cycle + period)
            issued += 1

    # CARRIER PROGRAMMING

    async def configure(self, carrier, cfg, shares=None):
        base = rm.carrier(carrier, 0)
        await self.write_ok(base + rm.NUM_SUB, cfg.num_sub)
        for offset, value in zip((rm.THRESH1, rm.THRESH2, rm.THRESH3), cfg.thresholds):
            await self.write_ok(base + offset, value)
        await self.write_ok(base + rm.SIGMA2, cfg.sigma2[0] | (cfg.sigma2[1] & 0xFF) << 16)
        await self.write_ok(base + rm.TARGET, cfg.target[0] | (cfg.target[1] & 0xFF) << 16)
        for offset, bank in zip((rm.BANK0_LO, rm.BANK1_LO), cfg.banks):
            await self.write_ok(base + offset, bank & 0xFFFFFFFF)
            await self.write_ok(base + offset + 4, bank >> 32)
        if shares is not None:
            await self.write_ok(base + rm.SHARES, shares[0] | shares[1] << 8)

    async def set_window(self, carrier, window):
        base = rm.carrier(carrier, 0)
        await self.write_ok(base + rm.WIN_BASE, window[0])
        await self.write_ok(base + rm.WIN_LIMIT, window[1])
        await self.write_ok(base + rm.WIN_COMMIT, 1)
        self.allow(carrier, window)

    async def enable(self, carrier, on=True):
        await self.write_ok(rm.carrier(carrier, rm.CTRL), int(on))

    async def submit(self, carrier, desc):
        tail = await self.read_ok(rm.carrier(carrier, rm.RING_TAIL))
        entry = tail % engine.RING_ENTRIES
        for word, value in enumerate(desc.words()):
            await self.write_ok(rm.ring_word(carrier, entry, word), value)
        await self.write_ok(rm.carrier(carrier, rm.RING_TAIL), (tail + 1) & engine.POINTER_MASK)

    # MEMORY

    def load_subbands(self, desc, subbands):
        """Writes H and the exponent table of a job, subbands as (re, im, e)."""
        exponents = bytearray(128)
        for index, (re, im, exponent) in enumerate(subbands):
            self.memory.write(engine.h_address(self.build, desc, index), engine.pack_entries(re, im))
            exponents[index] = exponent & 0xFF
        self.memory.write(desc.exp_base, bytes(exponents))

    def clear_outputs(self, desc, cfg):
        self.memory.write(desc.stat_base, bytes(16 * cfg.num_sub))
        for bank in cfg.banks:
            self.memory.write(bank, bytes(PAGE + cfg.num_sub * self.build.subband_bytes))

    def record(self, desc, index):
        return engine.Record.decode(self.memory.read(desc.stat_base + 16 * index, 16))

    # JOB SLOTS

    async def job_slot(self, carrier, tag):
        for slot in range(2):
            if await self.read_ok(rm.job_word(carrier, slot, rm.JOB_TAG)) == tag:
                return slot
        return None

    async def job_record(self, carrier, slot):
        words = [await self.read_ok(rm.job_word(carrier, slot, 4 * index)) for index in range(7)]
        return engine.Summary.decode(words[0]), words[1], words[2:7]

    async def wait_job(self, carrier, tag, states=(engine.STATE_COMMITTED, engine.STATE_STALE), poll=64,
                       limit=None):
        """Polls the job slot records until the tagged job reaches one of states."""
        limit = self.watchdog_cycles // 2 if limit is None else limit
        start = self.total_cycles
        while self.total_cycles - start < limit:
            slot = await self.job_slot(carrier, tag)
            if slot is not None:
                summary, _, _ = await self.job_record(carrier, slot)
                if summary.state in states:
                    return slot, summary
            await self.cycles(poll)
        await self.dump_carrier(carrier, f"job {tag:#x} did not end within {limit} cycles")
        raise AssertionError(f"carrier {carrier} job {tag:#x} did not end within {limit} cycles")

    async def dump_carrier(self, carrier, reason):
        words = {name: await self.read_ok(rm.carrier(carrier, offset))
                 for name, offset in (("STATUS", rm.STATUS), ("ERROR", rm.ERROR), ("HEAD", rm.RING_HEAD),
                                      ("TAIL", rm.RING_TAIL), ("COMMIT", rm.COMMIT))}
        for slot in range(2):
            words[f"JOB{slot}"] = await self.read_ok(rm.job_word(carrier, slot, rm.SUMMARY))
            words[f"TAG{slot}"] = await self.read_ok(rm.job_word(carrier, slot, rm.JOB_TAG))
        state = " ".join(f"{name} {value:#x}" for name, value in words.items())
        self.error(f"{reason}: carrier {carrier} {state}, {len(self.ar_log)} reads, {len(self.aw_log)} writes,"
                   f" {self.b_count} write responses, {len(self.writes_pending)} bursts waiting for data,"
                   f" {self.reads_outstanding} reads outstanding, {len(self.strobes)} strobes,"
                   f" bank_sel_o {self.bank_value:#x} changed at {self.bank_changes}")
