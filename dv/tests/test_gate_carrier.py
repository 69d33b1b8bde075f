from env.base import scenario_test
from test_carrier import job_watchdog, one_subband

scenario_test(one_subband, job_watchdog(1))
