import numpy as np

import cocotb

from cd_top_env import CdEnv, check_delay, delay_set, expected_epochs, marker_positions, refused, valid_pattern
from cdmodel import channel
from eqmodel.channel import PULSE_SPAN
from test_cd_stream import ESN0_DB, LEVEL, compensator, scaled_dispersion

# gains of the delay sets, unity 256, none below 0.85 so that every marker stands out
GAINS = (256, -256, 256j, -256j, 181 + 181j, -181 + 181j, 230 - 100j, -100 - 230j, 220 + 120j, -240 + 60j)
MARKER = 240.0
MARKER_SPACING = 23
BACKGROUND = 16.0
TOLERANCE = 4.0

# random commits: count, beats, and the kinds of set drawn at 8 lanes; 128 lanes follow a short script
RANDOM_COMMITS = {128: 6, 8: 26}
RANDOM_BEATS = {128: 1500, 8: 2600}
KINDS = ("delay", "dispersion", "same", "perturbed")
KIND_WEIGHTS = (0.5, 0.2, 0.15, 0.15)
SCRIPT = ("delay", "same", "perturbed", "delay", "same", "same")

# live changes: beats per segment
SEGMENT_BEATS = {128: 90, 8: 300}


def marked_stream(env, n_beats, seed):
    """16-QAM at a low level with full-scale impulse markers at random phases."""
    rng = np.random.default_rng(seed)
    source = channel.make_stream("qam16", n_beats, env.lanes, esn0_db=25.0, level=BACKGROUND, seed=seed)
    streams = []
    for part in (source.x, source.y):
        flat = part.reshape(-1).copy()
        places = np.arange(int(rng.integers(0, MARKER_SPACING)), flat.size, MARKER_SPACING)
        places = places + rng.integers(-5, 6, places.size)
        places = np.clip(places, 0, flat.size - 1)
        flat[places] = np.round(MARKER * np.exp(2j * np.pi * rng.random(places.size)))
        streams.append(flat.reshape(part.shape))
    background = np.abs(np.concatenate([source.x.reshape(-1), source.y.reshape(-1)])).max()
    if background >= 0.45 * MARKER:
        raise ValueError(f"the background reaches {background:.0f}, too close to the markers")
    return streams


def perturbed_set(env, base, rng, count=8):
    changed = base.copy()
    for index in rng.choice(env.fft_n, size=count, replace=False):
        changed[index] = complex(int(rng.integers(-300, 300)), int(rng.integers(-300, 300)))
    return changed


def check_markers(env, sent, out, gains, name):
    """Marker places in the output beats under delay sets are those of the input, moved by the delay."""
    delay = env.config.ref_delay
    wanted = set(int(p) + delay for p in marker_positions(sent, 0.9 * MARKER))
    seen_total = 0
    for index, gain in enumerate(gains):
        if gain is None:
            continue
        start = index * env.samples
        seen = set(int(p) + start for p in marker_positions(out[index], 0.6 * MARKER * abs(gain)))
        want = {p for p in wanted if start <= p < start + env.samples}
        if seen != want:
            env.fail(f"{name}: output beat {index} has markers at {sorted(seen - want)[:4]} that were not sent "
                     f"and misses {sorted(want - seen)[:4]}")
        seen_total += len(seen)
    return seen_total


def beat_gains(env, epoch_gains, first=0):
    return [epoch_gains.get(int(epoch)) for epoch in env.out_epochs[first:]]


def symbol_span(env, first, last):
    """Symbols whose matched filter sees only output beats first to last; symbol k leaves at sample 2k + delay."""
    shift = env.config.ref_delay // 2
    return first * env.lanes - shift + 2 * PULSE_SPAN, (last + 1) * env.lanes - shift - 2 * PULSE_SPAN


def check_epochs(env, first=0):
    """Output epochs against the entry cycles and the accepted commits."""
    want = expected_epochs(env.entry_cycles[first:], env.accepted_commits())
    seen = np.array(env.out_epochs[first:])
    if want.shape != seen.shape or not np.array_equal(want, seen):
        index = int(np.flatnonzero(want != seen)[0]) if want.shape == seen.shape else 0
        env.fail(f"output beat {index} carries epoch {seen[index] if seen.size else None}, its entry cycle "
                 f"and the commits give {want[index] if want.size else None}")


