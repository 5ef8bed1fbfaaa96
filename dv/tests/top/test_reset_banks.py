import numpy as np

import cocotb

from nc_top_env import POLS, channel, config_for, nc_fixed, valid_pattern
from test_commit import setup, start_traffic, stop_traffic, wait_beats

PMAP_K = 1e-5
BEFORE_BEATS = 600
GAP_VALID = 0.7
GAP_MAX = 5

# bank fields that only the metric reads, so that a stale copy of them leaves the slicer alone
METRIC_FIELDS = ("metric", "metric_shift", "thr", "radius", "pwl_bp", "pwl_slope", "pwl_icpt")


def far_bank():
    """64-QAM under pMAP with its own radii, thresholds, shift, weights, N and tracker gains."""
    return config_for("qam64", metric="pmap", k=PMAP_K, win_n=11, slip_thr=12, fot_kp=3, fot_ki=2)


def pattern(n_beats, rng, gaps):
    if not gaps:
        return np.ones(n_beats, dtype=bool)
    return valid_pattern(n_beats, rng, GAP_VALID, GAP_MAX)


async def reset_under_traffic(env, feeders, cycles, streams, valids):
    """Assert reset for cycles cycles with a valid beat at the input in each, then feed new streams.

    The queues are refilled by hand so that the first beat of the new
    streams is presented in the first cycle after reset on both
    polarizations, whatever the valid pattern before reset.
    """
    await env.wait_cycles(1)
    for feeder in feeders:
        feeder.running = False
    for feeder in feeders:
        left = len(feeder.stream.sym_i) - feeder.beat
        assert left >= cycles, f"pol {feeder.pol}: the stream before reset ran out"
        beats = slice(feeder.beat, feeder.beat + cycles)
        env.pols[feeder.pol].queue.clear()
        env.send(feeder.pol, feeder.stream.sym_i[beats], feeder.stream.sym_q[beats])
    env.reset_begin(cycles)
    fresh = start_traffic(env, streams, valids)
    await env.reset_done.wait()
    return fresh


def stale_metric_changes(env, pol, far):
    """Output phases that would change if the first beat after reset were measured with the far bank's metric settings."""
    index = len(env.pols[pol].segments) - 1
    segment = env.pols[pol].segments[index]
    cfg, epoch, first = segment.cfgs[0]
    stale = cfg.copy()
    for name in METRIC_FIELDS:
        value = getattr(far, name)
        setattr(stale, name, list(value) if isinstance(value, list) else value)
    tags = [(stale, epoch, first)] + list(segment.cfgs[1:])
    tainted = nc_fixed.run_pol(np.array(segment.sym_i), np.array(segment.sym_q), tags, env.lanes)
    expected = env.expected(pol, index)
    count = len(segment.out)
    return int(np.count_nonzero(np.asarray(tainted["phase"][:count]) != np.asarray(expected["phase"][:count])))


async def far_banks_then_reset(dut, reset_cycles, gaps, seed):
    env, model, bus = await setup(dut)
    regs = env.regs
    lanes = env.lanes
    rng = np.random.default_rng(seed)
    far = far_bank()
    after_beats = 2 * env.latency + 16
    env.watchdog(40 * BEFORE_BEATS + 20 * after_beats)

    # streams either side of the reset
    before = {
        pol: channel("qam64", BEFORE_BEATS, lanes, snr_db=24.0, dvts=1e-4, seed=seed + number)
        for number, pol in enumerate(POLS)
    }
    after = {
        pol: channel("qam16", after_beats + 32, lanes, snr_db=18.0, dvts=2e-4, seed=seed + 10 + number)
        for number, pol in enumerate(POLS)
    }
    valids_before = {pol: pattern(BEFORE_BEATS, rng, gaps) for pol in POLS}
    valids_after = {
        pol: np.concatenate(([True], pattern(after_beats + 31, rng, gaps))) for pol in POLS
    }

    # far bank into both banks
    await bus.stage(far)
    assert await bus.commit(), "first commit refused"
    feeders = start_traffic(env, before, valids_before)
    await bus.wait_free()
    assert await bus.commit(), "second commit refused"
    await bus.wait_free()
    loaded = model.active
    assert loaded.number == 2 and loaded.bank == 0, f"epoch {loaded.number} on bank {loaded.bank} before reset"
    switch = model.start_of(loaded)
    for pol in POLS:
        await wait_beats(env, pol, switch[pol] + env.latency + 8)

    # reset with the far bank's beats in flight
    fresh = await reset_under_traffic(env, feeders, reset_cycles, after, valids_after)
    discarded = model.after_reset()
    assert not discarded, f"reset discarded commits {[epoch.number for epoch in discarded]}"
    release = env.release_edge
    for pol in POLS:
        entered = env.pols[pol].segment.in_cycle
        assert entered and entered[0] == release, (
            f"pol {pol}: first beat after reset entered at {entered[:1]}, reset ended at edge {release}"
        )
    await bus.check_read(regs.offset("STATUS"), model.status_word, "STATUS after reset")

    for pol in POLS:
        await wait_beats(env, pol, after_beats)
    await stop_traffic(env, fresh, 2 * env.hold + 2)
    model.finish()
    await env.check_counters()
    env.check()

    for pol in POLS:
        cut, segment = env.pols[pol].segments[-2:]
        before_epochs = {beat["epoch"] for beat in cut.out}
        assert 2 in before_epochs, f"pol {pol}: no beat of epoch 2 left before reset, epochs {sorted(before_epochs)}"
        in_flight = len(cut.sym_i) - len(cut.out)
        assert in_flight > env.hold, f"pol {pol}: {in_flight} beats in flight at reset"
        epochs = {beat["epoch"] for beat in segment.out}
        assert epochs == {0}, f"pol {pol}: epochs after reset {sorted(epochs)}"
        assert len(segment.out) >= after_beats - env.hold, f"pol {pol}: {len(segment.out)} beats out after reset"
        changed = stale_metric_changes(env, pol, far)
        assert changed, f"pol {pol}: the far bank's metric settings on the first beat would change no output"
        env.log.info(
            f"pol {pol}: reset of {reset_cycles} cycles with {in_flight} beats of epoch 2 in flight, "
            f"{len(segment.out)} beats out after it under the reset bank, bit-exact; the far metric "
            f"settings on its first beat would have changed {changed} phases"
        )


@cocotb.test()
@cocotb.parametrize(reset_cycles=[1, 2, 12])
async def test_far_banks_reset(dut, reset_cycles):
    """Both banks hold 64-QAM pMAP, reset under full-rate traffic, then the reset bank from the first beat."""
    await far_banks_then_reset(dut, reset_cycles, gaps=False, seed=900 + 20 * reset_cycles)


@cocotb.test()
async def test_far_banks_reset_gaps(dut):
    """As above with a one-cycle reset and random valid gaps on both sides of it."""
    await far_banks_then_reset(dut, 1, gaps=True, seed=980)
