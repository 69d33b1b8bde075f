from env.base import scenario_test
from test_carrier import job_watchdog, one_carrier_job
from test_regs import WATCHDOG, check_reset_values


async def reset_from_random_state(env):
    await check_reset_values(env)


async def job_from_random_state(env):
    await one_carrier_job(env, 2, seed=15)


scenario_test(reset_from_random_state, WATCHDOG)
scenario_test(job_from_random_state, job_watchdog(2))
