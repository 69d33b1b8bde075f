import ctypes
import logging
import os
import re
import warnings
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Edge, FallingEdge, RisingEdge, Timer
from cocotb.utils import get_sim_time
from pyuvm import uvm_env, uvm_root

from bzf_series_probe import SeriesProbe
from env.coverage import (RecordCoverage, cover_deadline, cover_meeting, cover_record, cover_reject,
                          cover_threshold, export as export_coverage, summary as coverage_summary)
from env.memory import FaultyMemory, MemoryAgent, long_stalls, random_pauses
from env.registers import RegisterAgent
from env.scoreboard import Scoreboard
from env.strobe import ApplyMonitor, StrobeAgent
from model import engine, regmap as rm
from model.build import PAGE, Build

__all__ = ["CarrierPlan", "Env", "FaultyMemory", "Job", "cover_deadline", "cover_meeting", "cover_record",
           "cover_reject", "cover_threshold", "long_stalls", "random_pauses"]

CLOCK_NS = 2.5
CLOCK_PS = 2500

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

# Error lines of the simulators: the team simulator and Verilator
DESIGN_ERROR = re.compile(r"^(ERROR: |(\[\d+\] )?%Error)")
RESET_OUTPUTS = ["s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_arready", "s_axil_rvalid",
                 "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "m_axi_arvalid", "m_axi_rready",
                 "bank_sel_o", "irq_o"]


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
    slot: int = None
    submitted: int = None


class SimulatorLog:
    """Reads the simulator's own error lines from the run log, which is our stdout."""

    def __init__(self):
        self.path = None
        self.offset = 0
        try:
            path = os.readlink("/proc/self/fd/1")
        except OSError:
            return
        if os.path.isfile(path):
            self.path = path
            self.offset = self._size()

    def _size(self):
        self._flush()
        return os.path.getsize(self.path)

    @staticmethod
    def _flush():
        # The simulator writes through the C library, whose buffer would hide the newest lines
        try:
            ctypes.CDLL(None).fflush(None)
        except (OSError, AttributeError):
            pass

    def new_errors(self):
        if self.path is None:
            return []
        end = self._size()
        with open(self.path, "rb") as log:
            log.seek(self.offset)
            text = log.read(end - self.offset).decode(errors="replace")
        self.offset = end
        return [line.strip() for line in text.splitlines() if DESIGN_ERROR.match(line)]


