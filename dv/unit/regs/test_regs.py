import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

import regs_model as rm

CAUSE_NONE, CAUSE_DEADLINE, CAUSE_WINDOW, CAUSE_BUS, CAUSE_DISABLE = 0, 1, 2, 3, 4

CFG_FIELDS = {
    "enable": ("cfg_enable_o", 1),
    "win_base": ("cfg_win_base_o", 28),
    "win_limit": ("cfg_win_limit_o", 28),
    "bank0": ("cfg_bank0_o", 40),
    "bank1": ("cfg_bank1_o", 40),
    "nsub": ("cfg_nsub_o", 7),
    "share_array": ("cfg_share_array_o", 8),
    "share_exact": ("cfg_share_exact_o", 8),
    "thr1": ("cfg_thr1_o", 17),
    "thr2": ("cfg_thr2_o", 17),
    "thr3": ("cfg_thr3_o", 17),
    "sigma2_mant": ("cfg_sigma2_mant_o", 16),
    "sigma2_exp": ("cfg_sigma2_exp_o", 8),
    "target_mant": ("cfg_target_mant_o", 16),
    "target_exp": ("cfg_target_exp_o", 8),
}
DESC_FIELDS = {
    "h_base": ("ring_h_base_o", 40),
    "exp_base": ("ring_exp_base_o", 40),
    "stat_base": ("ring_stat_base_o", 40),
    "deadline": ("ring_deadline_o", 32),
    "tag": ("ring_tag_o", 32),
}
EVENT_INPUTS = ("ring_pop_i", "ring_flush_i", "job_take_valid_i", "job_take_car_i", "job_take_jslot_i",
                "job_take_tag_i", "res_valid_i", "res_car_i", "res_jslot_i", "res_sub_i",
                "res_result_i", "res_cause_i", "job_end_valid_i", "job_end_car_i", "job_end_jslot_i",
                "job_end_flipped_i", "job_end_cause_i", "job_end_slot_num_i", "err_sched_i",
                "err_fetch_i", "err_wr_i")
AXI_INPUTS = ("s_axil_awvalid", "s_axil_awaddr", "s_axil_awprot", "s_axil_wvalid", "s_axil_wdata",
              "s_axil_wstrb", "s_axil_bready", "s_axil_arvalid", "s_axil_araddr", "s_axil_arprot",
              "s_axil_rready")


def field(dut, name, width, index):
    return (int(getattr(dut, name).value) >> (index * width)) & ((1 << width) - 1)


class Env:
    def __init__(self, dut):
        self.dut = dut
        self.carriers = int(dut.CARRIERS.value)
        self.model = rm.RegsModel(self.carriers, int(dut.ANTENNAS.value), int(dut.LAYERS.value),
                                  int(dut.LANES.value), int(dut.DATA_W.value))
        self.axil = None
        self.cycle = 0
        self.commit_pulses = [0] * self.carriers
        self.commit_windows = []
        self.commit_errors = []

    async def start(self, use_master=True):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 2.5, unit="ns").start())
        dut.rst_ni.value = 0
        for name in EVENT_INPUTS + AXI_INPUTS:
            getattr(dut, name).value = 0
        all_cars = (1 << self.carriers) - 1
        dut.status_enabled_i.value = 0
        dut.status_idle_i.value = all_cars
        dut.status_busy_i.value = 0
        dut.commit_pending_i.value = 0
        dut.bank_sel_i.value = 0
        dut.fetch_quiet_i.value = all_cars
        dut.wr_quiet_i.value = all_cars
        cocotb.start_soon(self.monitor())
        await self.reset()
        if use_master:
            bus = AxiLiteBus.from_prefix(dut, "s_axil")
            self.axil = AxiLiteMaster(bus, dut.clk_i, dut.rst_ni, reset_active_level=False)

    async def reset(self, cycles=3):
        self.dut.rst_ni.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk_i)
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        self.model.reset()
        await RisingEdge(self.dut.clk_i)

    async def monitor(self):
        dut = self.dut
        pulses = 0
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            self.cycle += 1
            if int(dut.rst_ni.value) == 0:
                pulses = 0
                continue
            # the whole shadow window is current in the cycle after the pulse
            for car in range(self.carriers):
                if (pulses >> car) & 1:
                    shown = (field(dut, "cfg_win_base_o", 28, car),
                             field(dut, "cfg_win_limit_o", 28, car))
                    if list(shown) != self.model.car[car].win_cur:
                        self.commit_errors.append((self.cycle, car, shown))
            pulses = int(dut.win_commit_o.value)
            for car in range(self.carriers):
                if (pulses >> car) & 1:
                    self.commit_pulses[car] += 1
                    self.commit_windows.append((car, field(dut, "cfg_win_base_o", 28, car),
                                                field(dut, "cfg_win_limit_o", 28, car)))

    # AXI4-Lite through the bus driver
    async def read(self, addr):
        response = await self.axil.read(addr, 4)
        return int.from_bytes(response.data, "little"), int(response.resp)

    async def write(self, addr, data, strb=0xF):
        assert strb and (strb + (strb & -strb)) & strb == 0, "bus driver strobes are contiguous"
        first = (strb & -strb).bit_length() - 1
        count = bin(strb).count("1")
        payload = ((data >> (8 * first)) & ((1 << (8 * count)) - 1)).to_bytes(count, "little")
        response = await self.axil.write(addr + first, payload)
        return int(response.resp)

    async def check_read(self, addr, what=""):
        expected_data, expected_resp = self.model.read(addr)
        data, resp = await self.read(addr)
        assert resp == expected_resp, f"{what} 0x{addr:04x}: resp {resp}, model {expected_resp}"
        assert data == expected_data, f"{what} 0x{addr:04x}: 0x{data:08x}, model 0x{expected_data:08x}"

    async def check_write(self, addr, data, strb=0xF):
        expected_resp, _ = self.model.write(addr, data, strb)
        resp = await self.write(addr, data, strb)
        assert resp == expected_resp, f"write 0x{addr:04x}: resp {resp}, model {expected_resp}"

    async def check_all(self, what=""):
        for addr in self.model.mapped_addresses():
            if addr == rm.TIME:
                continue
            await self.check_read(addr, what)
        await self.check_outputs(what)

    async def check_outputs(self, what=""):
        await RisingEdge(self.dut.clk_i)
        await ReadOnly()
        dut = self.dut
        for car in range(self.carriers):
            expected = self.model.cfg(car)
            for key, (name, width) in CFG_FIELDS.items():
                got = field(dut, name, width, car)
                assert got == expected[key], f"{what} car {car} cfg {key}: {got:#x}, model {expected[key]:#x}"
            head = self.model.ring_head(car)
            valid = field(dut, "ring_valid_o", 1, car)
            assert valid == (head is not None), f"{what} car {car} ring_valid {valid}"
            if head is not None:
                for key, (name, width) in DESC_FIELDS.items():
                    got = field(dut, name, width, car)
                    assert got == head[key], f"{what} car {car} ring head {key}: {got:#x}, model {head[key]:#x}"
        assert int(dut.irq_o.value) == self.model.irq(), f"{what} irq_o"
        await RisingEdge(self.dut.clk_i)

    # engine events, one cycle each
    async def event(self, **signals):
        dut = self.dut
        for name, value in signals.items():
            getattr(dut, name).value = value
        await RisingEdge(dut.clk_i)
        for name in signals:
            getattr(dut, name).value = 0

    async def job_take(self, car, slot, tag):
        self.model.job_take(car, slot, tag)
        await self.event(job_take_valid_i=1, job_take_car_i=car, job_take_jslot_i=slot, job_take_tag_i=tag)

    async def result(self, car, slot, sub, result, cause):
        self.model.result(car, slot, sub, result, cause)
        await self.event(res_valid_i=1, res_car_i=car, res_jslot_i=slot, res_sub_i=sub,
                         res_result_i=result, res_cause_i=cause)

    async def job_end(self, car, slot, flipped, cause, slot_num):
        self.model.job_end(car, slot, flipped, cause, slot_num)
        await self.event(job_end_valid_i=1, job_end_car_i=car, job_end_jslot_i=slot,
                         job_end_flipped_i=flipped, job_end_cause_i=cause, job_end_slot_num_i=slot_num)

    async def error(self, car, bits, source="err_sched_i"):
        self.model.set_error(car, bits)
        await self.event(**{source: bits << (5 * car)})

    async def pop(self, car):
        self.model.ring_pop(car)
        await self.event(ring_pop_i=1 << car)

    async def flush(self, car):
        self.model.ring_flush(car)
        await self.event(ring_flush_i=1 << car)


