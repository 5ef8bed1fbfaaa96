import math
import os

import numpy as np

import cocotb

from nc_top_env import COMMIT_LEAD, POLS, TopEnv, nc_config, nc_fixed, valid_pattern
from test_commit import settle, setup

LEVELS = (1, 2, 4, 8)

# NC_EXTREMES_SHORT=1 keeps a few cases of each test whose corners do not depend on the lane count
SHORT = os.environ.get("NC_EXTREMES_SHORT", "0") == "1"


def shortened(cases, keep):
    return [cases[index] for index in keep] if SHORT else list(cases)


def plain_config(fmt, **fields):
    cfg = nc_config.Config.default()
    cfg.fmt = fmt
    cfg.fot_en = 0
    for name, value in fields.items():
        setattr(cfg, name, value)
    return cfg


def flat_metric_config(fmt, level):
    """Every radius far beyond any magnitude, so that every metric is 4095 and every decision is 0."""
    return plain_config(fmt, level=level, metric_shift=0, radius=[1023] * 32, thr=[1023] * 31)


def to_beats(sym_i, sym_q, lanes, fill=(0, 0)):
    sym_i = list(sym_i)
    sym_q = list(sym_q)
    while len(sym_i) % lanes:
        sym_i.append(fill[0])
        sym_q.append(fill[1])
    return np.array(sym_i, dtype=np.int64).reshape(-1, lanes), np.array(sym_q, dtype=np.int64).reshape(-1, lanes)


async def wait_free(env):
    regs = env.regs
    for _ in range(400):
        status = await env.read_reg("STATUS")
        if not regs.unpack("STATUS", status, "PENDING") and not regs.unpack("STATUS", status, "DRAINING"):
            return
    raise TimeoutError("the commit state did not settle")


async def run_segments(env, segments):
    """One bank per segment, each committed in the immediate form while the inputs are idle."""
    for index, (cfg, streams) in enumerate(segments):
        if index == 0:
            await env.program(cfg)
        await env.wait_idle()
        await wait_free(env)
        await env.commit_immediate(cfg)
        for pol in POLS:
            env.send(pol, *streams[pol])
        if index + 1 < len(segments):
            await env.program(segments[index + 1][0])
        await env.wait_idle()
    await env.drain()


# slicer

def level_edges(levels, level):
    values = {-256, -255, -254, -2, -1, 0, 1, 2, 254, 255}
    for k in range(1, levels):
        for delta in (-1, 0, 1):
            for sign in (1, -1):
                value = sign * (k * level + delta)
                if -256 <= value <= 255:
                    values.add(value)
    return sorted(values)


SLICER_CASES = [
    (0, 192),
    (0, 0),
    (1, 96),
    (1, 256),
    (1, 255),
    (1, 0),
    (1, 600),
    (1, 1023),
    (2, 48),
    (2, 128),
    (2, 85),
    (2, 86),
    (2, 1),
    (2, 300),
    (3, 24),
    (3, 128),
    (3, 36),
    (3, 37),
    (3, 147),
    (3, 293),
    (3, 1023),
]


@cocotb.test()
async def test_slicer_edges(dut):
    """Every format at level spacings whose edges meet -256, 256 and the 9- and 10-bit limits, at phase 0."""
    env = TopEnv(dut)
    await env.start()
    lanes = env.lanes
    rng = np.random.default_rng(3101)
    segments = []
    for fmt, level in shortened(SLICER_CASES, (15, 17)):
        values = level_edges(LEVELS[fmt], level)
        pairs = [(a, b) for a in values for b in values]
        order = rng.permutation(len(pairs))
        streams = {}
        for number, pol in enumerate(POLS):
            chosen = [pairs[k] for k in (order if number == 0 else order[::-1])]
            sym_i, sym_q = to_beats([p[0] for p in chosen], [p[1] for p in chosen], lanes)
            valid = valid_pattern(len(sym_i), rng, p_valid=0.9, max_gap=3)
            streams[pol] = (sym_i, sym_q, valid)
        segments.append((flat_metric_config(fmt, level), streams))
    env.watchdog(sum(len(s[1]["x"][2]) for s in segments) + 200 * len(segments) + 2000)
    await run_segments(env, segments)
    await env.check_counters()
    env.check()

    # the stimulus must reach the slicer unrotated, including the -256 ends
    for pol in POLS:
        expected = env.expected(pol, 0)
        n_out = expected["n_out"]
        assert np.all(np.asarray(expected["phase"])[:n_out] == 0), f"pol {pol}: a phase estimate is not 0"
        sym_i = np.array(env.pols[pol].segment.sym_i)[:n_out]
        assert np.array_equal(np.asarray(expected["sym_i"])[:n_out], sym_i), f"pol {pol}: the output is not the input"
        assert np.any(sym_i == -256)


# derotation

EXTREMES = (-256, -255, -129, -128, -1, 0, 1, 127, 128, 254, 255)
EXTREME_PAIRS = [(a, b) for a in EXTREMES for b in EXTREMES]
EXTREME_LANES = (0, 3, 6)
QPSK_AMPLITUDE = 96 * math.sqrt(2)


def qpsk(rng, count, phase):
    """Noiseless QPSK points rotated by phase (radians, scalar or per symbol)."""
    points = rng.integers(0, 4, count)
    z = QPSK_AMPLITUDE * np.exp(1j * (math.pi / 4 + math.pi / 2 * points + phase))
    return np.round(z.real).astype(np.int64), np.round(z.imag).astype(np.int64)