@cocotb.test()
async def test_live_changes(dut):
    """Reset bank to +D, to -D and back to the reset bank, at full rate and in gaps, each beat tagged."""
    env = CdEnv(dut, keep_outputs=True)
    await env.start()
    rng = np.random.default_rng(51)
    dispersion = scaled_dispersion(env.lanes)
    segment = SEGMENT_BEATS[env.lanes]
    source = channel.make_stream("qam16", 4 * segment, env.lanes, dispersion=dispersion, esn0_db=ESN0_DB,
                                 level=LEVEL, seed=52)
    plans = ((compensator(env, dispersion), "full rate", 1.0), (compensator(env, -dispersion), "gap", 0.6),
             (delay_set(env.config, 256), "full rate", 1.0))
    env.watchdog(len(plans) * (2 * env.fft_n + 2 * segment) + 3 * segment + 4000)
    env.send_complex(source.x[:segment], source.y[:segment])

    for number, (coefficients, where, share) in enumerate(plans, start=1):
        start = number * segment
        valid = valid_pattern(segment, rng, share, 5)
        if where == "gap":
            valid = np.concatenate([valid[: segment // 4], np.zeros(4, dtype=bool), valid[segment // 4:]])
        await env.stage(coefficients)
        await env.wait_idle()
        env.send_complex(source.x[start:start + segment], source.y[start:start + segment], valid=valid)

        # a gap cycle, or a cycle inside a full-rate run, early in the segment
        if where == "gap":
            access = min(c for c in env.queued_gaps() if c >= env.cycle + 4)
        else:
            access = env.cycle + 6
        request = await env.commit(access=access)
        entered = env.entry_cycles
        beat_in = any(c == access for c in entered)
        env.log.info(f"commit {number} ({where}) in cycle {access}, a beat entered in that cycle: {beat_in}")
        if where == "gap" and beat_in:
            env.fail(f"commit {number} was meant for a gap")
        if where == "full rate" and not beat_in:
            env.fail(f"commit {number} was meant for a cycle with a beat")
        if request.slverr:
            env.fail(f"commit {number} was refused")
    await env.drain()
    await env.read_counters()
    env.check()
    check_epochs(env)

    # receiver on the beats under +D, and under -D where it must fail
    out_x, out_y = env.output_complex()
    epochs = np.array(env.out_epochs)
    for epoch, label in ((1, "+D"), (2, "-D")):
        beats = np.flatnonzero(epochs == epoch)
        skip, keep = symbol_span(env, int(beats[0]), int(beats[-1]))
        trimmed = channel.Stream(source.x, source.y, source.sym[:, :keep], source.phase[:keep], source.scale,
                                 source.clipped, source.fmt, source.rolloff)
        ber = channel.ber(out_x, out_y, trimmed, env.config.ref_delay, skip=skip)
        env.log.info(f"measured: BER {ber:.2e} over the beats under {label} ({beats.size} beats)")
        if label == "+D" and ber != 0.0:
            env.fail(f"BER {ber:.2e} under the compensating set")
        if label == "-D" and ber < 1e-2:
            env.fail(f"BER {ber:.2e} under the set of the opposite sign, so no change was seen")
    assert not env.errors, env.errors[0]


async def random_commits(env, n_commits, n_beats, seed):
    rng = np.random.default_rng(seed)
    x, y = marked_stream(env, n_beats, seed + 1)
    valid = valid_pattern(n_beats, rng, 0.75, 6)
    for place in rng.choice(len(valid), size=6, replace=False):
        valid = np.insert(valid, place, np.zeros(int(rng.integers(env.hold, 3 * env.latency)), dtype=bool))
    env.watchdog(len(valid) + n_commits * (2 * env.fft_n + 4 * env.hold) + 5000)
    env.send_complex(x, y, valid=valid, gap_noise=rng)

    staged = delay_set(env.config, 256)
    staged_gain = 1.0
    epoch_gains = {0: 1.0}
    accepted = []
    refusals = in_gaps = 0
    kinds = []
    while len(accepted) < n_commits and env.queue:
        if env.lanes >= 64:
            kind = SCRIPT[len(accepted) % len(SCRIPT)]
        else:
            kind = KINDS[int(rng.choice(len(KINDS), p=KIND_WEIGHTS))]
        if kind == "delay":
            gain = GAINS[int(rng.integers(len(GAINS)))]
            while staged_gain is not None and gain / 256 == staged_gain:
                gain = GAINS[int(rng.integers(len(GAINS)))]
            staged, staged_gain = delay_set(env.config, gain), gain / 256
        elif kind == "dispersion":
            staged = compensator(env, float(rng.uniform(-1.4, 1.4)) * scaled_dispersion(env.lanes))
            staged_gain = None
        elif kind == "perturbed":
            staged, staged_gain = perturbed_set(env, staged, rng), None
        await env.stage(staged)

        # in a gap or at once, then now and then a refused one inside the hold
        earliest = max(env.cycle + 2, accepted[-1] + env.hold if accepted else 0)
        gaps = [c for c in env.queued_gaps() if earliest <= c < earliest + 40]
        if gaps and rng.random() < 0.4:
            access = gaps[int(rng.integers(len(gaps)))]
            in_gaps += 1
        else:
            access = earliest + int(rng.integers(0, 3))
        expect = refused(access, accepted, env.hold)
        request = await env.commit(expect_error=expect, access=access)
        if request.aborted:
            continue
        if not expect:
            accepted.append(request.access_cycle)
            epoch_gains[len(accepted)] = staged_gain
            kinds.append(kind)
        if rng.random() < 0.4:
            access = env.cycle + 1 + int(rng.integers(1, env.hold - 2))
            await env.commit(expect_error=refused(access, accepted, env.hold), access=access)
            refusals += refused(access, accepted, env.hold)
    env.log.info(f"{len(accepted)} commits accepted ({', '.join(kinds)}), {in_gaps} in gaps, "
                 f"{refusals} refused inside the hold")
    if len(accepted) < n_commits:
        env.fail(f"the traffic ended after {len(accepted)} of {n_commits} commits")
    await env.drain()
    values = await env.read_counters()
    if values["COMMIT_COUNT"] != len(accepted) or values["REFUSE_COUNT"] != refusals:
        env.fail(f"COMMIT_COUNT {values['COMMIT_COUNT']} and REFUSE_COUNT {values['REFUSE_COUNT']}, "
                 f"expected {len(accepted)} and {refusals}")
    env.check()
    check_epochs(env)

    # every beat under a delay set is the input delayed and scaled by the gain of its own epoch
    out_x, out_y = env.output_complex()
    gains = beat_gains(env, epoch_gains)
    checked = 0
    markers = 0
    for name, sent, out in (("x", x, out_x), ("y", y, out_y)):
        checked += check_delay(env, sent, out, gains, TOLERANCE, name)
        markers += check_markers(env, sent, out, gains, name)
    env.log.info(f"measured: {checked} beats under delay sets checked against the input, {markers} markers found "
                 f"in place, {env.beats_out} beats out of {env.beats_in}")
    if checked < len(gains) // 3 or markers == 0:
        env.fail(f"only {checked} of {len(gains)} beat pairs were under delay sets, {markers} markers")
    assert not env.errors, env.errors[0]


@cocotb.test()
async def test_random_commits(dut):
    """Random commits under traffic with gaps, in gaps and refused inside the hold, with impulse markers."""
    env = CdEnv(dut, keep_outputs=True)
    await env.start()
    await random_commits(env, RANDOM_COMMITS[env.lanes], RANDOM_BEATS[env.lanes], seed=61)


@cocotb.test()
async def test_commit_at_hold_end(dut):
    """A commit in the first cycle after the hold writes the bank that the beat of the previous commit reads."""
    env = CdEnv(dut, keep_outputs=True)
    await env.start()
    rounds = 3
    n_beats = 3 * env.hold
    x, y = marked_stream(env, rounds * n_beats, 72)
    env.watchdog(rounds * (2 * env.fft_n + 4 * n_beats) + 3000)
    epoch_gains = {0: 1.0}
    gain = 256
    for number in range(rounds):
        gain = GAINS[(GAINS.index(gain) + 1 + number) % len(GAINS)]
        await env.stage(delay_set(env.config, gain))
        await env.wait_idle()
        start = env.cycle
        beats = slice(number * n_beats, (number + 1) * n_beats)
        env.send_complex(x[beats], y[beats])

        # a beat enters in both access cycles, and the staging copy is left alone between them
        first = await env.commit(access=start + 5)
        second = await env.commit(access=first.access_cycle + env.hold)
        for request in (first, second):
            if request.access_cycle not in env.entry_cycles or request.slverr:
                env.fail(f"round {number}: the commit in cycle {request.access_cycle} saw no beat or was refused")
        epoch_gains[2 * number + 1] = gain / 256
        epoch_gains[2 * number + 2] = gain / 256
    await env.drain()
    env.check()
    check_epochs(env)
    out_x, out_y = env.output_complex()
    gains = beat_gains(env, epoch_gains)
    checked = check_delay(env, x, out_x, gains, TOLERANCE, "x") + check_delay(env, y, out_y, gains, TOLERANCE, "y")
    markers = check_markers(env, x, out_x, gains, "x") + check_markers(env, y, out_y, gains, "y")
    env.log.info(f"measured: {checked} beats checked against the input, {markers} markers in place")
    assert not env.errors, env.errors[0]
