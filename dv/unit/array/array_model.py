from dataclasses import dataclass, field

ACC_BITS = 56
MANT_BITS = 18
SHIFT_BITS = 4
TAG_BITS = 8
AGE_BITS = 8
TREE, LANE = 0, 1


def wrap(value, bits):
    """Two's complement value of the low `bits` bits."""
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def cmul(a, b):
    """Complex product of (re, im) integer pairs, no conjugation."""
    return (a[0] * b[0] - a[1] * b[1], a[0] * b[1] + a[1] * b[0])


@dataclass
class Op:
    mode: int
    first: bool
    last: bool
    shift: int
    tag: int
    a: list  # (re, im) per lane
    b: list


@dataclass
class Result:
    client: int
    tag: int
    sums: list  # (re, im) per output, 56-bit signed
    last_cycle: int = 0


@dataclass
class ArrayModel:
    lanes: int
    tree_sum: tuple = (0, 0)
    lane_sums: list = field(default_factory=list)

    def __post_init__(self):
        self.lane_sums = [(0, 0)] * self.lanes

    def issue(self, client, op, cycle):
        """Take one transferred operand set; return a Result on last, else None."""
        if op.mode == TREE:
            total_re = total_im = 0
            for a, b in zip(op.a, op.b):
                re, im = cmul(a, b)
                total_re += re
                total_im += im
            base = (0, 0) if op.first else self.tree_sum
            self.tree_sum = (base[0] + total_re, base[1] + total_im)
            if op.last:
                total = (wrap(self.tree_sum[0], ACC_BITS), wrap(self.tree_sum[1], ACC_BITS))
                return Result(client, op.tag, [total], cycle)
            return None
        scale = 1 << op.shift
        new_sums = []
        for lane, (a, b) in enumerate(zip(op.a, op.b)):
            re, im = cmul(a, b)
            base = (0, 0) if op.first else self.lane_sums[lane]
            new_sums.append((base[0] + re * scale, base[1] + im * scale))
        self.lane_sums = new_sums
        if op.last:
            return Result(client, op.tag,
                          [(wrap(re, ACC_BITS), wrap(im, ACC_BITS)) for re, im in new_sums],
                          cycle)
        return None


def older(age_x, age_y):
    """age_x is older than age_y by the wrapped 8-bit difference."""
    return wrap(age_x - age_y, AGE_BITS) < 0


def oldest_requester(requests, ages):
    """The client that wins a pass boundary, or None when nobody requests.

    The winner is older than or as old as every other requester, and among
    equal ages the lower index wins. Raises if the ages admit no such client.
    """
    candidates = [c for c, req in enumerate(requests) if req]
    if not candidates:
        return None
    for c in candidates:
        if all(c == d or older(ages[c], ages[d]) or (ages[c] == ages[d] and c < d)
               for d in candidates):
            return c
    raise ValueError(f"ages {ages} of requesters {candidates} have no oldest")