def pilot_config(**fields):
    """QPSK whose metric saturates away from the pilot radius, so that full-scale symbols do not sway the decision."""
    cfg = plain_config(0, level=192, metric_shift=0, win_n=4, radius=[224] + [0] * 31)
    for name, value in fields.items():
        setattr(cfg, name, value)
    return cfg


def dwell_stream(rng, lanes, offset, dwells=17, step=256):
    """Pilot phase held at offset + step*k counts for one pass of every extreme pair through the extreme lanes."""
    per_dwell = -(-len(EXTREME_PAIRS) // len(EXTREME_LANES))
    sym_i, sym_q = [], []
    for dwell in range(dwells):
        phase = 2 * math.pi * (offset + step * dwell) / 4096
        order = rng.permutation(len(EXTREME_PAIRS))
        for beat in range(per_dwell):
            beat_i, beat_q = qpsk(rng, lanes, phase)
            for slot, lane in enumerate(EXTREME_LANES):
                index = beat * len(EXTREME_LANES) + slot
                if index < len(EXTREME_PAIRS):
                    beat_i[lane], beat_q[lane] = EXTREME_PAIRS[order[index]]
            sym_i.append(beat_i)
            sym_q.append(beat_q)
    return np.array(sym_i), np.array(sym_q)


def offset_stream(rng, lanes, n_beats, turns_per_symbol, start):
    """Pilots at a carrier offset with extreme pairs in the extreme lanes."""
    symbol = start + np.arange(n_beats * lanes)
    sym_i, sym_q = qpsk(rng, symbol.size, 2 * math.pi * turns_per_symbol * symbol)
    lane = symbol % lanes
    slots = np.flatnonzero(np.isin(lane, EXTREME_LANES))
    pairs = np.array(EXTREME_PAIRS)[rng.integers(0, len(EXTREME_PAIRS), slots.size)]
    sym_i[slots] = pairs[:, 0]
    sym_q[slots] = pairs[:, 1]
    return sym_i.reshape(-1, lanes), sym_q.reshape(-1, lanes)


@cocotb.test()
async def test_derotation_extremes(dut):
    """Full-scale and most negative symbols derotated at every multiple of 256 counts, then under a running NCO."""
    env = TopEnv(dut)
    await env.start()
    lanes = env.lanes
    rng = np.random.default_rng(3201)
    dwells = 2 if SHORT else 17
    held = {}
    for pol, offset in zip(POLS, (0, 128)):
        sym_i, sym_q = dwell_stream(rng, lanes, offset, dwells)
        held[pol] = (sym_i, sym_q, np.ones(len(sym_i), dtype=bool))
    n_running = 20 if SHORT else 700
    running = {}
    for number, pol in enumerate(POLS):
        sym_i, sym_q = offset_stream(rng, lanes, n_running, (0.0037, -0.0051)[number], len(held[pol][0]) * lanes)
        running[pol] = (sym_i, sym_q, valid_pattern(n_running, rng, p_valid=0.9, max_gap=3))
    segments = [
        (pilot_config(), held),
        (pilot_config(fot_en=1, fot_kp=0, fot_ki=0), running),
    ]
    env.watchdog(4 * (len(held["x"][0]) + n_running) + 2000)
    await run_segments(env, segments)
    await env.check_counters()
    env.check()

    # every extreme pair meets C or S at +-2048 and +-1448 while the tracker is off
    expected = env.expected("x", 0)
    count = len(held["x"][0])
    phase = np.asarray(expected["phase"])[:count].reshape(-1)
    sym_i = held["x"][0].reshape(-1)
    sym_q = held["x"][1].reshape(-1)
    for target in range(0, min(4096, 256 * dwells), 512):
        hit = phase == target
        reached = set(zip(sym_i[hit].tolist(), sym_q[hit].tolist())) & set(EXTREME_PAIRS)
        assert len(reached) >= len(EXTREME_PAIRS) - 1, f"phase {target}: only {len(reached)} extreme pairs reached"
    out_i = np.asarray(expected["sym_i"])[: expected["n_out"]]
    assert np.any(out_i == 255) and np.any(out_i == -256)


# weight, radial term and root

def metric_segment_stream(rng, lanes, n_beats):
    """Uniform symbols over the whole input range, with zero and full-scale symbols mixed in."""
    sym_i = rng.integers(-256, 256, (n_beats, lanes))
    sym_q = rng.integers(-256, 256, (n_beats, lanes))
    special = rng.random((n_beats, lanes))
    pairs = np.array(EXTREME_PAIRS)[rng.integers(0, len(EXTREME_PAIRS), (n_beats, lanes))]
    sym_i = np.where(special < 0.25, pairs[..., 0], sym_i)
    sym_q = np.where(special < 0.25, pairs[..., 1], sym_q)
    sym_i = np.where(special > 0.95, 0, sym_i)
    sym_q = np.where(special > 0.95, 0, sym_q)
    return sym_i, sym_q


def pmap_config(fmt, radius, bp, slope, icpt, metric_shift, **fields):
    cfg = plain_config(fmt, metric=1, win_n=0, metric_shift=metric_shift, level=64)
    cfg.radius = list(radius) + [0] * (32 - len(radius))
    cfg.pwl_bp = list(bp)
    cfg.pwl_slope = list(slope)
    cfg.pwl_icpt = list(icpt)
    for name, value in fields.items():
        setattr(cfg, name, value)
    return cfg


TOP_BP = (1 << 20) - 1
WEIGHT_CASES = [
    # p - bp at its most negative, slope at its most negative, intercept at its largest
    dict(fmt=0, radius=[1023], bp=[TOP_BP] * 8, slope=[-32768] * 8, icpt=[16383] * 8, metric_shift=7),
    dict(fmt=0, radius=[400], bp=[TOP_BP] * 8, slope=[-32768] * 8, icpt=[16383] * 8, metric_shift=4),
    dict(fmt=0, radius=[1023], bp=[TOP_BP] * 8, slope=[-32768] * 8, icpt=[0] * 8, metric_shift=7),
    dict(fmt=0, radius=[420], bp=[TOP_BP] * 8, slope=[32767] * 8, icpt=[16383] * 8, metric_shift=3),
    dict(fmt=0, radius=[1023], bp=[TOP_BP] * 8, slope=[32767] * 8, icpt=[16383] * 8, metric_shift=7),
    dict(fmt=0, radius=[1023], bp=[0] * 8, slope=[-32768] * 8, icpt=[16383] * 8, metric_shift=7),
    dict(fmt=0, radius=[380], bp=[0] * 8, slope=[32767] * 8, icpt=[0] * 8, metric_shift=1),
    dict(fmt=0, radius=[390], bp=[0] * 8, slope=[32767] * 8, icpt=[16383] * 8, metric_shift=0),
    # breakpoints out of order, so that p - bp is negative inside a middle segment
    dict(
        fmt=3,
        radius=[1023, 0, 597, 1, 1022, 300, 512, 64] * 4,
        bp=[TOP_BP, TOP_BP, 0, 1 << 19, TOP_BP, 1, 300000, 0],
        slope=[-32768, 32767, -32768, 1, -1, 0, 32767, -32768],
        icpt=[16383, 0, 16383, 8191, 8192, 1, 16382, 0],
        metric_shift=6,
        thr=[0] * 31,
    ),
    dict(
        fmt=2,
        radius=[597, 596, 598, 1023, 0, 300, 301, 1, 2],
        bp=[0, 200000, 100000, 400000, 300000, 610731, 610732, 500000],
        slope=[32767, -32768, 32767, -32768, 32767, -32768, 32767, -32768],
        icpt=[0, 16383, 0, 16383, 0, 16383, 0, 16383],
        metric_shift=5,
        thr=[1023] * 31,
    ),
]


BREAK_RADIUS = 300
BREAK_MAGNITUDES = (100, 200, 250, 300, 350, 400, 450, 500)


def exact_magnitude_symbols(rng, magnitudes, count):
    """Symbols whose CORDIC magnitude is one of the given values, one below or one above, at random angles."""
    sym_i, sym_q = np.meshgrid(np.arange(-256, 256), np.arange(-256, 256), indexing="ij")
    sym_i = sym_i.reshape(-1)
    sym_q = sym_q.reshape(-1)
    magnitude, _ = nc_fixed.polar(sym_i, sym_q)
    wanted = np.zeros(magnitude.shape, dtype=bool)
    for value in magnitudes:
        wanted |= np.abs(magnitude - value) <= 1
    pool = np.flatnonzero(wanted)
    chosen = pool[rng.integers(0, pool.size, count)]
    return sym_i[chosen], sym_q[chosen]


def breakpoint_config():
    """Breakpoints at X*m for magnitudes that symbols reach, with the weight jumping at each."""
    return pmap_config(
        0,
        radius=[BREAK_RADIUS],
        bp=[0] + [BREAK_RADIUS * m for m in BREAK_MAGNITUDES[1:]],
        slope=[32767, -32768] * 4,
        icpt=[0, 16383] * 4,
        metric_shift=4,
    )


@cocotb.test()
async def test_weight_extremes(dut):
    """pMAP coefficients at the ends of their fields, weights clamped at both ends, roots at sa 4 and 12."""
    env = TopEnv(dut)
    await env.start()
    lanes = env.lanes
    rng = np.random.default_rng(3301)
    n_beats = 10 if SHORT else 60
    segments = []
    for case in shortened(WEIGHT_CASES, (0, 8)):
        streams = {}
        for pol in POLS:
            sym_i, sym_q = metric_segment_stream(rng, lanes, n_beats)
            streams[pol] = (sym_i, sym_q, valid_pattern(n_beats, rng, p_valid=0.85, max_gap=4))
        segments.append((pmap_config(**case), streams))

    if not SHORT:
        streams = {}
        for pol in POLS:
            sym_i, sym_q = exact_magnitude_symbols(rng, BREAK_MAGNITUDES, n_beats * lanes)
            streams[pol] = (sym_i.reshape(-1, lanes), sym_q.reshape(-1, lanes), np.ones(n_beats, dtype=bool))
        segments.append((breakpoint_config(), streams))

    # thresholds beyond the format's rings left at 0, which the ring count must ignore
    for fmt, half_spacing in shortened(((0, 96), (1, 48), (2, 24)), ()):
        cfg = nc_config.Config.for_format(fmt, half_spacing, win_n=0, fot_en=0)
        rings = (1, 3, 9)[fmt]
        cfg.thr = cfg.thr[: rings - 1] + [0] * (32 - rings)
        streams = {}
        for pol in POLS:
            sym_i, sym_q = metric_segment_stream(rng, lanes, n_beats // 2)
            streams[pol] = (sym_i, sym_q, np.ones(n_beats // 2, dtype=bool))
        segments.append((cfg, streams))

    # the same radii in the Euclidean metric, p at its largest
    for radius, shift in shortened(((1023, 7), (1023, 6), (420, 1), (597, 0)), ()):
        streams = {}
        for pol in POLS:
            sym_i, sym_q = metric_segment_stream(rng, lanes, n_beats)
            streams[pol] = (sym_i, sym_q, np.ones(n_beats, dtype=bool))
        segments.append((plain_config(0, win_n=0, metric_shift=shift, radius=[radius] + [0] * 31), streams))

    # symbols of a few counts, where the weight stays below 32 and sa reaches 12
    for radius, shift in shortened(((5, 7), (9, 6)), ()):
        streams = {}
        for pol in POLS:
            sym_i = rng.integers(-7, 8, (n_beats, lanes))
            sym_q = rng.integers(-7, 8, (n_beats, lanes))
            streams[pol] = (sym_i, sym_q, np.ones(n_beats, dtype=bool))
        segments.append((plain_config(0, win_n=0, metric_shift=shift, radius=[radius] + [0] * 31), streams))
    env.watchdog(len(segments) * (3 * n_beats + 200) + 2000)
    await run_segments(env, segments)
    await env.check_counters()
    env.check()


# unwrap and slip counter

def decision_stream(rng, decisions):
    """QPSK symbols on the centre of test phase b, one per decision, for a metric with N = 0."""
    decisions = np.asarray(decisions)
    return qpsk(rng, decisions.size, 2 * math.pi * 32 * decisions / 4096)


def decision_config(**fields):
    cfg = plain_config(0, level=192, metric_shift=6, win_n=0, radius=[224] + [0] * 31)
    for name, value in fields.items():
        setattr(cfg, name, value)
    return cfg


async def pause_and_check(env):
    """Let every beat that can leave do so, then read the beat, slip and frequency registers."""
    await env.wait_idle()
    await env.wait_cycles(env.latency + 12)
    await env.check_counters()


async def run_checked_segments(env, segments):
    for index, (cfg, streams) in enumerate(segments):
        await env.wait_idle()
        await wait_free(env)
        await env.program(cfg)
        await env.commit_immediate(cfg)
        for pol in POLS:
            env.send(pol, *streams[pol])
        await pause_and_check(env)


RUN_PATTERNS = {
    "down16": lambda k: (16 * (k + 1)) % 32,
    "up15": lambda k: (15 * (k + 1)) % 32,
    "down15": lambda k: (-15 * (k + 1)) % 32,
    "edge17": lambda k: np.where(k % 2 == 0, 31, 14),
}


@cocotb.test()
async def test_unwrap_runs(dut):
    """Quarter-turn steps in one direction on every other symbol, every lane a slip, thresholds 0, 15, 16 and 31."""
    env = TopEnv(dut)
    await env.start()
    lanes = env.lanes
    rng = np.random.default_rng(3401)
    n_beats = 20 if SHORT else 40
    cases = [
        ("down16", "up15", 16),
        ("up15", "down16", 15),
        ("down15", "edge17", 0),
        ("edge17", "down15", 16),
        ("up15", "down16", 31),
        ("down16", "up15", 1),
    ]
    segments = []
    for pattern_x, pattern_y, threshold in shortened(cases, (0, 2)):
        streams = {}
        for pol, pattern in zip(POLS, (pattern_x, pattern_y)):
            decisions = RUN_PATTERNS[pattern](np.arange(n_beats * lanes))
            sym_i, sym_q = decision_stream(rng, decisions)
            streams[pol] = (sym_i.reshape(-1, lanes), sym_q.reshape(-1, lanes),
                            valid_pattern(n_beats, rng, p_valid=0.8, max_gap=6))
        segments.append((decision_config(slip_thr=threshold), streams))
    env.watchdog(len(segments) * (3 * n_beats + 300) + 2000)
    await run_checked_segments(env, segments)
    env.check()

    # the stimulus must give the steps it was built for
    expected = env.expected("x", 0)
    errors = np.asarray(expected["err"])[1:n_beats - 2]
    assert np.all(errors == -32 * 16 * lanes), f"pol x: beat errors {sorted(set(errors.tolist()))}"
    assert int(np.asarray(expected["slip_count"])[:n_beats].max()) == lanes


# tracker

def burst_stream(rng, lanes, pattern, quiet, after, burst=8, noise=0.0):
    decisions = np.zeros((quiet + burst + after) * lanes, dtype=np.int64)
    span = np.arange(burst * lanes)
    decisions[quiet * lanes : (quiet + burst) * lanes] = RUN_PATTERNS[pattern](span)
    sym_i, sym_q = decision_stream(rng, decisions)
    if noise:
        sym_i = np.clip(np.round(sym_i + rng.normal(0, noise, sym_i.size)), -256, 255).astype(np.int64)
        sym_q = np.clip(np.round(sym_q + rng.normal(0, noise, sym_q.size)), -256, 255).astype(np.int64)
    return sym_i.reshape(-1, lanes), sym_q.reshape(-1, lanes)


TRACKER_CASES = [
    # label, tracker fields, noise; a clear before a burst leaves F at zero, so that the burst reaches the loop intact
    ("first", dict(fot_en=1, fot_kp=0, fot_ki=0), 0.0),
    ("clear", dict(fot_en=1, fot_clear=1), 0.0),
    ("reset gains", dict(fot_en=1, fot_kp=1, fot_ki=1), 0.0),
    ("clear", dict(fot_en=1, fot_clear=1), 0.0),
    ("smallest gains", dict(fot_en=1, fot_kp=7, fot_ki=7), 0.0),
    ("clear", dict(fot_en=1, fot_clear=1), 0.0),
    ("halves", dict(fot_en=1, fot_kp=0, fot_ki=3), 30.0),
    ("integral", dict(fot_en=1, fot_kp=3, fot_ki=0), 0.0),
    ("hold", dict(fot_en=1, fot_hold=1), 0.0),
]


@cocotb.test()
async def test_tracker_extremes(dut):
    """Beat errors of -4096 and +3840 at the smallest and largest shifts, halves at ki = 15, clear and hold."""
    env = TopEnv(dut)
    await env.start()
    lanes = env.lanes
    rng = np.random.default_rng(3501)
    cases = shortened(TRACKER_CASES, (0, 3, 4, 6))
    quiet, after = 40, 40 if SHORT else 100
    segments = []
    starts = {}
    beat = 0
    for number, (label, fields, noise) in enumerate(cases):
        streams = {}
        # the first burst starts at beat 0, so that the first update after reset reads e[1]
        lead = 0 if number == 0 else quiet
        for pol, pattern in zip(POLS, ("down16", "up15")):
            sym_i, sym_q = burst_stream(rng, lanes, pattern, lead, after + quiet - lead, noise=noise)
            streams[pol] = (sym_i, sym_q, valid_pattern(len(sym_i), rng, p_valid=0.9, max_gap=4))
        segments.append((decision_config(win_n=2 if noise else 0, **fields), streams))
        starts[label] = beat + lead
        beat += len(streams["x"][0])
    env.watchdog(len(segments) * 600 + 2000)
    await run_checked_segments(env, segments)
    env.check()

    # bursts reach the loop as the most negative beat error, and ki = 15 meets halves of both signs
    errors = np.asarray(env.expected("x", 0)["err"])
    most_negative = -32 * 16 * lanes
    assert np.all(errors[1:8] == most_negative), f"pol x: first burst errors {errors[1:8]}"
    burst = starts["smallest gains"]
    assert np.all(errors[burst : burst + 8] == most_negative), f"pol x: burst errors {errors[burst : burst + 8]}"
    sums = errors[starts["halves"] : starts["halves"] + after] // 32
    halves = sums[sums % 2 == 1]
    assert np.any(halves < 0) and np.any(halves > 0), "no odd error sums of both signs at ki = 15"


def chirp_stream(rng, lanes, n_beats, rate):
    """QPSK whose frequency grows by rate NCO counts per beat, from zero."""
    symbol = np.arange(n_beats * lanes, dtype=np.float64)
    sym_i, sym_q = qpsk(rng, symbol.size, 2 * math.pi * 0.5 * (rate / lanes) * symbol * symbol / (1 << 24))
    return sym_i.reshape(-1, lanes), sym_q.reshape(-1, lanes)


CHIRP_RATE = 6000


@cocotb.test()
async def test_nco_wrap(dut):
    """A carrier swept past half a turn per symbol, up on X and down on Y, so that F wraps at -2^23 and 2^23 - 1."""
    env = TopEnv(dut)
    await env.start()
    lanes = env.lanes
    rng = np.random.default_rng(3601)
    n_beats = 60 if SHORT else (1 << 23) // CHIRP_RATE + 300
    tail = 80
    cfg = decision_config(win_n=7, fot_en=1, fot_kp=0, fot_ki=0)
    streams = {
        pol: chirp_stream(rng, lanes, n_beats + tail, rate) for pol, rate in zip(POLS, (CHIRP_RATE, -CHIRP_RATE))
    }
    env.watchdog(3 * n_beats + 3000)
    await env.program(cfg)
    await env.commit_immediate(cfg)

    # pauses next to the wrap, where FREQ is read as a settled value, and reads in traffic before it
    wrap_beat = (1 << 23) // CHIRP_RATE
    cuts = [0, wrap_beat - 60, wrap_beat - 2, wrap_beat, wrap_beat + 1, wrap_beat + 3, n_beats]
    if SHORT:
        cuts = [0, 20, 40, n_beats]
    reads = []
    for number, (begin, end) in enumerate(zip(cuts[:-1], cuts[1:])):
        for pol in POLS:
            env.send(pol, streams[pol][0][begin:end], streams[pol][1][begin:end])
        if number == 1:
            while not env.idle():
                for pol in POLS:
                    request = await env.apb(False, env.regs.offset(f"FREQ_{pol.upper()}"))
                    reads.append((pol, request.setup_edge, request.rdata))
        await pause_and_check(env)

    # a reset of one cycle under full-rate traffic, with F far from zero
    for pol in POLS:
        env.send(pol, streams[pol][0][n_beats:], streams[pol][1][n_beats:])
    await env.wait_cycles(tail // 3)
    env.reset_begin(1)
    await env.reset_done.wait()
    await pause_and_check(env)
    env.check()

    # FREQ shows F[t] from the ninth cycle after beat t is sampled
    wrong = []
    for pol, setup_edge, seen in reads:
        segment = env.pols[pol].segments[0]
        beat = int(np.searchsorted(np.asarray(segment.in_cycle) + 9, setup_edge, side="right")) - 1
        want = int(np.asarray(env.expected(pol, 0)["F"])[beat]) & 0xFFFFFFFF if beat >= 0 else 0
        if seen != want:
            wrong.append(
                f"FREQ_{pol.upper()} read in setup cycle {setup_edge} reads {seen:#010x}, F[{beat}] {want:#010x}"
            )
    assert reads and not wrong, f"{len(wrong)} of {len(reads)} reads in traffic differ, first: {wrong[:1]}"

    for pol, sign in zip(POLS, (1, -1)):
        assert len(env.pols[pol].segments) == 2 and len(env.pols[pol].segments[1].sym_i) > tail // 2
        freq = np.asarray(env.expected(pol, 0)["F"])
        jumps = np.flatnonzero(sign * np.diff(freq) < -(1 << 23))
        assert jumps.size == int(not SHORT), f"pol {pol}: F wraps {jumps.size} times"
        assert int(np.asarray(env.expected(pol, 0)["slip_count"]).sum()) == 0, f"pol {pol}: the loop lost the sweep"


# window

def near_ring_stream(rng, lanes, n_beats, phase_step):
    """QPSK pilots with a random-walk carrier, so that decisions move, at the pilot radius."""
    count = n_beats * lanes
    phase = np.cumsum(rng.normal(0, phase_step, count))
    sym_i, sym_q = qpsk(rng, count, phase)
    sym_i = np.clip(sym_i + rng.integers(-3, 4, count), -256, 255)
    sym_q = np.clip(sym_q + rng.integers(-3, 4, count), -256, 255)
    return sym_i.reshape(-1, lanes), sym_q.reshape(-1, lanes)


WINDOW_CASES = [
    # radius offset from the pilot magnitude (its square is the radial term), N
    (62, 15),
    (63, 15),
    (64, 15),
    (46, 15),
    (45, 7),
    (32, 15),
]


@cocotb.test()
async def test_window_large_sums(dut):
    """Metrics held near 4095 with N = 15, and sums straddling 2^15 and 2^16, decided by the smallest."""
    env = TopEnv(dut)
    await env.start()
    lanes = env.lanes
    rng = np.random.default_rng(3701)
    n_beats = 30 if SHORT else 70
    segments = []
    for offset, win_n in shortened(WINDOW_CASES, (2, 3)):
        streams = {}
        for pol in POLS:
            sym_i, sym_q = near_ring_stream(rng, lanes, n_beats, 0.05)
            streams[pol] = (sym_i, sym_q, valid_pattern(n_beats, rng, p_valid=0.85, max_gap=5))
        cfg = plain_config(0, win_n=win_n, metric_shift=0, level=192, slip_thr=16, radius=[224 + offset] + [0] * 31)
        segments.append((cfg, streams))
    env.watchdog(len(segments) * (3 * n_beats + 300) + 2000)
    await run_segments(env, segments)
    await env.check_counters()
    env.check()

    # the largest sums must come within a few metrics of 31 * 4095
    for pol in POLS:
        expected = env.expected(pol, 0)
        metric = np.asarray(expected["metric"])
        first = np.asarray(expected["first"])
        sums = nc_fixed.window_sums(metric, [cfg.win_n for cfg, _, _ in env.pols[pol].segment.cfgs], first)
        assert int(sums.max()) >= 31 * 4095 - 100, f"pol {pol}: largest window sum {int(sums.max())}"
        smallest = sums.min(axis=-1)
        assert np.any(smallest < 1 << 16) and np.any(sums.max(axis=-1)[smallest < 1 << 16] >= 1 << 16)


# polar conversion

@cocotb.test()
async def test_polar_every_input(dut):
    """Every one of the 2^18 input symbols once, through rings spaced 20 counts apart, with the tracker running."""
    env = TopEnv(dut)
    await env.start()
    lanes = env.lanes
    rng = np.random.default_rng(3801)
    sym_i, sym_q = np.meshgrid(np.arange(-256, 256), np.arange(-256, 256), indexing="ij")
    order = rng.permutation(sym_i.size)
    half = sym_i.size // 2
    cfg = plain_config(3, win_n=0, metric_shift=0, level=24, fot_en=1,
                       thr=list(range(0, 620, 20)), radius=list(range(0, 640, 20)))
    streams = {}
    for number, pol in enumerate(POLS):
        chosen = order[number * half : (number + 1) * half][: half // 32 if SHORT else half]
        streams[pol] = (sym_i.reshape(-1)[chosen].reshape(-1, lanes), sym_q.reshape(-1)[chosen].reshape(-1, lanes),
                        None)
    env.watchdog(half // lanes + 3000)
    await run_segments(env, [(cfg, streams)])
    await env.check_counters()
    env.check()


# commits around gaps

def far_apart_banks():
    """Two banks that differ in every field the datapath reads, each at an end of its range."""
    first = pmap_config(
        0, radius=[1023], bp=[TOP_BP] * 8, slope=[-32768] * 8, icpt=[16383] * 8, metric_shift=7,
        win_n=15, slip_thr=0, level=0, thr=[0] * 31, fot_en=1, fot_kp=0, fot_ki=0,
    )
    second = plain_config(
        3, win_n=0, metric_shift=0, level=1023, slip_thr=31, fot_en=1, fot_hold=1,
        thr=list(range(0, 620, 20)), radius=list(range(0, 640, 20)),
    )
    second.pwl_slope = [32767] * 8
    return first, second


GAP_LENGTHS = list(range(0, 13)) + [20, 43, 44, 45, 46, 60]


@cocotb.test()
async def test_commit_gaps(dut):
    """Commits between far-apart banks at the earliest target and in the immediate form, around gaps of every length."""
    env, model, bus = await setup(dut)
    regs = env.regs
    lanes = env.lanes
    rng = np.random.default_rng(3901)
    banks = far_apart_banks()
    env.watchdog(len(GAP_LENGTHS) * 2 * 500 + 4000)
    scenario = 0
    for number, gap_x in enumerate(shortened(GAP_LENGTHS, (15,))):
        gap_y = GAP_LENGTHS[(number * 7 + 3) % len(GAP_LENGTHS)]
        for immediate in (True, False):
            await bus.stage(banks[scenario % 2])
            await bus.wait_free()
            lead = scenario % 4
            if not immediate:
                # the access cycle is the second one of the queued traffic, and counts the first
                start = max(env.pols[pol].beat_count for pol in POLS) + int(lead > 0)
                await bus.write(regs.offset("COMMIT_TARGET"), start + COMMIT_LEAD)
            for pol, gap in (("x", gap_x), ("y", gap_y)):
                sym_i, sym_q = metric_segment_stream(rng, lanes, lead + 8)
                valid = np.array([True] * lead + [False] * gap + [True] * 8)
                env.send(pol, sym_i, sym_q, valid)
            request = await bus.write(regs.offset("COMMIT"), regs.pack("COMMIT", go=1, immediate=int(immediate)))
            assert not request.slverr, f"commit with gaps {gap_x} and {gap_y}, lead {lead} refused"
            await env.wait_idle()
            scenario += 1

    for pol in POLS:
        sym_i, sym_q = metric_segment_stream(rng, lanes, env.hold + 4)
        env.send(pol, sym_i, sym_q)
    await env.drain()
    await bus.check_read(regs.offset("REFUSE_COUNT"), model.refuse_count, "REFUSE_COUNT")
    await bus.check_read(regs.offset("ERRORS"), model.errors_word, "ERRORS")
    await bus.check_read(regs.offset("STATUS"), model.status_word, "STATUS")
    settle(env, model)
    assert len(model.epochs) == scenario + 1
    assert not env.errors, env.errors[0]


# counters

@cocotb.test()
async def test_clear_meets_slips(dut):
    """Counter clears and slip counter reads at every cycle offset of full-rate traffic with many slips a beat."""
    env, model, bus = await setup(dut)
    regs = env.regs
    lanes = env.lanes
    rng = np.random.default_rng(4001)
    n_beats = 40 if SHORT else 160
    cfg = decision_config(slip_thr=8)
    env.watchdog(6 * n_beats + 2000)
    await bus.stage(cfg)
    assert await bus.commit(), "immediate commit refused"
    await env.wait_cycles(COMMIT_LEAD + 2)
    for pol in POLS:
        sym_i, sym_q = decision_stream(rng, rng.integers(0, 32, n_beats * lanes))
        valid = np.ones(n_beats, dtype=bool) if pol == "x" else valid_pattern(n_beats, rng, p_valid=0.9, max_gap=2)
        env.send(pol, sym_i.reshape(-1, lanes), sym_q.reshape(-1, lanes), valid)

    # clears and reads while the slip counters grow in most cycles
    reads = []
    await env.wait_cycles(env.latency)
    while not env.idle():
        request = await bus.write(regs.offset("CTRL"), regs.pack("CTRL", clear=1))
        clear_edge = bus.access_edge(request)
        await env.wait_cycles(int(rng.integers(0, 4)))
        for pol in POLS:
            request = await bus.read_request(regs.offset(f"SLIP_COUNT_{pol.upper()}"))
            reads.append((pol, request.setup_edge, clear_edge, request.rdata))
        await bus.check_read(regs.offset("MISMATCH_COUNT"), model.mismatch_count, "MISMATCH_COUNT")
    await env.drain()
    for pol in POLS:
        request = await bus.read_request(regs.offset(f"SLIP_COUNT_{pol.upper()}"))
        reads.append((pol, request.setup_edge, clear_edge, request.rdata))
    settle(env, model)

    # beat t adds its slips at the edge nine cycles before the cycle that presents it, and a clear at that edge wins
    wrong = []
    for pol, setup_edge, clear_edge, seen in reads:
        segment = env.pols[pol].segment
        slips = np.asarray(env.expected(pol, 0)["slip_count"])[: len(segment.out)]
        added = np.asarray(segment.out_cycle) - 9
        want = int(slips[(added > clear_edge) & (added <= setup_edge - 1)].sum())
        if seen != want:
            wrong.append(f"SLIP_COUNT_{pol.upper()} read in setup cycle {setup_edge} reads {seen}, expected {want} "
                         f"after the clear at edge {clear_edge}")
    assert not wrong, f"{len(wrong)} of {len(reads)} reads differ, first: {wrong[0]}"
    met = 0
    for pol, _, clear_edge, _ in reads:
        segment = env.pols[pol].segment
        slips = np.asarray(env.expected(pol, 0)["slip_count"])[: len(segment.out)]
        met += int(np.any(slips[np.asarray(segment.out_cycle) - 9 == clear_edge] > 0))
    assert met, "no clear met a slip increment"
    assert not env.errors, env.errors[0]
    assert sum(1 for read in reads if read[3]) > len(reads) // 2


# staging strobes

@cocotb.test()
async def test_strobes_into_banks(dut):
    """Every staging register under all 16 strobe patterns, read back, and each half committed to a bank and used."""
    env, model, bus = await setup(dut)
    lanes = env.lanes
    rng = np.random.default_rng(4101)
    offsets = sorted(model.staging.words)[:: 32 if SHORT else 1]
    env.watchdog(len(offsets) * 16 * 6 + 4000)
    for half in range(2):
        for offset in offsets:
            for strb in range(8 * half, 8 * half + 8):
                await bus.write(offset, int(rng.integers(0, 1 << 32)), strb=strb)
                label = f"staging {offset:#05x} after strobe {strb:#x}"
                await bus.check_read(offset, model.staging.read(offset), label)
        await bus.wait_free()
        assert await bus.commit(), "immediate commit refused"
        await env.wait_cycles(COMMIT_LEAD + 2)
        for pol in POLS:
            sym_i, sym_q = metric_segment_stream(rng, lanes, 40)
            env.send(pol, sym_i, sym_q, valid_pattern(40, rng, p_valid=0.8, max_gap=4))
        await env.wait_idle()

    for pol in POLS:
        sym_i, sym_q = metric_segment_stream(rng, lanes, env.hold + 2)
        env.send(pol, sym_i, sym_q)
    await env.drain()
    settle(env, model)
    await env.check_counters()
    assert [epoch.bank for epoch in model.epochs] == [0, 1, 0]
    assert not env.errors, env.errors[0]


# commit distance

@cocotb.test()
async def test_target_distance_limits(dut):
    """Targets 2^31 - 1 and 2^31 beats ahead of unequal beat counts, the smallest lead against the later count."""
    env, model, bus = await setup(dut)
    regs = env.regs
    lanes = env.lanes
    rng = np.random.default_rng(4201)
    env.watchdog(6000)
    counts = {"x": 5, "y": 6}
    for pol in POLS:
        sym_i, sym_q = metric_segment_stream(rng, lanes, counts[pol])
        env.send(pol, sym_i, sym_q)
    await env.wait_idle()
    await bus.stage(far_apart_banks()[1])
    largest = (1 << 31) - 1

    # S - C of X wraps to -2^31, and a lead of 4 against X is 3 against Y
    assert not await bus.commit(counts["y"] + largest), "target 2^31 beats ahead of X accepted"
    assert not await bus.commit(counts["x"] + COMMIT_LEAD), "target 3 beats ahead of Y accepted"
    await bus.check_read(regs.offset("ERRORS"), model.errors_word, "ERRORS after late targets")

    # the farthest target is taken and stays pending under traffic
    assert await bus.commit(counts["x"] + largest), "target 2^31 - 1 beats ahead of X refused"
    assert not await bus.commit(), "commit accepted while one is pending"
    for pol in POLS:
        sym_i, sym_q = metric_segment_stream(rng, lanes, 30)
        env.send(pol, sym_i, sym_q, valid_pattern(30, rng, p_valid=0.8, max_gap=3))
    await env.drain()
    await bus.check_read(regs.offset("STATUS"), model.status_word, "STATUS with the far commit pending")
    await bus.check_read(regs.offset("REFUSE_COUNT"), model.refuse_count, "REFUSE_COUNT")
    settle(env, model)
    assert len(model.epochs) == 2 and not env.errors, env.errors[:1]


# tracker across gaps

@cocotb.test()
async def test_tracker_gaps(dut):
    """Beat errors at their extremes reach the loop across valid gaps of every length from 1 to 64 cycles."""
    env = TopEnv(dut)
    await env.start()
    lanes = env.lanes
    rng = np.random.default_rng(4301)
    gaps = np.arange(1, 9 if SHORT else 65)
    # the gaps begin once the loop updates, 32 beats after reset at most
    first_gap = 34
    n_beats = first_gap + 3 * gaps.size + 40
    streams = {}
    for pol, pattern in zip(POLS, ("down16", "up15")):
        decisions = rng.integers(0, 32, n_beats * lanes)
        for start in range(0, n_beats, 24):
            span = np.arange(start * lanes, min(n_beats, start + 6) * lanes)
            decisions[span] = RUN_PATTERNS[pattern](span - span[0])
        sym_i, sym_q = decision_stream(rng, decisions)
        order = rng.permutation(gaps) if pol == "y" else gaps
        valid = []
        for beat in range(n_beats):
            slot = (beat - first_gap) // 3
            if beat >= first_gap and (beat - first_gap) % 3 == 2 and slot < order.size:
                valid.extend([False] * int(order[slot]))
            valid.append(True)
        streams[pol] = (sym_i.reshape(-1, lanes), sym_q.reshape(-1, lanes), np.array(valid))
    cfg = decision_config(win_n=1, fot_en=1, fot_kp=0, fot_ki=0)
    env.watchdog(int(gaps.sum()) + n_beats + 2000)
    await run_segments(env, [(cfg, streams)])
    await env.check_counters()
    env.check()
    freq = np.asarray(env.expected("x", 0)["F"])
    assert np.count_nonzero(np.diff(freq)[first_gap:]) > (n_beats - first_gap) // 2, "the loop hardly moved"


# commit in the first free cycle

@cocotb.test()
async def test_commit_first_free_cycle(dut):
    """Immediate requests back to back under full-rate traffic, so that one meets the cycle the old bank drains in."""
    env, model, bus = await setup(dut)
    lanes = env.lanes
    rng = np.random.default_rng(4401)
    # the banks differ from the reset bank in the control words only, so that staging one takes a few cycles
    controls = (
        dict(fmt=0, metric=1, win_n=15, metric_shift=7, slip_thr=0, level=0, fot_kp=0, fot_ki=0),
        dict(fmt=3, metric=0, win_n=0, metric_shift=0, slip_thr=31, level=1023, fot_hold=1),
    )
    banks = []
    for fields in controls:
        banks.append(nc_config.Config.default())
        for name, value in fields.items():
            setattr(banks[-1], name, value)
    rounds = 3 if SHORT else 6
    n_beats = rounds * 70 + 80
    env.watchdog(n_beats + 3000)
    for pol in POLS:
        sym_i, sym_q = metric_segment_stream(rng, lanes, n_beats)
        env.send(pol, sym_i, sym_q)

    accepted = []
    for number in range(rounds):
        await bus.stage(banks[number % 2])
        # one cycle more on every other round moves the requests onto the other parity
        await env.wait_cycles(1 + number % 2)
        for _ in range(200):
            if await bus.commit():
                accepted.append(model.active)
                break
        else:
            raise AssertionError(f"round {number}: no immediate commit accepted")
    await env.drain()
    settle(env, model)
    assert not env.errors, env.errors[0]

    # against the edge from which the previous epoch leaves the block free
    meets, misses = 0, 0
    for previous, epoch in zip([model.epochs[0]] + accepted[:-1], accepted):
        free = model.free_from(previous)
        meets += epoch.accept_edge == free
        misses += any(a.refused and a.edge == free - 1 for a in model.attempts)
    assert meets and misses, f"{meets} commits in the first free cycle, {misses} refusals in the cycle before"
