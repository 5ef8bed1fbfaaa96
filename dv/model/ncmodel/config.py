import dataclasses
import math
import re
from pathlib import Path

import numpy as np

# package constants
PHASES = 32
N_MAX = 15
SYM_W = 9
ANGLE_W = 12
MAG_W = 10
METRIC_W = 12
WEIGHT_W = 14
PROD_W = 20
SLOPE_W = 16
SLOPE_FRAC = 20
EUCLID_GAIN = 632
EUCLID_SHIFT = 16
NCO_W = 24
ERR_W = 18
DEC_W = 8
EPOCH_W = 8
NUM_RINGS = 32
NUM_THR = NUM_RINGS - 1
PWL_SEGS = 8
CAND_SPAN = 2
CORDIC_GAIN = 1.646760

LAT_FOT = 2
LAT_METRIC = 12
LAT_WINDOW_CORE = 8
LAT_UNWRAP = 4

FMT_QPSK = 0
FMT_QAM16 = 1
FMT_QAM64 = 2
FMT_QAM256 = 3
METRIC_EUCLID = 0
METRIC_PMAP = 1

FORMAT_NAMES = {
    "qpsk": FMT_QPSK,
    "qam4": FMT_QPSK,
    "qam16": FMT_QAM16,
    "16qam": FMT_QAM16,
    "qam64": FMT_QAM64,
    "64qam": FMT_QAM64,
    "qam256": FMT_QAM256,
    "256qam": FMT_QAM256,
}
METRIC_NAMES = {"euclid": METRIC_EUCLID, "pmap": METRIC_PMAP}

# rings per format and the map from ring number to 256-QAM geometry
RING_COUNT = (1, 3, 9, 32)
RING_GEOMETRY = (
    (0,),
    (0, 1, 2),
    (0, 1, 2, 3, 4, 5, 6, 7, 10),
    tuple(range(32)),
)
LEVELS = (1, 2, 4, 8)

# squared radius and first-quadrant point angles of the 32 geometries
GEOMETRY_R2 = (
    2, 10, 18, 26, 34, 50, 58, 74, 82, 90, 98, 106, 122, 130, 146, 162,
    170, 178, 194, 202, 218, 226, 234, 242, 250, 274, 290, 306, 338, 346,
    394, 450,
)
GEOMETRY_ANGLES = (
    (512,),
    (210, 814),
    (512,),
    (129, 895),
    (352, 672),
    (93, 512, 931),
    (264, 760),
    (404, 620),
    (72, 952),
    (210, 814),
    (512,),
    (331, 693),
    (59, 965),
    (174, 431, 593, 850),
    (278, 746),
    (512,),
    (50, 369, 655, 974),
    (148, 876),
    (239, 785),
    (447, 577),
    (322, 702),
    (43, 981),
    (129, 895),
    (512,),
    (210, 395, 629, 814),
    (285, 739),
    (458, 566),
    (352, 672),
    (512,),
    (412, 612),
    (466, 558),
    (512,),
)


def fmt_code(fmt):
    if isinstance(fmt, str):
        return FORMAT_NAMES[fmt.lower().replace("-", "")]
    return int(fmt)


def metric_code(metric):
    if isinstance(metric, str):
        return METRIC_NAMES[metric.lower()]
    return int(metric)


