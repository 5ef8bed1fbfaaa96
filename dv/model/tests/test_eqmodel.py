import math
import re
from pathlib import Path

import numpy as np
import pytest

from eqmodel import fixed, formats, regs, sweep
from eqmodel.fixed import Apb, EqConfig, EqTwin, Geometry
from eqmodel.regs import Bank

RTL = Path(__file__).resolve().parents[3] / "rtl"
SPEC = Path(__file__).resolve().parents[3] / "doc" / "equalizer_specification.rst"


def random_samples(rng, beats, lanes, level=120):
    return [rng.integers(-level, level + 1, (beats, 2 * lanes)) for _ in range(4)]


def idle(twin, cycles):
    for _ in range(cycles):
        twin.cycle(False)


def write(twin, addr, data, strb=0xF, valid=False, samples=None):
    """Setup phase in one cycle, access phase in the next; returns the response."""
    samples = samples or (None,) * 4
    twin.cycle(valid, *samples)
    return twin.cycle(False, apb=Apb(True, addr, data, strb))


def read(twin, addr):
    twin.cycle(False)
    return twin.cycle(False, apb=Apb(False, addr))


# tables and constants

def sv_localparams(text, lanes):
    values = {"`NC_LANES": lanes}
    for name, expr in re.findall(r"localparam\s+int\s+(\w+)\s*=\s*([^;]+);", text):
        expr = " ".join(expr.split())
        expr = re.sub(r"\(([^()?]+)\)\s*\?\s*([\w\s\-+*/()]+?)\s*:\s*([\w\s\-+*/()]+)$",
                      r"((\2) if (\1) else (\3))", expr)
        expr = expr.replace("/", "//")
        try:
            values[name] = eval(expr, {}, dict(values))
        except (NameError, SyntaxError):
            pass
    return values


@pytest.mark.parametrize("lanes", [8, 128])
def test_package_constants(lanes):
    text = (RTL / "nc_eq_pkg.sv").read_text().replace("`NC_LANES", str(lanes))
    text = re.sub(r"`ifdef NC_LANES(.*?)`else.*?`endif", r"\1", text, flags=re.S)
    pkg = sv_localparams(text, lanes)
    cfg = EqConfig()
    geo = Geometry.of(lanes)
    assert pkg["EQ_LANES"] == lanes
    assert (pkg["ADAPT_LANES"], pkg["ADAPT_FIRST"], pkg["ADAPT_LAST"]) == (
        geo.adapt_lanes, geo.a0, geo.a1)
    assert (pkg["SEARCH_FIRST"], pkg["SEARCH_LAST"], pkg["SEARCH_CENTRE"]) == (
        geo.s0, geo.s1, geo.centre)
    assert pkg["EQ_LATENCY"] == cfg.latency
    assert pkg["EQ_TAP_READ"] == cfg.tap_read
    assert pkg["EQ_TAP_WRITE"] == cfg.tap_write
    assert pkg["EQ_D_ADAPT"] == cfg.d_adapt
    assert pkg["EQ_FREQ_READ"] == cfg.freq_read
    assert pkg["EQ_FREQ_WRITE"] == cfg.freq_write
    assert pkg["EQ_COMMIT_HOLD"] == cfg.commit_hold
    for name in ("SYM_W", "TAP_W", "TAP_FRAC", "ACC_W", "ERR_W", "DD_FRAC", "METRIC_W",
                 "FREQ_W", "EPM_W"):
        assert pkg[name] == getattr(cfg, name.lower()), name
    assert pkg["Z1_W"] == cfg.z1_w and pkg["Z2_SHIFT"] == cfg.z2_shift
    assert pkg["Z4_SHIFT"] == cfg.z4_shift and pkg["FCORDIC_ITER"] == cfg.cordic_iter
    assert pkg["FREQ_ANGLE_SHIFT"] == cfg.freq_angle_shift
    assert pkg["R2_DEFAULT"] == Bank().r2 and pkg["GRID_DEFAULT"] == Bank().grid


def test_cycle_offsets_match_specification():
    text = " ".join(SPEC.read_text().split())
    cfg = EqConfig()

    def number(pattern):
        found = re.findall(pattern, text)
        assert len(set(found)) == 1, pattern
        return int(found[0])

    assert number(r"``TAP_READ = (-?\d+)``") == cfg.tap_read
    assert number(r"``TAP_WRITE = (\d+)``") == cfg.tap_write
    assert number(r"``D_ADAPT = (\d+)``") == cfg.d_adapt
    assert number(r"``LATENCY = (\d+)``") == cfg.latency
    assert number(r"``e \+ FREQ_READ`` \((\d+)\)") == cfg.freq_read
    assert number(r"``e \+ FREQ_WRITE`` \((\d+)\)") == cfg.freq_write
    assert number(r"``COMMIT_HOLD`` cycles \((\d+)\)") == cfg.commit_hold
    assert number(r"update of the beat of cycle ``e`` is made at the end of cycle ``e \+ (\d+)``") \
        == cfg.epm_write
    assert number(r"ERRORS.ACC_SAT at the end of cycle ``e \+ TAP_WRITE \+ 1`` \(``e \+ (\d+)``\)") \
        == cfg.acc_sat_delay - 1


