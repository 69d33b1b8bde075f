OKAY = 0
SLVERR = 2

ID_VALUE = 0x425A0100
NSUB_MAX = 69
RING_DEPTH = 4

# global offsets
ID, BUILD, TIME, IRQ_STATUS, IRQ_ENABLE = 0x000, 0x004, 0x008, 0x010, 0x014

# per-carrier offsets
CTRL, STATUS, ERROR, COMMIT = 0x000, 0x004, 0x008, 0x00C
WIN_BASE, WIN_LIMIT, WIN_COMMIT = 0x010, 0x014, 0x018
BANK0_LO, BANK0_HI, BANK1_LO, BANK1_HI = 0x020, 0x024, 0x028, 0x02C
NUM_SUB, SHARES, THRESH1, THRESH2, THRESH3 = 0x030, 0x034, 0x038, 0x03C, 0x040
SIGMA2, TARGET, RING_HEAD, RING_TAIL = 0x044, 0x048, 0x04C, 0x050
WIN_CUR_BASE, WIN_CUR_LIM = 0x054, 0x058
RING, JOB = 0x080, 0x100

# read-write registers: offset -> (mask, reset)
RW_REGS = {
    CTRL: (0x1, 0),
    WIN_BASE: (0x0FFFFFFF, 0),
    WIN_LIMIT: (0x0FFFFFFF, 0),
    BANK0_LO: (0xFFFFFFFF, 0),
    BANK0_HI: (0xFF, 0),
    BANK1_LO: (0xFFFFFFFF, 0),
    BANK1_HI: (0xFF, 0),
    NUM_SUB: (0x7F, 1),
    SHARES: (0xFFFF, 0x0101),
    THRESH1: (0x1FFFF, 0),
    THRESH2: (0x1FFFF, 0),
    THRESH3: (0x1FFFF, 0),
    SIGMA2: (0xFFFFFF, 0),
    TARGET: (0xFFFFFF, 0x1),
}
RO_REGS = (STATUS, COMMIT, RING_HEAD, WIN_CUR_BASE, WIN_CUR_LIM)
RING_WORD_MASKS = (0xFFFFFFFF, 0xFF, 0xFFFFFFFF, 0xFF, 0xFFFFFFFF, 0xFF, 0xFFFFFFFF, 0xFFFFFFFF)
JOB_WORDS = 7

ERR_REJECTED, ERR_WINDOW, ERR_BUS, ERR_RING, ERR_DEADLINE = 1, 2, 4, 8, 16
RES_NONE, RES_WEIGHTS, RES_SINGULAR, RES_STALE = 0, 1, 2, 3
JOB_FREE, JOB_RUNNING, JOB_COMMITTED, JOB_STALE = 0, 1, 2, 3


def block_base(car):
    return 0x200 + 0x200 * car


def strobe_mask(strb):
    return sum(0xFF << (8 * byte) for byte in range(4) if (strb >> byte) & 1)


class JobRecord:
    def __init__(self):
        self.state = JOB_FREE
        self.cause = 0
        self.first_fail = None
        self.tag = 0
        self.results = [RES_NONE] * NSUB_MAX

    def words(self):
        count = sum(1 for result in self.results if result != RES_NONE)
        first = self.first_fail if self.first_fail is not None else 0
        summary = self.state | (self.cause << 2) | (first << 8) | (count << 16)
        packed = 0
        for sub, result in enumerate(self.results):
            packed |= result << (2 * sub)
        results = [(packed >> (32 * word)) & 0xFFFFFFFF for word in range(5)]
        return [summary, self.tag] + results


class Carrier:
    def __init__(self):
        self.regs = {offset: reset for offset, (_, reset) in RW_REGS.items()}
        self.win_cur = [0, 0]
        self.head = 0
        self.tail = 0
        self.ring = [[0] * 8 for _ in range(RING_DEPTH)]
        self.error = 0
        self.stale = 0
        self.commit = 0
        self.jobs = [JobRecord(), JobRecord()]
        # inputs seen through STATUS
        self.enabled = 0
        self.idle = 1
        self.busy = 0
        self.commit_pending = 0
        self.bank = 0
        self.quiet = 1

    def owned(self, entry):
        return (entry - self.head) % RING_DEPTH < (self.tail - self.head) % 8

    def status(self):
        return (self.enabled | (self.idle << 1) | (self.busy << 2) | (self.commit_pending << 3)
                | (self.bank << 4) | (self.quiet << 5) | (self.stale << 6))


