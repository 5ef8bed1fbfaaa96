import numpy as np

import cocotb

from cd_top_env import LATENCY_LIMIT, CdEnv, delay_set, valid_pattern
from cdmodel import channel
from test_cd_commit import perturbed_set
from test_cd_stream import LEVEL

GAP_BEATS = {128: 120, 8: 400}
PATTERN_BEATS = {128: 40, 8: 150}
FULL_RATE_BEATS = {128: 120, 8: 300}


async def commit_perturbed(env, rng):
    """Commit the reset delay with a few bins changed, which gives a response over the whole frame."""
    await env.stage(perturbed_set(env, delay_set(env.config, 256), rng, count=12))
    await env.commit()


@cocotb.test()
async def test_random_gaps(dut):
    """Random gaps of every length with random data in them, bit-exact, each beat at the fixed latency."""
    env = CdEnv(dut)
    await env.start()
    rng = np.random.default_rng(71)
    n_beats = GAP_BEATS[env.lanes]
    source = channel.make_stream("qam16", n_beats, env.lanes, dispersion=1000.0 * env.lanes / 128, esn0_db=20.0,
                                 level=LEVEL, seed=72)
    await commit_perturbed(env, rng)
    valid = np.concatenate([valid_pattern(n_beats // 2, rng, 0.5, 3 * env.latency),
                            valid_pattern(n_beats - n_beats // 2, rng, 0.85, 3)])
    env.watchdog(len(valid) + 3000)
    env.send_complex(source.x, source.y, valid=valid, gap_noise=rng)
    await env.drain()
    await env.read_reg("BEAT_COUNT")
    env.check()
    if env.latencies != {env.latency}:
        env.fail(f"latencies {sorted(env.latencies)}, expected {env.latency} alone")
    assert not env.errors, env.errors[0]


@cocotb.test()
async def test_gap_patterns(dut):
    """One stream under two gap patterns gives the same output, each bit-exact to the twin."""
    env = CdEnv(dut, keep_outputs=True)
    await env.start()
    rng = np.random.default_rng(81)
    n_beats = PATTERN_BEATS[env.lanes]
    source = channel.make_stream("qam16", n_beats, env.lanes, dispersion=1500.0 * env.lanes / 128, esn0_db=20.0,
                                 level=LEVEL, seed=82)

    # a zero beat first and last, so that the stream sees the same history on every pass
    zero = np.zeros((1, env.samples), dtype=complex)
    x = np.concatenate([zero, source.x, zero])
    y = np.concatenate([zero, source.y, zero])
    long_gaps = np.ones(n_beats + 2, dtype=bool)
    for place in (n_beats // 4, n_beats // 2, 3 * n_beats // 4):
        long_gaps = np.insert(long_gaps, place, np.zeros(env.latency + 5, dtype=bool))
    patterns = [valid_pattern(n_beats + 2, rng, 0.5, 6), long_gaps, np.ones(n_beats + 2, dtype=bool)]
    env.watchdog(sum(len(p) for p in patterns) + 2 * env.fft_n + 4000)
    await commit_perturbed(env, rng)
    passes = []
    for valid in patterns:
        first = len(env.outputs)
        env.send_complex(x, y, valid=valid, gap_noise=rng)
        await env.drain()
        passes.append((env.output_array()[first:], env.out_epochs[first:]))
    env.check()
    for number, (out, epochs) in enumerate(passes[1:], start=2):
        if out.shape != passes[0][0].shape or not np.array_equal(out, passes[0][0]):
            env.fail(f"pass {number} gave an output other than pass 1 for the same stream")
        if epochs != passes[0][1]:
            env.fail(f"pass {number} gave other epochs than pass 1")
    if not np.any(passes[0][0]):
        env.fail("the stream gave an all-zero output")
    assert not env.errors, env.errors[0]


@cocotb.test()
async def test_latency_full_rate(dut):
    """Full rate with no stall at 100% valid, and the fixed latency for a lone beat and a gapped burst."""
    env = CdEnv(dut)
    await env.start()
    rng = np.random.default_rng(91)
    n_beats = FULL_RATE_BEATS[env.lanes]
    parts = [rng.integers(-256, 256, (n_beats, env.samples)) // 4 for _ in range(4)]
    env.watchdog(3 * n_beats + 3000)

    # a lone beat
    env.send_idle(2)
    env.send([part[:1] for part in parts])
    await env.drain()
    if env.latencies != {env.latency}:
        env.fail(f"a lone beat left after {sorted(env.latencies)} cycles, expected {env.latency}")

    # full rate: an output in every cycle of the burst's span
    counts = []
    env.send(parts)
    for _ in range(n_beats + env.latency + 4):
        await env.next_cycle()
        counts.append(env.beats_out)
    run = np.flatnonzero(np.diff(counts))
    if run.size != n_beats or run[-1] - run[0] + 1 != n_beats:
        env.fail(f"{n_beats} beats at full rate left in {run.size} cycles over a span of "
                 f"{run[-1] - run[0] + 1 if run.size else 0}")

    # gaps between single beats
    env.send([part[:20] for part in parts], valid=valid_pattern(20, rng, 0.4, 7))
    await env.drain()
    env.log.info(f"measured: latency {sorted(env.latencies)} cycles against a limit of {LATENCY_LIMIT}, "
                 f"{n_beats} beats at 100% valid left in {run.size} consecutive cycles")
    if max(env.latencies) > LATENCY_LIMIT:
        env.fail(f"latency {max(env.latencies)} is over the limit of {LATENCY_LIMIT} cycles")
    env.check()
