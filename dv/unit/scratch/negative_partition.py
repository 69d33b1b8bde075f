"""Negative test: its run passes only when the simulator exits non-zero and its log holds
"assertion a_hrd_partition failed" and "assertion a_aux_partition failed"."""
import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

CTX_PER_CAR = 4


@cocotb.test()
async def cross_carrier_request(dut):
    """Client requests that name carrier 0 but a context of carrier 1."""
    cocotb.start_soon(Clock(dut.clk_i, 2.5, unit="ns").start())
    dut.rst_ni.value = 0
    for name in ("hwr_valid_i", "hwr_car_i", "hwr_ctx_i", "hwr_row_i", "hwr_data_i", "hrd_req_i",
                 "hrd_car_i", "hrd_ctx_i", "hrd_row_i", "aux_req_i", "aux_we_i", "aux_car_i",
                 "aux_ctx_i", "aux_word_i", "aux_data_i"):
        getattr(dut, name).value = 0
    await ClockCycles(dut.clk_i, 3)
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)
    ctx_w = len(dut.hwr_ctx_i)
    dut.hrd_req_i.value = 0b10
    dut.hrd_ctx_i.value = CTX_PER_CAR << ctx_w
    dut.hrd_car_i.value = 0
    dut.aux_req_i.value = 0b1
    dut.aux_we_i.value = 0
    dut.aux_ctx_i.value = CTX_PER_CAR
    dut.aux_car_i.value = 0
    await ReadOnly()
    granted = (int(dut.hrd_gnt_o.value), int(dut.aux_gnt_o.value))
    await RisingEdge(dut.clk_i)
    dut.hrd_req_i.value = 0
    dut.aux_req_i.value = 0
    await ClockCycles(dut.clk_i, 3)
    assert granted == (0b10, 0b1), f"grants {granted}"
