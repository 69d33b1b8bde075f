from cocotb.triggers import FallingEdge, RisingEdge
from cocotbext.axi import AxiLiteBus, AxiLiteMaster
from pyuvm import uvm_agent

from model import regmap as rm


class RegisterAgent(uvm_agent):
    """AXI4-Lite master on the register port."""

    def __init__(self, name, parent, env):
        super().__init__(name, parent)
        self.env = env
        dut = env.dut
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk_i, dut.rst_ni,
                                  reset_active_level=False)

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

    async def _before(self, cycle, kind):
        env = self.env
        env.check(env.cycle < cycle, f"{kind} for cycle {cycle} requested at {env.cycle}")
        if env.cycle < cycle - 1:
            await env.until(cycle - 1)

    async def write_at(self, cycle, address, value):
        """A write driven on the pins, with AW and W raised in cycle - 1.

        Returns the cycle whose edge sampled the later of the two transfers and
        the response. The master must be idle, because the pins are shared.
        """
        env = self.env
        dut = env.dut
        clock = RisingEdge(dut.clk_i)
        await self._before(cycle, "write")
        dut.s_axil_awaddr.value = address
        dut.s_axil_awprot.value = 0
        dut.s_axil_wdata.value = value & 0xFFFFFFFF
        dut.s_axil_wstrb.value = 0xF
        dut.s_axil_awvalid.value = 1
        dut.s_axil_wvalid.value = 1
        address_done = data_done = None
        while address_done is None or data_done is None:
            await clock
            if address_done is None and dut.s_axil_awready.value == 1:
                address_done = env.cycle
                dut.s_axil_awvalid.value = 0
            if data_done is None and dut.s_axil_wready.value == 1:
                data_done = env.cycle
                dut.s_axil_wvalid.value = 0
        response = None
        while response is None:
            await clock
            if dut.s_axil_bvalid.value == 1 and dut.s_axil_bready.value == 1:
                response = int(dut.s_axil_bresp.value)
        # The master's response sink kept the beat, which would answer its next write
        await clock
        self.axil.write_if.b_channel.clear()
        return max(address_done, data_done), response

    async def read_at(self, cycle, address):
        """A read driven on the pins, with AR raised in cycle - 1.

        Returns the cycle whose edge sampled the AR transfer, the data and the
        response. By the interface specification the register is sampled in the
        cycle that this edge starts.
        """
        env = self.env
        dut = env.dut
        clock = RisingEdge(dut.clk_i)
        await self._before(cycle, "read")
        dut.s_axil_araddr.value = address
        dut.s_axil_arprot.value = 0
        dut.s_axil_arvalid.value = 1
        transfer = None
        while transfer is None:
            await clock
            if dut.s_axil_arready.value == 1:
                transfer = env.cycle
                dut.s_axil_arvalid.value = 0
        while True:
            await clock
            if dut.s_axil_rvalid.value == 1 and dut.s_axil_rready.value == 1:
                data = int(dut.s_axil_rdata.value), int(dut.s_axil_rresp.value)
                break
        # The master's read sink kept the beat, which would answer its next read
        await clock
        self.axil.read_if.r_channel.clear()
        return transfer, *data

    async def read_at_reset_release(self, address, reset_cycles):
        """Holds reset for reset_cycles, then raises AR with the release, so that the read is
        sampled in the first cycle after reset. Returns the cycle of the AR transfer counted
        from the release, and the data and response."""
        dut = self.env.dut
        dut.rst_ni.value = 0
        dut.slot_strobe_i.value = 0
        await self.env.cycles(reset_cycles)
        await FallingEdge(dut.clk_i)
        dut.s_axil_araddr.value = address
        dut.s_axil_arprot.value = 0
        dut.s_axil_arvalid.value = 1
        dut.s_axil_rready.value = 1
        dut.rst_ni.value = 1
        handshake = None
        data = None
        for cycle in range(20):
            await RisingEdge(dut.clk_i)
            if handshake is None and dut.s_axil_arready.value == 1:
                handshake = cycle
                dut.s_axil_arvalid.value = 0
            if handshake is not None and dut.s_axil_rvalid.value == 1:
                data = int(dut.s_axil_rdata.value), int(dut.s_axil_rresp.value)
                break
        dut.s_axil_arvalid.value = 0
        # The read went round the master, whose response sink keeps a stray beat
        await self.env.cycles(2)
        self.axil.read_if.r_channel.clear()
        return handshake, data