class Direct:
    """Cycle-exact AXI4-Lite driving for the cases where requests must meet in one cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.b_seen = []
        self.r_seen = []
        self.b_taken = 0
        self.r_taken = 0
        dut.s_axil_bready.value = 1
        dut.s_axil_rready.value = 1
        cocotb.start_soon(self.collect())

    async def collect(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if int(dut.s_axil_bvalid.value) and int(dut.s_axil_bready.value):
                self.b_seen.append(int(dut.s_axil_bresp.value))
            if int(dut.s_axil_rvalid.value) and int(dut.s_axil_rready.value):
                self.r_seen.append((int(dut.s_axil_rdata.value), int(dut.s_axil_rresp.value)))

    async def issue(self, write=None, read=None):
        """Raises the given channels in this cycle; returns once every one was accepted."""
        dut = self.dut
        if write is not None:
            addr, data, strb = write
            dut.s_axil_awvalid.value = 1
            dut.s_axil_awaddr.value = addr
            dut.s_axil_wvalid.value = 1
            dut.s_axil_wdata.value = data
            dut.s_axil_wstrb.value = strb
        if read is not None:
            dut.s_axil_arvalid.value = 1
            dut.s_axil_araddr.value = read
        pending = {"aw": write is not None, "w": write is not None, "ar": read is not None}
        while any(pending.values()):
            await ReadOnly()
            accepted = {"aw": int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value),
                        "w": int(dut.s_axil_wvalid.value) and int(dut.s_axil_wready.value),
                        "ar": int(dut.s_axil_arvalid.value) and int(dut.s_axil_arready.value)}
            await RisingEdge(dut.clk_i)
            for channel, taken in accepted.items():
                if taken and pending[channel]:
                    pending[channel] = False
                    getattr(dut, f"s_axil_{channel}valid").value = 0

    async def responses(self, writes=0, reads=0, limit=50):
        for _ in range(limit):
            if (len(self.b_seen) >= self.b_taken + writes and len(self.r_seen) >= self.r_taken + reads):
                b_new = self.b_seen[self.b_taken:self.b_taken + writes]
                r_new = self.r_seen[self.r_taken:self.r_taken + reads]
                self.b_taken += writes
                self.r_taken += reads
                return b_new, r_new
            await RisingEdge(self.dut.clk_i)
        raise AssertionError("cycle watchdog: no AXI4-Lite response")


def carrier_addr(car, offset):
    return rm.block_base(car) + offset


@cocotb.test()
async def test_reset_values(dut):
    """Every mapped register after reset, with STATUS inputs at their idle levels."""
    env = Env(dut)
    await env.start()
    await env.check_all("reset")
    data, resp = await env.read(rm.ID)
    assert (data, resp) == (0x425A0100, rm.OKAY)
    for car in range(env.carriers):
        data, _ = await env.read(carrier_addr(car, rm.STATUS))
        assert data == 0x22, f"car {car} STATUS 0x{data:x}"
    dut._log.info("%d mapped registers checked in a %d-carrier build", len(env.model.mapped_addresses()),
                  env.carriers)


@cocotb.test()
async def test_access_types(dut):
    """RW, RO, WO, W1C and RWE registers and unmapped addresses, all with full strobes."""
    env = Env(dut)
    await env.start()
    rng = random.Random(3)
    for car in range(env.carriers):
        for offset in rm.RW_REGS:
            if offset == rm.CTRL:
                continue
            await env.check_write(carrier_addr(car, offset), rng.getrandbits(32))
        for offset in rm.RO_REGS:
            await env.check_write(carrier_addr(car, offset), rng.getrandbits(32))
        for word in range(32):
            await env.check_write(carrier_addr(car, rm.RING + 4 * word), rng.getrandbits(32))
        for slot in range(2):
            for word in range(rm.JOB_WORDS):
                await env.check_write(carrier_addr(car, rm.JOB + 0x40 * slot + 4 * word), 0xFFFFFFFF)
        await env.check_write(carrier_addr(car, rm.WIN_COMMIT), 0)
        await env.check_write(carrier_addr(car, rm.CTRL), 0xFFFFFFFF)
    for addr in (rm.ID, rm.BUILD, rm.TIME):
        await env.check_write(addr, 0xFFFFFFFF)
    await env.check_write(rm.IRQ_ENABLE, 0xFFFFFFFF)
    await env.check_write(rm.IRQ_STATUS, 0xFFFFFFFF)
    await env.check_all("after writes")

    unmapped = [0x00C, 0x018, 0x01C, 0x100, 0x1FC, carrier_addr(env.carriers, 0),
                carrier_addr(env.carriers, 0x80), 0xFFFC, 0x8000]
    for car in range(env.carriers):
        unmapped += [carrier_addr(car, offset) for offset in (0x01C, 0x05C, 0x060, 0x07C, 0x11C, 0x13C,
                                                               0x15C, 0x17C, 0x180, 0x1FC)]
    for addr in unmapped:
        assert env.model.decode(addr) is None
        data, resp = await env.read(addr)
        assert (data, resp) == (0, rm.SLVERR), f"unmapped read 0x{addr:04x}: 0x{data:x} resp {resp}"
        resp = await env.write(addr, 0xFFFFFFFF)
        assert resp == rm.SLVERR, f"unmapped write 0x{addr:04x}: resp {resp}"
    await env.check_all("after unmapped writes")

    # TIME is sampled between the request and the answer of a read
    await RisingEdge(dut.clk_i)
    await ReadOnly()
    before = int(dut.time_o.value)
    data, _ = await env.read(rm.TIME)
    await ReadOnly()
    after = int(dut.time_o.value)
    assert before <= data <= after, f"TIME {data} outside [{before}, {after}]"
    await RisingEdge(dut.clk_i)
    await ReadOnly()
    assert int(dut.time_o.value) == after + 1


@cocotb.test()
async def test_wstrb(dut):
    """Byte strobes on read-write registers, ring entries and the IRQ registers."""
    env = Env(dut)
    await env.start()
    rng = random.Random(7)
    contiguous = [strb for strb in range(1, 16) if (strb + (strb & -strb)) & strb == 0]
    for car in range(env.carriers):
        for _ in range(60):
            offset = rng.choice(list(rm.RW_REGS) + [rm.RING + 4 * word for word in range(32)])
            await env.check_write(carrier_addr(car, offset), rng.getrandbits(32), rng.choice(contiguous))
        await env.check_write(carrier_addr(car, rm.CTRL), 0x1, 0x2)
        await env.check_write(carrier_addr(car, rm.CTRL), 0x1, 0x1)
    await env.check_write(rm.IRQ_ENABLE, 0x00FFFF, 0x2)
    await env.check_all("contiguous strobes")


@cocotb.test()
async def test_wstrb_sparse(dut):
    """Sparse and empty strobes, driven cycle by cycle because the bus driver strobes whole runs."""
    env = Env(dut)
    await env.start(use_master=False)
    rng = random.Random(8)
    direct = Direct(dut)
    for car in range(env.carriers):
        for strb in (0x0, 0x5, 0xA, 0x9, 0x6):
            offset = rng.choice([rm.BANK0_LO, rm.SHARES, rm.SIGMA2, rm.RING + 0x18, rm.WIN_BASE])
            data = rng.getrandbits(32)
            expected_resp, _ = env.model.write(carrier_addr(car, offset), data, strb)
            await direct.issue(write=(carrier_addr(car, offset), data, strb))
            b_seen, _ = await direct.responses(writes=1)
            assert b_seen == [expected_resp]
        # a tail write without byte 0 is not a command
        env.model.write(carrier_addr(car, rm.RING_TAIL), 0x1, 0xE)
        await direct.issue(write=(carrier_addr(car, rm.RING_TAIL), 0x1, 0xE))
        await direct.responses(writes=1)
    env.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk_i, dut.rst_ni,
                             reset_active_level=False)
    await env.check_all("sparse strobes")


@cocotb.test()
async def test_ring_rules(dut):
    """Ownership of ring entries, the tail rule, pops and flushes, and the ring error."""
    env = Env(dut)
    await env.start()
    rng = random.Random(13)
    for car in range(env.carriers):
        base = carrier_addr(car, 0)
        # fill all four entries, publishing them one by one
        for step in range(4):
            entry = step
            for word in range(8):
                await env.check_write(base + rm.RING + 0x20 * entry + 4 * word, rng.getrandbits(32))
            await env.check_write(base + rm.RING_TAIL, step + 1)
            await env.check_outputs(f"publish {step}")
        # the ring is full: every entry is owned, so writes are refused with the ring error
        await env.check_write(base + rm.RING + 0x24, 0x12345678)
        assert env.model.car[car].error & rm.ERR_RING
        await env.check_all("owned entry write")
        await env.check_write(base + rm.ERROR, rm.ERR_RING)
        await env.check_write(rm.IRQ_STATUS, 0xFFFFFF)
        # tail beyond four ahead of head, and backwards
        for bad_tail in (5, 3, 0):
            await env.check_write(base + rm.RING_TAIL, bad_tail)
            assert env.model.car[car].error & rm.ERR_RING
            await env.check_write(base + rm.ERROR, rm.ERR_RING)
        await env.check_all("bad tails")
        # pop two, refill the freed entries and wrap the pointers
        await env.pop(car)
        await env.pop(car)
        await env.check_outputs("after pops")
        for entry in (0, 1):
            await env.check_write(base + rm.RING + 0x20 * entry + 0x1C, 0xA0 + entry)
        await env.check_write(base + rm.RING_TAIL, 6)
        await env.check_all("wrapped")
        for _ in range(4):
            await env.pop(car)
            await env.check_outputs("draining")
        # a tail that stays put is accepted, and a flush drops the rest
        await env.check_write(base + rm.RING_TAIL, 6)
        await env.check_write(base + rm.RING_TAIL, 0)
        await env.flush(car)
        await env.check_all("flushed")
        assert env.model.car[car].head == env.model.car[car].tail == 0


def owned_entries(head, tail):
    """Entries in [head, tail) modulo the ring depth, walked one by one from head."""
    return {(head + step) % rm.RING_DEPTH for step in range((tail - head) % 8)}


@cocotb.test()
async def test_ring_ownership_wrap(dut):
    """A write to every entry for every head and every legal tail, the owned range wrapping or not."""
    env = Env(dut)
    await env.start()
    model = env.model
    failures = []
    for car in range(env.carriers):
        base = carrier_addr(car, 0)
        state = model.car[car]
        irq_error = 1 << (16 + car)
        serial = 0
        for head in range(8):
            # pop until the ring is empty at this head
            while state.head != head or state.tail != state.head:
                if state.tail == state.head:
                    await env.check_write(base + rm.RING_TAIL, (state.tail + 1) % 8)
                await env.pop(car)
            for count in range(rm.RING_DEPTH + 1):
                tail = (head + count) % 8
                await env.check_write(base + rm.RING_TAIL, tail)
                assert state.tail == tail and not state.error, f"car {car} tail {tail} refused"
                owned = owned_entries(head, tail)
                for entry in range(rm.RING_DEPTH):
                    word = (entry + count) % 8
                    addr = base + rm.RING + 0x20 * entry + 4 * word
                    old, _ = await env.read(addr)
                    # the low byte counts the writes, so that an 8-bit upper address word still changes
                    serial += 1
                    data = 0xA5000000 | (head << 20) | (tail << 16) | (entry << 12) | (word << 8) | serial
                    assert data & rm.RING_WORD_MASKS[word] != old, "write would not change the entry"
                    resp = await env.write(addr, data)
                    model.write(addr, data)
                    seen, _ = await env.read(addr)
                    error, _ = await env.read(base + rm.ERROR)
                    irq_status, _ = await env.read(rm.IRQ_STATUS)
                    expected = old if entry in owned else data & rm.RING_WORD_MASKS[word]
                    expected_error = rm.ERR_RING if entry in owned else 0
                    expected_irq = irq_error if entry in owned else 0
                    if (resp, seen, error, irq_status & irq_error) != (rm.OKAY, expected, expected_error,
                                                                       expected_irq):
                        failures.append(f"car {car} head {head} tail {tail} entry {entry} word {word}: "
                                        f"owned {entry in owned}, entry 0x{seen:08x} (expected "
                                        f"0x{expected:08x}), ERROR 0x{error:x} (expected "
                                        f"0x{expected_error:x}), IRQ_STATUS error "
                                        f"{int(bool(irq_status & irq_error))}, resp {resp}")
                    assert model.car[car].owned(entry) == (entry in owned), "model ownership"
                    if error:
                        await env.check_write(base + rm.ERROR, error)
                        state.error = 0
                    if irq_status:
                        await env.write(rm.IRQ_STATUS, irq_status)
                    model.irq_status = 0
                # the ring head output follows the model only while every write went as specified
                if not failures:
                    await env.check_outputs(f"car {car} head {head} tail {tail}")
    for line in failures[:12]:
        dut._log.error(line)
    assert not failures, f"{len(failures)} of {env.carriers * 8 * 5 * 4} entry writes wrong, first: {failures[0]}"


@cocotb.test()
async def test_window_commit(dut):
    """The shadow window becomes current only on WIN_COMMIT, with one pulse."""
    env = Env(dut)
    await env.start()
    rng = random.Random(17)
    for car in range(env.carriers):
        base = carrier_addr(car, 0)
        old = env.model.cfg(car)
        await env.check_write(base + rm.WIN_BASE, rng.getrandbits(28))
        await env.check_write(base + rm.WIN_LIMIT, rng.getrandbits(28))
        await env.check_all("shadow written")
        assert env.model.cfg(car)["win_base"] == old["win_base"]
        # no command without bit 0 or without byte 0
        await env.check_write(base + rm.WIN_COMMIT, 0xFFFFFFFE)
        await env.check_write(base + rm.WIN_COMMIT, 0x00000101, 0x2)
        assert env.commit_pulses[car] == 0
        await env.check_write(base + rm.WIN_COMMIT, 0x1)
        await env.check_all("committed")
        assert env.commit_pulses[car] == 1
        # the pulse cycle still shows the window before the commit
        assert env.commit_windows[-1] == (car, old["win_base"], old["win_limit"])
    assert sum(env.commit_pulses) == env.carriers
    assert not env.commit_errors, f"window after a commit pulse: {env.commit_errors}"


@cocotb.test()
async def test_job_records(dut):
    """Job slot records, COMMIT and STATUS.stale from job_take, result and job_end events."""
    env = Env(dut)
    await env.start()
    rng = random.Random(19)
    for car in range(env.carriers):
        await env.job_take(car, 0, 0xC0DE0000 + car)
        await env.job_take(car, 1, 0xBEEF0000 + car)
        nsub = rng.randrange(40, 70)
        subs = list(range(nsub))
        rng.shuffle(subs)
        for sub in subs:
            result = rng.choice([rm.RES_WEIGHTS] * 6 + [rm.RES_SINGULAR])
            await env.result(car, 0, sub, result, CAUSE_NONE)
        await env.check_all("job 0 results")
        await env.job_end(car, 0, 1, CAUSE_NONE, 0x1234 + car)
        await env.check_all("job 0 committed")
        # the second job is aborted by a deadline after a few results
        for sub in (5, 3, 9):
            await env.result(car, 1, sub, rm.RES_WEIGHTS, CAUSE_NONE)
        for sub in (0, 1, 2, 4, 6, 7, 8):
            await env.result(car, 1, sub, rm.RES_STALE, CAUSE_DEADLINE)
        await env.job_end(car, 1, 0, CAUSE_DEADLINE, 0x7777)
        await env.check_all("job 1 stale")
        # a new take clears only its own slot
        await env.job_take(car, 0, 0x55AA55AA)
        await env.result(car, 0, 68, rm.RES_STALE, CAUSE_WINDOW)
        await env.job_end(car, 0, 0, CAUSE_WINDOW, 1)
        await env.check_all("job 2 stale")
        await env.job_take(car, 1, 0x11112222)
        await env.result(car, 1, 64, rm.RES_WEIGHTS, CAUSE_NONE)
        await env.job_end(car, 1, 1, CAUSE_NONE, 0xFFFF)
        await env.check_all("job 3 committed")
        assert env.model.car[car].stale == 0


@cocotb.test()
async def test_errors_and_irq(dut):
    """Sticky ERROR bits from every source, W1C, the interrupt enable and irq_o."""
    env = Env(dut)
    await env.start()
    rng = random.Random(23)
    sources = ("err_sched_i", "err_fetch_i", "err_wr_i")
    for car in range(env.carriers):
        for bit in range(5):
            await env.error(car, 1 << bit, rng.choice(sources))
            await env.check_outputs("error event")
        await env.check_all("errors set")
    await env.check_write(rm.IRQ_ENABLE, 0xFFFFFF)
    await env.check_outputs("irq enabled")
    assert int(dut.irq_o.value) == 1
    # clearing IRQ_STATUS drops irq_o while ERROR stays set
    await env.check_write(rm.IRQ_STATUS, 0xFFFFFF)
    await env.check_outputs("irq cleared")
    assert int(dut.irq_o.value) == 0
    # an event on a bit that is still set raises no new error interrupt
    await env.error(0, rm.ERR_BUS)
    await env.check_outputs("repeat error")
    assert int(dut.irq_o.value) == 0
    for car in range(env.carriers):
        await env.check_write(carrier_addr(car, rm.ERROR), 0x0A, 0x1)
        await env.check_write(carrier_addr(car, rm.ERROR), 0xFF, 0x2)
        await env.check_all("partial W1C")
        await env.check_write(carrier_addr(car, rm.ERROR), 0xFF)
    await env.error(env.carriers - 1, rm.ERR_WINDOW | rm.ERR_DEADLINE, "err_wr_i")
    await env.check_outputs("new error")
    assert int(dut.irq_o.value) == 1
    # masked interrupts and the commit and stale groups
    await env.check_write(rm.IRQ_ENABLE, 0x00FF00)
    await env.check_outputs("masked")
    await env.job_take(0, 0, 9)
    await env.job_end(0, 0, 0, CAUSE_BUS, 3)
    await env.check_outputs("stale irq")
    assert int(dut.irq_o.value) == 1
    await env.check_write(rm.IRQ_STATUS, 0x000100)
    await env.check_write(rm.IRQ_ENABLE, 0x0000FF)
    await env.job_take(0, 1, 10)
    await env.job_end(0, 1, 1, CAUSE_NONE, 4)
    await env.check_all("commit irq")
    assert int(dut.irq_o.value) == 1

    # IRQ_STATUS and irq_o follow an event in the very next cycle
    await env.check_write(rm.IRQ_ENABLE, 0xFFFFFF)
    await env.check_write(rm.IRQ_STATUS, 0xFFFFFF)
    await env.check_write(carrier_addr(0, rm.ERROR), 0x1F)
    for event in ("error", "stale", "commit"):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        assert int(dut.irq_o.value) == 0
        await RisingEdge(dut.clk_i)
        if event == "error":
            await env.error(0, rm.ERR_REJECTED)
        else:
            await env.job_end(0, 1, int(event == "commit"), CAUSE_DISABLE, 5)
        await ReadOnly()
        assert int(dut.irq_o.value) == 1, f"irq_o not high in the cycle after the {event} event"
        await RisingEdge(dut.clk_i)
        await env.check_write(rm.IRQ_STATUS, 0xFFFFFF)
    await env.check_all("irq timing")


@cocotb.test()
async def test_first_cycle_access(dut):
    """No ready in reset; a write and a read raised in the first cycle after reset are served."""
    env = Env(dut)
    cocotb.start_soon(Clock(dut.clk_i, 2.5, unit="ns").start())
    dut.rst_ni.value = 0
    for name in EVENT_INPUTS + AXI_INPUTS:
        getattr(dut, name).value = 0
    dut.status_idle_i.value = (1 << env.carriers) - 1
    dut.fetch_quiet_i.value = (1 << env.carriers) - 1
    dut.wr_quiet_i.value = (1 << env.carriers) - 1
    dut.status_enabled_i.value = 0
    dut.status_busy_i.value = 0
    dut.commit_pending_i.value = 0
    dut.bank_sel_i.value = 0
    addr = carrier_addr(0, rm.NUM_SUB)
    dut.s_axil_awvalid.value = 1
    dut.s_axil_awaddr.value = addr
    dut.s_axil_wvalid.value = 1
    dut.s_axil_wdata.value = 0x45
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_arvalid.value = 1
    dut.s_axil_araddr.value = rm.TIME
    dut.s_axil_bready.value = 1
    dut.s_axil_rready.value = 1
    for _ in range(4):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        for name in ("s_axil_awready", "s_axil_wready", "s_axil_arready", "s_axil_bvalid",
                     "s_axil_rvalid", "irq_o", "ring_valid_o", "win_commit_o"):
            assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await ReadOnly()
    assert int(dut.s_axil_awready.value) and int(dut.s_axil_wready.value) and int(dut.s_axil_arready.value)
    await RisingEdge(dut.clk_i)
    dut.s_axil_awvalid.value = 0
    dut.s_axil_wvalid.value = 0
    dut.s_axil_arvalid.value = 0
    direct = Direct(dut)
    b_seen, r_seen = await direct.responses(writes=1, reads=1)
    assert b_seen == [rm.OKAY]
    time_value, resp = r_seen[0]
    assert resp == rm.OKAY and 0 <= time_value <= 3, f"TIME {time_value} right after reset"
    env.model.reset()
    env.model.write(addr, 0x45)
    env.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk_i, dut.rst_ni,
                             reset_active_level=False)
    await env.check_all("first cycle")


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A reset while writes, reads and events are in flight returns every register to reset."""
    env = Env(dut)
    await env.start(use_master=False)
    direct = Direct(dut)
    rng = random.Random(29)
    # set up state worth losing
    for car in range(env.carriers):
        await direct.issue(write=(carrier_addr(car, rm.RING), 0xDEAD, 0xF))
        await direct.issue(write=(carrier_addr(car, rm.RING_TAIL), 1, 0xF))
        await direct.issue(write=(carrier_addr(car, rm.SHARES), rng.getrandbits(16), 0xF))
        await direct.issue(write=(carrier_addr(car, rm.WIN_BASE), 5, 0xF))
        await direct.issue(write=(carrier_addr(car, rm.WIN_COMMIT), 1, 0xF))
    await direct.issue(write=(rm.IRQ_ENABLE, 0xFFFFFF, 0xF))
    await env.event(err_sched_i=(1 << (5 * env.carriers)) - 1, job_take_valid_i=1, job_take_tag_i=7)
    await RisingEdge(dut.clk_i)
    await ReadOnly()
    assert int(dut.irq_o.value) == 1
    assert int(dut.ring_valid_o.value) == (1 << env.carriers) - 1
    # stop the channels mid-transfer, with B and R held back
    await RisingEdge(dut.clk_i)
    dut.s_axil_bready.value = 0
    dut.s_axil_rready.value = 0
    dut.s_axil_awvalid.value = 1
    dut.s_axil_awaddr.value = carrier_addr(0, rm.THRESH1)
    dut.s_axil_wvalid.value = 1
    dut.s_axil_wdata.value = 0x1FFFF
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_arvalid.value = 1
    dut.s_axil_araddr.value = rm.ID
    for _ in range(3):
        await RisingEdge(dut.clk_i)
    await ReadOnly()
    assert int(dut.s_axil_bvalid.value) == 1 and int(dut.s_axil_rvalid.value) == 1
    await Timer(1, unit="ns")
    dut.rst_ni.value = 0
    await Timer(100, unit="ps")
    for name in ("s_axil_awready", "s_axil_wready", "s_axil_arready", "s_axil_bvalid", "s_axil_rvalid",
                 "irq_o", "ring_valid_o", "win_commit_o"):
        assert int(getattr(dut, name).value) == 0, f"{name} high right after reset"
    for name in ("s_axil_awvalid", "s_axil_wvalid", "s_axil_arvalid"):
        getattr(dut, name).value = 0
    dut.s_axil_bready.value = 1
    dut.s_axil_rready.value = 1
    await env.reset()
    env.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk_i, dut.rst_ni,
                             reset_active_level=False)
    await env.check_all("after reset")
    await env.check_write(carrier_addr(0, rm.THRESH2), 0x12345)
    await env.check_all("traffic after reset")


