import cocotb

from test_carrier import one_carrier_job


@cocotb.test()
async def test_one_subband(dut):
    await one_carrier_job(dut, 1, seed=11)
