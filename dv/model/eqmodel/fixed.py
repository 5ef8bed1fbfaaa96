"""Bit-exact fixed-point twin of the equalizer.

Cycles are counted from the first cycle after reset (cycle 0). A call of
``EqTwin.cycle`` is one clock cycle: a beat given to it enters in that cycle,
and every change that the specification places at the end of a cycle is
applied before the call returns.

Tap accumulators are ``acc_re`` and ``acc_im``, int64 arrays of shape
(4, 15) indexed [filter, tap] with filters xx, xy, yx, yy. ``prev_re`` and
``prev_im`` hold ``h_prev``. The staged taps and the snapshot are int64 arrays
of 120 components in register order, ``i = 2*(15*f + n) + part``.
"""

from collections import deque
from dataclasses import dataclass

import numpy as np

from . import regs
from .regs import (
    CMD_CAPTURE,
    CMD_CENTRE,
    CMD_LOAD,
    CMD_ORTHO,
    MODE_CMA,
    MODE_DD,
    MODE_RDE,
    Bank,
)

FILTERS = 4
TAPS = 15
CENTRE = 7
HIST = TAPS - 2
CAR_N_MAX = 7
TRIG_FRAC = 11
ROT_FRAC = 2
TURN = 4096
CORDIC_ATAN = (8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1, 1, 0)


@dataclass
class EqConfig:
    """Word lengths, shifts and cycle offsets, with the package values as defaults."""

    sym_w: int = 9
    tap_w: int = 10
    tap_frac: int = 8
    acc_w: int = 24
    err_w: int = 12
    dd_frac: int = 4
    metric_w: int = 12
    metric_shift: int = 2 * ROT_FRAC
    car_phases: int = 32
    freq_w: int = 16
    freq_angle_shift: int = 6
    z1_w: int = 13
    z2_shift: int = 10
    z4_shift: int = 10
    mean_w: int = 28
    cordic_iter: int = 16
    epm_w: int = 28
    epm_shift: int = 8
    adapt_lanes: int = 0

    latency: int = 8
    tap_read: int = -1
    tap_write: int = 40
    freq_read: int = 8
    freq_write: int = 46
    commit_hold: int = 46
    epm_write: int = 38
    beat_count_delay: int = 1
    out_sat_delay: int = 11
    acc_sat_delay: int = 42

    @property
    def acc_shift(self):
        return self.acc_w - self.tap_w

    @property
    def acc_max(self):
        return (1 << (self.acc_w - 1)) - 1

    @property
    def spike(self):
        return 1 << (self.tap_frac + self.acc_shift)

    @property
    def d_adapt(self):
        return self.tap_write - self.tap_read + 1


