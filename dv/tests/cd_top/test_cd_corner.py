import numpy as np

import cocotb

from cd_top_env import PLACES, CdEnv, check_delay, coef_words, delay_set, valid_pattern
from test_cd_commit import TOLERANCE, perturbed_set

FULL_SCALE_BEATS = 4
PLACE_INDEX = {place: index for index, place in enumerate(PLACES)}


def sat_counts(values, place):
    return [values[f"SAT_COUNT_{place}_{pol}"] for pol in ("X", "Y")]


def flags(env, values, place):
    return [bool(values["ERRORS"] & env.regs.err_sat(pol, PLACE_INDEX[place])) for pol in range(2)]


@cocotb.test()
async def test_full_scale(dut):
    """A full-scale tone and full-scale DC saturate the forward transform, counted per beat and flagged."""
    env = CdEnv(dut)
    await env.start()
    env.watchdog(3000)
    n = np.arange(FULL_SCALE_BEATS * env.samples)
    tone = np.clip(np.round(255 * np.exp(2j * np.pi * 5 * n / env.fft_n)), -256, 255).reshape(-1, env.samples)
    high = np.full((FULL_SCALE_BEATS, env.samples), 255 + 255j)
    low = np.full((FULL_SCALE_BEATS, env.samples), -256 - 256j)
    for x, y in ((tone, high), (high, low), (low, tone)):
        await env.write_reg("CTRL", 1)
        env.send_complex(x, y)
        await env.drain()
        values = await env.read_counters()
        counts = sat_counts(values, "FWD")
        env.log.info(f"FWD saturation counts {counts}, ERRORS {values['ERRORS']:#x}")
        if min(counts) == 0 or not all(flags(env, values, "FWD")):
            env.fail(f"full-scale beats counted FWD saturations {counts} with ERRORS {values['ERRORS']:#x}")

    # each ERRORS byte clears with its own strobe, X flags in byte 0 and Y flags in byte 1
    before = await env.read_reg("ERRORS")
    for strb, lane in ((0x1, 0x0FF), (0x2, 0xF00)):
        await env.write_reg("ERRORS", 0xFFF, strb=strb)
        after = await env.read_reg("ERRORS")
        if after != before & ~lane:
            env.fail(f"ERRORS reads {after:#x} after a write of ones with strobe {strb:#x}, from {before:#x}")
        before = after
    env.check()


@cocotb.test()
async def test_minimum_samples(dut):
    """Isolated samples of -256 in rms-64 traffic pass the reset delay and count no output saturation."""
    env = CdEnv(dut, keep_outputs=True)
    await env.start()
    rng = np.random.default_rng(131)
    env.watchdog(3000)
    n_beats = 12
    shape = (2, n_beats, env.samples)
    x, y = np.clip(np.round(rng.normal(0, 64, shape)), -200, 200) + 1j * np.clip(np.round(rng.normal(0, 64, shape)),
                                                                             -200, 200)
    for beat in range(n_beats):
        for stream in (x, y):
            places = rng.choice(env.samples, size=3, replace=False)
            stream[beat, places] = (-256 - 256j, -256 + 0j, -256j)
    env.send_complex(x, y, valid=valid_pattern(n_beats, rng, 0.6, 3))
    await env.drain()
    values = await env.read_counters()
    env.check()
    if sum(sat_counts(values, "OUT")) or any(flags(env, values, "OUT")):
        env.fail(f"-256 under the reset delay counted output saturations {sat_counts(values, 'OUT')}")
    out_x, out_y = env.output_complex()
    for name, sent, out in (("x", x, out_x), ("y", y, out_y)):
        check_delay(env, sent, out, [1.0] * n_beats, TOLERANCE, name)
        if min(out.real.min(), out.imag.min()) != -256:
            env.fail(f"{name}: no output sample reaches -256")
    assert not env.errors, env.errors[0]