def test_trig_table_matches_package():
    text = (RTL / "nc_trig_pkg.sv").read_text()
    for name, table in (("COS_QUARTER", fixed.COS_QUARTER), ("SIN_QUARTER", fixed.SIN_QUARTER)):
        body = text.split(name, 1)[1].split("};", 1)[0]
        values = [int(v) for v in re.findall(r"\d+'d(\d+)", body)]
        assert values == list(table), name


def test_ring_tables():
    assert fixed.RING_Q[0] == (2,)
    assert fixed.RING_Q[1] == (2, 10, 18)
    text = (RTL / "nc_eq_pkg.sv").read_text()
    for fmt, name in ((2, "RING_Q_QAM64"), (3, "RING_Q_QAM256")):
        body = text.split(f"{name} = {{", 1)[1].split("};", 1)[0]
        values = [int(v) for v in re.findall(r"RING_Q_W'\((\d+)\)", body)]
        table = fixed.RING_Q[fmt]
        assert sorted(v for v in values if v) == list(table)
    assert len(fixed.RING_Q[2]) == 9 and len(fixed.RING_Q[3]) == 32


def test_register_defaults_match_bank():
    assert Bank().to_words() == {a: regs.RESET_VALUES[a] for a in regs.STAGING_REGS}
    bank = Bank(mode=2, fmt=3, freeze=1, car_n=7, grid=255, r2=(1 << 18) - 1, mu_cma=31,
                mu_rde=1, mu_dd=2, leak=3, errsh_cma=4, errsh_rde=5, errsh_dd=6, favg=15,
                fhold=1, los_thr=(1 << 24) - 1)
    assert Bank.from_words(bank.to_words()) == bank
    assert regs.unpack_bank(regs.pack_bank(bank)) == bank
    assert regs.BANK_W == 102


def test_package_bank_default():
    text = (RTL / "nc_eq_pkg.sv").read_text()
    body = text.split("function automatic eq_bank_t bank_default", 1)[1].split("endfunction")[0]
    names = {"MODE_CMA": 0, "FMT_QAM16": 1, "GRID_DEFAULT": 48, "R2_DEFAULT": 30413}
    seen = {}
    for name, value in re.findall(r"bank\.(\w+) = ([^;]+);", body):
        word = re.sub(r"^\w+'\((\w+)\)$|^\d+'[bd](\d+)$", lambda m: m.group(1) or m.group(2), value)
        seen[name] = names[word] if word in names else int(word)
    assert seen == {name: getattr(Bank(), name) for name, _ in regs.BANK_LAYOUT}
    struct = text.split("typedef struct packed {", 1)[1].split("} eq_bank_t;")[0]
    assert re.findall(r"(\w+);", struct) == [name for name, _ in regs.BANK_LAYOUT]


# arithmetic against direct sums

def test_rounding_operators():
    assert [int(fixed.rnd(v, 2)) for v in (-6, -5, -2, 2, 5, 6)] == [-1, -1, 0, 1, 1, 2]
    assert [int(fixed.rs(v, 2)) for v in (-6, -5, -2, 2, 5, 6)] == [-2, -1, -1, 1, 1, 2]
    assert int(fixed.rs(-7, 0)) == -7


def test_fir_against_direct_sum():
    rng = np.random.default_rng(3)
    lanes = 8
    tap_re = rng.integers(-512, 512, (4, 15))
    tap_im = rng.integers(-512, 512, (4, 15))
    ext = [rng.integers(-256, 256, 13 + 2 * lanes) for _ in range(4)]
    out = fixed.fir_beat(tap_re, tap_im, *ext, lanes)
    for j in range(lanes):
        for pol, (direct, cross) in enumerate(((0, 1), (2, 3))):
            acc = 0
            for n in range(15):
                idx = 2 * j + 1 - n + 13
                xs = complex(ext[0][idx], ext[1][idx])
                ys = complex(ext[2][idx], ext[3][idx])
                acc += complex(tap_re[direct][n], tap_im[direct][n]) * xs
                acc += complex(tap_re[cross][n], tap_im[cross][n]) * ys
            want_i = min(max(math.floor(acc.real / 256 + 0.5), -256), 255)
            want_q = min(max(math.floor(acc.imag / 256 + 0.5), -256), 255)
            assert out[2 * pol][j] == want_i and out[2 * pol + 1][j] == want_q
            clamped = want_i != math.floor(acc.real / 256 + 0.5) or want_q != math.floor(
                acc.imag / 256 + 0.5)
            assert out[4 + pol][j] == clamped


def test_gradient_against_direct_sum():
    rng = np.random.default_rng(4)
    geo = Geometry.of(128)
    ext_i = rng.integers(-256, 256, 13 + 256)
    ext_q = rng.integers(-256, 256, 13 + 256)
    err_i = rng.integers(-2048, 2048, 16)
    err_q = rng.integers(-2048, 2048, 16)
    win_i = fixed.adapt_windows(ext_i, geo)
    win_q = fixed.adapt_windows(ext_q, geo)
    g_re, g_im = fixed.gradient(err_i, err_q, win_i, win_q)
    for n in range(15):
        total = 0
        for k in range(56, 72):
            b = complex(ext_i[2 * k + 1 - n + 13], ext_q[2 * k + 1 - n + 13])
            total += complex(err_i[k - 56], err_q[k - 56]) * b.conjugate()
        assert (g_re[n], g_im[n]) == (int(total.real), int(total.imag))