class RegsModel:
    """Register map of one engine, as seen at the AXI4-Lite port and the engine outputs."""

    def __init__(self, carriers, antennas, layers, lanes, data_width):
        self.carriers = carriers
        self.build = (antennas | (layers << 8) | (carriers << 16) | ((data_width // 32) << 20)
                      | (lanes << 24))
        self.irq_bits = sum(((1 << carriers) - 1) << (8 * group) for group in range(3))
        self.reset()

    def reset(self):
        self.irq_status = 0
        self.irq_enable = 0
        self.car = [Carrier() for _ in range(self.carriers)]

    # decode: ("global", None, offset), ("car", c, offset) or None
    def decode(self, addr):
        addr &= 0xFFFC
        block, offset = addr >> 9, addr & 0x1FF
        if block == 0:
            return ("global", None, offset) if offset in (ID, BUILD, TIME, IRQ_STATUS, IRQ_ENABLE) else None
        car = block - 1
        if car >= self.carriers:
            return None
        if offset in RW_REGS or offset in RO_REGS or offset in (ERROR, WIN_COMMIT, RING_TAIL):
            return ("car", car, offset)
        if RING <= offset < JOB:
            return ("car", car, offset)
        if JOB <= offset < JOB + 0x80 and (offset & 0x3F) < 4 * JOB_WORDS:
            return ("car", car, offset)
        return None

    def mapped_addresses(self):
        addrs = [ID, BUILD, TIME, IRQ_STATUS, IRQ_ENABLE]
        for car in range(self.carriers):
            base = block_base(car)
            offsets = list(RW_REGS) + list(RO_REGS) + [ERROR, WIN_COMMIT, RING_TAIL]
            offsets += [RING + 4 * word for word in range(32)]
            offsets += [JOB + 0x40 * slot + 4 * word for slot in range(2) for word in range(JOB_WORDS)]
            addrs += [base + offset for offset in sorted(offsets)]
        return addrs

    def read(self, addr, time=None):
        target = self.decode(addr)
        if target is None:
            return 0, SLVERR
        kind, car, offset = target
        if kind == "global":
            value = {ID: ID_VALUE, BUILD: self.build, IRQ_STATUS: self.irq_status,
                     IRQ_ENABLE: self.irq_enable, TIME: time}[offset]
            return value, OKAY
        state = self.car[car]
        if offset in RW_REGS:
            return state.regs[offset], OKAY
        if offset == STATUS:
            return state.status(), OKAY
        if offset == ERROR:
            return state.error, OKAY
        if offset == COMMIT:
            return state.commit, OKAY
        if offset == WIN_COMMIT:
            return 0, OKAY
        if offset == RING_HEAD:
            return state.head, OKAY
        if offset == RING_TAIL:
            return state.tail, OKAY
        if offset == WIN_CUR_BASE:
            return state.win_cur[0], OKAY
        if offset == WIN_CUR_LIM:
            return state.win_cur[1], OKAY
        if offset < JOB:
            entry, word = (offset - RING) // 0x20, (offset & 0x1F) // 4
            return state.ring[entry][word], OKAY
        slot, word = (offset - JOB) // 0x40, (offset & 0x3F) // 4
        return state.jobs[slot].words()[word], OKAY

    def write(self, addr, data, strb=0xF):
        """Applies a write; returns (resp, win_commit carrier or None)."""
        target = self.decode(addr)
        if target is None:
            return SLVERR, None
        kind, car, offset = target
        mask = strobe_mask(strb)
        if kind == "global":
            if offset == IRQ_STATUS:
                self.irq_status &= ~(data & mask)
            elif offset == IRQ_ENABLE:
                self.irq_enable = ((self.irq_enable & ~mask) | (data & mask)) & self.irq_bits
            return OKAY, None
        state = self.car[car]
        if offset in RW_REGS:
            field = RW_REGS[offset][0]
            state.regs[offset] = ((state.regs[offset] & ~mask) | (data & mask)) & field
        elif offset == ERROR:
            state.error &= ~(data & mask & 0xFF)
        elif offset == WIN_COMMIT:
            if strb & 1 and data & 1:
                state.win_cur = [state.regs[WIN_BASE], state.regs[WIN_LIMIT]]
                return OKAY, car
        elif offset == RING_TAIL:
            if strb & 1:
                new = data & 7
                count_new = (new - state.head) % 8
                if count_new <= RING_DEPTH and count_new >= (state.tail - state.head) % 8:
                    state.tail = new
                else:
                    self.set_error(car, ERR_RING)
        elif RING <= offset < JOB:
            entry, word = (offset - RING) // 0x20, (offset & 0x1F) // 4
            if state.owned(entry):
                self.set_error(car, ERR_RING)
            else:
                old = state.ring[entry][word]
                state.ring[entry][word] = ((old & ~mask) | (data & mask)) & RING_WORD_MASKS[word]
        return OKAY, None

    # engine events
    def set_error(self, car, bits):
        state = self.car[car]
        if bits & ~state.error:
            self.irq_status |= 1 << (16 + car)
        state.error |= bits

    def ring_pop(self, car):
        state = self.car[car]
        assert state.head != state.tail
        state.head = (state.head + 1) % 8

    def ring_flush(self, car):
        self.car[car].head = self.car[car].tail

    def job_take(self, car, slot, tag):
        record = JobRecord()
        record.state = JOB_RUNNING
        record.tag = tag
        self.car[car].jobs[slot] = record

    def result(self, car, slot, sub, result, cause):
        record = self.car[car].jobs[slot]
        record.results[sub] = result
        if result in (RES_SINGULAR, RES_STALE):
            if record.first_fail is None or sub < record.first_fail:
                record.first_fail = sub
        if cause and not record.cause:
            record.cause = cause

    def job_end(self, car, slot, flipped, cause, slot_num):
        state = self.car[car]
        record = state.jobs[slot]
        if flipped:
            record.state = JOB_COMMITTED
            state.commit = slot_num | ((record.tag & 0xFFFF) << 16)
            state.stale = 0
            self.irq_status |= 1 << car
        else:
            record.state = JOB_STALE
            record.cause = cause
            state.stale = 1
            self.irq_status |= 1 << (8 + car)

    def irq(self):
        return int(bool(self.irq_status & self.irq_enable))

    # engine outputs
    def cfg(self, car):
        regs = self.car[car].regs
        return {
            "enable": regs[CTRL],
            "win_base": self.car[car].win_cur[0],
            "win_limit": self.car[car].win_cur[1],
            "bank0": regs[BANK0_LO] | (regs[BANK0_HI] << 32),
            "bank1": regs[BANK1_LO] | (regs[BANK1_HI] << 32),
            "nsub": regs[NUM_SUB],
            "share_array": regs[SHARES] & 0xFF,
            "share_exact": regs[SHARES] >> 8,
            "thr1": regs[THRESH1],
            "thr2": regs[THRESH2],
            "thr3": regs[THRESH3],
            "sigma2_mant": regs[SIGMA2] & 0xFFFF,
            "sigma2_exp": (regs[SIGMA2] >> 16) & 0xFF,
            "target_mant": regs[TARGET] & 0xFFFF,
            "target_exp": (regs[TARGET] >> 16) & 0xFF,
        }

    def ring_head(self, car):
        state = self.car[car]
        if state.head == state.tail:
            return None
        words = state.ring[state.head % RING_DEPTH]
        return {
            "h_base": words[0] | (words[1] << 32),
            "exp_base": words[2] | (words[3] << 32),
            "stat_base": words[4] | (words[5] << 32),
            "deadline": words[6],
            "tag": words[7],
        }
