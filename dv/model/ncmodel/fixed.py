import math

import numpy as np

from .config import (
    CAND_SPAN,
    GEOMETRY_ANGLES,
    LEVELS,
    METRIC_W,
    NCO_W,
    PHASES,
    PWL_SEGS,
    RING_COUNT,
    RING_GEOMETRY,
    SLOPE_FRAC,
    SLOPE_W,
    Config,
    d_loop,
    hold_beats,
)

CORDIC_ATAN = (8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5)
MAG_MAX = 1023
METRIC_MAX = 4095
WEIGHT_MAX = 16383
ROOT_IDX_W = 6
ROOT_FRAC = 3
A_FRAC = 0
DT_DROP = 1
NCO_MOD = 1 << NCO_W

# point angles padded to four per geometry by repeating the first
ANGLE_TABLE = np.array(
    [list(a) + [a[0]] * (4 - len(a)) for a in GEOMETRY_ANGLES], dtype=np.int64
)
GEOMETRY_MAP = [np.array(g, dtype=np.int64) for g in RING_GEOMETRY]

_angle = 2.0 * np.pi * np.arange(4096) / 4096.0
COS_TABLE = np.floor(2048.0 * np.cos(_angle) + 0.5).astype(np.int64)
SIN_TABLE = np.floor(2048.0 * np.sin(_angle) + 0.5).astype(np.int64)


def wrap_signed(value, width):
    half = 1 << (width - 1)
    return ((value + half) % (1 << width)) - half


# polar conversion

def polar(sym_i, sym_q):
    """Magnitude and 12-bit angle of the CORDIC vectoring unit."""
    i_in = np.asarray(sym_i, dtype=np.int64)
    q_in = np.asarray(sym_q, dtype=np.int64)
    zero = (i_in == 0) & (q_in == 0)

    quadrant = np.zeros(i_in.shape, dtype=np.int64)
    x0 = i_in.copy()
    y0 = q_in.copy()
    fold1 = (i_in <= 0) & (q_in > 0)
    fold2 = (i_in < 0) & (q_in <= 0)
    fold3 = (i_in >= 0) & (q_in < 0)
    quadrant[fold1], x0[fold1], y0[fold1] = 1, q_in[fold1], -i_in[fold1]
    quadrant[fold2], x0[fold2], y0[fold2] = 2, -i_in[fold2], -q_in[fold2]
    quadrant[fold3], x0[fold3], y0[fold3] = 3, -q_in[fold3], i_in[fold3]

    x = 4 * x0
    y = 4 * y0
    z = np.zeros(i_in.shape, dtype=np.int64)
    for step, atan in enumerate(CORDIC_ATAN):
        up = y >= 0
        x_next = np.where(up, x + (y >> step), x - (y >> step))
        y_next = np.where(up, y - (x >> step), y + (x >> step))
        z = np.where(up, z + atan, z - atan)
        x, y = x_next, y_next

    mag = np.minimum((x + 2) >> 2, MAG_MAX)
    angle = (1024 * quadrant + ((z + 8) >> 4)) % 4096
    mag = np.where(zero, 0, mag)
    angle = np.where(zero, 0, angle)
    return mag, angle


# frequency tracker

def shift_round(value, shift):
    """value / 2^shift rounded to nearest, halves away from zero."""
    magnitude = (abs(value) + (1 << (shift - 1))) >> shift
    return -magnitude if value < 0 else magnitude


class Tracker:
    """NCO phase, frequency and integrator of one polarization."""

    def __init__(self, lanes):
        self.lanes = lanes
        self.d_loop = d_loop(lanes)
        self.error_shift = 12 - int(math.log2(lanes))
        self.ph = 0
        self.freq = 0
        self.integ = 0

    def advance(self, cfg, beat, errors):
        """PH[t] and F[t] of beat t; errors[s] is e[s] of the beats before."""
        if cfg.fot_clear:
            self.integ = 0
            self.freq = 0
        elif cfg.fot_en and not cfg.fot_hold and beat >= self.d_loop + 1:
            error = int(errors[beat - self.d_loop]) << self.error_shift
            kp = 5 + cfg.fot_kp
            ki = kp + 7 + cfg.fot_ki
            self.integ = wrap_signed(self.integ + shift_round(error, ki), NCO_W)
            self.freq = wrap_signed(self.freq + shift_round(error, kp) + self.integ, NCO_W)
        ph, freq = self.ph, self.freq
        self.ph = wrap_signed(self.ph + self.lanes * self.freq, NCO_W)
        return ph, freq