def test_cordic_against_numpy_angle():
    rng = np.random.default_rng(6)
    re = rng.integers(-(1 << 27), 1 << 27, 3000)
    im = rng.integers(-(1 << 27), 1 << 27, 3000)
    keep = np.hypot(re, im) > 4096
    angle = fixed.cordic_angle(re[keep], im[keep])
    true = np.angle(re[keep] + 1j * im[keep]) / (2 * np.pi) * 65536
    diff = (angle - true + 32768) % 65536 - 32768
    assert np.max(np.abs(diff)) <= 4
    assert fixed.cordic_angle(0, 0) == 0
    assert fixed.cordic_angle(-(1 << 20), 0) % 65536 in range(32764, 32773)
    assert abs(fixed.cordic_angle(0, 1 << 20) - 16384) <= 1


def test_cma_and_rde_errors():
    lanes = 8
    rng = np.random.default_rng(7)
    yi = rng.integers(-256, 256, lanes)
    yq = rng.integers(-256, 256, lanes)
    bank = Bank(r2=30413, errsh_cma=12)
    result = fixed.error_beat((yi, yq), (yq, yi), bank, (0, 0), lanes)
    for k in range(lanes):
        p = int(yi[k]) ** 2 + int(yq[k]) ** 2
        want = [max(min((int(v) * (p - 30413) + 2048) >> 12, 2047), -2048) for v in (yi[k], yq[k])]
        assert [result.err_i[0][k], result.err_q[0][k]] == want
    bank = Bank(mode=1, fmt=1, grid=48, errsh_rde=10)
    result = fixed.error_beat((yi, yq), (yq, yi), bank, (0, 0), lanes)
    for k in range(lanes):
        p = int(yi[k]) ** 2 + int(yq[k]) ** 2
        ring = sum(p >= t * 48 * 48 for t in (6, 14))
        radius = (2, 10, 18)[ring] * 48 * 48
        want = [max(min((int(v) * (p - radius) + 512) >> 10, 2047), -2048) for v in (yi[k], yq[k])]
        assert [result.err_i[0][k], result.err_q[0][k]] == want


@pytest.mark.parametrize("fmt", [0, 1, 2, 3])
def test_dd_on_grid_is_zero(fmt):
    lanes = 128
    rng = np.random.default_rng(fmt)
    grid = (48, 40, 20, 10)[fmt]
    half = fixed.HALF_LEVELS[fmt]
    levels = np.arange(-2 * half + 1, 2 * half, 2) * grid
    yi, yq = rng.choice(levels, lanes), rng.choice(levels, lanes)
    bank = Bank(mode=2, fmt=fmt, grid=grid)
    result = fixed.error_beat((yi, yq), (yq, yi), bank, (0, 0), lanes)
    assert not result.err_i.any() and not result.err_q.any()
    assert (result.dec_i[0] == yi[56:72]).all() and (result.phase == 0).all()


def test_dd_follows_rotated_grid():
    """a constellation turned by a test phase is decided back onto its own points"""
    lanes = 128
    rng = np.random.default_rng(8)
    sym = rng.choice([-3, -1, 1, 3], lanes) + 1j * rng.choice([-3, -1, 1, 3], lanes)
    turn = 32 * 5
    rotated = sym * 48 * np.exp(2j * np.pi * turn / 4096)
    yi, yq = np.round(rotated.real).astype(int), np.round(rotated.imag).astype(int)
    bank = Bank(mode=2, fmt=1, grid=48, car_n=7)
    result = fixed.error_beat((yi, yq), (yi, yq), bank, (0, 0), lanes)
    assert (result.phase[0] == turn).all()
    assert (result.dec_i[0] == (sym.real * 48)[56:72]).all()
    assert np.abs(result.err_i).max() <= 16 and np.abs(result.err_q).max() <= 16


def test_frequency_estimate_tracks_ramp():
    geo = Geometry.of(128)
    rng = np.random.default_rng(9)
    acc = (0, 0)
    phase = 0.0
    seen = []
    for beat in range(400):
        step = 2 * np.pi * (0.002 + 0.004 * beat / 400)
        sym = rng.choice([-1, 1], 128) + 1j * rng.choice([-1, 1], 128)
        y = 120 * sym * np.exp(1j * (phase + step * np.arange(128)))
        phase += step * 128
        acc_re, acc_im, freq = fixed.freq_update(acc[0], acc[1], np.round(y.real),
                                                 np.round(y.imag), 2, 5, geo)
        acc = (acc_re, acc_im)
        seen.append((freq, step / (2 * np.pi) * 2 ** 18))
    for freq, want in seen[20::20]:
        assert abs(freq - want) < 0.01 * 2 ** 18 * 0.004 + 8


def circular(a, b):
    return (a - b + 32768) % 65536 - 32768


def fitting_shift(acc_re, acc_im):
    """least t with both acc >> t in -2^27 .. 2^27 - 1, from the bit lengths"""
    return max(0, max((v if v >= 0 else ~v).bit_length() - 27 for v in (acc_re, acc_im)))


