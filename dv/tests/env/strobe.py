import bisect

import cocotb
from cocotb.triggers import Edge, RisingEdge
from pyuvm import uvm_agent, uvm_subscriber

from model.build import MAX_SUBBANDS, PAGE


class StrobeAgent(uvm_agent):
    """Drives slot_strobe_i and slot_num_i."""

    def __init__(self, name, parent, env):
        super().__init__(name, parent)
        self.env = env
        self.slot = 0
        self.strobes = []

    def clear(self):
        self.strobes = []
        self.slot = 0

    async def strobe_at(self, time):
        """One strobe sampled at the edge where TIME equals time."""
        env = self.env
        dut = env.dut
        clock = RisingEdge(dut.clk_i)
        if env.cycle < time - 1:
            await env.until(time - 1)
        env.check(env.cycle == time - 1, f"strobe for TIME {time} requested at {env.cycle}")
        dut.slot_strobe_i.value = 1
        dut.slot_num_i.value = self.slot
        await clock
        dut.slot_strobe_i.value = 0
        if env.out_of_reset:
            self.strobes.append((env.cycle, self.slot))
        self.slot = (self.slot + 1) & 0xFFFF

    async def strobe_every(self, period, count=None):
        issued = 0
        while count is None or issued < count:
            await self.strobe_at(self.env.cycle + period)
            issued += 1


class ApplyMonitor(uvm_subscriber):
    """The apply datapath: samples bank_sel_o in the cycle after each strobe.

    A change of bank_sel_o is logged at the cycle whose edge first samples it,
    and the bank held at a cycle is the value logged by the edge after the last
    strobe, so both follow from the logs whatever order the watchers wake in.
    """

    def __init__(self, name, parent, env):
        super().__init__(name, parent)
        self.env = env
        self.bank_ranges = {}
        self.clear()

    def clear(self):
        self.bank_value = 0
        self.bank_changes = []

    def start(self):
        cocotb.start_soon(self._watch_bank())

    async def _watch_bank(self):
        dut = self.env.dut
        change = Edge(dut.bank_sel_o)
        while True:
            await change
            if not self.env.out_of_reset:
                continue
            value = dut.bank_sel_o.value
            if not value.is_resolvable:
                self.env.error(f"cycle {self.env.cycle_of_change()}: bank_sel_o is {value}")
                continue
            bank = int(value)
            if bank != self.bank_value:
                self.bank_changes.append((self.env.cycle_of_change(), bank))
                self.bank_value = bank

    def watch_banks(self, carrier, banks, num_sub=None):
        """Weight blocks of num_sub subbands at each bank base, all 69 unless given."""
        size = PAGE + (num_sub or MAX_SUBBANDS) * self.env.build.subband_bytes
        ranges = self.bank_ranges.setdefault(carrier, [set(), set()])
        for index, base in enumerate(banks):
            ranges[index].add((base, base + size))

    def bank_during(self, cycle):
        """bank_sel_o as sampled by the edge of cycle + 1."""
        index = bisect.bisect_right(self.bank_changes, (cycle + 1, 1 << 32))
        return self.bank_changes[index - 1][1] if index else 0

    def held(self, cycle):
        """Banks that the apply datapath uses in cycle."""
        strobes = self.env.strobes
        index = bisect.bisect_right(strobes, (cycle - 1, 1 << 32))
        return self.bank_during(strobes[index - 1][0]) if index else 0

    def write(self, burst):
        if burst.kind != "write":
            return
        held = self.held(burst.cycle)
        for carrier, ranges in self.bank_ranges.items():
            bank = held >> carrier & 1
            for low, high in ranges[bank]:
                if burst.address < high and burst.address + burst.nbytes > low:
                    self.env.error(f"cycle {burst.cycle}: write {burst.address:#x} into bank {bank}"
                                   f" that carrier {carrier} applies")