@cocotb.test()
async def test_requests_that_meet(dut):
    """Read with write, W1C with a hardware set, tail write with a pop, entry write with a pop."""
    env = Env(dut)
    await env.start(use_master=False)
    direct = Direct(dut)
    model = env.model
    car = env.carriers - 1
    base = carrier_addr(car, 0)

    # a read and a write of one register in the same cycle: the read returns the old value
    model.write(base + rm.THRESH3, 0x00123)
    await direct.issue(write=(base + rm.THRESH3, 0x00123, 0xF))
    await direct.responses(writes=1)
    await direct.issue(write=(base + rm.THRESH3, 0x1ABCD, 0xF), read=base + rm.THRESH3)
    _, r_seen = await direct.responses(writes=1, reads=1)
    assert r_seen == [(0x00123, rm.OKAY)], f"read during write gave {r_seen}"
    model.write(base + rm.THRESH3, 0x1ABCD)

    # The write is applied in the cycle after its AW and W are accepted. A hardware set one
    # cycle earlier is cleared by the W1C, one in the same cycle stays set.
    for offset_cycles, stays in ((0, False), (1, True), (2, True)):
        model.set_error(car, rm.ERR_BUS)
        await env.event(err_fetch_i=rm.ERR_BUS << (5 * car))
        await direct.issue(write=(base + rm.ERROR, rm.ERR_BUS, 0xF))
        for _ in range(offset_cycles - 1):
            await RisingEdge(dut.clk_i)
        if offset_cycles:
            await env.event(err_fetch_i=rm.ERR_BUS << (5 * car))
        await direct.responses(writes=1)
        await direct.issue(read=base + rm.ERROR)
        _, r_seen = await direct.responses(reads=1)
        assert bool(r_seen[0][0] & rm.ERR_BUS) == stays, f"offset {offset_cycles}: ERROR {r_seen}"
        await direct.issue(write=(base + rm.ERROR, 0x1F, 0xF))
        await direct.responses(writes=1)
    model.car[car].error = 0

    # fill the ring, then write a tail of 5 in the cycle of a pop: checked against the old head
    for entry in range(4):
        model.write(base + rm.RING + 0x20 * entry, 0x100 + entry)
        await direct.issue(write=(base + rm.RING + 0x20 * entry, 0x100 + entry, 0xF))
        await direct.responses(writes=1)
    model.write(base + rm.RING_TAIL, 4)
    await direct.issue(write=(base + rm.RING_TAIL, 4, 0xF))
    await direct.responses(writes=1)
    await direct.issue(write=(base + rm.RING_TAIL, 5, 0xF))
    await env.event(ring_pop_i=1 << car)
    await direct.responses(writes=1)
    model.ring_pop(car)
    model.set_error(car, rm.ERR_RING)

    # a write to the entry at head in the cycle of its pop is refused
    await direct.issue(write=(base + rm.RING + 0x20 * 1, 0xBAD, 0xF))
    await env.event(ring_pop_i=1 << car)
    await direct.responses(writes=1)
    model.ring_pop(car)
    model.set_error(car, rm.ERR_RING)

    # WIN_COMMIT in the cycle of an intake: cfg_o still shows the old window in that cycle
    model.write(base + rm.WIN_BASE, 0x77)
    await direct.issue(write=(base + rm.WIN_BASE, 0x77, 0xF))
    await direct.responses(writes=1)
    await direct.issue(write=(base + rm.WIN_COMMIT, 1, 0xF))
    await direct.responses(writes=1)
    model.write(base + rm.WIN_COMMIT, 1)
    assert env.commit_windows[-1] == (car, 0, 0)

    # a flush in the cycle of a tail write moves head to the old tail, so the new entry is kept
    state = model.car[car]
    free_entry = state.tail % rm.RING_DEPTH
    model.write(base + rm.RING + 0x20 * free_entry + 0x1C, 0x5EED)
    await direct.issue(write=(base + rm.RING + 0x20 * free_entry + 0x1C, 0x5EED, 0xF))
    await direct.responses(writes=1)
    old_tail = state.tail
    new_tail = (old_tail + 1) % 8
    model.write(base + rm.RING_TAIL, new_tail)
    state.head = old_tail
    await direct.issue(write=(base + rm.RING_TAIL, new_tail, 0xF))
    await env.event(ring_flush_i=1 << car)
    await direct.responses(writes=1)
    assert model.ring_head(car)["tag"] == 0x5EED

    env.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk_i, dut.rst_ni,
                             reset_active_level=False)
    await env.check_all("after meets")


