import sys

import cocotb
from cocotb.triggers import Timer
from pyuvm import uvm_root, uvm_sequence, uvm_test

from bzf_env import Env


class ScenarioSequence(uvm_sequence):
    """A job scenario, written as a coroutine against the Env API."""

    def __init__(self, name, scenario, env):
        super().__init__(name)
        self.scenario = scenario
        self.env = env

    async def body(self):
        await self.scenario(self.env)


class BzfTest(uvm_test):
    """Builds the environment, runs one scenario and makes the end-of-test checks."""

    scenario = None
    watchdog_cycles = 20_000

    def build_phase(self):
        self.env = Env(cocotb.top, self.watchdog_cycles, "env", self)

    async def run_phase(self):
        self.raise_objection()
        await self.env.start()
        await ScenarioSequence("scenario", type(self).scenario, self.env).start()
        self.drop_objection()

    def report_phase(self):
        self.env.finish()


def scenario_test(scenario, watchdog_cycles, name=None):
    """Runs scenario(env) as a pyuvm test of the calling module, named test_<scenario> by default."""
    name = name or f"test_{scenario.__name__.lstrip('_')}"
    test_class = type(name, (BzfTest,), {"scenario": staticmethod(scenario), "watchdog_cycles": watchdog_cycles})

    async def run(dut):
        # Reset reaches the bus outputs before the AXI models first sample them
        dut.rst_ni.value = 0
        await Timer(1, unit="ns")
        await uvm_root().run_test(test_class)

    caller = sys._getframe(1).f_globals
    run.__name__ = run.__qualname__ = name
    run.__module__ = caller["__name__"]
    caller[f"_{name}_entry"] = cocotb.test(name=name)(run)
    return test_class
