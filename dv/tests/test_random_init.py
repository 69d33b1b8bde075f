import cocotb

from bzf_env import Env
from test_carrier import one_carrier_job
from test_regs import WATCHDOG, check_reset_values


@cocotb.test()
async def test_reset_from_random_state(dut):
    env = Env(dut, WATCHDOG)
    await env.start()
    await check_reset_values(env)
    env.finish()


@cocotb.test()
async def test_job_from_random_state(dut):
    await one_carrier_job(dut, 2, seed=15)
