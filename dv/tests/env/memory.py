import random
from dataclasses import dataclass

import cocotb
from cocotb.triggers import Edge, FallingEdge, RisingEdge
from cocotbext.axi import AxiBus, AxiRam
from cocotbext.axi.sparse_memory import SparseMemory
from pyuvm import uvm_agent, uvm_analysis_port, uvm_monitor, uvm_sequence_item

from model.build import PAGE

ADDRESS_SPACE = 1 << 40
MAX_BURST = 16
MAX_READS = 16
CACHE_VALUE = 0b0011
BURST_INCR = 1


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


class ReadFaults:
    """Read beats that the memory answers late or with SLVERR, keyed by beat address.

    Responses stay in order, so a held beat also holds every beat behind it.
    """

    def __init__(self, env, read_port):
        self.env = env
        self.failing = set()
        self.held_until = {}
        self.held_for = {}
        self.port = read_port
        self.plain_read = read_port._read
        read_port._read = self._read

    def fail(self, address):
        self.failing.add(address)

    def hold_until(self, address, cycle):
        """The beat leaves the memory at the rising edge that starts cycle."""
        self.held_until[address] = cycle

    def hold_for(self, address, cycles):
        """The beat leaves the memory cycles after the memory reaches it."""
        self.held_for[address] = cycles

    def clear(self):
        self.failing.clear()
        self.held_until.clear()
        self.held_for.clear()

    async def _read(self, address, length):
        if address in self.held_until:
            await self.env.until(self.held_until.pop(address))
        if address in self.held_for:
            await self.env.cycles(self.held_for.pop(address))
        if address in self.failing:
            self.failing.discard(address)
            raise ValueError("injected read error")
        return await self.plain_read(address, length)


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


@dataclass
class Answered:
    """A burst with the cycles of its first valid, its transfer and its response."""
    kind: str
    address: int
    valid_since: int
    issued: int
    response: int = -1


@dataclass
class Burst(uvm_sequence_item):
    kind: str
    cycle: int
    address: int
    length: int
    nbytes: int
    owner: int

    def __post_init__(self):
        uvm_sequence_item.__init__(self, f"{self.kind} {self.address:#x}")