def hold_beats(lanes):
    return -(-N_MAX // lanes)


def d_loop(lanes):
    lat_window = hold_beats(lanes) + LAT_WINDOW_CORE
    return LAT_FOT + LAT_METRIC + lat_window + LAT_UNWRAP + 3


def unit_weight(p, k=0.0):
    """Weight p/(k*p+1)^2 in w counts (angle counts squared, 12 fractional bits)."""
    p = np.asarray(p, dtype=float)
    return p / (k * p + 1.0) ** 2 * (2.0 * math.pi / 4096.0) ** 2 * 4096.0


@dataclasses.dataclass
class Config:
    fmt: int = FMT_QAM16
    metric: int = METRIC_EUCLID
    win_n: int = 5
    metric_shift: int = 4
    slip_thr: int = 8
    level: int = 96
    fot_en: int = 1
    fot_hold: int = 0
    fot_clear: int = 0
    fot_kp: int = 1
    fot_ki: int = 1
    thr: list = dataclasses.field(default_factory=lambda: [1023] * NUM_THR)
    radius: list = dataclasses.field(default_factory=lambda: [0] * NUM_RINGS)
    pwl_bp: list = dataclasses.field(default_factory=lambda: [0] * PWL_SEGS)
    pwl_slope: list = dataclasses.field(default_factory=lambda: [0] * PWL_SEGS)
    pwl_icpt: list = dataclasses.field(default_factory=lambda: [0] * PWL_SEGS)

    @classmethod
    def default(cls):
        cfg = cls()
        cfg.thr[0] = 181
        cfg.thr[1] = 293
        cfg.radius[0:3] = [112, 250, 335]
        cfg.pwl_bp, cfg.pwl_slope, cfg.pwl_icpt = euclid_pwl()
        return cfg

    @classmethod
    def for_format(cls, fmt, d, metric="euclid", k=0.0, **fields):
        """Bank for a format at half-spacing d (input units).

        k is sigma_p^2/sigma_n^2 in the units of the metric, that is per
        squared magnitude count (CORDIC gain included).
        """
        code = fmt_code(fmt)
        rings = RING_COUNT[code]
        cfg = cls()
        cfg.fmt = code
        cfg.metric = metric_code(metric)
        cfg.metric_shift = max(0, round(2.0 * math.log2(d / 12.0)))
        cfg.level = int(round(2 * d))
        radii = [
            int(round(CORDIC_GAIN * d * math.sqrt(GEOMETRY_R2[g])))
            for g in RING_GEOMETRY[code]
        ]
        cfg.radius = radii + [0] * (NUM_RINGS - rings)
        cfg.thr = [(radii[c] + radii[c + 1] + 1) // 2 for c in range(rings - 1)]
        cfg.thr += [1023] * (NUM_THR - len(cfg.thr))
        if k == 0.0:
            cfg.pwl_bp, cfg.pwl_slope, cfg.pwl_icpt = euclid_pwl()
        else:
            p_max = min((1 << PROD_W) - 1, int(1.3 * radii[-1] ** 2))
            cfg.pwl_bp, cfg.pwl_slope, cfg.pwl_icpt = fit_pwl(k, p_max)
        for name, value in fields.items():
            if not hasattr(cfg, name):
                raise AttributeError(name)
            setattr(cfg, name, value)
        return cfg

    def copy(self):
        return dataclasses.replace(
            self,
            thr=list(self.thr),
            radius=list(self.radius),
            pwl_bp=list(self.pwl_bp),
            pwl_slope=list(self.pwl_slope),
            pwl_icpt=list(self.pwl_icpt),
        )

    def key(self):
        # every field is a number or a flat list, so no deep copy is needed
        return tuple(
            tuple(v) if isinstance(v, list) else v
            for v in (getattr(self, name) for name in _FIELD_NAMES)
        )


_FIELD_NAMES = tuple(f.name for f in dataclasses.fields(Config))


def euclid_pwl():
    bp = [s << 17 for s in range(PWL_SEGS)]
    slope = [10107] * PWL_SEGS
    icpt = [(10107 * s + 4) >> 3 for s in range(PWL_SEGS)]
    return bp, slope, icpt


def fit_pwl(k, p_max):
    """Chord fit of unit_weight over eight equal segments of 0 .. p_max."""
    bp = [int(round(s * p_max / PWL_SEGS)) for s in range(PWL_SEGS)]
    ends = bp[1:] + [p_max]
    slope, icpt = [], []
    slope_max = (1 << (SLOPE_W - 1)) - 1
    icpt_max = (1 << WEIGHT_W) - 1
    for lo, hi in zip(bp, ends):
        w_lo = float(unit_weight(lo, k))
        w_hi = float(unit_weight(hi, k))
        gradient = (w_hi - w_lo) / (hi - lo) * (1 << SLOPE_FRAC)
        slope.append(int(np.clip(round(gradient), -slope_max - 1, slope_max)))
        icpt.append(int(np.clip(round(w_lo), 0, icpt_max)))
    return bp, slope, icpt


# packed layout of nc_bank_t, first field most significant
BANK_FIELDS = (
    ("fmt", 2, 1),
    ("metric", 1, 1),
    ("win_n", 4, 1),
    ("metric_shift", 3, 1),
    ("slip_thr", 5, 1),
    ("level", MAG_W, 1),
    ("fot_en", 1, 1),
    ("fot_hold", 1, 1),
    ("fot_clear", 1, 1),
    ("fot_kp", 3, 1),
    ("fot_ki", 3, 1),
    ("thr", MAG_W, NUM_THR),
    ("radius", MAG_W, NUM_RINGS),
    ("pwl_bp", PROD_W, PWL_SEGS),
    ("pwl_slope", SLOPE_W, PWL_SEGS),
    ("pwl_icpt", WEIGHT_W, PWL_SEGS),
)
BANK_W = sum(width * count for _, width, count in BANK_FIELDS)
TAG_W = 3 + EPOCH_W


def pack_bank(cfg):
    word = 0
    for name, width, count in BANK_FIELDS:
        mask = (1 << width) - 1
        value = getattr(cfg, name)
        if count == 1:
            word = (word << width) | (int(value) & mask)
        else:
            # element count-1 is the most significant of a packed array
            for i in reversed(range(count)):
                word = (word << width) | (int(value[i]) & mask)
    return word


def unpack_bank(word):
    cfg = Config()
    position = BANK_W
    for name, width, count in BANK_FIELDS:
        mask = (1 << width) - 1
        position -= width * count
        chunk = word >> position
        if count == 1:
            setattr(cfg, name, chunk & mask)
        else:
            values = [(chunk >> (width * i)) & mask for i in range(count)]
            if name == "pwl_slope":
                values = [v - (1 << width) if v >> (width - 1) else v for v in values]
            setattr(cfg, name, values)
    return cfg


def pack_banks(bank0, bank1):
    """Value of an nc_bank_t [1:0] port (bank 1 in the upper half)."""
    return (pack_bank(bank1) << BANK_W) | pack_bank(bank0)


def pack_tag(valid, bank=0, epoch=0, first=0):
    return (
        (int(valid) & 1) << (EPOCH_W + 2)
        | (int(bank) & 1) << (EPOCH_W + 1)
        | (int(epoch) & ((1 << EPOCH_W) - 1)) << 1
        | (int(first) & 1)
    )


def unpack_tag(word):
    word = int(word)
    return {
        "valid": (word >> (EPOCH_W + 2)) & 1,
        "bank": (word >> (EPOCH_W + 1)) & 1,
        "epoch": (word >> 1) & ((1 << EPOCH_W) - 1),
        "first": word & 1,
    }


def read_package(path=None):
    """Integer localparams of rtl/nc_pkg.sv that are plain literals."""
    if path is None:
        path = Path(__file__).resolve().parents[3] / "rtl" / "nc_pkg.sv"
    text = Path(path).read_text()
    values = {}
    for name, value in re.findall(r"localparam\s+int\s+(\w+)\s*=\s*(\d+)\s*;", text):
        values[name] = int(value)
    return values


def pack_lanes(values, width):
    """Packed array value with element 0 in the least significant bits.

    The last axis of values is packed first, so values[j][b] of a
    [LANES][PHASES][W] port is element j*PHASES + b.
    """
    flat = np.asarray(values, dtype=np.int64).reshape(-1)
    mask = (1 << width) - 1
    word = 0
    for value in flat[::-1]:
        word = (word << width) | (int(value) & mask)
    return word


def unpack_lanes(word, width, count, signed=False):
    mask = (1 << width) - 1
    word = int(word)
    values = np.array([(word >> (width * i)) & mask for i in range(count)], dtype=np.int64)
    if signed:
        values = np.where(values >> (width - 1), values - (1 << width), values)
    return values