class Env(uvm_env):
    """The top-level environment, and the API that scenario coroutines use."""

    def __init__(self, dut, watchdog_cycles, name="env", parent=None):
        if parent is None:
            # An environment built outside a pyuvm test replaces the previous test's one
            uvm_root()._children.pop(name, None)
        super().__init__(name, parent)
        self.dut = dut
        self.log = logging.getLogger("cocotb.bzf_env")
        for bus in ("s_axil", "m_axi"):
            logging.getLogger(f"cocotb.{dut._name}.{bus}").setLevel(logging.WARNING)
        warnings.filterwarnings("ignore", category=DeprecationWarning)
        self.errors = []
        self.watchdog_cycles = watchdog_cycles
        self.data_width = len(dut.m_axi_wdata)
        self.carriers = len(dut.bank_sel_o)
        self.build = None
        self.allowed = {}
        self.reads_peak = 0
        self.monitoring = True
        self.out_of_reset = False
        self.first_edge = None
        self.start_time = int(get_sim_time("ps"))
        self.first_rise = self.start_time + CLOCK_PS // 2
        self.simulator_log = SimulatorLog()
        self.series_probe = None
        self.job_slots = {}

        dut.rst_ni.value = 0
        dut.slot_strobe_i.value = 0
        dut.slot_num_i.value = 0
        # The clock starts low, so that the bus models first sample after the reset has settled
        Clock(dut.clk_i, CLOCK_NS, unit="ns", impl="gpi").start(start_high=False)
        self.registers = RegisterAgent("registers", self, self)
        self.memory_agent = MemoryAgent("memory", self, self)
        self.strobe = StrobeAgent("strobe", self, self)
        self.apply = ApplyMonitor("apply", self, self)
        self.scoreboard = Scoreboard("scoreboard", self, self)
        self.record_coverage = RecordCoverage("record_coverage", self)
        self.bus_monitor.bursts.connect(self.apply.analysis_export)
        self.scoreboard.records.connect(self.record_coverage.analysis_export)
        self.bus_monitor.start()
        self.apply.start()
        cocotb.start_soon(self._reset_watch())
        cocotb.start_soon(self._check_reset_outputs())
        cocotb.start_soon(self._watchdog())

    # PARTS UNDER THEIR OLD NAMES

    axil = property(lambda self: self.registers.axil)
    ram = property(lambda self: self.memory_agent.ram)
    memory = property(lambda self: self.memory_agent.memory)
    bus_monitor = property(lambda self: self.memory_agent.monitor)
    ar_log = property(lambda self: self.bus_monitor.ar_log)
    aw_log = property(lambda self: self.bus_monitor.aw_log)
    b_count = property(lambda self: self.bus_monitor.b_count)
    last_b_cycle = property(lambda self: self.bus_monitor.last_b_cycle)
    reads_outstanding = property(lambda self: self.bus_monitor.reads_outstanding)
    writes_pending = property(lambda self: self.bus_monitor.writes_pending)
    strobes = property(lambda self: self.strobe.strobes)
    slot = property(lambda self: self.strobe.slot)
    bank_changes = property(lambda self: self.apply.bank_changes)
    bank_value = property(lambda self: self.apply.bank_value)

    # CYCLES
    # TIME is the number of rising edges since rst_ni rose, the first edge sampling 0, and is
    # counted from the simulation time so that no coroutine needs to wake at every edge.

    @property
    def cycle(self):
        if not self.out_of_reset:
            return -1
        now = int(get_sim_time("ps"))
        return -1 if now < self.first_edge else (now - self.first_edge) // CLOCK_PS

    def cycle_of_change(self):
        """Cycle whose edge first samples a value that changed at the current time."""
        return self.cycle + 1

    @property
    def total_cycles(self):
        return (int(get_sim_time("ps")) - self.start_time) // CLOCK_PS

    async def _reset_watch(self):
        dut = self.dut
        change = Edge(dut.rst_ni)
        while True:
            await change
            if dut.rst_ni.value == 1:
                since = int(get_sim_time("ps")) - self.first_rise
                self.first_edge = self.first_rise + (since // CLOCK_PS + 1) * CLOCK_PS
                self.out_of_reset = True
            else:
                self.out_of_reset = False
                self.clear_history()
                cocotb.start_soon(self._check_reset_outputs())

    def clear_history(self):
        """Forgets the bursts, bank changes, strobes, slot numbers and series inverses seen before a reset."""
        self.bus_monitor.clear()
        self.apply.clear()
        self.strobe.clear()
        if self.series_probe is not None:
            self.series_probe.clear()

    async def _check_reset_outputs(self):
        # The first edge in reset may come before the reset has reached the flops
        clock = RisingEdge(self.dut.clk_i)
        await clock
        while not self.out_of_reset:
            await clock
            if self.out_of_reset:
                break
            for name in RESET_OUTPUTS:
                value = getattr(self.dut, name).value
                if not value.is_resolvable or int(value) != 0:
                    self.error(f"{name} is {value} in reset")

    async def _watchdog(self):
        await Timer(self.watchdog_cycles * CLOCK_PS + CLOCK_PS // 2, unit="ps")
        self.error(f"watchdog: {self.watchdog_cycles} cycles passed")
        raise AssertionError(f"cycle watchdog expired after {self.watchdog_cycles} cycles")

    # CHECKS

    def error(self, text):
        if len(self.errors) < 50:
            self.log.error(text)
        self.errors.append(text)

    def check(self, condition, text):
        if not condition:
            self.error(text)
        return condition

    def design_errors(self):
        """Design assertions and other simulator errors since the last call."""
        for line in self.simulator_log.new_errors():
            self.error(f"simulator: {line}")

    def finish(self):
        self.design_errors()
        self.scoreboard.check_written_records()
        self.scoreboard.check_flips()
        self.log.info("peak read bursts outstanding: %d", self.reads_peak)
        for name, hits, size in coverage_summary():
            self.log.info("cover %s: %d of %d bins", name, hits, size)
        export_coverage("coverage.xml")
        assert not self.errors, f"{len(self.errors)} check(s) failed, first: {self.errors[0]}"

    # CLOCK AND RESET

    async def reset(self, cycles=8):
        self.clear_history()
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
        self.start_series_probe()

    def start_series_probe(self):
        """Reads every series inverse where the series unit writes it, for the scoreboard.

        A netlist without the series unit's ports (the gate-level runs) has no probe, and the
        scoreboard then says so for every series subband that it cannot check there.
        """
        if self.series_probe is not None:
            return
        try:
            self.dut.u_top.u_neu.aux_o
        except AttributeError:
            self.log.warning("no series unit ports in this design: series subbands are not checked at the"
                             " series unit, and their weights not bit for bit")
            return
        self.series_probe = SeriesProbe(self)
        cocotb.start_soon(self.series_probe.run())

    async def cycles(self, count):
        if count > 2:
            # Sleep to the falling edge before the last of the count rising edges
            now = int(get_sim_time("ps"))
            last = self.first_rise + ((now - self.first_rise) // CLOCK_PS + count) * CLOCK_PS
            await Timer(last - CLOCK_PS // 2 - now, unit="ps")
            count = 1
        clock = RisingEdge(self.dut.clk_i)
        for _ in range(count):
            await clock

    async def until(self, cycle):
        """Returns at the rising edge that starts cycle, counting again after a reset."""
        while self.cycle < cycle:
            await self.cycles(cycle - self.cycle)

    # REGISTER ACCESS

    async def read(self, address):
        return await self.registers.read(address)

    async def write(self, address, value, strobe=0xF):
        return await self.registers.write(address, value, strobe)

    async def read_ok(self, address):
        value, response = await self.read(address)
        self.check(response == rm.RESP_OKAY, f"read {address:#x} answered {response}")
        return value

    async def write_ok(self, address, value, strobe=0xF):
        response = await self.write(address, value, strobe)
        self.check(response == rm.RESP_OKAY, f"write {address:#x} answered {response}")

    async def write_at(self, cycle, address, value):
        return await self.registers.write_at(cycle, address, value)

    async def read_at(self, cycle, address):
        return await self.registers.read_at(cycle, address)

    async def read_at_reset_release(self, address, reset_cycles=4):
        return await self.registers.read_at_reset_release(address, reset_cycles)

    # BUS MONITOR

    def allow(self, carrier, window):
        """Pages [base, limit) that carrier traffic may touch."""
        self.allowed[carrier] = window

    def watch_banks(self, carrier, banks, num_sub=None):
        self.apply.watch_banks(carrier, banks, num_sub)

    def owner(self, low, high):
        for carrier, (base, limit) in self.allowed.items():
            if base * PAGE <= low and high <= limit * PAGE:
                return carrier
        return None

    # SLOT STROBE

    async def strobe_at(self, time):
        await self.strobe.strobe_at(time)

    async def strobe_every(self, period, count=None):
        await self.strobe.strobe_every(period, count)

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
                self.job_slots[(carrier, tag)] = slot
                summary = engine.Summary.decode(await self.read_ok(rm.job_word(carrier, slot, rm.SUMMARY)))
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
