from dataclasses import dataclass, field

import numpy as np

from . import numerics as nm
from .build import EXP_BLOCK, MAX_SUBBANDS, PAGE, RECORD_BYTES

CAUSE_NONE = 0
CAUSE_DEADLINE = 1
CAUSE_WINDOW = 2
CAUSE_BUS = 3
CAUSE_DISABLE = 4

STATE_FREE = 0
STATE_RUNNING = 1
STATE_COMMITTED = 2
STATE_STALE = 3

RING_ENTRIES = 4
POINTER_MASK = 7


@dataclass
class Descriptor:
    h_base: int
    exp_base: int
    stat_base: int
    deadline: int
    tag: int

    def words(self):
        return [self.h_base & 0xFFFFFFFF, self.h_base >> 32 & 0xFF,
                self.exp_base & 0xFFFFFFFF, self.exp_base >> 32 & 0xFF,
                self.stat_base & 0xFFFFFFFF, self.stat_base >> 32 & 0xFF,
                self.deadline & 0xFFFFFFFF, self.tag & 0xFFFFFFFF]


@dataclass
class JobConfig:
    num_sub: int = 1
    thresholds: tuple = (0, 0, 0)
    sigma2: tuple = (0, 0)                  # mantissa, signed exponent
    target: tuple = (1, 0)
    window: tuple = (0, 0)                  # pages [base, limit)
    banks: tuple = (0, 0)

    @property
    def power(self):
        return nm.target_power(*self.target)

    @property
    def e_out(self):
        return nm.output_exponent(*self.target)


# VALIDATION

def weight_range(build, bank, num_sub):
    """A bank's exponent block and num_sub subbands of weights, as (start, size)."""
    return bank, PAGE + num_sub * build.subband_bytes


def validate(build, desc, cfg, others=(), held=None, select=None):
    """Reasons a descriptor is rejected, empty when it is taken.

    others holds the copies (JobConfig) of the carrier's jobs that are in their slots, and held
    the bank base and NUM_SUB of the bank that the apply datapath holds, as copied by the job
    whose flip made it active, or None before the carrier's first flip. select is the carrier's
    bank select when the descriptor is taken. The checks of the banks that the job will write
    need it, and a caller that does not follow the bank select leaves it None, which leaves
    those checks out.
    """
    reasons = []
    if cfg.num_sub == 0 or cfg.num_sub > MAX_SUBBANDS:
        reasons.append("num_sub")
    if desc.h_base % PAGE or any(bank % PAGE for bank in cfg.banks):
        reasons.append("page alignment")
    if desc.exp_base % EXP_BLOCK:
        reasons.append("exponent alignment")
    if desc.stat_base % RECORD_BYTES:
        reasons.append("record alignment")
    low, high = cfg.window[0] * PAGE, cfg.window[1] * PAGE
    own_banks = [weight_range(build, bank, cfg.num_sub) for bank in cfg.banks]
    status = (desc.stat_base, RECORD_BYTES * cfg.num_sub)
    ranges = [(desc.h_base, cfg.num_sub * build.subband_bytes), (desc.exp_base, EXP_BLOCK), status]
    if any(start < low or start + size > high for start, size in ranges + own_banks):
        reasons.append("window")

    # Records must stay out of every bank that is or will be applied before they are written
    weights = own_banks + [weight_range(build, bank, other.num_sub) for other in others for bank in other.banks]
    held_range = None if held is None else weight_range(build, *held)
    if held_range is not None:
        weights.append(held_range)
    if any(overlaps(status, weight) for weight in weights):
        reasons.append("status overlap")

    # Weights must stay out of every bank that is applied while the job writes. The two banks
    # of the job may not overlap whatever the bank select, which covers bank 0 before a flip.
    if overlaps(own_banks[0], own_banks[1]):
        reasons.append("bank overlap")
    elif select is not None:
        written_now = own_banks[1 - select]
        written_later = own_banks[select]
        applied_later = [weight_range(build, other.banks[1 - select], other.num_sub) for other in others]
        if (held_range is not None and overlaps(written_now, held_range)
                or any(overlaps(written_later, weight) for weight in applied_later)):
            reasons.append("bank overlap")
    return reasons


def overlaps(first, second):
    """Two ranges given as (start, size) share at least one byte."""
    return first[0] < second[0] + second[1] and second[0] < first[0] + first[1]


# MEMORY LAYOUT

def h_address(build, desc, sub):
    return desc.h_base + sub * build.subband_bytes


def weight_address(build, bank_base, sub):
    return bank_base + PAGE + sub * build.subband_bytes


def pack_entries(re, im):
    """Complex int16 entries to little-endian bytes, real part low."""
    re = np.asarray(re, dtype=np.int64).ravel() & 0xFFFF
    im = np.asarray(im, dtype=np.int64).ravel() & 0xFFFF
    words = (re | (im << 16)).astype("<u4")
    return words.tobytes()


def unpack_entries(data, rows, cols):
    words = np.frombuffer(bytes(data), dtype="<u4").astype(np.int64)
    re = ((words & 0xFFFF) ^ 0x8000) - 0x8000
    im = (((words >> 16) & 0xFFFF) ^ 0x8000) - 0x8000
    return re.reshape(rows, cols), im.reshape(rows, cols)