async def cycles_to_change(dut, signal, width, car, limit=8):
    """Rising edges from now until the field differs from its value at the start."""
    await ReadOnly()
    start = field(dut, signal, width, car)
    for count in range(1, limit + 1):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        if field(dut, signal, width, car) != start:
            break
    else:
        count = None
    await Timer(1, "ps")
    return count


@cocotb.test()
async def test_commit_cycle(dut):
    """WIN_COMMIT applies a cycle after a RW register write, with STATUS not quiescent on its pulse."""
    env = Env(dut)
    await env.start(use_master=False)
    direct = Direct(dut)
    car = 0
    base = carrier_addr(car, 0)
    model = env.model
    model.write(base + rm.WIN_BASE, 0x123)
    await direct.issue(write=(base + rm.WIN_BASE, 0x123, 0xF))
    await direct.responses(writes=1)

    model.write(base + rm.NUM_SUB, 9)
    await direct.issue(write=(base + rm.NUM_SUB, 9, 0xF))
    register_delay = await cycles_to_change(dut, "cfg_nsub_o", 7, car)
    await direct.responses(writes=1)

    pulses = env.commit_pulses[car]
    model.write(base + rm.WIN_COMMIT, 1)
    await direct.issue(write=(base + rm.WIN_COMMIT, 1, 0xF))
    window_delay = await cycles_to_change(dut, "cfg_win_base_o", 28, car)
    await direct.responses(writes=1)
    assert register_delay is not None and window_delay == register_delay + 1, \
        f"NUM_SUB reached cfg after {register_delay} edges, the window after {window_delay}"
    assert env.commit_pulses[car] == pulses + 1
    assert env.commit_windows[-1] == (car, 0, 0), "the pulse cycle shows the window before the commit"

    # a read taken with the write samples STATUS in its cycle, one a cycle later on the pulse
    for lag, quiescent in ((0, True), (1, False), (2, True)):
        model.write(base + rm.WIN_COMMIT, 1)
        await direct.issue(write=(base + rm.WIN_COMMIT, 1, 0xF), read=base + rm.STATUS if lag == 0 else None)
        for _ in range(lag - 1):
            await RisingEdge(dut.clk_i)
        if lag:
            await direct.issue(read=base + rm.STATUS)
        _, r_seen = await direct.responses(writes=1, reads=1)
        assert bool(r_seen[0][0] & (1 << 5)) == quiescent, \
            f"STATUS {r_seen[0][0]:#x} read {lag} cycles after the WIN_COMMIT transfer"
    assert not env.commit_errors, f"window after a commit pulse: {env.commit_errors}"


