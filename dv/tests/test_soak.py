import os

from bzf_soak import (CLEAN, DEADLINE, ONE_MS, READ_ERROR, RECORD_ERROR, REJECT, WEIGHT_ERROR, WINDOW_CUT, Mix,
                      Soak)
from env.base import scenario_test
from model import regmap as rm

# SOAK_SEED picks another random mix; the committed runs use seed 1
SEED = int(os.environ.get("SOAK_SEED", "1"))
# Traffic per scenario, sized to about six minutes per build; SOAK_CYCLES sets a longer soak
TRAFFIC_CYCLES = {"small": 30_000, "large": 8_000}
WATCHDOG = int(os.environ.get("SOAK_WATCHDOG", "600000"))
FAULTS = {REJECT: 0.08, READ_ERROR: 0.06, RECORD_ERROR: 0.04, DEADLINE: 0.08, WINDOW_CUT: 0.04,
          WEIGHT_ERROR: 0.04}
SHARE_GAPS = (1000, 6000)


def traffic_cycles(env):
    return int(os.environ.get("SOAK_CYCLES", TRAFFIC_CYCLES[env.build.name]))


async def run_traffic(env, soak, cycles):
    soak.backpressure(True)
    soak.start()
    await soak.change_shares(max(1, 2 * cycles // sum(SHARE_GAPS)), SHARE_GAPS)


async def mixed_traffic(env):
    """Every carrier takes every kind of fault, with shares of 0 to 255 that change in mid-run."""
    soak = Soak(env, SEED * 1000 + 1, Mix(faults=FAULTS, disable=0.05))
    await soak.setup()
    start = env.cycle
    await run_traffic(env, soak, traffic_cycles(env))
    await env.until(start + traffic_cycles(env))
    await soak.drain()


async def clean_deadlines(env):
    """Carrier 0 takes the faults, and the other carriers must commit every job within 1 ms."""
    mix = Mix(faults={kind: 2 * share for kind, share in FAULTS.items()}, disable=0.1, clean_deadline=ONE_MS)
    soak = Soak(env, SEED * 1000 + 2, mix, shares=(16, 64), fault_carriers=[0])
    await soak.setup()
    start = env.cycle
    await run_traffic(env, soak, traffic_cycles(env))
    await env.until(start + traffic_cycles(env))
    await soak.drain()
    for c in range(1, env.carriers):
        env.check(soak.carriers[c].kinds <= {CLEAN}, f"carrier {c} took a fault")


async def reset_state(env, label):
    for c in range(env.carriers):
        for name, offset, value in (("STATUS", rm.STATUS, rm.STATUS_RESET), ("ERROR", rm.ERROR, 0),
                                    ("RING_HEAD", rm.RING_HEAD, 0), ("RING_TAIL", rm.RING_TAIL, 0),
                                    ("COMMIT", rm.COMMIT, 0), ("CTRL", rm.CTRL, 0)):
            read = await env.read_ok(rm.carrier(c, offset))
            env.check(read == value, f"{label}carrier {c} {name} {read:#x}, reset value {value:#x}")
        for slot in range(2):
            summary = await env.read_ok(rm.job_word(c, slot, rm.SUMMARY))
            env.check(summary == 0, f"{label}carrier {c} job slot {slot} SUMMARY {summary:#x}")
    irq = await env.read_ok(rm.IRQ_STATUS)
    env.check(irq == 0, f"{label}IRQ_STATUS {irq:#x}")
    env.check(int(env.dut.bank_sel_o.value) == 0 and int(env.dut.irq_o.value) == 0,
              f"{label}bank_sel_o {int(env.dut.bank_sel_o.value):#x} irq_o {int(env.dut.irq_o.value)}")


async def reset_in_traffic(env):
    """Reset in mid-traffic, a read in the first cycle after it, then traffic to the drain."""
    soak = Soak(env, SEED * 1000 + 3, Mix(faults=FAULTS, disable=0.05))
    await soak.setup()
    await run_traffic(env, soak, traffic_cycles(env) // 2)
    await env.cycles(int(soak.rng.integers(1, 4000)))
    live = sum(job.cfg.num_sub for job in soak.live_jobs())
    reads, writes = env.reads_outstanding, len(env.writes_pending)
    soak.stop()
    soak.backpressure(False)
    handshake, data = await env.read_at_reset_release(rm.ID, reset_cycles=8)
    env.log.info("reset with %d subbands live, %d reads outstanding and %d writes waiting for data;"
                 " first-cycle read accepted in cycle %s", live, reads, writes, handshake)
    env.check(data == (rm.ID_VALUE, rm.RESP_OKAY), f"first-cycle read of ID returned {data}")
    soak.forget_all()
    await reset_state(env, "after reset: ")
    await soak.setup()
    start = env.cycle
    await run_traffic(env, soak, traffic_cycles(env) // 2)
    await env.until(start + traffic_cycles(env) // 2)
    await soak.drain()


scenario_test(mixed_traffic, WATCHDOG)
scenario_test(clean_deadlines, WATCHDOG)
scenario_test(reset_in_traffic, WATCHDOG)
