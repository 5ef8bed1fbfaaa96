import math

import numpy as np

import cocotb

from nc_top_env import POLS, TopEnv, channel, config_for, scaled, valid_pattern

CORNER_BEATS = 34
WALK_BEATS = 16
WRAP_BEATS = 20
JUMP_BEATS = 24

# one test phase, a 32nd of the quarter turn
PHASE_STEP = 2 * math.pi / 128

SATURATED = [(-256, -256), (255, 255), (-256, 255), (255, -256), (255, 0), (-256, 0), (0, 255), (0, -256)]


def phase_residual(phase_out, true_phase):
    """Estimate error folded into one quarter turn, and the quarter-turn offset, per symbol."""
    error = np.asarray(phase_out) * 2.0 * math.pi / 4096.0 - np.asarray(true_phase)
    residual = np.mod(error + math.pi / 4, math.pi / 2) - math.pi / 4
    quarter = np.round((error - residual) / (math.pi / 2)).astype(np.int64) % 4
    return residual, quarter


@cocotb.test()
async def test_zero_saturated_ties(dut):
    """All-zero beats, single zero lanes, saturated corners and constant beats inside a 16-QAM stream."""
    env = TopEnv(dut)
    await env.start()
    n_beats = scaled(CORNER_BEATS)
    lanes = env.lanes
    env.watchdog(4 * n_beats + 2000)
    rng = np.random.default_rng(40)
    zero_beats = {}
    for number, pol in enumerate(POLS):
        stream = channel("qam16", n_beats, lanes, snr_db=20.0, dvts=1e-4, seed=41 + number)
        sym_i = stream.sym_i.copy()
        sym_q = stream.sym_q.copy()

        # two all-zero beats, so that whole windows are exact ties
        sym_i[8:10] = 0
        sym_q[8:10] = 0
        zero_beats[pol] = [8, 9]

        # single zero lanes, including both ends of a beat
        for beat in (12, 13, 14):
            for lane in sorted({0, lanes - 1, int(rng.integers(lanes))}):
                sym_i[beat, lane] = 0
                sym_q[beat, lane] = 0

        # saturated corners and axis ends, lane by lane and as whole beats
        for lane in range(lanes):
            sym_i[18, lane], sym_q[18, lane] = SATURATED[lane % len(SATURATED)]
        for offset, (value_i, value_q) in enumerate(SATURATED[:4]):
            sym_i[20 + offset] = value_i
            sym_q[20 + offset] = value_q

        # constant beats
        sym_i[26:28] = 48
        sym_q[26:28] = 48
        sym_i[30] = 100
        sym_q[30] = 9
        sym_i[31] = -1
        sym_q[31] = 0
        env.send(pol, sym_i, sym_q, valid_pattern(n_beats, rng, p_valid=0.8, max_gap=4))
    await env.drain()
    await env.check_counters()
    env.check()

    # the zero beats must really tie: every test phase has the same metric
    for pol in POLS:
        metric = env.expected(pol, 0)["metric"]
        for beat in zero_beats[pol]:
            assert np.all(metric[beat] == metric[beat][:, :1]), f"pol {pol} beat {beat}: stimulus gives no tie"


@cocotb.test()
async def test_phase_walk_beat_boundary(dut):
    """A phase walk crosses pi/4 and a quadrant edge between the last lane of a beat and lane 0 of the next."""
    env = TopEnv(dut)
    await env.start()
    lanes = env.lanes
    n_beats = max(scaled(WALK_BEATS), 16)
    env.watchdog(4 * n_beats + 2000)

    # the tracker is held off, so the walk reaches the window unchanged
    await env.configure(config_for("qam16", fot_en=0))
    crossing = 4 * lanes - 0.5
    slope = 0.125 / (8 * lanes)
    streams = {}
    for number, (pol, sign) in enumerate(zip(POLS, (1, -1))):
        phase0 = 2 * math.pi * (0.125 - sign * slope * crossing)
        streams[pol] = channel(
            "qam16", n_beats, lanes, snr_db=24.0, dvts=0.0, seed=51 + number, freq=sign * slope, phase0=phase0
        )
        env.send(pol, streams[pol].sym_i, streams[pol].sym_q)
    await env.drain()
    await env.check_counters()
    env.check()

    for pol in POLS:
        out = env.pols[pol].segment.out
        dec = np.array([beat["dec"] for beat in out]).reshape(-1)
        sent = streams[pol].dec[: len(out)].reshape(-1)
        errors = np.flatnonzero(dec[1:] != sent[1:])
        assert errors.size == 0, f"pol {pol}: decision errors at symbols {errors[:8] + 1}"
        phase = np.array([beat["phase"] for beat in out]).reshape(-1)
        _, quarter = phase_residual(phase, streams[pol].phase[: len(out)].reshape(-1))
        assert np.all(quarter == quarter[0]), f"pol {pol}: the estimate slipped"