class BusMonitor(uvm_monitor):
    """Watches the manager port, waking on valid edges instead of every clock."""

    def __init__(self, name, parent, env):
        super().__init__(name, parent)
        self.env = env
        self.bursts = uvm_analysis_port("bursts", self)
        self.clear()

    def clear(self):
        self.ar_log = []
        self.aw_log = []
        self.b_count = 0
        self.last_b_cycle = -1
        self.reads_outstanding = 0
        self.writes_pending = []
        self.w_beats_left = 0
        self.valid_since = {"read": None, "write": None}
        self.waiting = {"read": [], "write": []}
        self.responses = []
        self.read_errors = []
        self.write_errors = []

    def start(self):
        dut = self.env.dut
        cocotb.start_soon(self._channel(dut.m_axi_arvalid, dut.m_axi_arready, self._read_address,
                                        always=lambda: self._address_valid("read")))
        cocotb.start_soon(self._channel(dut.m_axi_rvalid, dut.m_axi_rready, self._read_data, always=self._r_valid))
        cocotb.start_soon(self._channel(dut.m_axi_awvalid, dut.m_axi_awready, self._write_address,
                                        always=lambda: self._address_valid("write")))
        cocotb.start_soon(self._channel(dut.m_axi_wvalid, dut.m_axi_wready, self._write_data, always=self._w_valid))
        cocotb.start_soon(self._channel(dut.m_axi_bvalid, dut.m_axi_bready, self._write_response))
        cocotb.start_soon(self._read_ready())

    async def _channel(self, valid, ready, on_transfer, always=None):
        """Samples a channel at every clock edge while its valid is high."""
        clock = RisingEdge(self.env.dut.clk_i)
        change = Edge(valid)
        while True:
            if not valid.value == 1:
                await change
                self._check_known(valid)
                continue
            await clock
            self._check_known(valid)
            if not self.env.monitoring or not self.env.out_of_reset or not valid.value == 1:
                continue
            if always is not None:
                always()
            if ready.value == 1:
                on_transfer()

    def _check_known(self, valid):
        if self.env.out_of_reset and not valid.value.is_resolvable:
            self.env.error(f"cycle {self.env.cycle}: {valid._name} is {valid.value}")

    async def _read_ready(self):
        """RREADY must stay high while reads are outstanding."""
        dut = self.env.dut
        fall = FallingEdge(dut.m_axi_rready)
        while True:
            await fall
            await self._rready_at_next_edge()

    async def _rready_at_next_edge(self):
        dut = self.env.dut
        await RisingEdge(dut.clk_i)
        if self.env.monitoring and self.env.out_of_reset and self.reads_outstanding and \
                not dut.m_axi_rready.value == 1:
            self.env.error(f"cycle {self.env.cycle}: RREADY low with reads outstanding")

    def _address_valid(self, kind):
        if self.valid_since[kind] is None:
            self.valid_since[kind] = self.env.cycle

    def _issued(self, kind, address):
        cycle = self.env.cycle
        since = self.valid_since[kind]
        self.valid_since[kind] = None
        self.waiting[kind].append(Answered(kind, address, cycle if since is None else since, cycle))

    def _answered(self, kind):
        if self.waiting[kind]:
            burst = self.waiting[kind].pop(0)
            burst.response = self.env.cycle
            self.responses.append(burst)

    def _r_valid(self):
        if not self.env.dut.m_axi_rready.value == 1:
            self.env.error(f"cycle {self.env.cycle}: RREADY low with reads outstanding")

    def _read_address(self):
        dut = self.env.dut
        address = int(dut.m_axi_araddr.value)
        length = int(dut.m_axi_arlen.value)
        owner, nbytes = self._check_burst("read", address, length, int(dut.m_axi_arsize.value),
                                          int(dut.m_axi_arburst.value), int(dut.m_axi_arlock.value),
                                          int(dut.m_axi_arcache.value), int(dut.m_axi_arprot.value),
                                          int(dut.m_axi_arid.value))
        cycle = self.env.cycle
        self._issued("read", address)
        self.ar_log.append((cycle, address, length))
        self.reads_outstanding += 1
        if not dut.m_axi_rready.value == 1:
            cocotb.start_soon(self._rready_at_next_edge())
        self.env.reads_peak = max(self.env.reads_peak, self.reads_outstanding)
        self.env.check(self.reads_outstanding <= MAX_READS,
                       f"cycle {cycle}: {self.reads_outstanding} read bursts outstanding")
        self.bursts.write(Burst("read", cycle, address, length, nbytes, owner))

    def _read_data(self):
        dut = self.env.dut
        response = int(dut.m_axi_rresp.value)
        if response != 0:
            self.read_errors.append((self.env.cycle, response))
        if int(dut.m_axi_rlast.value):
            self.reads_outstanding -= 1
            self._answered("read")
            self.bursts.write(Burst("read response", self.env.cycle, 0, 0, 0, None))

    def _write_address(self):
        dut = self.env.dut
        address = int(dut.m_axi_awaddr.value)
        length = int(dut.m_axi_awlen.value)
        owner, nbytes = self._check_burst("write", address, length, int(dut.m_axi_awsize.value),
                                          int(dut.m_axi_awburst.value), int(dut.m_axi_awlock.value),
                                          int(dut.m_axi_awcache.value), int(dut.m_axi_awprot.value),
                                          int(dut.m_axi_awid.value))
        cycle = self.env.cycle
        self._issued("write", address)
        self.aw_log.append((cycle, address, length))
        self.writes_pending.append(length + 1)
        self.bursts.write(Burst("write", cycle, address, length, nbytes, owner))

    def _w_valid(self):
        if not (self.w_beats_left > 0 or self.writes_pending):
            self.env.error(f"cycle {self.env.cycle}: write data before its address")

    def _write_data(self):
        if self.w_beats_left == 0 and self.writes_pending:
            self.w_beats_left = self.writes_pending.pop(0)
        self.w_beats_left -= 1
        self.env.check(int(self.env.dut.m_axi_wlast.value) == (self.w_beats_left == 0),
                       f"cycle {self.env.cycle}: WLAST does not match AWLEN")

    def _write_response(self):
        self.last_b_cycle = self.env.cycle
        response = int(self.env.dut.m_axi_bresp.value)
        if response != 0:
            self.write_errors.append((self.env.cycle, response))
        self.b_count += 1
        self._answered("write")
        self.bursts.write(Burst("write response", self.last_b_cycle, 0, 0, 0, None))

    def _check_burst(self, kind, address, length, size, burst, lock, cache, prot, ident):
        env = self.env
        beat = env.data_width // 8
        nbytes = (length + 1) * beat
        where = f"{kind} {address:#x} len {length}"
        env.check(length < MAX_BURST, f"{where}: longer than 16 beats")
        env.check(1 << size == beat, f"{where}: size {size} is not the full beat")
        env.check(burst == BURST_INCR, f"{where}: burst type {burst}")
        env.check(lock == 0 and cache == CACHE_VALUE and prot == 0 and ident == 0,
                  f"{where}: lock {lock} cache {cache} prot {prot} id {ident}")
        env.check(address % beat == 0, f"{where}: not beat aligned")
        env.check(address // PAGE == (address + nbytes - 1) // PAGE, f"{where}: crosses 4 KiB")
        owner = env.owner(address, address + nbytes)
        env.check(owner is not None, f"{where}: outside every carrier window")
        return owner, nbytes


class MemoryAgent(uvm_agent):
    """AXI4 memory model behind the manager port, with its bus monitor."""

    def __init__(self, name, parent, env):
        super().__init__(name, parent)
        self.memory = FaultyMemory(ADDRESS_SPACE)
        dut = env.dut
        self.ram = AxiRam(AxiBus.from_prefix(dut, "m_axi"), dut.clk_i, dut.rst_ni,
                          reset_active_level=False, mem=self.memory)
        # The memory model accepts two addresses by default, which would cap the outstanding reads
        self.ram.read_if.ar_channel.queue_occupancy_limit = 4 * MAX_READS
        self.ram.write_if.aw_channel.queue_occupancy_limit = 4 * MAX_READS
        self.monitor = BusMonitor("monitor", self, env)
        self.read_faults = ReadFaults(env, self.ram.read_if)
