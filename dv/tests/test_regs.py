import cocotb
from cocotb.triggers import RisingEdge

from bzf_env import cover_reject
from env.base import scenario_test
from model import engine, regmap as rm
from model.build import BUILDS

WATCHDOG = 20_000


async def check_reset_values(env):
    env.check(await env.read_ok(rm.ID) == rm.ID_VALUE, "ID")
    build_value = await env.read_ok(rm.BUILD)
    env.check(build_value in [b.register for b in BUILDS.values()], f"BUILD {build_value:#x} is no known build")
    for offset in (rm.IRQ_STATUS, rm.IRQ_ENABLE):
        env.check(await env.read_ok(offset) == 0, f"global register {offset:#x} not zero after reset")
    for c in range(env.carriers):
        for reg in rm.carrier_registers():
            value = await env.read_ok(rm.carrier(c, reg.offset))
            env.check(value == reg.reset, f"carrier {c} {reg.name} reads {value:#x}, reset {reg.reset:#x}")
        for entry in range(engine.RING_ENTRIES):
            for word in range(8):
                value = await env.read_ok(rm.ring_word(c, entry, word))
                env.check(value == 0, f"carrier {c} ring {entry} word {word} reads {value:#x}")
        for slot in range(2):
            for word in range(7):
                value = await env.read_ok(rm.job_word(c, slot, 4 * word))
                env.check(value == 0, f"carrier {c} job {slot} word {word} reads {value:#x}")


async def reset_values(env):
    await check_reset_values(env)


async def access_types(env):
    dut = env.dut
    last = env.carriers - 1
    for c in (0, last):
        for reg in rm.carrier_registers():
            address = rm.carrier(c, reg.offset)
            if reg.name in ("CTRL", "RING_TAIL"):
                continue
            if reg.access == "RW":
                await env.write_ok(address, 0xFFFFFFFF)
                env.check(await env.read_ok(address) == reg.mask, f"{reg.name} all ones reads back wrong")
                await env.write_ok(address, 0)
                env.check(await env.read_ok(address) == 0, f"{reg.name} zero reads back wrong")
                await env.write_ok(address, 0xA5A5A5A5, strobe=0x2)
                value = await env.read_ok(address)
                env.check(value == 0xA500 & reg.mask, f"{reg.name} byte 1 write reads {value:#x}")
                await env.write_ok(address, reg.reset)
            elif reg.access in ("RO", "W1C"):
                before = await env.read_ok(address)
                await env.write_ok(address, 0xFFFFFFFF)
                env.check(await env.read_ok(address) == before, f"{reg.name} changed by a write")
            elif reg.access == "WO":
                env.check(await env.read_ok(address) == 0, f"{reg.name} does not read as zero")

        for entry in (0, 3):
            for word, mask in enumerate(rm.ring_masks()):
                address = rm.ring_word(c, entry, word)
                await env.write_ok(address, 0xFFFFFFFF)
                env.check(await env.read_ok(address) == mask, f"ring {entry} word {word} mask")
                await env.write_ok(address, 0)

    for offset in (rm.ID, rm.BUILD):
        before = await env.read_ok(offset)
        await env.write_ok(offset, 0)
        env.check(await env.read_ok(offset) == before, f"RO register {offset:#x} changed")

    mask = rm.irq_mask(env.carriers)
    await env.write_ok(rm.IRQ_ENABLE, 0xFFFFFFFF)
    env.check(await env.read_ok(rm.IRQ_ENABLE) == mask, "IRQ_ENABLE mask")
    env.check(int(dut.irq_o.value) == 0, "irq_o high with IRQ_STATUS zero")
    await env.write_ok(rm.IRQ_STATUS, 0xFFFFFFFF)
    env.check(await env.read_ok(rm.IRQ_STATUS) == 0, "IRQ_STATUS set by a write")
    await env.write_ok(rm.IRQ_ENABLE, 0)

    for address in rm.unmapped_addresses(env.carriers):
        value, response = await env.read(address)
        env.check(response == rm.RESP_SLVERR and value == 0,
                  f"unmapped read {address:#x} gave {value:#x} resp {response}")
        response = await env.write(address, 0xFFFFFFFF)
        env.check(response == rm.RESP_SLVERR, f"unmapped write {address:#x} answered {response}")
    await check_reset_values(env)


async def time_counts_cycles(env):
    for _ in range(3):
        before = env.cycle
        value = await env.read_ok(rm.TIME)
        after = env.cycle
        env.check(before <= value <= after, f"TIME {value} outside cycles {before}..{after}")
        await env.cycles(37)


