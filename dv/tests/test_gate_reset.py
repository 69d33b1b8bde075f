import cocotb
from cocotb.triggers import FallingEdge

from bzf_env import Env

CONTROL_OUTPUTS = ("s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_arready", "s_axil_rvalid",
                   "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "m_axi_arvalid", "m_axi_rready",
                   "bank_sel_o", "irq_o")
CYCLES_AFTER_RESET = 64


@cocotb.test()
async def test_reset_from_x(dut):
    # Every register starts unknown; the monitor checks the outputs in reset
    env = Env(dut, watchdog_cycles=200)
    await env.reset()
    for cycle in range(CYCLES_AFTER_RESET):
        await FallingEdge(dut.clk_i)
        for name in CONTROL_OUTPUTS:
            value = getattr(dut, name).value
            env.check(value.is_resolvable, f"cycle {cycle} after reset: {name} is {value}")
    env.finish()