@cocotb.test()
async def test_channel_order_and_stalls(dut):
    """AW before W, W before AW, and B and R held back by the manager."""
    env = Env(dut)
    await env.start(use_master=False)
    direct = Direct(dut)
    rng = random.Random(31)
    for trial in range(24):
        car = rng.randrange(env.carriers)
        offset = rng.choice([rm.SHARES, rm.THRESH1, rm.SIGMA2, rm.BANK1_LO, rm.RING + 0x10])
        addr, data = carrier_addr(car, offset), rng.getrandbits(32)
        gap = rng.randrange(0, 5)
        first, second = ("aw", "w") if trial % 2 else ("w", "aw")
        expected_resp, _ = env.model.write(addr, data)
        dut.s_axil_bready.value = 0
        dut.s_axil_rready.value = 0
        payload = {"aw": {"s_axil_awaddr": addr}, "w": {"s_axil_wdata": data, "s_axil_wstrb": 0xF}}
        for channel in (first, second):
            for name, value in payload[channel].items():
                getattr(dut, name).value = value
            getattr(dut, f"s_axil_{channel}valid").value = 1
            while True:
                await ReadOnly()
                taken = int(getattr(dut, f"s_axil_{channel}ready").value)
                if channel == second:
                    assert int(dut.s_axil_bvalid.value) == 0, "B before both AW and W"
                await RisingEdge(dut.clk_i)
                if taken:
                    break
            getattr(dut, f"s_axil_{channel}valid").value = 0
            for _ in range(gap if channel == first else 0):
                await ReadOnly()
                assert int(dut.s_axil_bvalid.value) == 0, "B before both AW and W"
                await RisingEdge(dut.clk_i)
        # read back the same register while B is still held
        dut.s_axil_arvalid.value = 1
        dut.s_axil_araddr.value = addr
        await RisingEdge(dut.clk_i)
        dut.s_axil_arvalid.value = 0
        stall = rng.randrange(1, 6)
        for _ in range(stall):
            await ReadOnly()
            assert int(dut.s_axil_bvalid.value) == 1 and int(dut.s_axil_bresp.value) == expected_resp
            await RisingEdge(dut.clk_i)
        dut.s_axil_bready.value = 1
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        assert int(dut.s_axil_rvalid.value) == 1
        assert int(dut.s_axil_rdata.value) == env.model.read(addr)[0]
        await RisingEdge(dut.clk_i)
        dut.s_axil_rready.value = 1
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        assert int(dut.s_axil_rvalid.value) == 0 and int(dut.s_axil_bvalid.value) == 0
        await RisingEdge(dut.clk_i)
    env.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk_i, dut.rst_ni,
                             reset_active_level=False)
    await env.check_all("after stalls")