async def ring_ownership_and_overflow(env):
    dut = env.dut
    c = env.carriers - 1
    ring = engine.Ring()
    error_reg = rm.carrier(c, rm.ERROR)

    async def tail_write(value, strobe=0xF):
        applied = ring.tail_write(value) if strobe & 1 else None
        await env.write_ok(rm.carrier(c, rm.RING_TAIL), value, strobe)
        tail = await env.read_ok(rm.carrier(c, rm.RING_TAIL))
        env.check(tail == ring.tail, f"tail write {value}: tail reads {tail}, expected {ring.tail}")
        error = await env.read_ok(error_reg)
        expected = rm.ERROR_RING if applied is False else 0
        env.check(error == expected, f"tail write {value}: ERROR {error:#x}, expected {expected:#x}")
        await env.write_ok(error_reg, error)

    for value in (5, 7, 2, 1, 1, 4, 4, 3, 0):
        await tail_write(value)
    await tail_write(0, strobe=0x2)

    # Owned entries refuse writes
    ring = engine.Ring()
    await env.reset()
    await env.write_ok(rm.ring_word(c, 0, 7), 0x1111)
    await tail_write(2)
    for entry in range(engine.RING_ENTRIES):
        await env.write_ok(rm.ring_word(c, entry, 7), 0x2000 + entry)
        value = await env.read_ok(rm.ring_word(c, entry, 7))
        owned = ring.entry_owned(entry)
        expected = 0x1111 if entry == 0 else (0 if owned else 0x2000 + entry)
        env.check(value == expected, f"entry {entry} TAG reads {value:#x}, expected {expected:#x}")
        error = await env.read_ok(error_reg)
        env.check(error == (rm.ERROR_RING if owned else 0), f"entry {entry} write: ERROR {error:#x}")
        await env.write_ok(error_reg, error)
        env.check(await env.read_ok(error_reg) == 0, "ERROR not cleared by W1C")

    # Enabling with an empty window rejects both descriptors without memory traffic
    reads_before = len(env.ar_log)
    await env.write_ok(rm.IRQ_ENABLE, rm.irq_error(c))
    await env.enable(c)
    for _ in range(100):
        if await env.read_ok(rm.carrier(c, rm.RING_HEAD)) == ring.tail:
            break
        await env.cycles(10)
    env.check(await env.read_ok(rm.carrier(c, rm.RING_HEAD)) == ring.tail, "head did not reach tail")
    env.check(await env.read_ok(error_reg) & rm.ERROR_REJECTED, "ERROR.rejected not set")
    env.check(await env.read_ok(rm.IRQ_STATUS) & rm.irq_error(c), "IRQ_STATUS error not set")
    env.check(int(dut.irq_o.value) == 1, "irq_o low with an enabled error")
    env.check(len(env.ar_log) == reads_before, "a rejected descriptor read memory")
    cover_reject("window")
    await env.write_ok(rm.IRQ_STATUS, rm.irq_error(c))
    await env.cycles(2)
    env.check(int(dut.irq_o.value) == 0, "irq_o still high after W1C")
    status = await env.read_ok(rm.carrier(c, rm.STATUS))
    env.check(status & (rm.STATUS_ENABLED | rm.STATUS_IDLE) == rm.STATUS_ENABLED | rm.STATUS_IDLE,
              f"STATUS {status:#x} after rejections")


