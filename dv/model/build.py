from dataclasses import dataclass

MAX_SUBBANDS = 69
PAGE = 4096
EXP_BLOCK = 128
RECORD_BYTES = 16


@dataclass(frozen=True)
class Build:
    antennas: int
    layers: int
    carriers: int
    lanes: int
    data_width: int

    @property
    def name(self):
        return "large" if self.antennas == 64 else "small"

    @property
    def beat_bytes(self):
        return self.data_width // 8

    @property
    def subband_bytes(self):
        return 4 * self.antennas * self.layers

    @property
    def register(self):
        return (self.antennas | self.layers << 8 | self.carriers << 16
                | (self.data_width // 32) << 20 | self.lanes << 24)

    @staticmethod
    def from_register(value):
        return Build(antennas=value & 0xFF, layers=(value >> 8) & 0xFF,
                     carriers=(value >> 16) & 0xF, lanes=(value >> 24) & 0xFF,
                     data_width=32 * ((value >> 20) & 0xF))

    def macs_per_subband(self, terms, diagonal_first_step=False):
        # Gram on the Hermitian half, Horner series steps, then H^H A^-1
        m, k = self.antennas, self.layers
        series = terms * k ** 3
        if diagonal_first_step:
            # The first step multiplies E by the diagonal D^-1 only
            series = (terms - 1) * k ** 3 + k * k
        return m * k * (k + 1) // 2 + series + m * k * k


LARGE = Build(antennas=64, layers=16, carriers=4, lanes=64, data_width=256)
SMALL = Build(antennas=32, layers=8, carriers=2, lanes=16, data_width=128)
BUILDS = {"large": LARGE, "small": SMALL}
CYCLE_LIMIT = {"large": 680, "small": 350}
