import math

import numpy as np
import pytest

from ncmodel import channel, fixed, floatbps
from ncmodel import config as c
from ncmodel.config import Config, pack_bank, unpack_bank


def test_package_constants():
    pkg = c.read_package()
    for name in ("PHASES", "N_MAX", "SYM_W", "ANGLE_W", "MAG_W", "METRIC_W", "WEIGHT_W",
                 "SLOPE_W", "SLOPE_FRAC", "EUCLID_GAIN", "EUCLID_SHIFT", "NCO_W", "ERR_W",
                 "DEC_W", "EPOCH_W", "NUM_RINGS", "PWL_SEGS", "CAND_SPAN", "LAT_FOT",
                 "LAT_METRIC", "LAT_WINDOW_CORE", "LAT_UNWRAP"):
        assert pkg[name] == getattr(c, name), name
    assert c.d_loop(128) == 30
    assert c.d_loop(8) == 31
    assert c.hold_beats(128) == 1
    assert c.hold_beats(8) == 2


def test_polar_zero_and_corner():
    mag, angle = fixed.polar([0, -256], [0, -256])
    assert mag[0] == 0 and angle[0] == 0
    # the stated 596 is the rounded true value, the steps give 597
    assert mag[1] == 597
    assert angle[1] == 2560


def test_polar_hand_worked():
    # (1, 0): y stays at -1 from step 2 on, so x gains one per step
    mag, angle = fixed.polar([1, 0, -1, 0], [0, 1, 0, -1])
    assert list(mag) == [4, 4, 4, 4]
    assert list(angle) == [3984, (3984 + 1024) % 4096, (3984 + 2048) % 4096, (3984 + 3072) % 4096]


def test_polar_accuracy():
    rng = np.random.default_rng(5)
    i = rng.integers(-256, 256, 4000)
    q = rng.integers(-256, 256, 4000)
    keep = np.hypot(i, q) > 100
    mag, angle = fixed.polar(i[keep], q[keep])
    assert np.all(np.abs(mag - c.CORDIC_GAIN * np.hypot(i[keep], q[keep])) <= 3)
    true = np.arctan2(q[keep], i[keep]) * 4096 / (2 * math.pi)
    diff = (angle - true + 2048) % 4096 - 2048
    assert np.all(np.abs(diff) <= 6)


def test_geometry_table():
    points = {}
    for a in range(1, 16, 2):
        for b in range(1, 16, 2):
            points.setdefault(a * a + b * b, []).append(round(math.atan2(b, a) * 4096 / (2 * math.pi)))
    assert tuple(sorted(points)) == c.GEOMETRY_R2
    for g, r2 in enumerate(c.GEOMETRY_R2):
        assert tuple(sorted(points[r2])) == c.GEOMETRY_ANGLES[g]


def test_reset_bank():
    cfg = Config.default()
    assert Config.for_format("qam16", 48) == cfg
    word = pack_bank(cfg)
    assert c.BANK_W == 1064
    assert word >> 1062 == 1
    assert (word >> 1061) & 1 == 0
    assert (word >> 1057) & 0xF == 5
    assert (word >> 1054) & 0x7 == 4
    assert (word >> 1049) & 0x1F == 8
    assert (word >> 1039) & 0x3FF == 96
    assert (word >> 1036) & 0x7 == 0b100
    assert (word >> 1033) & 0x7 == 1
    assert (word >> 1030) & 0x7 == 1
    thr_lsb = 1030 - 310
    assert (word >> thr_lsb) & 0x3FF == 181
    assert (word >> (thr_lsb + 10)) & 0x3FF == 293
    assert (word >> (thr_lsb + 300)) & 0x3FF == 1023
    radius_lsb = thr_lsb - 320
    assert [(word >> (radius_lsb + 10 * i)) & 0x3FF for i in range(4)] == [112, 250, 335, 0]
    icpt_lsb = 0
    assert [(word >> (icpt_lsb + 14 * s)) & 0x3FFF for s in range(8)] == [
        (10107 * s + 4) >> 3 for s in range(8)
    ]
    slope_lsb = 112
    assert (word >> slope_lsb) & 0xFFFF == 10107
    bp_lsb = 112 + 128
    assert [(word >> (bp_lsb + 20 * s)) & 0xFFFFF for s in range(8)] == [s << 17 for s in range(8)]
    assert unpack_bank(word) == cfg


def test_pack_round_trip_pmap():
    cfg = Config.for_format("qam64", 24, "pmap", k=2e-5, win_n=15, slip_thr=31)
    assert min(cfg.pwl_slope) < 0
    assert unpack_bank(pack_bank(cfg)) == cfg


def test_for_format_fields():
    cfg = Config.for_format("qam64", 24)
    assert cfg.level == 48 and cfg.metric_shift == 2
    assert cfg.radius[8] == round(c.CORDIC_GAIN * 24 * math.sqrt(98))
    assert cfg.radius[9:] == [0] * 23
    assert cfg.thr[8:] == [1023] * 23
    assert cfg.thr[7] == math.ceil((cfg.radius[7] + cfg.radius[8]) / 2)
    assert Config.for_format("qam256", 12).metric_shift == 0