def nco_angle(ph, freq, lanes):
    """NCO angle n[t, j] for arrays of PH[t] and F[t]."""
    ph = np.asarray(ph, dtype=np.int64)[..., None]
    freq = np.asarray(freq, dtype=np.int64)[..., None]
    lane = np.arange(lanes, dtype=np.int64)
    return ((ph + lane * freq + 2048) % NCO_MOD) >> 12


def derotate_angle(angle, nco):
    return (np.asarray(angle, dtype=np.int64) - nco) % 4096


# metric

def ring_select(mag, cfg):
    rings = RING_COUNT[cfg.fmt]
    thr = np.array(cfg.thr[: rings - 1], dtype=np.int64)
    mag = np.asarray(mag, dtype=np.int64)
    return (thr <= mag[..., None]).sum(axis=-1)


def weight(p, cfg):
    p = np.asarray(p, dtype=np.int64)
    if cfg.metric == 0:
        return np.minimum((632 * p + 32768) >> 16, WEIGHT_MAX)
    bp = np.array(cfg.pwl_bp, dtype=np.int64)
    slope = np.array(cfg.pwl_slope, dtype=np.int64)
    slope = np.where(slope >= 1 << (SLOPE_W - 1), slope - (1 << SLOPE_W), slope)
    icpt = np.array(cfg.pwl_icpt, dtype=np.int64)
    segment = (bp[1:PWL_SEGS] <= p[..., None]).sum(axis=-1)
    w = icpt[segment] + ((slope[segment] * (p - bp[segment])) >> SLOPE_FRAC)
    return np.clip(w, 0, WEIGHT_MAX)


def angle_distance(theta, geometry):
    """dtheta of every test phase, shape (..., PHASES)."""
    theta = np.asarray(theta, dtype=np.int64)
    phase = 32 * np.arange(PHASES, dtype=np.int64)
    phi = ((theta[..., None] - phase) % 1024).astype(np.int32)
    points = ANGLE_TABLE[geometry].astype(np.int32)

    # nearest of the four padded points, one at a time to keep the arrays small
    best = np.abs(phi - points[..., 0:1])
    for point in range(1, points.shape[-1]):
        np.minimum(best, np.abs(phi - points[..., point : point + 1]), out=best)
    return best.astype(np.int64)


def root_table(root_idx_w=ROOT_IDX_W, root_frac=ROOT_FRAC):
    """ROOT[i] = floor(2^root_frac * sqrt(i) + 1/2), exactly."""
    scaled = [(i << (2 * root_frac)) for i in range(1 << root_idx_w)]
    return np.array([(math.isqrt(4 * n) + 1) >> 1 for n in scaled], dtype=np.int64)


def bitlen(value):
    value = np.maximum(np.asarray(value, dtype=np.int64), 0)
    if value.size and int(value.max()) >= 1 << 52:
        length = np.zeros(value.shape, dtype=np.int64)
        for bit in range(63):
            length += value >= (1 << bit)
        return length
    # exact, because every value below 2^53 is a double
    return np.frexp(value.astype(np.float64))[1].astype(np.int64)


def weight_root(w, metric_shift, root_idx_w=ROOT_IDX_W, root_frac=ROOT_FRAC,
                a_frac=A_FRAC, dt_drop=DT_DROP):
    """Table root of the weight and the shift sa that scales root*dtheta to a."""
    w = np.asarray(w, dtype=np.int64)
    v = w << (metric_shift % 2)
    h = (metric_shift + 1) >> 1
    e = np.where(v < (1 << root_idx_w), 0, (bitlen(v) - root_idx_w + 1) >> 1)
    root = root_table(root_idx_w, root_frac)[v >> (2 * e)]
    sa = root_frac + 6 + h - e - a_frac - dt_drop
    if np.any(sa < 0):
        raise ValueError("these widths give a negative shift sa")
    return root, sa