class RingState:
    """One carrier's ring as the model sees it: pointers and the words of every entry."""

    def __init__(self, env, c):
        self.env = env
        self.c = c
        self.ring = engine.Ring()
        self.words = [[0] * 8 for _ in range(engine.RING_ENTRIES)]

    async def write_word(self, entry, word, value):
        if not self.ring.entry_owned(entry):
            self.words[entry][word] = value & rm.ring_masks()[word]
        await self.env.write_ok(rm.ring_word(self.c, entry, word), value)

    async def tail_write(self, value, label):
        applied = self.ring.tail_write(value)
        await self.env.write_ok(rm.carrier(self.c, rm.RING_TAIL), value)
        tail = await self.env.read_ok(rm.carrier(self.c, rm.RING_TAIL))
        self.env.check(tail == self.ring.tail,
                       f"{label}tail write {value}: tail reads {tail}, expected {self.ring.tail}")
        return applied

    async def advance_head(self, head):
        """Moves the head to head with descriptors that the empty window rejects, then disables the carrier."""
        env, c = self.env, self.c
        await env.enable(c)
        while self.ring.head != head:
            count = min(4, (head - self.ring.head) & engine.POINTER_MASK)
            for offset in range(count):
                entry = (self.ring.tail + offset) % engine.RING_ENTRIES
                # Any address fails the empty window of reset, and nonzero words show a write that lands
                tag = 0x5000 + 0x10 * self.ring.head + offset
                desc = engine.Descriptor(0xA1_0000_1000, 0xA2_0000_0080, 0xA3_0000_0010, 0xD000 + tag, tag)
                assert engine.validate(env.build, desc, engine.JobConfig()), "the model takes the descriptor"
                for word, value in enumerate(desc.words()):
                    await self.write_word(entry, word, value)
            assert await self.tail_write((self.ring.tail + count) & engine.POINTER_MASK, "advance: ")
            await wait_head(env, c, self.ring.tail)
            for _ in range(count):
                self.ring.take()
        await wait_idle(env, c)
        await env.enable(c, False)
        status = await env.read_ok(rm.carrier(c, rm.STATUS))
        env.check(not status & rm.STATUS_ENABLED, f"head {head}: STATUS {status:#x} still enabled")
        await env.write_ok(rm.carrier(c, rm.ERROR), 0x1F)
        await env.write_ok(rm.IRQ_STATUS, rm.irq_mask(env.carriers))

    async def check_entry_write(self, entry, word, value, label):
        env, c = self.env, self.c
        owned = self.ring.entry_owned(entry)
        await self.write_word(entry, word, value)
        expected = self.words[entry][word]
        seen = await env.read_ok(rm.ring_word(c, entry, word))
        error = await env.read_ok(rm.carrier(c, rm.ERROR))
        irq = await env.read_ok(rm.IRQ_STATUS)
        where = (f"{label}head {self.ring.head} tail {self.ring.tail}, entry {entry} {'owned' if owned else 'free'},"
                 f" word {word} written {value:#x}: ")
        error_expected = rm.ERROR_RING if owned else 0
        irq_expected = rm.irq_error(c) if owned else 0
        correct = env.check(seen == expected, f"{where}reads {seen:#x}, expected {expected:#x}")
        correct &= env.check(error == error_expected, f"{where}ERROR {error:#x}, expected {error_expected:#x}")
        correct &= env.check(irq == irq_expected, f"{where}IRQ_STATUS {irq:#x}, expected {irq_expected:#x}")
        await env.write_ok(rm.carrier(c, rm.ERROR), error)
        await env.write_ok(rm.IRQ_STATUS, irq)
        head = await env.read_ok(rm.carrier(c, rm.RING_HEAD))
        correct &= env.check(head == self.ring.head, f"{where}head reads {head}")
        return correct


async def wait_head(env, c, head, limit=2_000):
    start = env.total_cycles
    while await env.read_ok(rm.carrier(c, rm.RING_HEAD)) != head:
        if env.total_cycles - start > limit:
            raise AssertionError(f"carrier {c}: head did not reach {head} within {limit} cycles")
        await env.cycles(8)


async def wait_idle(env, c, limit=2_000):
    start = env.total_cycles
    while not await env.read_ok(rm.carrier(c, rm.STATUS)) & rm.STATUS_IDLE:
        if env.total_cycles - start > limit:
            raise AssertionError(f"carrier {c}: not idle within {limit} cycles")
        await env.cycles(8)


async def ring_ownership_wraps(env):
    """Every head value, every tail that may follow it and a write to every entry at each."""
    wrong = []
    writes = 0
    for c in sorted({0, env.carriers - 1}):
        for head in range(8):
            await env.reset()
            state = RingState(env, c)
            await state.advance_head(head)
            label = f"carrier {c} "
            for count in range(engine.RING_ENTRIES + 1):
                if count:
                    applied = await state.tail_write((head + count) & engine.POINTER_MASK, label)
                    env.check(applied, f"{label}head {head}: the model refuses tail {head + count}")
                for entry in range(engine.RING_ENTRIES):
                    word = (entry + count) % 8
                    value = 0xC0000000 | c << 16 | head << 12 | count << 8 | entry << 4 | word
                    writes += 1
                    if not await state.check_entry_write(entry, word, value, label):
                        wrong.append(f"{c}/{head}/{state.ring.tail}/{entry}")
    env.log.info("%d of %d entry writes went wrong (carrier/head/tail/entry): %s", len(wrong), writes,
                 " ".join(wrong))