def test_mean_shift_limits():
    top = (1 << 27) - 1
    bottom = -(1 << 27)
    assert fixed.mean_shift(top, 0) == 0
    assert fixed.mean_shift(top + 1, 0) == 1
    assert fixed.mean_shift(0, bottom) == 0
    assert fixed.mean_shift(0, bottom - 1) == 1
    assert fixed.mean_shift(bottom << 9, top) == 9
    assert fixed.mean_shift(0, 0) == 0
    # both components take the shift of the wider one, up to 14 for 42 bits
    assert fixed.mean_shift(5, 1 << 40) == 14
    assert fixed.mean_shift(-(1 << 41), 1 << 20) == 14
    assert fixed.mean_shift((1 << 41) - 1, -(1 << 41)) == 14

    rng = np.random.default_rng(42)
    for _ in range(2000):
        parts = [int(v) >> int(s) for v, s in zip(rng.integers(-(1 << 41), 1 << 41, 2), rng.integers(0, 42, 2))]
        assert fixed.mean_shift(*parts) == fitting_shift(*parts)


def offset_symbols(rng, beats, lanes, step, level=60):
    """16-QAM filter outputs turning by step turns per symbol, (beats, lanes) each."""
    points = rng.choice([-3, -1, 1, 3], (beats, lanes)) + 1j * rng.choice([-3, -1, 1, 3], (beats, lanes))
    turn = np.exp(2j * np.pi * step * np.arange(beats * lanes)).reshape(beats, lanes)
    y = level * points * turn
    return np.clip(np.round(y.real), -256, 255), np.clip(np.round(y.imag), -256, 255)


def test_frequency_mean_after_favg_drop():
    """a register built at FAVG 15 and read at FAVG 4 gives the angle of the running mean"""
    geo = Geometry.of(128)
    rng = np.random.default_rng(40)
    sym_i, sym_q = offset_symbols(rng, 360, 128, 0.002)
    acc_re = acc_im = 0
    for beat in range(300):
        acc_re, acc_im, before = fixed.freq_update(acc_re, acc_im, sym_i[beat], sym_q[beat], 15, 0, geo)
    assert not -(1 << 27) <= acc_re >> 4 < 1 << 27

    wide = 0
    for beat in range(300, 360):
        acc_re, acc_im, freq = fixed.freq_update(acc_re, acc_im, sym_i[beat], sym_q[beat], 4, 0, geo)
        shift = fitting_shift(acc_re, acc_im)
        wide += shift > 4
        assert freq == fixed.cordic_angle(acc_re >> shift, acc_im >> shift)
        angle = math.atan2(acc_im, acc_re) / (2 * math.pi) * 65536
        assert abs(circular(freq, round(angle))) <= 4
        assert abs(circular(freq, before)) < 400
    assert wide >= 10


def test_frequency_mean_nominal():
    """with the nominal settings the register fits without a shift of FAVG, and F is its angle"""
    geo = Geometry.of(128)
    rng = np.random.default_rng(41)
    sym_i, sym_q = offset_symbols(rng, 200, 128, 0.001, level=48)
    for favg in (8, 12, 15):
        acc_re = acc_im = 0
        for beat in range(200):
            acc_re, acc_im, freq = fixed.freq_update(acc_re, acc_im, sym_i[beat], sym_q[beat], favg, 5, geo)
            shift = fitting_shift(acc_re, acc_im)
            assert shift <= favg
            assert freq == fixed.cordic_angle(acc_re >> shift, acc_im >> shift)
            if math.hypot(acc_re, acc_im) > 4096:
                angle = math.atan2(acc_im, acc_re) / (2 * math.pi) * 65536
                assert abs(circular(freq, round(angle))) <= 4


def test_fir_corner_products_are_exact():
    """taps at -512-512j on samples at -256-256j: each product is 2^18 j, and every symbol clamps to (0, 255)"""
    lanes = 8
    tap = np.full((4, 15), -512)
    ext = [np.full(13 + 2 * lanes, -256) for _ in range(4)]
    x_i, x_q, y_i, y_q, x_sat, y_sat = fixed.fir_beat(tap, tap, *ext, lanes)
    assert (x_i == 0).all() and (y_i == 0).all()
    assert (x_q == 255).all() and (y_q == 255).all()
    assert x_sat.all() and y_sat.all()

    twin = EqTwin(lanes)
    twin.cycle(False)
    write(twin, regs.MODE, 0x00050110)
    write(twin, regs.COMMIT, 1)
    load_taps(twin, np.full((4, 15), -(1 << 23)), np.full((4, 15), -(1 << 23)))
    assert (twin.taps()[0] == -512).all() and (twin.taps()[1] == -512).all()
    beats = 5
    corner = np.full(2 * lanes, -256)
    for _ in range(beats):
        twin.cycle(True, corner, corner, corner, corner)
    idle(twin, 12)
    assert len(twin.outputs) == beats
    for _, sx_i, sx_q, sy_i, sy_q in twin.outputs:
        assert (sx_i == 0).all() and (sy_i == 0).all() and (sx_q == 255).all() and (sy_q == 255).all()
    assert twin.counters["sat_x"] == twin.counters["sat_y"] == beats * lanes


# the cycle model

@pytest.mark.parametrize("lanes", [8, 128])
def test_centre_spike_passes_samples(lanes):
    twin = EqTwin(lanes)
    twin.banks = [Bank(freeze=1)] * 2
    rng = np.random.default_rng(lanes)
    stream = [rng.integers(-256, 256, 60 * 2 * lanes) for _ in range(4)]
    valid = rng.random(60) < 0.7
    beats = int(valid.sum())
    samples = [s[: beats * 2 * lanes].reshape(beats, 2 * lanes) for s in stream]
    out = twin.run(valid, *samples)
    j = np.arange(lanes)
    for part in range(4):
        flat = np.concatenate([np.zeros(13, dtype=np.int64), stream[part][: beats * 2 * lanes]])
        for b in range(beats):
            assert (out[part][b] == flat[b * 2 * lanes + 2 * j - 6 + 13]).all()