@dataclass(frozen=True)
class Geometry:
    lanes: int
    samples: int
    adapt_lanes: int
    a0: int
    a1: int
    s0: int
    s1: int
    centre: int

    @classmethod
    def of(cls, lanes, config=None):
        adapt = (config.adapt_lanes if config and config.adapt_lanes else min(lanes, 16))
        a0 = (lanes - adapt) // 2
        a1 = a0 + adapt - 1
        return cls(lanes, 2 * lanes, adapt, a0, a1, max(a0 - CAR_N_MAX, 0),
                   min(a1 + CAR_N_MAX, lanes - 1), lanes // 2)


# primitives

def rnd(v, s):
    if s <= 0:
        return v
    return (v + (1 << (s - 1))) >> s


def rs(v, s):
    v = np.asarray(v, dtype=np.int64)
    return np.sign(v) * rnd(np.abs(v), s)


def sat(v, w):
    return np.clip(v, -(1 << (w - 1)), (1 << (w - 1)) - 1)


def signed(value, width):
    value = int(value) & ((1 << width) - 1)
    return value - (1 << width) if value >> (width - 1) else value


_quarter = 2.0 * np.pi * np.arange(1024) / TURN
COS_QUARTER = np.floor(2048.0 * np.cos(_quarter) + 0.5).astype(np.int64)
SIN_QUARTER = np.floor(2048.0 * np.sin(_quarter) + 0.5).astype(np.int64)
_q = np.arange(TURN) >> 10
_t = np.arange(TURN) & 1023
_cq = COS_QUARTER[_t]
_sq = SIN_QUARTER[_t]
COS_TABLE = np.select([_q == 0, _q == 1, _q == 2], [_cq, -_sq, -_cq], _sq)
SIN_TABLE = np.select([_q == 0, _q == 1, _q == 2], [_sq, _cq, -_sq], -_cq)


def trig(u):
    u = np.asarray(u, dtype=np.int64) % TURN
    return COS_TABLE[u], SIN_TABLE[u]


HALF_LEVELS = (1, 2, 4, 8)


def ring_table(fmt):
    levels = range(1, 2 * HALF_LEVELS[fmt], 2)
    return tuple(sorted({a * a + b * b for a in levels for b in levels}))


RING_Q = tuple(ring_table(fmt) for fmt in range(4))


def _cordic_scalar(x, y, iterations):
    if x == 0 and y == 0:
        return 0
    z = 0
    if x < 0:
        x, y, z = -x, -y, 32768
    for i in range(iterations):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + CORDIC_ATAN[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - CORDIC_ATAN[i]
    z %= 65536
    return z - 65536 if z >= 32768 else z


def cordic_angle(re, im, iterations=16):
    """Angle of (re, im) in 65,536 counts to a turn, as a signed 16-bit value."""
    if np.ndim(re) == 0 and np.ndim(im) == 0:
        return _cordic_scalar(int(re), int(im), iterations)
    re, im = np.broadcast_arrays(np.asarray(re, dtype=np.int64), np.asarray(im, dtype=np.int64))
    out = [_cordic_scalar(int(a), int(b), iterations) for a, b in zip(re.ravel(), im.ravel())]
    return np.array(out, dtype=np.int64).reshape(re.shape)


# filter

def round_taps(acc_re, acc_im, config):
    lo, hi = -(1 << (config.tap_w - 1)), (1 << (config.tap_w - 1)) - 1
    return (np.clip(rnd(acc_re, config.acc_shift), lo, hi),
            np.clip(rnd(acc_im, config.acc_shift), lo, hi))


def _fir_index(lanes):
    j = np.arange(lanes)[:, None]
    n = np.arange(TAPS)[None, :]
    return 2 * j + 1 - n + HIST


def _tap_matrix(tap_re, tap_im):
    """(60, 4) matrix from windows [xr, xi, yr, yi] to [sx_re, sx_im, sy_re, sy_im]."""
    m = np.zeros((4, TAPS, 4), dtype=np.float64)
    for out, (direct, cross) in enumerate(((0, 1), (2, 3))):
        for src, filt in ((0, direct), (2, cross)):
            m[src, :, 2 * out] = tap_re[filt]
            m[src + 1, :, 2 * out] = -tap_im[filt]
            m[src, :, 2 * out + 1] = tap_im[filt]
            m[src + 1, :, 2 * out + 1] = tap_re[filt]
    return m.reshape(4 * TAPS, 4)


def _fir(ext, index, matrix, config):
    window = np.concatenate([np.asarray(e, dtype=np.float64)[index] for e in ext], axis=1)
    # exact in float64: every sum stays far below 2^53
    s = (window @ matrix).astype(np.int64)
    r = rnd(s, config.tap_frac)
    out = np.clip(r, -(1 << (config.sym_w - 1)), (1 << (config.sym_w - 1)) - 1)
    clamped = out != r
    return (out[:, 0].copy(), out[:, 1].copy(), out[:, 2].copy(), out[:, 3].copy(),
            clamped[:, 0] | clamped[:, 1], clamped[:, 2] | clamped[:, 3])


def fir_beat(tap_re, tap_im, ext_x_i, ext_x_q, ext_y_i, ext_y_q, lanes, config=None):
    """Filter output of one beat.

    tap_re, tap_im are the rounded taps, shape (4, 15). Each ext_* array is
    the stream of one component, the 13 previous samples followed by the
    SAMPLES samples of the beat. Returns (x_i, x_q, y_i, y_q, x_sat, y_sat).
    """
    return _fir((ext_x_i, ext_x_q, ext_y_i, ext_y_q), _fir_index(lanes),
                _tap_matrix(tap_re, tap_im), config or EqConfig())


# adaptation error

@dataclass
class ErrorBeat:
    """Errors of one beat, shape (2, ADAPT_LANES) per array, polarization first."""

    err_i: np.ndarray
    err_q: np.ndarray
    dd_i: np.ndarray = None
    dd_q: np.ndarray = None
    dec_i: np.ndarray = None
    dec_q: np.ndarray = None
    phase: np.ndarray = None
    rotation: np.ndarray = None


def rotation_index(freq, geometry, config=None):
    config = config or EqConfig()
    k = np.arange(geometry.s0, geometry.s1 + 1, dtype=np.int64)
    return rnd((k - geometry.centre) * int(freq), config.freq_angle_shift) % TURN


def slice_component(w, grid, fmt):
    """Point (output units) and distance (2 fractional bits) of each component."""
    half = HALF_LEVELS[fmt]
    mag = np.abs(w)
    # number of j in 1 .. H-1 with |w| >= 8*G*j
    m = np.minimum(mag // (8 * grid), half - 1) if grid else np.full(w.shape, half - 1)
    point = np.where(w < 0, -1, 1) * (2 * m + 1) * grid
    delta = mag - 4 * (2 * m + 1) * grid
    return point, delta


def carrier_search(sym_i, sym_q, freq, bank, geometry, config=None):
    """DD term of the adaptation lanes of one polarization.

    sym_i, sym_q are the filter outputs of all lanes. Returns (dd_i, dd_q,
    dec_i, dec_q, winning phase index 32*bw, u of the adaptation lanes).
    """
    config = config or EqConfig()
    g = geometry
    y_i = np.asarray(sym_i, dtype=np.int64)[g.s0:g.s1 + 1]
    y_q = np.asarray(sym_q, dtype=np.int64)[g.s0:g.s1 + 1]
    u = rotation_index(freq, g, config)
    c, s = trig(u)
    v_shift = TRIG_FRAC - ROT_FRAC
    v_i = rnd(y_i * c + y_q * s, v_shift)
    v_q = rnd(y_q * c - y_i * s, v_shift)

    step = TURN // 4 // config.car_phases
    pc, ps = trig(step * np.arange(config.car_phases))
    pc, ps = pc[:, None], ps[:, None]
    w_i = rnd(v_i[None, :] * pc + v_q[None, :] * ps, TRIG_FRAC)
    w_q = rnd(v_q[None, :] * pc - v_i[None, :] * ps, TRIG_FRAC)
    point_i, delta_i = slice_component(w_i, bank.grid, bank.fmt)
    point_q, delta_q = slice_component(w_q, bank.grid, bank.fmt)
    metric = np.minimum((delta_i * delta_i + delta_q * delta_q) >> config.metric_shift,
                        (1 << config.metric_w) - 1)

    # window sums clipped to the search lanes
    csum = np.concatenate([np.zeros((config.car_phases, 1), dtype=np.int64),
                           np.cumsum(metric, axis=1)], axis=1)
    lanes = np.arange(g.a0, g.a1 + 1) - g.s0
    top = np.minimum(lanes + bank.car_n, g.s1 - g.s0) + 1
    bottom = np.maximum(lanes - bank.car_n, 0)
    sums = csum[:, top] - csum[:, bottom]
    winner = np.argmin(sums, axis=0)

    d_i = point_i[winner, lanes]
    d_q = point_q[winner, lanes]
    u_a = u[lanes]
    phase = (step * winner + u_a) % TURN
    c, s = trig(phase)
    dd_shift = TRIG_FRAC - config.dd_frac
    dd_i = rnd(d_i * c - d_q * s, dd_shift)
    dd_q = rnd(d_i * s + d_q * c, dd_shift)
    return dd_i, dd_q, d_i, d_q, step * winner, u_a


def error_beat(y_x, y_y, bank, freq, lanes=128, config=None):
    """Errors of one beat from its filter output y_x = (i, q), y_y and F = (F_x, F_y)."""
    config = config or EqConfig()
    g = Geometry.of(lanes, config)
    errsh = bank.errsh()
    err_i = np.zeros((2, g.adapt_lanes), dtype=np.int64)
    err_q = np.zeros_like(err_i)
    result = ErrorBeat(err_i, err_q)
    if bank.mode == MODE_DD:
        for name in ("dd_i", "dd_q", "dec_i", "dec_q", "phase", "rotation"):
            setattr(result, name, np.zeros_like(err_i))
    for pol, (sym_i, sym_q) in enumerate((y_x, y_y)):
        y_i = np.asarray(sym_i, dtype=np.int64)[g.a0:g.a1 + 1]
        y_q = np.asarray(sym_q, dtype=np.int64)[g.a0:g.a1 + 1]
        p = y_i * y_i + y_q * y_q
        if bank.mode == MODE_CMA:
            raw_i, raw_q = y_i * (p - bank.r2), y_q * (p - bank.r2)
        elif bank.mode == MODE_RDE:
            q = np.array(RING_Q[bank.fmt], dtype=np.int64)
            g2 = bank.grid * bank.grid
            mid = (q[:-1] + q[1:]) // 2 * g2
            ring = (p[:, None] >= mid[None, :]).sum(axis=1)
            radius = q[ring] * g2
            raw_i, raw_q = y_i * (p - radius), y_q * (p - radius)
        else:
            dd = carrier_search(sym_i, sym_q, freq[pol], bank, g, config)
            for name, value in zip(("dd_i", "dd_q", "dec_i", "dec_q", "phase", "rotation"), dd):
                getattr(result, name)[pol] = value
            raw_i = (y_i << config.dd_frac) - dd[0]
            raw_q = (y_q << config.dd_frac) - dd[1]
        err_i[pol] = sat(rnd(raw_i, errsh), config.err_w)
        err_q[pol] = sat(rnd(raw_q, errsh), config.err_w)
    return result


# frequency estimate

def freq_sum(sym_i, sym_q, zsh, geometry, config=None):
    """Sum over the search lanes of the differential fourth power, (re, im)."""
    config = config or EqConfig()
    g = geometry
    yi = np.asarray(sym_i, dtype=np.int64)[g.s0:g.s1 + 1]
    yq = np.asarray(sym_q, dtype=np.int64)[g.s0:g.s1 + 1]
    z_i = yi[1:] * yi[:-1] + yq[1:] * yq[:-1]
    z_q = yq[1:] * yi[:-1] - yi[1:] * yq[:-1]
    z1_i = sat(rnd(z_i, zsh), config.z1_w)
    z1_q = sat(rnd(z_q, zsh), config.z1_w)
    z2_i = rnd(z1_i * z1_i - z1_q * z1_q, config.z2_shift)
    z2_q = rnd(2 * z1_i * z1_q, config.z2_shift)
    z4_i = rnd(z2_i * z2_i - z2_q * z2_q, config.z4_shift)
    z4_q = rnd(2 * z2_i * z2_q, config.z4_shift)
    return int(z4_i.sum()), int(z4_q.sum())


def mean_shift(acc_re, acc_im, config=None):
    """Shift t of m = acc >> t that the CORDIC takes: the least that brings both components into its word.

    The angle of acc is the angle of the running mean whatever FAVG the
    register was built under.
    """
    config = config or EqConfig()
    low, high = -(1 << (config.mean_w - 1)), (1 << (config.mean_w - 1)) - 1
    shift = 0
    while not (low <= acc_re >> shift <= high and low <= acc_im >> shift <= high):
        shift += 1
    return shift


def freq_update(acc_re, acc_im, sym_i, sym_q, favg, zsh, geometry, config=None):
    """One beat's update of one polarization: returns (acc_re, acc_im, F).

    The averaging register holds 2^FAVG times the running mean.
    """
    config = config or EqConfig()
    sum_re, sum_im = freq_sum(sym_i, sym_q, zsh, geometry, config)
    acc_re = int(acc_re) - (int(acc_re) >> favg) + sum_re
    acc_im = int(acc_im) - (int(acc_im) >> favg) + sum_im
    shift = mean_shift(acc_re, acc_im, config)
    return acc_re, acc_im, cordic_angle(acc_re >> shift, acc_im >> shift, config.cordic_iter)


# gradient and input power

def gradient(err_i, err_q, win_i, win_q):
    """g_ab of one output a and input b: errors (ADAPT_LANES,), windows (ADAPT_LANES, 15).

    win[k, n] is sample 2k+1-n of input b relative to the first adaptation lane.
    Returns (g_re, g_im), each of shape (15,).
    """
    er = np.asarray(err_i, dtype=np.int64)
    ei = np.asarray(err_q, dtype=np.int64)
    return er @ win_i + ei @ win_q, ei @ win_i - er @ win_q


def adapt_windows(ext, geometry):
    """(ADAPT_LANES, 15) windows of one extended component stream."""
    k = np.arange(geometry.a0, geometry.a1 + 1)[:, None]
    n = np.arange(TAPS)[None, :]
    return np.asarray(ext, dtype=np.int64)[2 * k + 1 - n + HIST]


def input_power(smp_i, smp_q, geometry):
    lo, hi = 2 * geometry.a0, 2 * geometry.a1 + 2
    i = np.asarray(smp_i, dtype=np.int64)[lo:hi]
    q = np.asarray(smp_q, dtype=np.int64)[lo:hi]
    return int((i * i + q * q).sum())


def centre_taps(config):
    re = np.zeros((FILTERS, TAPS), dtype=np.int64)
    im = np.zeros((FILTERS, TAPS), dtype=np.int64)
    re[0, CENTRE] = re[3, CENTRE] = config.spike
    return re, im


def to_components(re, im):
    out = np.empty(2 * FILTERS * TAPS, dtype=np.int64)
    out[0::2] = np.asarray(re).reshape(-1)
    out[1::2] = np.asarray(im).reshape(-1)
    return out


def from_components(values):
    values = np.asarray(values, dtype=np.int64)
    return values[0::2].reshape(FILTERS, TAPS), values[1::2].reshape(FILTERS, TAPS)


# cycle model

class Apb:
    """One APB transfer; the cycle it is given to is its access cycle."""

    def __init__(self, write, addr, data=0, strb=0xF):
        self.write = bool(write)
        self.addr = int(addr)
        self.data = int(data) & 0xFFFFFFFF
        self.strb = int(strb) & 0xF

    def __repr__(self):
        kind = "write" if self.write else "read"
        return f"Apb({kind} 0x{self.addr:03x} 0x{self.data:08x} strb {self.strb:x})"


def strobe_mask(strb):
    return sum(0xFF << (8 * byte) for byte in range(4) if strb >> byte & 1)


@dataclass
class _Beat:
    entry: int
    bank: int
    settings: Bank
    out: tuple
    record: bool
    win: tuple
    power: tuple
    errors: ErrorBeat = None
    grad: tuple = None


@dataclass
class _Registers:
    """Readable state as it stands during one cycle."""

    active_bank: int
    holding: bool
    los: tuple
    errors: int
    counters: dict
    epm: tuple
    freq: tuple
    staging: dict
    staged: np.ndarray
    snapshot: np.ndarray


COUNTERS = {
    regs.BEAT_COUNT: "beat",
    regs.SAT_COUNT_X: "sat_x",
    regs.SAT_COUNT_Y: "sat_y",
    regs.ACC_SAT_COUNT: "acc_sat",
    regs.COMMIT_COUNT: "commit",
    regs.REFUSE_COUNT: "refuse",
}


class EqTwin:
    """The equalizer, cycle by cycle, from the first cycle after reset."""

    def __init__(self, lanes=128, config=None, trace=False):
        self.config = config or EqConfig()
        self.lanes = lanes
        self.geometry = Geometry.of(lanes, self.config)
        self.trace_on = trace
        self._fir_index = _fir_index(lanes)
        self.reset()

    # state

    def reset(self):
        cfg = self.config
        g = self.geometry
        self.cycle_count = 0
        self.outputs = []
        self.trace = []
        self.acc_re, self.acc_im = centre_taps(cfg)
        self.prev_re, self.prev_im = self.acc_re.copy(), self.acc_im.copy()
        self.staged = np.zeros(2 * FILTERS * TAPS, dtype=np.int64)
        self.snapshot = np.zeros(2 * FILTERS * TAPS, dtype=np.int64)
        self.staging = Bank().to_words()
        self.banks = [Bank(), Bank()]
        self.active_bank = 0
        self.freq = [0, 0]
        self.freq_acc = [(0, 0), (0, 0)]
        self.epm = [0, 0]
        self.los = (0, 0)
        self.errors = 0
        self.counters = {name: 0 for name in COUNTERS.values()}
        self.hist = [np.zeros(HIST, dtype=np.int64) for _ in range(4)]
        self.last_commit = None
        self.discard_upto = None
        self.acc_sat_updates = 0

        taps = round_taps(self.acc_re, self.acc_im, cfg)
        self._tap_matrix_now = _tap_matrix(*taps)
        self._taps_dirty = False
        depth = max(1, 1 - cfg.tap_read)
        self._tap_history = deque([self._tap_matrix_now] * depth, maxlen=depth)
        self._pipe = deque()
        self._err_stage = deque()
        self._tap_updates = deque()
        self._freq_updates = deque()
        self._epm_updates = deque()
        self._counter_events = deque()
        self._flag_events = deque()
        self._los_updates = deque()
        self._pending_cmd = None
        self._pending_freq = []
        self._freq_in_cycle = list(self.freq)
        self._write_now = None
        self._during = self._capture()

    @property
    def acc(self):
        return self.acc_re, self.acc_im

    def taps(self):
        """Rounded taps (re, im), shape (4, 15), as the filter would take them now."""
        return round_taps(self.acc_re, self.acc_im, self.config)

    @property
    def staged_bank(self):
        return Bank.from_words(self.staging)

    def holding(self, cycle=None):
        cycle = self.cycle_count if cycle is None else cycle
        return (self.last_commit is not None
                and self.last_commit < cycle < self.last_commit + self.config.commit_hold)

    def _capture(self):
        return _Registers(
            active_bank=self.active_bank,
            holding=self.holding(),
            los=self.los,
            errors=self.errors,
            counters=dict(self.counters),
            epm=tuple(self.epm),
            freq=tuple(self.freq),
            staging=dict(self.staging),
            staged=self.staged,
            snapshot=self.snapshot,
        )

    # one cycle

    def cycle(self, valid, x_i=None, x_q=None, y_i=None, y_q=None, apb=None):
        """Advance one clock cycle; returns (prdata, pslverr) of apb, or None."""
        response = None
        if apb is not None:
            if self.cycle_count == 0:
                raise ValueError("no access phase can complete in the first cycle after reset")
            response = self._access(apb)
        self._step(bool(valid), (x_i, x_q, y_i, y_q), record=True)
        return response

    def run(self, valid, x_i, x_q, y_i, y_q):
        """Fast path without APB: returns (x_i, x_q, y_i, y_q), each (beats, LANES).

        Outputs are returned by beat, not appended to ``outputs``, including
        those of beats still inside the block when the call returns.
        """
        valid = np.asarray(valid, dtype=bool)
        samples = [np.asarray(a, dtype=np.int64) for a in (x_i, x_q, y_i, y_q)]
        beats = int(valid.sum())
        if any(a.shape != (beats, self.geometry.samples) for a in samples):
            raise ValueError(f"sample arrays must have shape ({beats}, {self.geometry.samples})")
        out = np.zeros((4, beats, self.lanes), dtype=np.int64)
        index = 0
        for flag in valid:
            if flag:
                beat = self._step(True, [a[index] for a in samples], record=False)
                for part in range(4):
                    out[part, index] = beat.out[part]
                index += 1
            else:
                self._step(False, None, record=False)
        return out[0], out[1], out[2], out[3]

    def _step(self, valid, samples, record):
        cfg = self.config
        g = self.geometry
        now = self.cycle_count
        self._during = self._capture()

        # taps at the start of this cycle
        if self._taps_dirty:
            self._tap_matrix_now = _tap_matrix(*round_taps(self.acc_re, self.acc_im, cfg))
            self._taps_dirty = False
        self._tap_history.append(self._tap_matrix_now)

        # entry
        beat = None
        if valid:
            beat = self._enter(now, samples, record)
            self._counter_events.append((now + cfg.beat_count_delay, "beat", 1))

        # output
        while self._pipe and self._pipe[0].entry + cfg.latency <= now:
            leaving = self._pipe.popleft()
            if leaving.record:
                self.outputs.append((now,) + tuple(leaving.out[:4]))
            sat_x, sat_y = int(leaving.out[4].sum()), int(leaving.out[5].sum())
            if sat_x or sat_y:
                self._counter_events.append((now + cfg.out_sat_delay - cfg.latency, "sat_x", sat_x))
                self._counter_events.append((now + cfg.out_sat_delay - cfg.latency, "sat_y", sat_y))
                self._flag_events.append((now + cfg.out_sat_delay - cfg.latency, regs.ERR_OUT_SAT))

        # error stage, with F as it stands in this cycle
        while self._err_stage and self._err_stage[0].entry + cfg.freq_read <= now:
            self._error_stage(self._err_stage.popleft())

        self._end_of_cycle(now)
        self.cycle_count = now + 1
        return beat

    def _enter(self, now, samples, record):
        cfg = self.config
        g = self.geometry
        ext = []
        for part in range(4):
            smp = np.asarray(samples[part], dtype=np.int64)
            if smp.shape != (g.samples,):
                raise ValueError(f"a beat has {g.samples} samples per component")
            ext.append(np.concatenate([self.hist[part], smp]))
            self.hist[part] = smp[g.samples - HIST:].copy()
        out_tuple = _fir(ext, self._fir_index, self._tap_history[0], cfg)
        win = tuple(adapt_windows(e, g) for e in ext)
        power = (input_power(samples[0], samples[1], g), input_power(samples[2], samples[3], g))
        beat = _Beat(now, self.active_bank, self.banks[self.active_bank], out_tuple, record,
                     win, power)
        self._pipe.append(beat)
        self._err_stage.append(beat)
        return beat

    def _error_stage(self, beat):
        cfg = self.config
        g = self.geometry
        bank = beat.settings
        y_x, y_y = beat.out[0:2], beat.out[2:4]
        freq_used = tuple(self.freq)
        errors = error_beat(y_x, y_y, bank, freq_used, self.lanes, cfg)
        beat.errors = errors

        # frequency estimate
        if not bank.fhold:
            values = []
            for pol, (sym_i, sym_q) in enumerate((y_x, y_y)):
                acc_re, acc_im = self.freq_acc[pol]
                acc_re, acc_im, freq = freq_update(acc_re, acc_im, sym_i, sym_q, bank.favg,
                                                   bank.zsh, g, cfg)
                self.freq_acc[pol] = (acc_re, acc_im)
                values.append(freq)
            self._freq_updates.append((beat.entry + cfg.freq_write, values))

        # error power
        shift = g.adapt_lanes.bit_length() - 1
        power = ((errors.err_i ** 2 + errors.err_q ** 2).sum(axis=1) >> shift).tolist()
        self._epm_updates.append((beat.entry + cfg.epm_write, power))

        # gradients, filters xx, xy, yx, yy
        xi, xq, yi, yq = beat.win
        grad_re = np.zeros((FILTERS, TAPS), dtype=np.int64)
        grad_im = np.zeros((FILTERS, TAPS), dtype=np.int64)
        for out_pol in range(2):
            for in_pol, (win_i, win_q) in enumerate(((xi, xq), (yi, yq))):
                filt = 2 * out_pol + in_pol
                grad_re[filt], grad_im[filt] = gradient(errors.err_i[out_pol],
                                                        errors.err_q[out_pol], win_i, win_q)
        beat.grad = (grad_re, grad_im)
        beat.win = None
        self._tap_updates.append(beat)

        if self.trace_on:
            self.trace.append({
                "entry": beat.entry,
                "bank": beat.bank,
                "mode": bank.mode,
                "freq": freq_used,
                "err_i": errors.err_i.copy(),
                "err_q": errors.err_q.copy(),
                "dec_i": None if errors.dec_i is None else errors.dec_i.copy(),
                "dec_q": None if errors.dec_q is None else errors.dec_q.copy(),
                "phase": None if errors.phase is None else (errors.phase + errors.rotation) % TURN,
                "power": beat.power,
            })

    def _end_of_cycle(self, now):
        cfg = self.config
        write = self._write_now
        self._write_now = None

        # counters and sticky flags
        # a beat's count can be queued behind a saturation that is due later, so sort first
        self._counter_events = deque(sorted(self._counter_events))
        while self._counter_events and self._counter_events[0][0] <= now + 1:
            _, name, count = self._counter_events.popleft()
            self.counters[name] = (self.counters[name] + count) & 0xFFFFFFFF
        self._flag_events = deque(sorted(self._flag_events))
        flags = 0
        while self._flag_events and self._flag_events[0][0] <= now + 1:
            flags |= self._flag_events.popleft()[1]

        # frequency estimate: a register write wins over an update, and a byte
        # that it leaves unwritten keeps F of its access cycle
        self._freq_in_cycle = list(self.freq)
        while self._freq_updates and self._freq_updates[0][0] <= now:
            _, values = self._freq_updates.popleft()
            self.freq = list(values)
        for pol, data, mask, kept in self._pending_freq:
            merged = (kept & 0xFFFF & ~mask) | (data & mask)
            self.freq[pol] = signed(merged, cfg.freq_w)
        self._pending_freq = []

        # error power monitor
        while self._epm_updates and self._epm_updates[0][0] <= now:
            _, power = self._epm_updates.popleft()
            for pol in range(2):
                self.epm[pol] = (self.epm[pol] + ((power[pol] - self.epm[pol]) >> cfg.epm_shift))
                self.epm[pol] &= (1 << cfg.epm_w) - 1

        # taps
        cmd = None
        if self._pending_cmd is not None and self._pending_cmd[0] == now:
            cmd = self._pending_cmd[1]
            self._pending_cmd = None
        if cmd == CMD_CAPTURE:
            self.snapshot = to_components(self.acc_re, self.acc_im)
        ortho_from = None
        if cmd == CMD_ORTHO:
            ortho_from = (self.acc_re.copy(), self.acc_im.copy())
        while self._tap_updates and self._tap_updates[0].entry + cfg.tap_write <= now:
            beat = self._tap_updates.popleft()
            self.los = (int(beat.power[0] < beat.settings.los_thr),
                        int(beat.power[1] < beat.settings.los_thr))
            discarded = self.discard_upto is not None and beat.entry <= self.discard_upto
            replaced = cmd in (CMD_LOAD, CMD_CENTRE, CMD_ORTHO)
            if discarded or replaced or beat.settings.freeze or any(self.los):
                continue
            self._apply_update(now, beat)
        if cmd == CMD_LOAD:
            staged_re, staged_im = from_components(self.staged)
            self.acc_re = np.maximum(staged_re, -cfg.acc_max)
            self.acc_im = np.maximum(staged_im, -cfg.acc_max)
        elif cmd == CMD_CENTRE:
            self.acc_re, self.acc_im = centre_taps(cfg)
        elif cmd == CMD_ORTHO:
            old_re, old_im = ortho_from
            self.acc_re, self.acc_im = old_re.copy(), old_im.copy()
            self.acc_re[3], self.acc_im[3] = old_re[0, ::-1], -old_im[0, ::-1]
            self.acc_re[2], self.acc_im[2] = -old_re[1, ::-1], old_im[1, ::-1]
        if cmd in (CMD_LOAD, CMD_CENTRE, CMD_ORTHO):
            self.prev_re, self.prev_im = self.acc_re.copy(), self.acc_im.copy()
            self.discard_upto = now - cfg.tap_read
            self._taps_dirty = True

        # register write of this cycle
        if write is not None:
            self._apply_write(now, write)
        if flags:
            self.errors |= flags

    def _apply_update(self, now, beat):
        cfg = self.config
        bank = beat.settings
        grad_re, grad_im = beat.grad
        leak = bank.leak
        new = []
        saturated = False
        for h, prev, grad in ((self.acc_re, self.prev_re, grad_re),
                              (self.acc_im, self.prev_im, grad_im)):
            value = h - rs(grad, bank.mu())
            if leak:
                value = value - rs(prev, leak)
            saturated |= bool(np.any(np.abs(value) > cfg.acc_max))
            new.append(np.clip(value, -cfg.acc_max, cfg.acc_max))
        self.prev_re, self.prev_im = self.acc_re, self.acc_im
        self.acc_re, self.acc_im = new
        self._taps_dirty = True
        if saturated:
            self.acc_sat_updates += 1
            delay = cfg.acc_sat_delay - cfg.tap_write
            self._counter_events.append((now + delay, "acc_sat", 1))
            self._flag_events.append((now + delay, regs.ERR_ACC_SAT))

    # register port

    def _access(self, apb):
        """Decode an access in this cycle; its effects land at the end of the cycle."""
        addr = apb.addr
        if not regs.is_mapped(addr):
            return 0, True
        if not apb.write:
            return self.read_value(addr, self._during), False
        if regs.is_read_only(addr):
            return 0, True
        byte0 = apb.strb & 1
        if addr == regs.MODE and byte0 and (apb.data & 3) == 3:
            return 0, True
        if addr == regs.TAP_CMD and byte0 and (apb.data & 7) >= 5:
            return 0, True
        if addr == regs.COMMIT and byte0 and apb.data & 1 and self.holding():
            self._write_now = ("refuse", None)
            return 0, True
        self._write_now = (addr, apb)
        return 0, False

    def read_value(self, addr, state=None):
        state = state or self._capture()
        if addr in (regs.ID, regs.VERSION):
            return regs.RESET_VALUES[addr]
        if addr in regs.WO_REGS:
            return 0
        if addr == regs.STATUS:
            return (state.active_bank | int(state.holding) << 1 | state.los[0] << 4
                    | state.los[1] << 5)
        if addr == regs.ERRORS:
            return state.errors
        if addr in COUNTERS:
            return state.counters[COUNTERS[addr]]
        if addr in (regs.EPM_X, regs.EPM_Y):
            return state.epm[(addr - regs.EPM_X) // 4]
        if addr in (regs.FREQ_X, regs.FREQ_Y):
            return state.freq[(addr - regs.FREQ_X) // 4] & 0xFFFFFFFF
        if addr in regs.STAGING_REGS:
            return state.staging[addr]
        if regs.TAP_STAGE <= addr < regs.TAP_STAGE + 4 * regs.TAP_COMPONENTS:
            return int(state.staged[(addr - regs.TAP_STAGE) // 4]) & 0xFFFFFF
        if regs.TAP_SNAP <= addr < regs.TAP_SNAP + 4 * regs.TAP_COMPONENTS:
            return int(state.snapshot[(addr - regs.TAP_SNAP) // 4]) & 0xFFFFFFFF
        raise ValueError(f"unmapped address 0x{addr:03x}")

    def _apply_write(self, now, write):
        cfg = self.config
        addr, apb = write
        if addr == "refuse":
            self.counters["refuse"] = (self.counters["refuse"] + 1) & 0xFFFFFFFF
            self.errors |= regs.ERR_REFUSED
            return
        mask = strobe_mask(apb.strb)
        data = apb.data
        byte0 = apb.strb & 1
        if addr in regs.STAGING_REGS:
            keep = sum(regs.field_mask(addr, name) for name in regs.FIELDS[addr])
            merged = (self.staging[addr] & ~mask) | (data & mask)
            self.staging[addr] = merged & keep
        elif regs.TAP_STAGE <= addr < regs.TAP_STAGE + 4 * regs.TAP_COMPONENTS:
            index = (addr - regs.TAP_STAGE) // 4
            merged = ((int(self.staged[index]) & 0xFFFFFF) & ~mask) | (data & mask)
            self.staged = self.staged.copy()
            self.staged[index] = signed(merged, cfg.acc_w)
        elif addr == regs.CTRL:
            if byte0 and data & 1:
                self.counters = {name: 0 for name in self.counters}
                self.epm = [0, 0]
        elif addr == regs.COMMIT:
            if byte0 and data & 1:
                idle = self.active_bank ^ 1
                self.banks[idle] = Bank.from_words(self.staging)
                self.active_bank = idle
                self.last_commit = now
                self.counters["commit"] = (self.counters["commit"] + 1) & 0xFFFFFFFF
        elif addr == regs.TAP_CMD:
            if byte0 and data & 7:
                self._pending_cmd = (now + 1, data & 7)
        elif addr == regs.ERRORS:
            if byte0:
                self.errors &= ~(data & 7)
        elif addr in (regs.FREQ_X, regs.FREQ_Y):
            if apb.strb & 3:
                pol = (addr - regs.FREQ_X) // 4
                self._pending_freq.append((pol, data & 0xFFFF, mask & 0xFFFF,
                                           self._freq_in_cycle[pol]))