def a_limit(metric_w=METRIC_W, a_frac=A_FRAC):
    """Clamp of a, whose square reaches the saturated metric."""
    # rounded up for an odd width, where 2^(5 + a_frac) would stop at 1024
    return 1 << ((metric_w + 1) // 2 + a_frac)


def metric(mag, angle, cfg, cand_span=CAND_SPAN, root_idx_w=ROOT_IDX_W,
           root_frac=ROOT_FRAC, a_frac=A_FRAC, dt_drop=DT_DROP, metric_w=METRIC_W):
    """Metrics of the 32 test phases, shape (..., PHASES)."""
    mag = np.asarray(mag, dtype=np.int64)
    angle = np.asarray(angle, dtype=np.int64)
    metric_max = (1 << metric_w) - 1
    a_max = a_limit(metric_w, a_frac)
    rings = RING_COUNT[cfg.fmt]
    radius = np.array(cfg.radius, dtype=np.int64)
    ring = ring_select(mag, cfg)
    best = np.full(mag.shape + (PHASES,), metric_max, dtype=np.int64)
    for offset in range(-cand_span, cand_span + 1):
        cand = ring + offset
        valid = (cand >= 0) & (cand < rings)
        cand = np.clip(cand, 0, rings - 1)
        x_rad = radius[cand]

        # per candidate
        radial = np.minimum((mag - x_rad) ** 2 >> cfg.metric_shift, metric_max)
        w = weight(x_rad * mag, cfg)
        root, sa = weight_root(w, cfg.metric_shift, root_idx_w, root_frac, a_frac, dt_drop)

        # per cell
        dtheta = angle_distance(angle, GEOMETRY_MAP[cfg.fmt][cand]) >> dt_drop
        a = np.minimum((root[..., None] * dtheta) >> sa[..., None], a_max)
        value = np.minimum(radial[..., None] + ((a * a) >> (2 * a_frac)), metric_max)
        best = np.where(valid[..., None], np.minimum(best, value), best)
    return best


# window and phase decision

def segment_bounds(first, lanes):
    """First and last symbol of the window segment of every symbol."""
    first = np.asarray(first, dtype=bool).copy()
    n_beats = first.size
    first[0] = True
    starts = np.flatnonzero(first)
    seg = np.cumsum(first) - 1
    ends = np.append(starts[1:], n_beats) - 1
    seg_lo = np.repeat(starts[seg] * lanes, lanes)
    seg_hi = np.repeat(ends[seg] * lanes + lanes - 1, lanes)
    return seg_lo, seg_hi


def window_decide(metric_flat, win_n_sym, seg_lo, seg_hi, k_lo, k_hi, sum_drop=0):
    """Phase decisions of symbols k_lo .. k_hi-1 of a flat metric stream."""
    if k_hi <= k_lo:
        return np.zeros(0, dtype=np.int64)
    n_sym = metric_flat.shape[0]
    base = max(0, k_lo - 15)
    top = min(n_sym, k_hi + 15)
    prefix = np.zeros((top - base + 1, PHASES), dtype=np.int64)
    np.cumsum(metric_flat[base:top], axis=0, out=prefix[1:])
    k = np.arange(k_lo, k_hi)
    lo = np.maximum(k - win_n_sym[k_lo:k_hi], seg_lo[k_lo:k_hi])
    hi = np.minimum(np.minimum(k + win_n_sym[k_lo:k_hi], seg_hi[k_lo:k_hi]), n_sym - 1)
    sums = (prefix[hi - base + 1] - prefix[lo - base]) >> sum_drop
    return np.argmin(sums, axis=1)


def window(metrics, win_n, first):
    """Phase decisions of a beat stream.

    metrics has shape (beats, lanes, PHASES), win_n and first one entry per
    beat. Beat 0 is the first beat after reset. Windows of the last beats are
    cut at the end of the stream.
    """
    metrics = np.asarray(metrics, dtype=np.int64)
    n_beats, lanes, _ = metrics.shape
    flat = metrics.reshape(n_beats * lanes, PHASES)
    seg_lo, seg_hi = segment_bounds(first, lanes)
    win_n_sym = np.repeat(np.asarray(win_n, dtype=np.int64), lanes)
    pidx = window_decide(flat, win_n_sym, seg_lo, seg_hi, 0, n_beats * lanes)
    return pidx.reshape(n_beats, lanes)


def window_sums(metrics, win_n, first):
    """Window sums, shape (beats, lanes, PHASES), for checks of the sum path."""
    metrics = np.asarray(metrics, dtype=np.int64)
    n_beats, lanes, _ = metrics.shape
    flat = metrics.reshape(n_beats * lanes, PHASES)
    seg_lo, seg_hi = segment_bounds(first, lanes)
    win_n_sym = np.repeat(np.asarray(win_n, dtype=np.int64), lanes)
    prefix = np.zeros((flat.shape[0] + 1, PHASES), dtype=np.int64)
    np.cumsum(flat, axis=0, out=prefix[1:])
    k = np.arange(flat.shape[0])
    lo = np.maximum(k - win_n_sym, seg_lo)
    hi = np.minimum(k + win_n_sym, seg_hi)
    return (prefix[hi + 1] - prefix[lo]).reshape(n_beats, lanes, PHASES)


# unwrap

class UnwrapState:
    def __init__(self):
        self.started = False
        self.prev = 0
        self.quarter = 0


def unwrap(pidx, slip_thr, state=None):
    """Unwrap a run of beats.

    pidx has shape (beats, lanes), slip_thr one entry per beat. A fresh state
    is the state after reset. Returns the unwrapped angles, the beat errors
    with their valid flags, and the slip events per beat.
    """
    if state is None:
        state = UnwrapState()
    pidx = np.asarray(pidx, dtype=np.int64)
    n_beats, lanes = pidx.shape
    flat = pidx.reshape(-1)
    previous = np.concatenate(([state.prev], flat[:-1]))
    step = flat - previous
    if not state.started and flat.size:
        step[0] = 0
    increment = np.where(step >= 16, -1, np.where(step < -16, 1, 0))
    wrapped = step + 32 * increment
    quarter = state.quarter + np.cumsum(increment)
    unwrapped = (1024 * quarter + 32 * flat) % 4096

    wrapped = wrapped.reshape(n_beats, lanes)
    err = 32 * wrapped.sum(axis=1)
    err_valid = np.ones(n_beats, dtype=bool)
    if not state.started and n_beats:
        err_valid[0] = False
        err[0] = 0
    thr = np.asarray(slip_thr, dtype=np.int64)[:, None]
    slips = (np.abs(wrapped) >= thr).sum(axis=1)

    if flat.size:
        state.started = True
        state.prev = int(flat[-1])
        state.quarter = int(quarter[-1]) % 4
    return unwrapped.reshape(n_beats, lanes), err, err_valid, slips, state


# derotation, slicing and decoding

def derotate(sym_i, sym_q, phase):
    sym_i = np.asarray(sym_i, dtype=np.int64)
    sym_q = np.asarray(sym_q, dtype=np.int64)
    cos = COS_TABLE[phase]
    sin = SIN_TABLE[phase]
    rot_i = sym_i * cos + sym_q * sin
    rot_q = sym_q * cos - sym_i * sin
    out_i = np.clip((rot_i + 1024) >> 11, -256, 255)
    out_q = np.clip((rot_q + 1024) >> 11, -256, 255)
    return out_i, out_q


def gray(value):
    return value ^ (value >> 1)


def slice_symbols(out_i, out_q, fmt, level):
    """Quadrant and first-quadrant decision bits of the Euclidean slicer."""
    levels = LEVELS[fmt]
    bits = int(math.log2(levels))
    neg_i = out_i < 0
    neg_q = out_q < 0
    quadrant = np.where(neg_q, np.where(neg_i, 2, 3), np.where(neg_i, 1, 0))
    a = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [out_i, out_q, -out_i], -out_q)
    c = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [out_q, -out_i, -out_q], out_i)
    steps = level * np.arange(1, levels, dtype=np.int64)
    ka = (a[..., None] >= steps).sum(axis=-1)
    kc = (c[..., None] >= steps).sum(axis=-1)
    low = gray(ka) << 2 | gray(kc) << (2 + bits)
    return quadrant, low