@cocotb.test()
async def test_time_count(dut):
    """TIME equals the cycles since reset in every cycle, across the carry into its upper half."""
    env = Env(dut)
    await env.start(use_master=False)
    half = 1 << 16
    read_first, read_last, stop = half - 24, half + 24, half + 64
    dut.s_axil_araddr.value = rm.TIME
    dut.s_axil_rready.value = 1
    edges = 1  # rising edges since the reset release
    accepted = []
    reads = []
    handshake = False
    while edges < stop:
        if edges == read_first:
            dut.s_axil_arvalid.value = 1
        elif edges > read_last and handshake:
            dut.s_axil_arvalid.value = 0
        await ReadOnly()
        assert int(dut.time_o.value) == edges, f"time_o {int(dut.time_o.value):#x} after {edges:#x} cycles"
        handshake = bool(int(dut.s_axil_arvalid.value) and int(dut.s_axil_arready.value))
        if handshake:
            accepted.append(edges + 1)
        if int(dut.s_axil_rvalid.value):
            data, first = int(dut.s_axil_rdata.value), accepted.pop(0)
            assert int(dut.s_axil_rresp.value) == rm.OKAY
            assert first <= data < edges, f"TIME read {data:#x} outside [{first:#x}, {edges:#x})"
            reads.append(data)
        await RisingEdge(dut.clk_i)
        edges += 1
    assert not accepted and int(dut.s_axil_arvalid.value) == 0
    assert any(data < half for data in reads) and any(data >= half for data in reads), "no read across the carry"
    assert all(b > a for a, b in zip(reads, reads[1:])), f"TIME reads out of order: {reads}"