def test_outputs_by_cycle_and_latency():
    twin = EqTwin(8)
    rng = np.random.default_rng(10)
    pattern = [1, 0, 0, 1, 1, 0, 1] + [0] * 10
    entries = []
    for cycle, flag in enumerate(pattern):
        smp = [rng.integers(-50, 50, 16) for _ in range(4)] if flag else [None] * 4
        twin.cycle(flag, *smp)
        if flag:
            entries.append(cycle)
    assert [o[0] for o in twin.outputs] == [e + EqConfig().latency for e in entries]
    assert twin.cycle_count == len(pattern)
    assert twin.counters["beat"] == len(entries)


def test_gap_patterns_give_same_outputs_when_frozen():
    lanes = 8
    rng = np.random.default_rng(11)
    beats = 80
    samples = random_samples(rng, beats, lanes, 256)
    outs = []
    for density in (1.0, 0.3):
        twin = EqTwin(lanes)
        twin.banks = [Bank(freeze=1)] * 2
        valid = np.zeros(0, dtype=bool)
        while valid.sum() < beats:
            valid = np.append(valid, rng.random() < density)
        outs.append(twin.run(valid, *samples))
    for a, b in zip(*outs):
        assert (a == b).all()


def test_first_update_seen_after_d_adapt():
    """one beat at cycle 0 moves the taps, and the beat of cycle D_ADAPT is the first to see it"""
    lanes = 8
    cfg = EqConfig()
    d = cfg.d_adapt
    rng = np.random.default_rng(12)
    twin = EqTwin(lanes)
    smp = random_samples(rng, 1, lanes, 200)
    twin.cycle(True, *[s[0] for s in smp])
    quiet = [np.zeros(16, dtype=np.int64)] * 4
    probe = [np.arange(16) * 7 - 50 for _ in range(4)]
    # zero beats fall below the power threshold and make no update of their own
    for cycle in range(1, d + 11):
        twin.cycle(cycle < d + 6, *(probe if cycle in (d - 1, d) else quiet))
    outs = {o[0] - cfg.latency: o for o in twin.outputs}
    spike = EqTwin(lanes)
    spike.banks = [Bank(freeze=1)] * 2
    ref = spike.run(np.ones(1, bool), *[np.array([p]) for p in probe])
    # both probes follow a zero beat, so with the centre spike their outputs would match
    assert all((outs[d - 1][1 + p] == ref[p][0]).all() for p in range(4))
    assert any((outs[d][1 + p] != ref[p][0]).any() for p in range(4))
    assert twin.los == (1, 1)


def test_leak_uses_previous_value():
    cfg = EqConfig()
    twin = EqTwin(8, cfg)
    twin.banks = [Bank(leak=4, los_thr=0)] * 2
    zero = [np.zeros(16, dtype=np.int64)] * 4
    h = [cfg.spike, cfg.spike]
    for cycle in range(60):
        twin.cycle(cycle < 3, *(zero if cycle < 3 else [None] * 4))
    for _ in range(3):
        prev, cur = h[-2], h[-1]
        h.append(cur - int(fixed.rs(prev, 4)))
    assert twin.acc_re[0, 7] == h[-1] and twin.prev_re[0, 7] == h[-2]
    assert twin.acc_re[3, 7] == h[-1]


def load_taps(twin, re, im):
    values = fixed.to_components(re, im)
    for index, value in enumerate(values):
        assert write(twin, regs.TAP_STAGE + 4 * index, int(value) & 0xFFFFFF) == (0, False)
    assert write(twin, regs.TAP_CMD, regs.CMD_LOAD) == (0, False)
    idle(twin, 2)


def test_load_capture_and_orthogonal_restart():
    rng = np.random.default_rng(13)
    twin = EqTwin(8)
    re = rng.integers(-(1 << 23), 1 << 23, (4, 15))
    im = rng.integers(-(1 << 23), 1 << 23, (4, 15))
    re[1, 3] = -(1 << 23)
    im[0, 0] = -(1 << 23)
    load_taps(twin, re, im)
    want_re = np.maximum(re, -(1 << 23) + 1)
    want_im = np.maximum(im, -(1 << 23) + 1)
    assert (twin.acc_re == want_re).all() and (twin.acc_im == want_im).all()

    assert write(twin, regs.TAP_CMD, regs.CMD_CAPTURE) == (0, False)
    idle(twin, 1)
    for index in (0, 7, 17, 119):
        value, err = read(twin, regs.TAP_SNAP + 4 * index)
        expect = fixed.to_components(want_re, want_im)[index]
        assert not err and value == int(expect) & 0xFFFFFFFF

    write(twin, regs.TAP_CMD, regs.CMD_ORTHO)
    idle(twin, 1)
    for n in range(15):
        assert twin.acc_re[3][n] == want_re[0][14 - n] and twin.acc_im[3][n] == -want_im[0][14 - n]
        assert twin.acc_re[2][n] == -want_re[1][14 - n] and twin.acc_im[2][n] == want_im[1][14 - n]
    assert (twin.acc_re[:2] == want_re[:2]).all()
    assert (twin.prev_re == twin.acc_re).all()


