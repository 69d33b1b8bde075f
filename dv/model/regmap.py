from dataclasses import dataclass

ID_VALUE = 0x425A0100

# GLOBAL
ID = 0x000
BUILD = 0x004
TIME = 0x008
IRQ_STATUS = 0x010
IRQ_ENABLE = 0x014

# PER CARRIER
CARRIER_BASE = 0x200
CARRIER_STRIDE = 0x200
CTRL = 0x000
STATUS = 0x004
ERROR = 0x008
COMMIT = 0x00C
WIN_BASE = 0x010
WIN_LIMIT = 0x014
WIN_COMMIT = 0x018
BANK0_LO = 0x020
BANK0_HI = 0x024
BANK1_LO = 0x028
BANK1_HI = 0x02C
NUM_SUB = 0x030
SHARES = 0x034
THRESH1 = 0x038
THRESH2 = 0x03C
THRESH3 = 0x040
SIGMA2 = 0x044
TARGET = 0x048
RING_HEAD = 0x04C
RING_TAIL = 0x050
WIN_CUR_BASE = 0x054
WIN_CUR_LIM = 0x058
RING = 0x080
RING_STRIDE = 0x20
JOB = 0x100
JOB_STRIDE = 0x40

# JOB SLOT RECORD
SUMMARY = 0x00
JOB_TAG = 0x04
RESULT = 0x08

STATUS_RESET = 0x22
STATUS_ENABLED = 1 << 0
STATUS_IDLE = 1 << 1
STATUS_BUSY = 1 << 2
STATUS_PENDING = 1 << 3
STATUS_BANK = 1 << 4
STATUS_QUIESCENT = 1 << 5
STATUS_STALE = 1 << 6

ERROR_REJECTED = 1 << 0
ERROR_WINDOW = 1 << 1
ERROR_BUS = 1 << 2
ERROR_RING = 1 << 3
ERROR_DEADLINE = 1 << 4

RESP_OKAY = 0
RESP_SLVERR = 2


def carrier(c, offset):
    return CARRIER_BASE + CARRIER_STRIDE * c + offset


def ring_word(c, entry, word):
    return carrier(c, RING + RING_STRIDE * entry + 4 * word)


def job_word(c, slot, offset):
    return carrier(c, JOB + JOB_STRIDE * slot + offset)


def irq_commit(c):
    return 1 << c


def irq_stale(c):
    return 1 << (8 + c)


def irq_error(c):
    return 1 << (16 + c)


@dataclass(frozen=True)
class Field:
    name: str
    offset: int
    access: str
    reset: int
    mask: int


def carrier_registers():
    """Per-carrier registers that read back a reset value and a write mask."""
    return [
        Field("CTRL", CTRL, "RW", 0, 0x1),
        Field("STATUS", STATUS, "RO", STATUS_RESET, 0),
        Field("ERROR", ERROR, "W1C", 0, 0),
        Field("COMMIT", COMMIT, "RO", 0, 0),
        Field("WIN_BASE", WIN_BASE, "RW", 0, 0x0FFFFFFF),
        Field("WIN_LIMIT", WIN_LIMIT, "RW", 0, 0x0FFFFFFF),
        Field("WIN_COMMIT", WIN_COMMIT, "WO", 0, 0),
        Field("BANK0_LO", BANK0_LO, "RW", 0, 0xFFFFFFFF),
        Field("BANK0_HI", BANK0_HI, "RW", 0, 0xFF),
        Field("BANK1_LO", BANK1_LO, "RW", 0, 0xFFFFFFFF),
        Field("BANK1_HI", BANK1_HI, "RW", 0, 0xFF),
        Field("NUM_SUB", NUM_SUB, "RW", 1, 0x7F),
        Field("SHARES", SHARES, "RW", 0x0101, 0xFFFF),
        Field("THRESH1", THRESH1, "RW", 0, 0x1FFFF),
        Field("THRESH2", THRESH2, "RW", 0, 0x1FFFF),
        Field("THRESH3", THRESH3, "RW", 0, 0x1FFFF),
        Field("SIGMA2", SIGMA2, "RW", 0, 0xFFFFFF),
        Field("TARGET", TARGET, "RW", 0x1, 0xFFFFFF),
        Field("RING_HEAD", RING_HEAD, "RO", 0, 0),
        Field("RING_TAIL", RING_TAIL, "RW", 0, 0x7),
        Field("WIN_CUR_BASE", WIN_CUR_BASE, "RO", 0, 0),
        Field("WIN_CUR_LIM", WIN_CUR_LIM, "RO", 0, 0),
    ]


def ring_masks():
    return [0xFFFFFFFF, 0xFF, 0xFFFFFFFF, 0xFF, 0xFFFFFFFF, 0xFF, 0xFFFFFFFF, 0xFFFFFFFF]


def irq_mask(carriers):
    mask = 0
    for c in range(carriers):
        mask |= irq_commit(c) | irq_stale(c) | irq_error(c)
    return mask


def unmapped_addresses(carriers):
    """A sample of addresses outside the map."""
    addresses = [0x00C, 0x018, 0x1FC, carrier(0, 0x01C), carrier(0, 0x05C), carrier(0, 0x07C)]
    addresses += [carrier(carriers, 0x000), 0xFFFC]
    return addresses