def decode(quadrant, low, q_prev=0):
    """Differential quadrant decoding in stream order."""
    flat = quadrant.reshape(-1)
    previous = np.concatenate(([q_prev], flat[:-1]))
    dq = (flat - previous) % 4
    dec = gray(dq).reshape(quadrant.shape) | low
    return dec, int(flat[-1]) if flat.size else q_prev


def output(sym_i, sym_q, nco, unwrapped, fmt, level, q_prev=0):
    """Derotated symbols, decisions and total phase of a run of beats."""
    phase = (np.asarray(nco) + np.asarray(unwrapped)) % 4096
    out_i, out_q = derotate(sym_i, sym_q, phase)
    quadrant, low = slice_symbols(out_i, out_q, fmt, level)
    dec, q_last = decode(quadrant, low, q_prev)
    return out_i, out_q, dec, phase, q_last


# whole polarization

def _expand_cfgs(beat_cfgs, n_beats):
    if isinstance(beat_cfgs, Config):
        return [(beat_cfgs, 0, t == 0) for t in range(n_beats)]
    beat_cfgs = list(beat_cfgs)
    if len(beat_cfgs) != n_beats:
        raise ValueError("one bank entry per beat is needed")
    return beat_cfgs


def _runs(keys, lo, hi):
    start = lo
    for t in range(lo + 1, hi + 1):
        if t == hi or keys[t] != keys[start]:
            yield start, t
            start = t