def test_capture_then_load_keeps_old_taps():
    twin = EqTwin(8)
    ones = np.ones((4, 15), dtype=np.int64)
    for index in range(120):
        write(twin, regs.TAP_STAGE + 4 * index, 5)
    write(twin, regs.TAP_CMD, regs.CMD_CAPTURE)
    write(twin, regs.TAP_CMD, regs.CMD_LOAD)
    idle(twin, 2)
    spike_re, spike_im = fixed.centre_taps(EqConfig())
    assert (twin.snapshot == fixed.to_components(spike_re, spike_im)).all()
    assert (twin.acc_re == 5 * ones).all()


@pytest.mark.parametrize("offset", range(-3, 4))
def test_centre_discards_updates_of_old_taps(offset):
    """the first update applied after a centre at X is that of the beat of X + 2"""
    lanes = 8
    rng = np.random.default_rng(20 + offset)
    twin = EqTwin(lanes)
    start = 60
    x_cycle = start + offset + 1
    changes = []
    for cycle in range(140):
        before = twin.acc_re.copy(), twin.acc_im.copy()
        smp = [s[0] for s in random_samples(rng, 1, lanes, 200)]
        apb = Apb(True, regs.TAP_CMD, regs.CMD_CENTRE) if cycle == start + offset else None
        twin.cycle(True, *smp, apb=apb)
        if cycle >= x_cycle:
            changed = (twin.acc_re != before[0]).any() or (twin.acc_im != before[1]).any()
            changes.append((cycle, changed))
    first = [cycle for cycle, changed in changes if changed]
    assert first[0] == x_cycle
    assert first[1] == x_cycle + 1 + 1 + EqConfig().tap_write


def test_commit_switch_and_hold():
    twin = EqTwin(8)
    rng = np.random.default_rng(14)
    assert write(twin, regs.MODE, Bank(mode=2, car_n=3).to_words()[regs.MODE]) == (0, False)
    twin.cycle(False)
    w = twin.cycle_count
    smp = [s[0] for s in random_samples(rng, 1, 8)]
    assert twin.cycle(True, *smp, apb=Apb(True, regs.COMMIT, 1)) == (0, False)
    twin.cycle(True, *smp)
    assert twin.active_bank == 1 and twin.banks[1].mode == 2 and twin.banks[0].mode == 0
    hold = EqConfig().commit_hold
    while twin.cycle_count < w + hold:
        twin.cycle(False)
    # a read returns the value of its setup cycle, here w + hold - 1 and then w + hold
    assert twin.cycle(False, apb=Apb(False, regs.STATUS)) == (0b11, False)
    twin.cycle(False)
    assert twin.cycle(False, apb=Apb(False, regs.STATUS)) == (0b01, False)
    twin2 = EqTwin(8)
    for access, accepted in ((hold - 1, False), (hold, True)):
        twin2.reset()
        twin2.cycle(False)
        twin2.cycle(False, apb=Apb(True, regs.COMMIT, 1))
        w2 = twin2.cycle_count - 1
        while twin2.cycle_count < w2 + access:
            twin2.cycle(False)
        result = twin2.cycle(False, apb=Apb(True, regs.COMMIT, 1))
        assert result == (0, not accepted)
        assert twin2.counters["commit"] == 1 + accepted
        assert twin2.counters["refuse"] == (not accepted)
        assert bool(twin2.errors & regs.ERR_REFUSED) == (not accepted)


def test_register_port():
    twin = EqTwin(8)
    twin.cycle(False)
    for addr, value in regs.RESET_VALUES.items():
        assert read(twin, addr) == (value, False)
    assert read(twin, 0x00C) == (0, True)
    assert read(twin, 0x101) == (0, True)
    assert read(twin, 0x200 + 4 * 120) == (0, True)
    assert read(twin, regs.TAP_CMD) == (0, False)
    assert write(twin, regs.ID, 1) == (0, True)
    assert write(twin, regs.MODE, 3) == (0, True)
    assert write(twin, regs.MODE, 3, strb=0xE) == (0, False)
    assert write(twin, regs.TAP_CMD, 5) == (0, True)
    assert write(twin, regs.GRID, 0xFFFF_FF77, strb=0x1) == (0, False)
    assert read(twin, regs.GRID) == (0x77, False)
    assert write(twin, regs.MU, 0x1F1F1F1F, strb=0x4) == (0, False)
    assert read(twin, regs.MU) == (0x001F0606, False)
    assert write(twin, regs.FREQ_X, 0xFFFF8001) == (0, False)
    twin.cycle(False)
    assert twin.freq[0] == -32767
    assert read(twin, regs.FREQ_X) == (0xFFFF8001, False)
    assert write(twin, regs.COMMIT, 1, strb=0xE) == (0, False)
    assert twin.counters["commit"] == 0