async def ring_write_below_head(env):
    """Head 5 after five descriptors, tail written to 1, then word 0 of entry 0 is written."""
    c = env.carriers - 1
    state = RingState(env, c)
    await state.advance_head(5)
    env.check(await state.tail_write(1, ""), "the model refuses tail 1 at head 5")
    env.check(state.ring.entry_owned(0), "the model does not own entry 0")
    await state.check_entry_write(0, 0, 0x12345678, "")


async def window_commit(env):
    c = 0
    base = rm.carrier(c, 0)
    await env.write_ok(base + rm.WIN_BASE, 0x123)
    await env.write_ok(base + rm.WIN_LIMIT, 0x456)
    env.check(await env.read_ok(base + rm.WIN_CUR_BASE) == 0, "current window changed before commit")
    await env.write_ok(base + rm.WIN_COMMIT, 1, strobe=0x2)
    env.check(await env.read_ok(base + rm.WIN_CUR_LIM) == 0, "commit acted without byte 0 strobed")
    await env.write_ok(base + rm.WIN_COMMIT, 1)
    env.check(await env.read_ok(base + rm.WIN_CUR_BASE) == 0x123, "WIN_CUR_BASE after commit")
    env.check(await env.read_ok(base + rm.WIN_CUR_LIM) == 0x456, "WIN_CUR_LIM after commit")
    env.check(await env.read_ok(base + rm.STATUS) & rm.STATUS_QUIESCENT, "window not quiescent without traffic")
    await env.write_ok(base + rm.WIN_BASE, 0x0FFFFFFF)
    env.check(await env.read_ok(base + rm.WIN_CUR_BASE) == 0x123, "shadow write moved the current window")


async def access_in_first_cycle(env):
    handshake, data = await env.read_at_reset_release(rm.ID)
    env.log.info("first-cycle read accepted in cycle %s", handshake)
    env.check(data == (rm.ID_VALUE, rm.RESP_OKAY), f"first-cycle read of ID returned {data}")
    await env.cycles(4)
    env.check(await env.read_ok(rm.ID) == rm.ID_VALUE, "ID after first-cycle access")
    await env.write_ok(rm.IRQ_ENABLE, rm.irq_commit(0))
    value = await env.read_ok(rm.IRQ_ENABLE)
    env.check(value == rm.irq_commit(0), f"IRQ_ENABLE reads {value:#x} after first-cycle access")


async def handshake_cycle(env, valid, ready):
    while True:
        await RisingEdge(env.dut.clk_i)
        if int(valid.value) and int(ready.value):
            return env.cycle


async def read_and_write_together(env):
    dut = env.dut
    address = rm.carrier(0, rm.THRESH1)
    await env.write_ok(address, 0x1111)
    await env.cycles(2)
    read_at = cocotb.start_soon(handshake_cycle(env, dut.s_axil_arvalid, dut.s_axil_arready))
    write_at = cocotb.start_soon(handshake_cycle(env, dut.s_axil_wvalid, dut.s_axil_wready))
    read = cocotb.start_soon(env.read(address))
    await env.write_ok(address, 0x2222)
    value, response = await read
    read_cycle, write_cycle = await read_at, await write_at
    env.log.info("read accepted in cycle %d, write data in cycle %d, read returned %#x",
                 read_cycle, write_cycle, value)
    env.check(response == rm.RESP_OKAY, f"read answered {response}")
    env.check(read_cycle == write_cycle, f"read accepted in cycle {read_cycle} and write data in cycle"
                                         f" {write_cycle}, so the two did not meet")
    if read_cycle <= write_cycle:
        env.check(value == 0x1111, f"read in cycle {read_cycle} returned {value:#x}, not the value before the"
                                   f" write in cycle {write_cycle}")
    else:
        env.check(value == 0x2222, f"read after the write returned {value:#x}")
    env.check(await env.read_ok(address) == 0x2222, "write lost")


scenario_test(reset_values, WATCHDOG)
scenario_test(access_types, WATCHDOG)
scenario_test(time_counts_cycles, WATCHDOG)
scenario_test(ring_ownership_and_overflow, WATCHDOG)
scenario_test(window_commit, WATCHDOG)
scenario_test(access_in_first_cycle, WATCHDOG)
scenario_test(read_and_write_together, WATCHDOG)
scenario_test(ring_ownership_wraps, 200_000)
scenario_test(ring_write_below_head, WATCHDOG)
