import numpy as np

import cocotb

from eq_top_env import D_ADAPT, MODE_DD, EqEnv, decision_errors, stream, valid_pattern

# commit to DD and stream length
STREAM_BEATS = {128: (380, 640), 8: (1500, 2600)}
TAIL_BEATS = {128: 100, 8: 400}
GAP_BEATS = 40


def use_case_stream(lanes, n_beats):
    return stream("qam16", n_beats, lanes, seed=5, esn0_db=26.0, level=40.0, dgd=0.5, dvts=1e-4,
                  freq=200e6)


@cocotb.test()
async def test_qam16_channel(dut):
    """16-QAM through rotation, DGD, phase noise, a 200 MHz offset and ASE: CMA, then DD, bit-exact."""
    env = EqEnv(dut, keep_outputs=True)
    await env.start()
    dd_at, n_beats = STREAM_BEATS[env.lanes]
    source = use_case_stream(env.lanes, n_beats)
    env.watchdog(n_beats + 2000)
    env.log.info(f"{source.clipped} input components clipped to 9 bits")

    await env.commit(MU_CMA=6, FAVG=8)
    env.send_stream(source, beats=slice(0, dd_at))
    await env.wait_idle()

    # mode and step size in one commit
    env.send_stream(source, beats=slice(dd_at, n_beats))
    request = await env.commit(MODE=MODE_DD, MU_DD=8)
    env.log.info(f"commit to DD in cycle {request.access_cycle}, {env.beats_in} beats in")
    await env.wait_cycles(60)
    await env.tap_command(2)
    snapshot = await env.read_snapshot()
    await env.settle()
    for register in ("EPM_X", "EPM_Y", "FREQ_X", "FREQ_Y", "BEAT_COUNT", "ERRORS", "ACC_SAT_COUNT"):
        env.log.info(f"{register} {await env.read_reg(register):#010x}")
    env.check()

    if not any(snapshot[2 * n] for n in range(15) if n != 7):
        env.fail("the captured xx filter is still a centre spike")
    outputs = env.output_array()
    tail = TAIL_BEATS[env.lanes]
    for pol, (sent, shift, counts) in enumerate(decision_errors(outputs, source, env.lanes, window_beats=tail)):
        env.log.info(f"measured: use case 1, output {'xy'[pol]} carries sent {'xy'[sent]} shifted {shift}, "
                     f"BPS symbol errors per {tail} beats: {counts}")
        if counts[-1] != 0:
            env.fail(f"output {'xy'[pol]}: {counts[-1]} symbol errors in the last {tail} beats after DD")
    assert not env.errors, env.errors[0]


@cocotb.test()
async def test_random_gaps(dut):
    """Random valid gaps under fast CMA adaptation, with random data in the gaps, bit-exact."""
    env = EqEnv(dut)
    await env.start()
    rng = np.random.default_rng(61)
    source = stream("qam16", GAP_BEATS * 3, env.lanes, seed=62, esn0_db=20.0, level=44.0, dgd=0.5)
    await env.commit(MU_CMA=3)
    valid = valid_pattern(GAP_BEATS * 3, rng, p_valid=0.6, max_gap=50)
    env.watchdog(len(valid) + 2000)
    env.send_stream(source, valid=valid, gap_noise=rng)
    await env.settle()
    await env.read_reg("BEAT_COUNT")
    env.check()


@cocotb.test()
async def test_gap_patterns(dut):
    """The same stream under two gap patterns: identical outputs with the taps frozen, bit-exact either way."""
    env = EqEnv(dut, keep_outputs=True)
    await env.start()
    rng = np.random.default_rng(71)
    source = stream("qam16", GAP_BEATS, env.lanes, seed=72, esn0_db=20.0, level=44.0, dgd=0.5)
    long_gaps = np.insert(np.ones(GAP_BEATS, dtype=bool), [GAP_BEATS // 3] * (D_ADAPT + 6) + [2 * GAP_BEATS // 3] * 3,
                          False)
    patterns = [valid_pattern(GAP_BEATS, rng, p_valid=0.5, max_gap=6), long_gaps]
    env.watchdog(4 * sum(len(p) for p in patterns) + 3000)

    frozen = []
    for freeze in (1, 0):
        for valid in patterns:
            await env.reset()
            await env.commit(MU_CMA=4, FREEZE=freeze)
            first = len(env.outputs)
            env.send_stream(source, valid=valid)
            await env.settle()
            if freeze:
                frozen.append(env.output_array()[first:])
    env.check()
    if frozen[0].shape != frozen[1].shape or not np.array_equal(frozen[0], frozen[1]):
        raise AssertionError("frozen taps: the two gap patterns gave different outputs")


@cocotb.test()
async def test_saturation_per_polarization(dut):
    """A gain of 1.875 on X and 1 on Y: X symbols saturate and Y symbols never do, counted apart."""
    env = EqEnv(dut)
    await env.start()
    regs = env.regs
    n_beats = 16
    source = stream("qam16", n_beats, env.lanes, seed=81, esn0_db=20.0, level=60.0)
    env.watchdog(n_beats + 2000)

    await env.commit(FREEZE=1)
    await env.write(regs.tap_offset("TAP_STAGE", 0, 7, 0), 0x780000)
    await env.write(regs.tap_offset("TAP_STAGE", 3, 7, 0), 0x400000)
    await env.tap_command(1)
    env.send_stream(source)
    await env.settle()

    # reads are compared with the twin, and the counts show the case was reached
    sat_x = await env.read_reg("SAT_COUNT_X")
    sat_y = await env.read_reg("SAT_COUNT_Y")
    await env.read_reg("ERRORS")
    env.log.info(f"SAT_COUNT_X {sat_x}, SAT_COUNT_Y {sat_y}")
    if not sat_x or sat_y:
        env.fail(f"expected X saturations alone, read {sat_x} and {sat_y}")
    env.check()