def test_output_saturation_cycle_follows_interface():
    interface = " ".join((SPEC.parent / "equalizer_interface.rst").read_text().split())
    found = re.findall(r"leaves in cycle ``t`` are counted at the end of cycle ``t \+ (\d+)``", interface)
    assert len(found) == 1
    counted = int(found[0])
    latency = EqConfig().latency

    # gain 1.875 into X clamps each X symbol whose centre sample is in a beat at 200, and Y stays silent
    clamped = sum(1 for lane in range(8) if 2 * lane + 1 - 7 >= 0)

    def loud_twin():
        twin = EqTwin(8)
        twin.cycle(False)
        write(twin, regs.MODE, regs.RESET_VALUES[regs.MODE] | 1 << 8)
        write(twin, regs.COMMIT, 1)
        write(twin, regs.TAP_STAGE + 4 * regs.tap_component(0, 7, 0), 0x780000)
        write(twin, regs.TAP_CMD, regs.CMD_LOAD)
        idle(twin, 4)
        loud = np.full(16, 200)
        quiet = np.zeros(16, dtype=np.int64)
        entry = twin.cycle_count
        twin.cycle(True, loud, loud, quiet, quiet)
        return twin, entry + latency

    # shown from the cycle after t + counted
    twin, output = loud_twin()
    shown = []
    while twin.cycle_count < output + 6:
        twin.cycle(False)
        if twin.read_value(regs.SAT_COUNT_X):
            shown.append(twin.cycle_count)
    assert shown[0] == output + counted + 1
    assert twin.read_value(regs.SAT_COUNT_X) == clamped and twin.read_value(regs.SAT_COUNT_Y) == 0
    assert twin.read_value(regs.ERRORS) == regs.ERR_OUT_SAT

    # a clear in cycle t + counted wins, and the flag wins over a write of 1 in that cycle
    for offset in (counted - 1, counted, counted + 1):
        for addr, data in ((regs.CTRL, 1), (regs.ERRORS, regs.ERR_OUT_SAT)):
            twin, output = loud_twin()
            idle(twin, output + offset - 1 - twin.cycle_count)
            write(twin, addr, data)
            idle(twin, 4)
            if addr == regs.CTRL:
                assert twin.read_value(regs.SAT_COUNT_X) == (clamped if offset < counted else 0)
                assert twin.read_value(regs.ERRORS) == regs.ERR_OUT_SAT
            else:
                assert twin.read_value(regs.SAT_COUNT_X) == clamped
                assert twin.read_value(regs.ERRORS) == (regs.ERR_OUT_SAT if offset <= counted else 0)


def test_accumulator_saturation_cycle_follows_interface():
    interface = " ".join((SPEC.parent / "equalizer_interface.rst").read_text().split())
    found = re.findall(r"sets ERRORS.ACC_SAT at the end of cycle ``e \+ TAP_WRITE \+ (\d+)``", interface)
    assert len(found) == 1
    counted = int(found[0])
    tap_write = EqConfig().tap_write
    rng = np.random.default_rng(16)
    full = np.where(rng.random((2, 4, 15)) < 0.5, 1, -1) * EqConfig().acc_max
    samples = random_samples(rng, 1, 8, 120)

    def saturating_twin():
        twin = EqTwin(8)
        twin.cycle(False)
        write(twin, regs.MU, 0)
        write(twin, regs.COMMIT, 1)
        load_taps(twin, full[0], full[1])
        entry = twin.cycle_count
        twin.cycle(True, *[s[0] for s in samples])
        return twin, entry + tap_write

    # shown from the cycle after landing + counted
    twin, landing = saturating_twin()
    shown = []
    while twin.cycle_count < landing + 6:
        twin.cycle(False)
        if twin.read_value(regs.ACC_SAT_COUNT):
            shown.append(twin.cycle_count)
    assert twin.acc_sat_updates == 1
    assert shown[0] == landing + counted + 1
    assert twin.read_value(regs.ERRORS) & regs.ERR_ACC_SAT

    # clears and writes of 1 to ERRORS at landing + 0, + 1 and + 2
    for offset in (0, 1, 2):
        for addr, data in ((regs.CTRL, 1), (regs.ERRORS, regs.ERR_ACC_SAT)):
            twin, landing = saturating_twin()
            idle(twin, landing + offset - 1 - twin.cycle_count)
            write(twin, addr, data)
            idle(twin, 4)
            count = twin.read_value(regs.ACC_SAT_COUNT)
            flag = twin.read_value(regs.ERRORS) & regs.ERR_ACC_SAT
            if addr == regs.CTRL:
                assert count == (1 if offset < counted else 0) and flag
            else:
                assert count == 1 and bool(flag) == (offset <= counted)


def test_beat_count_under_saturated_output():
    twin = EqTwin(8)
    twin.cycle(False)
    write(twin, regs.TAP_STAGE + 4 * regs.tap_component(0, 7, 0), 0x780000)
    write(twin, regs.TAP_STAGE + 4 * regs.tap_component(3, 7, 0), 0x780000)
    write(twin, regs.TAP_CMD, regs.CMD_LOAD)
    idle(twin, 4)
    loud = np.full(16, 200)
    for beat in range(1, 40):
        twin.cycle(True, loud, loud, loud, loud)
        assert twin.read_value(regs.BEAT_COUNT) == beat
    assert twin.read_value(regs.SAT_COUNT_X) > 0


def test_epm_from_errors():
    lanes = 8
    twin = EqTwin(lanes, trace=True)
    rng = np.random.default_rng(15)
    samples = random_samples(rng, 30, lanes, 200)
    twin.run(np.ones(30, bool), *samples)
    idle(twin, 40)
    epm = [0, 0]
    for entry in twin.trace:
        for pol in range(2):
            power = int((entry["err_i"][pol] ** 2 + entry["err_q"][pol] ** 2).sum()) >> 3
            epm[pol] += (power - epm[pol]) >> 8
    assert twin.epm == epm and epm[0] > 0