def test_pwl_k_zero_matches_euclid():
    cfg = Config.default()
    p = np.arange(0, 1 << 20, 997)
    pmap = cfg.copy()
    pmap.metric = c.METRIC_PMAP
    euclid = fixed.weight(p, cfg)
    assert np.all(np.abs(fixed.weight(p, pmap) - euclid) <= 1 + euclid // 1000)


def test_pwl_fit_follows_target():
    k = 4e-6
    cfg = Config.for_format("qam16", 48, "pmap", k)
    p = np.arange(0, int(1.3 * 335**2), 101)
    target = c.unit_weight(p, k)
    assert np.max(np.abs(fixed.weight(p, cfg) - target)) < 0.02 * target.max()


def test_metric_zero_magnitude():
    cfg = Config.default()
    value = fixed.metric(np.array([0]), np.array([0]), cfg)
    assert np.all(value == (112 * 112) >> 4)


def test_root_table():
    table = fixed.root_table()
    assert table.size == 1 << fixed.ROOT_IDX_W
    exact = np.floor((1 << fixed.ROOT_FRAC) * np.sqrt(np.arange(table.size)) + 0.5)
    assert np.array_equal(table, exact)
    assert int(table.max()).bit_length() == 6


def test_root_ranges():
    w = np.arange(fixed.WEIGHT_MAX + 1)
    dtheta_max = 512 >> fixed.DT_DROP
    shifts, exponents = [], []
    for shift in range(8):
        root, sa = fixed.weight_root(w, shift)
        shifts += [sa.min(), sa.max()]
        v = w << (shift % 2)
        exponents.append((fixed.bitlen(v) - fixed.ROOT_IDX_W + 1).clip(0).max() >> 1)
        assert int(root.max()) * dtheta_max < 1 << 14
    assert (min(shifts), max(shifts)) == (4, 12)
    assert max(exponents) == 5


def test_metric_hand_worked():
    # ring 1 of 16-QAM at m = X = 250, so rad = 0 and the outer rings lose:
    # w = (632*62500 + 32768) >> 16 = 603, e = 2, ROOT[37] = 49, sa = 8,
    # dtheta 100 gives a = (49*50) >> 8 = 9 and 81,
    # dtheta 68 gives a = (49*34) >> 8 = 6 and 36
    cfg = Config.default()
    value = fixed.metric(np.array([250]), np.array([310]), cfg)
    assert value[0, 0] == 81
    assert value[0, 1] == 36


def test_metric_saturates():
    for width in (10, 11, 12):
        for a_frac in (0, 1, 2, 3):
            a_max = fixed.a_limit(width, a_frac)
            assert (a_max * a_max) >> (2 * a_frac) >= (1 << width) - 1
    # a far ring with the widest angle hits A_MAX
    cfg = Config.for_format("qam256", 12)
    value = fixed.metric(np.array([1023]), np.array([0]), cfg)
    assert value.max() == fixed.METRIC_MAX
    narrow = cfg.copy()
    narrow.metric_shift += 2
    assert fixed.metric(np.array([1023]), np.array([0]), narrow, metric_w=10).max() == 1023


def test_metric_follows_direct_form():
    # the root form against rad + w*dtheta^2, both shifted by metric_shift:
    # the table root is within 5 % of sqrt(v), a is floored to 1/2 and dtheta
    # to 2 counts, one of which is at most 0.7 in units of a
    rng = np.random.default_rng(4)
    for fmt, d in (("qam16", 48), ("qam64", 24), ("qam256", 12)):
        cfg = Config.for_format(fmt, d)
        mag = rng.integers(0, 1024, 4000)
        ang = rng.integers(0, 4096, 4000)
        rings = c.RING_COUNT[cfg.fmt]
        ring = fixed.ring_select(mag, cfg)
        direct = np.full(mag.shape + (c.PHASES,), fixed.METRIC_MAX)
        for offset in range(-c.CAND_SPAN, c.CAND_SPAN + 1):
            cand = ring + offset
            valid = (cand >= 0) & (cand < rings)
            cand = np.clip(cand, 0, rings - 1)
            x_rad = np.array(cfg.radius)[cand]
            w = fixed.weight(x_rad * mag, cfg)
            dtheta = fixed.angle_distance(ang, fixed.GEOMETRY_MAP[cfg.fmt][cand])
            full = ((mag - x_rad) ** 2)[..., None] + ((w[..., None] * dtheta**2) >> 12)
            value = np.minimum(full >> cfg.metric_shift, fixed.METRIC_MAX)
            direct = np.where(valid[..., None], np.minimum(direct, value), direct)
        rooted = fixed.metric(mag, ang, cfg)
        bound = 0.1 * direct + 2.5 * np.sqrt(direct) + 4
        assert np.all(np.abs(rooted - direct) <= bound)


def test_sum_drop():
    metrics = np.full((1, 8, 32), 9, dtype=np.int64)
    metrics[0, :, 4] = 7
    metrics[0, :, 6] = 6
    pidx = fixed.window(metrics, [0], [1])
    assert np.all(pidx == 6)
    # 7 >> 1 ties 6 >> 1, and the lower index wins
    flat = metrics.reshape(8, 32)
    seg_lo, seg_hi = fixed.segment_bounds([1], 8)
    pidx = fixed.window_decide(flat, np.zeros(8, dtype=np.int64), seg_lo, seg_hi, 0, 8, 1)
    assert np.all(pidx == 4)


def test_metric_stale_thresholds():
    cfg = Config.for_format("qam64", 24)
    stale = cfg.copy()
    stale.thr[8:] = Config.for_format("qam256", 12).thr[8:]
    rng = np.random.default_rng(1)
    mag = rng.integers(0, 1024, 500)
    ang = rng.integers(0, 4096, 500)
    assert np.array_equal(fixed.metric(mag, ang, cfg), fixed.metric(mag, ang, stale))


@pytest.mark.parametrize("lanes", [8, 128])
@pytest.mark.parametrize("fmt,d", [("qpsk", 48), ("qam16", 48), ("qam64", 24), ("qam256", 12)])
def test_noiseless_stream(fmt, d, lanes):
    stream = channel.make_stream(fmt, 4096 // lanes, lanes, d, 200.0, 0.0, seed=3, phase0=0.0)
    result = fixed.run_pol(stream.sym_i, stream.sym_q, Config.for_format(fmt, d), lanes)
    n = result["n_out"]
    assert np.array_equal(result["dec"][:n], stream.dec[:n])
    assert result["slip_count"].sum() == 0
    reference = floatbps.run(stream.sym_i, stream.sym_q, fmt, d)
    assert np.array_equal(reference["dec"], stream.dec)


def test_pmap_float_matches_exhaustive():
    stream = channel.make_stream("qam64", 4, 64, 24, 18.0, 1e-4, seed=9)
    y = (stream.sym_i + 1j * stream.sym_q).reshape(-1)
    k = 3e-6
    fast = floatbps.distances(y, "qam64", 24, "pmap", k)
    odd = np.arange(-7, 8, 2)
    pts = (odd[:, None] + 1j * odd[None, :]).reshape(-1) * 24
    test = np.arange(32) * (math.pi / 2) / 32
    rot = y[:, None] * np.exp(-1j * test)
    dtheta = np.angle(rot[:, :, None] * np.conj(pts)[None, None, :])
    p = np.abs(pts)[None, None, :] * np.abs(rot)[:, :, None]
    full = (np.abs(rot)[:, :, None] - np.abs(pts)) ** 2 + p / (k * p + 1) ** 2 * dtheta**2
    assert np.allclose(fast, full.min(axis=2))


def test_window_ties_and_segments():
    metrics = np.zeros((3, 8, 32), dtype=np.int64)
    metrics[:, :, 7] = 0
    metrics[:, :, :7] = 5
    metrics[:, :, 8:] = 5
    metrics[:, :, 20] = 0
    pidx = fixed.window(metrics, [5, 5, 5], [1, 0, 0])
    assert np.all(pidx == 7)
    # a first-beat flag cuts the window on both sides
    metrics = np.full((2, 8, 32), 10, dtype=np.int64)
    metrics[0, :, 3] = 0
    metrics[1, :, 9] = 0
    pidx = fixed.window(metrics, [15, 15], [1, 1])
    assert np.all(pidx[0] == 3) and np.all(pidx[1] == 9)
    pidx = fixed.window(metrics, [15, 15], [1, 0])
    assert pidx[1, 0] == 3 and pidx[1, 7] == 3
    pidx = fixed.window(metrics, [5, 5], [1, 0])
    assert pidx[0, 7] == 3 and pidx[1, 0] == 9


def test_unwrap_crossing():
    pidx = np.array([[30, 31, 31, 31], [0, 1, 2, 2]])
    u, err, valid, slips, _ = fixed.unwrap(pidx, [8, 8])
    assert list(valid) == [False, True]
    assert u[1, 0] == 1024
    assert err[1] == 32 * 3
    assert list(slips) == [0, 0]


def test_tracker_delay():
    tracker = fixed.Tracker(128)
    errors = np.zeros(200, dtype=np.int64)
    errors[1] = 4096
    cfg = Config.default()
    freq = [tracker.advance(cfg, t, errors)[1] for t in range(60)]
    first = next(t for t, f in enumerate(freq) if f != 0)
    assert first == c.d_loop(128) + 1
    assert freq[first] == ((4096 * 32) >> 6) + ((4096 * 32) >> 14)


def test_tracker_rounding_is_symmetric():
    # e = +-3 scales to E = +-96 at 128 lanes, and 96 / 2^6 = 1.5 rounds away from zero
    for sign in (1, -1):
        tracker = fixed.Tracker(128)
        errors = np.zeros(200, dtype=np.int64)
        errors[1] = 3 * sign
        cfg = Config.default()
        freq = [tracker.advance(cfg, t, errors)[1] for t in range(60)]
        assert freq[c.d_loop(128) + 1] == 2 * sign