def run_pol(sym_i, sym_q, beat_cfgs, lanes, cand_span=CAND_SPAN, keep_metric=True,
            sum_drop=0, **widths):
    """Bit-exact chain of one polarization by beat index.

    beat_cfgs[t] = (Config, epoch, first) for every beat, or one Config for
    the whole stream. The last hold_beats(lanes) beats are kept inside the
    block and never output; n_out gives the count of beats that leave.
    widths and sum_drop override the metric's word lengths for sweeps.
    """
    sym_i = np.asarray(sym_i, dtype=np.int64).reshape(-1, lanes)
    sym_q = np.asarray(sym_q, dtype=np.int64).reshape(-1, lanes)
    n_beats = sym_i.shape[0]
    beat_cfgs = _expand_cfgs(beat_cfgs, n_beats)
    cfgs = [entry[0] for entry in beat_cfgs]
    epoch = np.array([entry[1] for entry in beat_cfgs], dtype=np.int64)
    first = np.array([bool(entry[2]) for entry in beat_cfgs])
    cache = {}
    keys = [cache.setdefault(cfg.key(), len(cache)) for cfg in cfgs]

    hold = hold_beats(lanes)
    loop_delay = d_loop(lanes)
    block = loop_delay - hold
    n_sym = n_beats * lanes

    mag, angle = polar(sym_i, sym_q)
    ph = np.zeros(n_beats, dtype=np.int64)
    freq = np.zeros(n_beats, dtype=np.int64)
    nco = np.zeros((n_beats, lanes), dtype=np.int64)
    derot = np.zeros((n_beats, lanes), dtype=np.int64)
    metric_flat = np.zeros((n_sym, PHASES), dtype=np.int64)
    pidx = np.zeros(n_sym, dtype=np.int64)
    unwrapped = np.zeros((n_beats, lanes), dtype=np.int64)
    err = np.zeros(n_beats, dtype=np.int64)
    err_valid = np.zeros(n_beats, dtype=bool)
    slips = np.zeros(n_beats, dtype=np.int64)

    seg_lo, seg_hi = segment_bounds(first, lanes)
    win_n_sym = np.repeat([cfg.win_n for cfg in cfgs], lanes)
    slip_thr = np.array([cfg.slip_thr for cfg in cfgs], dtype=np.int64)

    tracker = Tracker(lanes)
    state = UnwrapState()
    decided = 0
    t0 = 0
    while t0 < n_beats:
        t1 = min(n_beats, t0 + block)
        for t in range(t0, t1):
            ph[t], freq[t] = tracker.advance(cfgs[t], t, err)
        nco[t0:t1] = nco_angle(ph[t0:t1], freq[t0:t1], lanes)
        derot[t0:t1] = derotate_angle(angle[t0:t1], nco[t0:t1])
        for lo, hi in _runs(keys, t0, t1):
            value = metric(mag[lo:hi], derot[lo:hi], cfgs[lo], cand_span, **widths)
            metric_flat[lo * lanes : hi * lanes] = value.reshape(-1, PHASES)

        # beats whose later window beats have all arrived
        done = t1 - hold if t1 < n_beats else n_beats
        if done > decided:
            decision = window_decide(
                metric_flat[: t1 * lanes], win_n_sym, seg_lo, seg_hi,
                decided * lanes, done * lanes, sum_drop,
            )
            pidx[decided * lanes : done * lanes] = decision
            u, e, ev, sl, state = unwrap(
                decision.reshape(-1, lanes), slip_thr[decided:done], state
            )
            unwrapped[decided:done] = u
            err[decided:done] = e
            err_valid[decided:done] = ev
            slips[decided:done] = sl
            decided = done
        t0 = t1

    out_i = np.zeros_like(sym_i)
    out_q = np.zeros_like(sym_q)
    dec = np.zeros_like(sym_i)
    phase = np.zeros_like(sym_i)
    q_prev = 0
    for lo, hi in _runs(keys, 0, n_beats):
        cfg = cfgs[lo]
        out_i[lo:hi], out_q[lo:hi], dec[lo:hi], phase[lo:hi], q_prev = output(
            sym_i[lo:hi], sym_q[lo:hi], nco[lo:hi], unwrapped[lo:hi],
            cfg.fmt, cfg.level, q_prev,
        )

    result = {
        "sym_i": out_i,
        "sym_q": out_q,
        "dec": dec,
        "phase": phase,
        "epoch": epoch,
        "first": first,
        "mag": mag,
        "angle": angle,
        "nco": nco,
        "derot": derot,
        "pidx": pidx.reshape(n_beats, lanes),
        "unwrapped": unwrapped,
        "err": err,
        "err_valid": err_valid,
        "slip_count": slips,
        "PH": ph,
        "F": freq,
        "n_out": max(0, n_beats - hold),
    }
    if keep_metric:
        result["metric"] = metric_flat.reshape(n_beats, lanes, PHASES)
    return result