def test_dd_decisions_with_offset_in_trace():
    """a clean 16-QAM stream with a frequency offset and F held at the offset decides every lane right"""
    lanes = 128
    rng = np.random.default_rng(16)
    twin = EqTwin(lanes, trace=True)
    twin.banks = [Bank(mode=2, freeze=1, car_n=5, fhold=1, grid=40)] * 2
    step = 0.01
    twin.freq = [round(step * 2 ** 18)] * 2
    beats = 80
    sym = rng.choice([-3, -1, 1, 3], (beats, lanes)) + 1j * rng.choice([-3, -1, 1, 3], (beats, lanes))
    y = sym * 40 * np.exp(2j * np.pi * step * np.arange(beats * lanes).reshape(beats, lanes))
    # the centre spike passes sample 2j - 6 of the beat to lane j
    stream = np.zeros(beats * 2 * lanes + 6, dtype=complex)
    stream[0::2][: beats * lanes] = y.reshape(-1)
    stream = stream[6:6 + beats * 2 * lanes].reshape(beats, 2 * lanes)
    parts = [np.round(stream.real).astype(int), np.round(stream.imag).astype(int)]
    twin.run(np.ones(beats, bool), parts[0], parts[1], parts[0], parts[1])
    idle(twin, 30)
    late = [t for t in twin.trace if t["entry"] > 0]
    assert len(late) == beats - 1
    for t in late:
        assert t["freq"][0] == 2621
        assert np.abs(t["err_i"]).max() < 320 and np.abs(t["err_q"]).max() < 320


@pytest.mark.parametrize("fmt", [0, 1, 2, 3])
def test_slicer_against_level_count(fmt):
    rng = np.random.default_rng(30 + fmt)
    half = fixed.HALF_LEVELS[fmt]
    for grid in (0, 1, 7, 48, 255):
        w = rng.integers(-20000, 20000, 4000)
        point, delta = fixed.slice_component(w, grid, fmt)
        level = np.zeros(w.shape, dtype=np.int64)
        for j in range(1, half):
            level += np.abs(w) >= 8 * grid * j
        assert (point == np.where(w < 0, -1, 1) * (2 * level + 1) * grid).all()
        assert (delta == np.abs(w) - 4 * (2 * level + 1) * grid).all()


def test_run_matches_cycle():
    lanes = 8
    rng = np.random.default_rng(17)
    valid = rng.random(300) < 0.8
    beats = int(valid.sum())
    samples = random_samples(rng, beats, lanes, 200)
    fast = EqTwin(lanes)
    out = fast.run(valid, *samples)
    slow = EqTwin(lanes)
    index = 0
    for flag in valid:
        slow.cycle(flag, *([s[index] for s in samples] if flag else [None] * 4))
        index += int(flag)
    idle(slow, 10)
    assert len(slow.outputs) == beats
    for beat, entry in enumerate(slow.outputs):
        assert all((entry[1 + p] == out[p][beat]).all() for p in range(4))
    idle(fast, 10)
    assert (fast.acc_re == slow.acc_re).all() and fast.freq == slow.freq


def test_freq_write_wins_and_holds():
    lanes = 8
    rng = np.random.default_rng(18)
    twin = EqTwin(lanes)
    twin.cycle(True, *[s[0] for s in random_samples(rng, 1, lanes, 200)])
    while twin.cycle_count < EqConfig().freq_write - 1:
        twin.cycle(False)
    # the access lands at the end of the cycle in which beat 0 updates F
    assert twin.cycle(False, apb=Apb(True, regs.FREQ_Y, 0x0000_4321, strb=0x3)) == (0, False)
    twin.cycle(False)
    assert twin.freq[1] == 0x4321 and twin.freq[0] != 0
    write(twin, regs.FREQ_X, 0x0000_AB00, strb=0x2)
    before = twin.freq[0] & 0xFF
    twin.cycle(False)
    assert twin.freq[0] == fixed.signed(0xAB00 | before, 16)


def test_format_table_matches_specification():
    text = SPEC.read_text()
    section = text.split("Settings per format\n-------------------\n", 1)[1].split("\n----", 1)[0]
    names = {"G": "grid", "FHOLD": "fhold_dd"}
    rows = {}
    for line in section.splitlines():
        found = re.match(r"``(\w+)``(?: in DD)?\s+(\d+)\s+(\d+)\s+(\d+)\s+(\d+)\s*$", line)
        if found:
            rows[names.get(found[1], found[1].lower())] = [int(v) for v in found.groups()[1:]]
    assert sorted(rows) == sorted(formats.FIELDS)
    for index, fmt in enumerate(("qpsk", "qam16", "qam64", "qam256")):
        row = formats.SETTINGS[fmt]
        assert {name: values[index] for name, values in rows.items()} == row, fmt
        assert row["r2"] == sweep.radius_squared(fmt, row["grid"])
        cma, dd = formats.banks(fmt)
        assert (cma.mode, cma.fhold, dd.mode, dd.fhold) == (0, 0, 2, row["fhold_dd"])
        assert cma.with_(mode=2) == dd.with_(fhold=0)