@cocotb.test()
async def test_zero_input(dut):
    """All-zero input gives all-zero output and no event, under the reset delay and a perturbed set."""
    env = CdEnv(dut, keep_outputs=True)
    await env.start()
    rng = np.random.default_rng(141)
    env.watchdog(2 * env.fft_n + 3000)
    zero = np.zeros((10, env.samples), dtype=complex)
    env.send_complex(zero, zero, valid=valid_pattern(10, rng, 0.7, 3))
    await env.stage(perturbed_set(env, delay_set(env.config, 256), rng))
    await env.commit()
    env.send_complex(zero, zero)
    await env.drain()
    values = await env.read_counters()
    env.check()
    if np.any(env.output_array()):
        env.fail("all-zero input gave a non-zero output sample")
    if values["ERRORS"] or any(values[name] for name in values if name.startswith("SAT_COUNT")):
        env.fail(f"all-zero input set ERRORS {values['ERRORS']:#x} or counted saturations")
    assert not env.errors, env.errors[0]


@cocotb.test()
async def test_largest_coefficients(dut):
    """Coefficients of the largest magnitude saturate the multiply and the output, both counted."""
    env = CdEnv(dut)
    await env.start()
    rng = np.random.default_rng(151)
    env.watchdog(6 * env.fft_n + 3000)
    n_beats = 6
    shape = (2, n_beats, env.samples)
    x, y = rng.choice(np.array([-256, 255]), shape) + 1j * rng.choice(np.array([-256, 255]), shape)
    for value in (-512 - 512j, 511 + 511j, 511 - 512j):
        await env.write_reg("CTRL", 1)
        await env.stage(np.full(env.fft_n, value))
        await env.commit()
        env.send_complex(x, y, valid=valid_pattern(n_beats, rng, 0.7, 2))
        await env.drain()
        values = await env.read_counters()
        env.log.info(f"coefficients {value}: MUL {sat_counts(values, 'MUL')}, INV {sat_counts(values, 'INV')}, "
                     f"OUT {sat_counts(values, 'OUT')}, ERRORS {values['ERRORS']:#x}")
        for place in ("MUL", "OUT"):
            if min(sat_counts(values, place)) == 0 or not all(flags(env, values, place)):
                env.fail(f"coefficients {value}: no {place} saturation counted in both polarizations")
    env.check()


@cocotb.test()
async def test_commit_edges(dut):
    """A commit in the first access after reset, one inside the hold, and a staging write right after a commit."""
    env = CdEnv(dut, keep_outputs=True)
    await env.start()
    rng = np.random.default_rng(161)
    env.watchdog(4 * env.fft_n + 4000)
    n_beats = 8
    parts = [rng.integers(-120, 120, (n_beats, env.samples)) for _ in range(4)]
    changed = perturbed_set(env, delay_set(env.config, 256), rng)

    # staged before the reset, so the commit after it loads the reset delay again
    await env.stage(changed)
    env.hold_in_reset = True
    env.send(parts)
    request = env.apb_request(True, env.regs.offset("COMMIT"), 1)
    await env.reset(2)
    env.hold_in_reset = False
    await request.done.wait()
    if request.access_cycle != 1 or request.slverr:
        env.fail(f"the first commit after reset ended in cycle {request.access_cycle}, PSLVERR {request.slverr}")
    await env.drain()
    epochs = [int(e) for e in env.out_epochs[-n_beats:]]
    if epochs != [0, 0] + [1] * (n_beats - 2):
        env.fail(f"beats entering in cycles 0 to {n_beats - 1} around a commit in cycle 1 carry epochs {epochs}")

    # inside the hold, then a staging write in the next access after a commit
    env.send(parts, valid=valid_pattern(n_beats, rng, 0.5, 3))
    await env.stage(changed)
    first = await env.commit()
    await env.commit(expect_error=True, access=first.access_cycle + 2)
    second = await env.commit(access=first.access_cycle + env.hold)
    word = coef_words([complex(-300, 200)])[0]
    await env.write(env.regs.coef(1), word, access=second.access_cycle + 2)
    env.send(parts, valid=valid_pattern(n_beats, rng, 0.5, 3))
    value = await env.read(env.regs.coef(1))
    if value != word:
        env.fail(f"COEF[1] reads {value:#x} after a write of {word:#x}")
    await env.drain()
    await env.read_counters()
    env.check()
