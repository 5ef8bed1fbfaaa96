"""Register map and settings of the equalizer, as the interface lists them."""

from dataclasses import dataclass, fields, replace

ID_VALUE = 0x4E434551
VERSION_VALUE = 0x00010000

ID = 0x000
VERSION = 0x004
CTRL = 0x008
COMMIT = 0x010
TAP_CMD = 0x014
STATUS = 0x020
ERRORS = 0x024
BEAT_COUNT = 0x030
SAT_COUNT_X = 0x034
SAT_COUNT_Y = 0x038
ACC_SAT_COUNT = 0x03C
COMMIT_COUNT = 0x040
REFUSE_COUNT = 0x044
EPM_X = 0x048
EPM_Y = 0x04C
FREQ_X = 0x050
FREQ_Y = 0x054
MODE = 0x100
GRID = 0x104
R2 = 0x108
MU = 0x10C
ERRSH = 0x110
FREQ_CTRL = 0x114
LOS_THR = 0x118
TAP_STAGE = 0x200
TAP_SNAP = 0x400
TAP_COMPONENTS = 120

RO_REGS = (ID, VERSION, STATUS, BEAT_COUNT, SAT_COUNT_X, SAT_COUNT_Y, ACC_SAT_COUNT,
           COMMIT_COUNT, REFUSE_COUNT, EPM_X, EPM_Y)
WO_REGS = (CTRL, COMMIT, TAP_CMD)
STAGING_REGS = (MODE, GRID, R2, MU, ERRSH, FREQ_CTRL, LOS_THR)

RESET_VALUES = {
    ID: ID_VALUE,
    VERSION: VERSION_VALUE,
    MODE: 0x00050010,
    GRID: 0x00000030,
    R2: 0x000076CD,
    MU: 0x00080606,
    ERRSH: 0x00000C0C,
    FREQ_CTRL: 0x00000058,
    LOS_THR: 0x00000400,
}

# fields: register -> name -> (shift, width)
FIELDS = {
    CTRL: {"CLEAR": (0, 1)},
    COMMIT: {"GO": (0, 1)},
    TAP_CMD: {"CMD": (0, 3)},
    STATUS: {"ACTIVE_BANK": (0, 1), "HOLDING": (1, 1), "LOS_X": (4, 1), "LOS_Y": (5, 1)},
    ERRORS: {"REFUSED": (0, 1), "ACC_SAT": (1, 1), "OUT_SAT": (2, 1)},
    FREQ_X: {"F": (0, 16)},
    FREQ_Y: {"F": (0, 16)},
    MODE: {"MODE": (0, 2), "FORMAT": (4, 2), "FREEZE": (8, 1), "CAR_N": (16, 3)},
    GRID: {"G": (0, 8)},
    R2: {"R2": (0, 18)},
    MU: {"MU_CMA": (0, 5), "MU_RDE": (8, 5), "MU_DD": (16, 5), "LEAK": (24, 5)},
    ERRSH: {"ERRSH_CMA": (0, 5), "ERRSH_RDE": (8, 5), "ERRSH_DD": (16, 5)},
    FREQ_CTRL: {"FAVG": (0, 4), "ZSH": (4, 4), "FHOLD": (8, 1)},
    LOS_THR: {"THR": (0, 24)},
}

ERR_REFUSED = 1 << 0
ERR_ACC_SAT = 1 << 1
ERR_OUT_SAT = 1 << 2

MODE_CMA = 0
MODE_RDE = 1
MODE_DD = 2

FMT_QPSK = 0
FMT_QAM16 = 1
FMT_QAM64 = 2
FMT_QAM256 = 3

CMD_NONE = 0
CMD_LOAD = 1
CMD_CAPTURE = 2
CMD_CENTRE = 3
CMD_ORTHO = 4

FILTER_NAMES = ("xx", "xy", "yx", "yy")


def field_mask(reg, name):
    shift, width = FIELDS[reg][name]
    return ((1 << width) - 1) << shift


def get_field(value, reg, name):
    shift, width = FIELDS[reg][name]
    return (value >> shift) & ((1 << width) - 1)


def tap_component(filt, tap, part):
    """Index i of TAP_STAGE[i] and TAP_SNAP[i]: part 0 real, 1 imaginary."""
    return 2 * (15 * filt + tap) + part


