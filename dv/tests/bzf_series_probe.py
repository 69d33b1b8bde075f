import json
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np
from cocotb.triggers import RisingEdge

# Packed layouts at the ports of bzf_neu, most significant field first
SUB_BITS = 7
AGE_BITS = 8
ENTRY_BITS = 18
ISSUE_HEAD_BITS = 1 + 1 + 1 + 4 + 8       # mode, first, last, shift, tag


def field_width(count):
    return max(1, (count - 1).bit_length())


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def unpack_entries(word, count):
    """Packed array of {im, re} 18-bit entries, element 0 in the low bits."""
    out = np.zeros(count, dtype=np.complex128)
    for index in range(count):
        entry = word >> (2 * ENTRY_BITS * index)
        out[index] = complex(signed(entry, ENTRY_BITS), signed(entry >> ENTRY_BITS, ENTRY_BITS))
    return out


@dataclass
class SeriesResult:
    """One subband's X' as the series unit wrote it, with the X' operands of its array passes."""
    carrier: int
    slot: int
    subband: int
    cycle: int
    columns: np.ndarray
    steps: dict = field(default_factory=dict)


class SeriesProbe:
    """Reads the series inverse where bzf_neu writes it into the context.

    This is a white-box probe on the ports of the u_neu instance inside bzf_top. Every X column
    write granted to the unit is collected per context, and the unit's done pulse closes the
    subband. With steps set, the X' operands that the unit issues to the array are kept as well:
    the pass of step j + 1 carries X'_j, broadcast over the K lanes of each column.
    """

    def __init__(self, env, steps=False):
        self.env = env
        self.neu = env.dut.u_top.u_neu
        build = env.build
        self.layers = build.layers
        self.lanes = build.lanes
        self.car_bits = field_width(build.carriers)
        self.ctx_bits = field_width(4 * build.carriers)
        self.sb_bits = self.car_bits + 1 + self.ctx_bits + SUB_BITS + AGE_BITS
        self.word_bits = field_width(build.layers)
        self.data_bits = 2 * ENTRY_BITS * build.layers
        self.steps = steps
        self.columns = {}
        self.pass_rows = []
        self.results = []
        self.running = True
        aux_bits = 1 + self.car_bits + self.ctx_bits + self.word_bits + self.data_bits
        issue_bits = ISSUE_HEAD_BITS + 2 * 2 * ENTRY_BITS * build.lanes
        env.check(len(self.neu.aux_o) == aux_bits, f"series probe: aux_o is {len(self.neu.aux_o)} bits, expected {aux_bits}")
        env.check(len(self.neu.done_o) == self.sb_bits, f"series probe: done_o is {len(self.neu.done_o)} bits,"
                  f" expected {self.sb_bits}")
        env.check(len(self.neu.issue_o) == issue_bits, f"series probe: issue_o is {len(self.neu.issue_o)} bits,"
                  f" expected {issue_bits}")

    def clear(self):
        """A reset drops every subband seen so far."""
        self.columns = {}
        self.pass_rows = []
        self.results = []

    # DECODING

    def _aux(self, value):
        data = value & ((1 << self.data_bits) - 1)
        value >>= self.data_bits
        word = value & ((1 << self.word_bits) - 1)
        value >>= self.word_bits
        ctx = value & ((1 << self.ctx_bits) - 1)
        value >>= self.ctx_bits
        car = value & ((1 << self.car_bits) - 1)
        return value >> self.car_bits & 1, car, ctx, word, unpack_entries(data, self.layers)

    def _sb(self, value):
        age_sub = SUB_BITS + AGE_BITS
        sub = value >> AGE_BITS & ((1 << SUB_BITS) - 1)
        ctx = value >> age_sub & ((1 << self.ctx_bits) - 1)
        slot = value >> (age_sub + self.ctx_bits) & 1
        car = value >> (age_sub + self.ctx_bits + 1)
        return car, slot, ctx, sub

    def _issue_row(self, value):
        """Row l of X' for the columns of one group: lane kk * K + i holds X'[l, kk] for every i."""
        operand_bits = 2 * ENTRY_BITS * self.lanes
        b = unpack_entries(value & ((1 << operand_bits) - 1), self.lanes)
        head = value >> (2 * operand_bits)
        first = head >> 13 & 1
        blocks = b.reshape(self.lanes // self.layers, self.layers)
        broadcast = bool(np.all(blocks == blocks[:, :1]))
        return first, blocks[:, 0], broadcast

    # SAMPLING

    async def run(self):
        neu = self.neu
        clock = RisingEdge(self.env.dut.clk_i)
        while self.running:
            await clock
            if not self.env.out_of_reset:
                continue
            if self.steps and int(neu.issue_valid_o.value) and int(neu.issue_ready_i.value):
                self.pass_rows.append(self._issue_row(int(neu.issue_o.value)))
            if int(neu.aux_req_o.value) and int(neu.aux_gnt_i.value):
                write, car, ctx, word, data = self._aux(int(neu.aux_o.value))
                if write:
                    self.columns.setdefault((car, ctx), {})[word] = data
            if int(neu.done_valid_o.value):
                self._finish(*self._sb(int(neu.done_o.value)))

    def _finish(self, car, slot, ctx, sub):
        words = self.columns.pop((car, ctx), {})
        columns = np.zeros((self.layers, self.layers), dtype=np.complex128)
        complete = sorted(words) == list(range(self.layers))
        if not self.env.check(complete, f"series probe: carrier {car} context {ctx} subband {sub} done with"
                                        f" X columns {sorted(words)}"):
            return
        for word, data in words.items():
            columns[:, word] = data
        result = SeriesResult(carrier=car, slot=slot, subband=sub, cycle=self.env.cycle, columns=columns)
        if self.steps:
            result.steps = self._steps()
        self.results.append(result)

    def _steps(self):
        """X'_1 to X'_(N-1) from the passes since the last done; one subband at a time only."""
        rows = self.pass_rows
        self.pass_rows = []
        k = self.layers
        group = self.lanes // k
        per_pass = k * k // group
        steps = {}
        if len(rows) % per_pass or not all(broadcast for _, _, broadcast in rows):
            self.env.error(f"series probe: {len(rows)} issue rows do not make whole passes of broadcast X' rows")
            return steps
        for number in range(len(rows) // per_pass):
            x = np.zeros((k, k), dtype=np.complex128)
            for index, (first, values, _) in enumerate(rows[number * per_pass:(number + 1) * per_pass]):
                x[index % k, (index // k) * group:(index // k + 1) * group] = values
            steps[number + 1] = x
        return steps

    # RESULTS

    def take(self, carrier, slot, subband, since):
        """The first result of that subband index and job slot written after cycle since.

        With slot None the result may come from either job slot of the carrier.
        """
        for index, result in enumerate(self.results):
            if (result.carrier, result.subband) == (carrier, subband) and slot in (None, result.slot) \
                    and result.cycle >= since:
                return self.results.pop(index)
        return None


# DIRECTED CASES
# A case holds one series subband and its job settings, with the figures of the run it came from.

CASE_DIR = Path(__file__).resolve().parent / "cases"


def write_case(path, build, sub, cfg, source, figures):
    case = dict(build=build.name, source=source, exponent=int(sub.exponent), sigma2=list(cfg.sigma2),
                thresholds=list(cfg.thresholds), target=list(cfg.target), r=sub.ratio_float, terms=sub.terms,
                figures={name: float(value) for name, value in figures.items()},
                h_re=sub.h_re.tolist(), h_im=sub.h_im.tolist())
    Path(path).write_text(case_text(case))


def case_text(case):
    """JSON with one line per field and per row of H."""
    lines = []
    for name, value in case.items():
        if name in ("h_re", "h_im"):
            rows = ",\n  ".join(json.dumps(row) for row in value)
            lines.append(f' "{name}": [\n  {rows}\n ]')
        else:
            lines.append(f" {json.dumps(name)}: {json.dumps(value)}")
    return "{\n" + ",\n".join(lines) + "\n}\n"


def load_cases(build_name, pattern="series_*.json"):
    cases = []
    for path in sorted(CASE_DIR.glob(pattern)):
        case = json.loads(path.read_text())
        if case["build"] == build_name:
            case["name"] = path.stem
            case["h_re"] = np.array(case["h_re"], dtype=np.int64)
            case["h_im"] = np.array(case["h_im"], dtype=np.int64)
            cases.append(case)
    return cases