def read_weights(build, memory, bank_base, sub):
    """W as (M x K) mantissas read from a bank, layer-major in memory."""
    data = memory.read(weight_address(build, bank_base, sub), build.subband_bytes)
    re, im = unpack_entries(data, build.layers, build.antennas)
    return re.T, im.T


# STATUS RECORDS

@dataclass
class Record:
    result: int
    path: int
    terms: int
    cause: int
    r_code: int
    e_out: int
    index: int
    tag: int
    tail: int

    @staticmethod
    def decode(data):
        word = [int.from_bytes(bytes(data[4 * i:4 * i + 4]), "little") for i in range(4)]
        return Record(result=word[0] & 3, path=word[0] >> 2 & 1, terms=word[0] >> 3 & 7,
                      cause=word[0] >> 8 & 7, r_code=word[0] >> 16, e_out=nm.signed8(word[1]),
                      index=word[1] >> 8 & 0x7F, tag=word[1] >> 16, tail=word[0] & 0xF8C0 | word[1] & 0x8000 | word[2] | word[3])


@dataclass
class Expectation:
    index: int
    sub: nm.Subband
    result: int = nm.RESULT_WEIGHTS      # None where singular or weights may be reported
    cause: int = CAUSE_NONE


def expect_subband(index, re, im, exponent, cfg):
    sub = nm.analyse(re, im, exponent, cfg.sigma2, cfg.thresholds)
    result = nm.RESULT_WEIGHTS if sub.path == nm.PATH_SERIES else nm.singular_class(sub)
    return Expectation(index=index, sub=sub, result=result)


def check_record(record, expect, cfg, tag):
    """Field-by-field comparison of a status record with the model."""
    errors = []
    sub = expect.sub
    if record.tail:
        errors.append("reserved bits set")
    if record.index != expect.index:
        errors.append(f"index {record.index}, expected {expect.index}")
    if record.tag != tag & 0xFFFF:
        errors.append(f"tag {record.tag:#x}, expected {tag & 0xFFFF:#x}")
    if expect.cause != CAUSE_NONE:
        if record.result != nm.RESULT_STALE or record.cause != expect.cause:
            errors.append(f"result {record.result} cause {record.cause}, expected stale cause {expect.cause}")
        return errors
    if expect.result is None:
        if record.result not in (nm.RESULT_WEIGHTS, nm.RESULT_SINGULAR):
            errors.append(f"result {record.result}, expected weights or singular")
    elif record.result != expect.result:
        errors.append(f"result {record.result}, expected {expect.result}")
    if record.cause != CAUSE_NONE:
        errors.append(f"cause {record.cause}, expected none")
    if record.path != sub.path:
        errors.append(f"path {record.path}, expected {sub.path}")
    if record.terms != sub.terms:
        errors.append(f"terms {record.terms}, expected {sub.terms}")
    if not nm.r_code_ok(record.r_code, sub.ratio):
        errors.append(f"r {record.r_code:#06x}, exact {sub.ratio_float * 4096:.1f}")
    if record.e_out != cfg.e_out:
        errors.append(f"e_out {record.e_out}, expected {cfg.e_out}")
    return errors


# JOB SLOT RECORDS

def result_words(results):
    """RESULT0..4 from two-bit results in subband order."""
    words = [0] * 5
    for index, result in enumerate(results):
        words[index // 16] |= (result & 3) << (2 * (index % 16))
    return words


def decode_results(words, count):
    return [(words[index // 16] >> (2 * (index % 16))) & 3 for index in range(count)]


@dataclass
class Summary:
    state: int
    cause: int
    first_failing: int
    with_result: int
    reserved: int

    @staticmethod
    def decode(word):
        return Summary(state=word & 3, cause=word >> 2 & 7, first_failing=word >> 8 & 0x7F,
                       with_result=word >> 16 & 0x7F, reserved=word & 0xFF8080E0)


# DESCRIPTOR RING

@dataclass
class Ring:
    head: int = 0
    tail: int = 0

    @property
    def owned(self):
        return (self.tail - self.head) & POINTER_MASK

    def entry_owned(self, entry):
        """The entry lies in [head, tail) modulo 4, a range that can wrap past entry 3."""
        return (entry - self.head) % RING_ENTRIES < self.owned

    def tail_write(self, new):
        """Applies a tail write, returning False where it is refused."""
        new &= POINTER_MASK
        distance = (new - self.head) & POINTER_MASK
        if distance <= RING_ENTRIES and distance >= self.owned:
            self.tail = new
            return True
        return False

    def take(self):
        self.head = (self.head + 1) & POINTER_MASK


# CARRIER ORDER

@dataclass
class CarrierModel:
    """Bank select and commit order of one carrier."""
    bank: int = 0
    commits: list = field(default_factory=list)

    def write_bank(self):
        return 1 - self.bank

    def flip(self, tag, slot):
        self.bank ^= 1
        self.commits.append((tag, slot))