def is_mapped(addr):
    if addr & 3 or addr < 0 or addr >= 0x1000:
        return False
    if addr in RESET_VALUES or addr in RO_REGS or addr in WO_REGS or addr in STAGING_REGS:
        return True
    if addr in (ERRORS, FREQ_X, FREQ_Y):
        return True
    if TAP_STAGE <= addr < TAP_STAGE + 4 * TAP_COMPONENTS:
        return True
    return TAP_SNAP <= addr < TAP_SNAP + 4 * TAP_COMPONENTS


def is_read_only(addr):
    return addr in RO_REGS or TAP_SNAP <= addr < TAP_SNAP + 4 * TAP_COMPONENTS


@dataclass(frozen=True)
class Bank:
    """One copy of the settings, with the reset defaults."""

    mode: int = MODE_CMA
    fmt: int = FMT_QAM16
    freeze: int = 0
    car_n: int = 5
    grid: int = 48
    r2: int = 30413
    mu_cma: int = 6
    mu_rde: int = 6
    mu_dd: int = 8
    leak: int = 0
    errsh_cma: int = 12
    errsh_rde: int = 12
    errsh_dd: int = 0
    favg: int = 8
    zsh: int = 5
    fhold: int = 0
    los_thr: int = 1024

    def mu(self):
        return (self.mu_cma, self.mu_rde, self.mu_dd)[self.mode]

    def errsh(self):
        return (self.errsh_cma, self.errsh_rde, self.errsh_dd)[self.mode]

    def with_(self, **changes):
        return replace(self, **changes)

    def to_words(self):
        """Staging register values that hold these settings."""
        return {
            MODE: self.mode | self.fmt << 4 | self.freeze << 8 | self.car_n << 16,
            GRID: self.grid,
            R2: self.r2,
            MU: self.mu_cma | self.mu_rde << 8 | self.mu_dd << 16 | self.leak << 24,
            ERRSH: self.errsh_cma | self.errsh_rde << 8 | self.errsh_dd << 16,
            FREQ_CTRL: self.favg | self.zsh << 4 | self.fhold << 8,
            LOS_THR: self.los_thr,
        }

    @classmethod
    def from_words(cls, words):
        return cls(
            mode=get_field(words[MODE], MODE, "MODE"),
            fmt=get_field(words[MODE], MODE, "FORMAT"),
            freeze=get_field(words[MODE], MODE, "FREEZE"),
            car_n=get_field(words[MODE], MODE, "CAR_N"),
            grid=get_field(words[GRID], GRID, "G"),
            r2=get_field(words[R2], R2, "R2"),
            mu_cma=get_field(words[MU], MU, "MU_CMA"),
            mu_rde=get_field(words[MU], MU, "MU_RDE"),
            mu_dd=get_field(words[MU], MU, "MU_DD"),
            leak=get_field(words[MU], MU, "LEAK"),
            errsh_cma=get_field(words[ERRSH], ERRSH, "ERRSH_CMA"),
            errsh_rde=get_field(words[ERRSH], ERRSH, "ERRSH_RDE"),
            errsh_dd=get_field(words[ERRSH], ERRSH, "ERRSH_DD"),
            favg=get_field(words[FREQ_CTRL], FREQ_CTRL, "FAVG"),
            zsh=get_field(words[FREQ_CTRL], FREQ_CTRL, "ZSH"),
            fhold=get_field(words[FREQ_CTRL], FREQ_CTRL, "FHOLD"),
            los_thr=get_field(words[LOS_THR], LOS_THR, "THR"),
        )


# eq_bank_t, first field in the most significant bits
BANK_LAYOUT = (
    ("mode", 2), ("fmt", 2), ("freeze", 1), ("car_n", 3), ("grid", 8), ("r2", 18),
    ("mu_cma", 5), ("mu_rde", 5), ("mu_dd", 5), ("leak", 5),
    ("errsh_cma", 5), ("errsh_rde", 5), ("errsh_dd", 5),
    ("favg", 4), ("zsh", 4), ("fhold", 1), ("los_thr", 24),
)
BANK_W = sum(width for _, width in BANK_LAYOUT)

assert [name for name, _ in BANK_LAYOUT] == [f.name for f in fields(Bank)]


def pack_bank(bank):
    word = 0
    for name, width in BANK_LAYOUT:
        word = (word << width) | (getattr(bank, name) & ((1 << width) - 1))
    return word


def unpack_bank(word):
    values = {}
    for name, width in reversed(BANK_LAYOUT):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return Bank(**values)


def pack_banks(bank0, bank1):
    """Value of an eq_bank_t [1:0] port, bank 1 in the upper half."""
    return (pack_bank(bank1) << BANK_W) | pack_bank(bank0)