@cocotb.test()
async def test_quadrant_wrap_beat_boundary(dut):
    """The phase decision wraps through the edge of the quarter turn between the last lane and lane 0."""
    env = TopEnv(dut)
    await env.start()
    lanes = env.lanes
    n_beats = max(scaled(WRAP_BEATS), 8)
    env.watchdog(4 * n_beats + 2000)

    # One test phase per symbol puts the edge every 32 symbols. The rising walk
    # starts on the edge and the falling one a step below it, so that both wrap
    # between beats. QPSK keeps the window estimate on the symbol's own phase.
    await env.configure(config_for("qpsk", fot_en=0))
    streams = {}
    for number, (pol, sign) in enumerate(zip(POLS, (1, -1))):
        phase0 = 0.0 if sign > 0 else -PHASE_STEP
        streams[pol] = channel(
            "qpsk", n_beats, lanes, snr_db=30.0, dvts=0.0, seed=56 + number, freq=sign / 128, phase0=phase0
        )
        env.send(pol, streams[pol].sym_i, streams[pol].sym_q)
    await env.drain()
    await env.check_counters()
    env.check()

    for pol, sign in zip(POLS, (1, -1)):
        out = env.pols[pol].segment.out
        pidx = np.asarray(env.expected(pol, 0)["pidx"])[: len(out)]
        steps = pidx[1:, 0] - pidx[:-1, -1]
        wraps = np.flatnonzero(-sign * steps >= 16) + 1
        assert wraps.size, f"pol {pol}: the stimulus gives no wrap between lane {lanes - 1} and lane 0"
        env.log.info(f"pol {pol}: the decision wraps into lane 0 of beats {[int(beat) for beat in wraps]}")

        dec = np.array([beat["dec"] for beat in out]).reshape(-1)
        sent = streams[pol].dec[: len(out)].reshape(-1)
        errors = np.flatnonzero(dec[1:] != sent[1:])
        assert errors.size == 0, f"pol {pol}: decision errors at symbols {errors[:8] + 1}"
        phase = np.array([beat["phase"] for beat in out]).reshape(-1)
        _, quarter = phase_residual(phase, streams[pol].phase[: len(out)].reshape(-1))
        assert np.all(quarter == quarter[0]), f"pol {pol}: the estimate slipped"


@cocotb.test()
async def test_phase_jump_slip(dut):
    """Carrier jumps of 50 degrees (the estimate slips) on x and 90 degrees (invisible to it) on y."""
    env = TopEnv(dut)
    await env.start()
    lanes = env.lanes
    n_beats = scaled(JUMP_BEATS)
    env.watchdog(4 * n_beats + 2000)
    win_n = config_for("qam16").win_n
    jump_symbol = (n_beats // 2) * lanes + lanes // 3
    jumps = {"x": 50.0, "y": 90.0}
    rng = np.random.default_rng(70)
    sent = {}
    for number, pol in enumerate(POLS):
        # the same transmitted symbols and noise before and after the jump
        before = channel("qam16", n_beats, lanes, snr_db=24.0, dvts=0.0, seed=71 + number, phase0=0.3)
        after = channel(
            "qam16", n_beats, lanes, snr_db=24.0, dvts=0.0, seed=71 + number, phase0=0.3 + math.radians(jumps[pol])
        )
        sym_i = before.sym_i.reshape(-1).copy()
        sym_q = before.sym_q.reshape(-1).copy()
        sym_i[jump_symbol:] = after.sym_i.reshape(-1)[jump_symbol:]
        sym_q[jump_symbol:] = after.sym_q.reshape(-1)[jump_symbol:]
        sent[pol] = before.dec.reshape(-1)
        env.send(pol, sym_i, sym_q, valid_pattern(n_beats, rng, p_valid=0.8, max_gap=4))
    await env.drain()
    await env.check_counters()
    env.check()

    errors = {}
    for pol in POLS:
        out = env.pols[pol].segment.out
        dec = np.array([beat["dec"] for beat in out]).reshape(-1)
        errors[pol] = np.flatnonzero(dec[1:] != sent[pol][1 : dec.size]) + 1
        listed = [int(symbol) for symbol in errors[pol]]
        env.log.info(f"pol {pol}: {jumps[pol]:.0f} degree jump at symbol {jump_symbol}, errors at {listed}")

    # the estimate steps by -40 degrees, so only symbols whose window straddles the jump may be wrong
    slips = await env.read_reg("SLIP_COUNT_X")
    assert slips > 0, "the slip counter did not count the slip of the estimate"
    assert np.all(np.abs(errors["x"] - jump_symbol) <= win_n), f"pol x: errors outside the window around the jump"

    # a quarter-turn jump leaves the estimate alone and costs at most two decisions
    assert errors["y"].size <= 2, f"pol y: {errors['y'].size} decision errors after a quarter-turn jump"
    assert np.all(np.abs(errors["y"] - jump_symbol) <= 1), "pol y: errors away from the jump"
