import numpy as np

import cocotb

from eq_top_env import (CMD_CAPTURE, CMD_LOAD, CONFIG, D_ADAPT, FORMATS, MODE_CMA, MODE_DD, MODE_RDE, TAP_WRITE,
                        EqEnv, stream)
from eqmodel.fixed import HALF_LEVELS

# grid step per format
GRID = {"qpsk": 100, "qam16": 44, "qam64": 24, "qam256": 12}
SEGMENT_BEATS = 16
MODES = ((MODE_CMA, "MU_CMA", 6), (MODE_RDE, "MU_RDE", 6), (MODE_DD, "MU_DD", 8))


def cma_radius(fmt_index, grid):
    """R2 of a format: E|a|^4 / E|a|^2 over its points, in output units squared."""
    levels = np.arange(1, 2 * HALF_LEVELS[fmt_index], 2)
    power = (levels[:, None] ** 2 + levels[None, :] ** 2).astype(float)
    return int(round(grid * grid * np.mean(power ** 2) / np.mean(power)))


def twin_taps(env):
    return env.twin.acc_re.copy(), env.twin.acc_im.copy()


async def capture_and_read(env):
    await env.tap_command(CMD_CAPTURE)
    await env.wait_cycles(2)
    return np.array(await env.read_snapshot())


def status_bits(env, word):
    return env.regs.unpack("STATUS", word, "LOS_X"), env.regs.unpack("STATUS", word, "LOS_Y")


@cocotb.test()
async def test_modes_and_formats(dut):
    """Every mode in every format adapts the taps, with the snapshot read after each segment."""
    env = EqEnv(dut)
    await env.start()
    env.watchdog(len(MODES) * len(FORMATS) * (SEGMENT_BEATS + TAP_WRITE + 400) + 2000)
    seed = 300
    for mode, mu_field, mu in MODES:
        for index, fmt in enumerate(FORMATS):
            grid = GRID[fmt]
            await env.commit(MODE=mode, FORMAT=index, G=grid, R2=cma_radius(index, grid), **{mu_field: mu})
            seed += 1
            source = stream(fmt, SEGMENT_BEATS, env.lanes, seed=seed, esn0_db=28.0, level=grid, dgd=0.25,
                            jones_in=np.eye(2), jones_out=np.eye(2))
            before = twin_taps(env)
            env.send_stream(source)
            await env.wait_idle()
            await env.wait_cycles(TAP_WRITE + 2)
            after = twin_taps(env)

            # the model must see the updates land, or the segment tests nothing
            if all(np.array_equal(a, b) for a, b in zip(before, after)):
                env.fail(f"mode {mode}, {fmt}: no update changed the taps in the model")
            snapshot = await capture_and_read(env)
            env.log.info(f"mode {mode}, {fmt}: xx[7] {snapshot[14]} {snapshot[15]}, "
                         f"xy[7] {snapshot[2 * 22]} {snapshot[2 * 22 + 1]}")
    await env.settle()
    env.check()


@cocotb.test()
async def test_loss_of_signal_each_polarization(dut):
    """LOS_X and LOS_Y entered and left alone, with STATUS read on both sides of every edge."""
    env = EqEnv(dut)
    await env.start()
    n_beats = 100
    spells = {0: (15, 35), 1: (55, 75)}
    source = stream("qam16", n_beats, env.lanes, seed=321, esn0_db=22.0, level=44.0, dgd=0.5)
    for pol, (first, last) in spells.items():
        parts = (source.x_i, source.x_q) if pol == 0 else (source.y_i, source.y_q)
        for part in parts:
            part[first:last] = 0
    env.watchdog(n_beats + 2000)
    await env.commit(MU_CMA=4, LEAK=5, THR=2000)
    start = env.cycle
    env.send_stream(source)

    # LOS bits of beat e are shown from setup cycle e + TAP_WRITE + 1
    reads = []
    for pol, (first, last) in spells.items():
        lost = (1, 0) if pol == 0 else (0, 1)
        for beat, before, after in ((first, (0, 0), lost), (last, lost, (0, 0))):
            edge = start + beat + TAP_WRITE + 1
            offsets = (-1, 1) if pol == 0 else (-2, 0)
            for offset, want in zip(offsets, (before, after)):
                reads.append((edge + offset, want))
    for setup, want in reads:
        request = await env.apb(False, env.regs.offset("STATUS"), access=setup + 1)
        seen = status_bits(env, request.rdata)
        if seen != want:
            env.fail(f"STATUS set up in cycle {setup - start} after the first beat reads LOS {seen}, expected {want}")
    await env.settle()
    await capture_and_read(env)
    env.check()


@cocotb.test()
async def test_output_saturation_y_alone(dut):
    """A gain of 1.875 on Y and 1 on X: Y symbols saturate and X symbols never do."""
    env = EqEnv(dut)
    await env.start()
    regs = env.regs
    n_beats = 16
    source = stream("qam16", n_beats, env.lanes, seed=331, esn0_db=20.0, level=60.0)
    env.watchdog(n_beats + 2000)
    await env.commit(FREEZE=1)
    await env.write(regs.tap_offset("TAP_STAGE", 0, 7, 0), 0x400000)
    await env.write(regs.tap_offset("TAP_STAGE", 3, 7, 0), 0x780000)
    await env.tap_command(CMD_LOAD)
    env.send_stream(source)
    await env.settle()
    sat_x = await env.read_reg("SAT_COUNT_X")
    sat_y = await env.read_reg("SAT_COUNT_Y")
    errors = await env.read_reg("ERRORS")
    env.log.info(f"SAT_COUNT_X {sat_x}, SAT_COUNT_Y {sat_y}, ERRORS {errors:#x}")
    if sat_x or not sat_y or not errors & 4:
        env.fail(f"expected Y saturations alone, read {sat_x} and {sat_y}, ERRORS {errors:#x}")
    env.check()


@cocotb.test()
async def test_gap_lengths(dut):
    """Gaps of one cycle, then gaps just above and far above the adaptation delay, under fast CMA."""
    env = EqEnv(dut)
    await env.start()
    rng = np.random.default_rng(341)
    single = 30
    burst = 10
    long_gaps = (D_ADAPT + 1, 2 * D_ADAPT + 3)
    n_beats = single + burst * (len(long_gaps) + 1)
    source = stream("qam16", n_beats, env.lanes, seed=342, esn0_db=20.0, level=44.0, dgd=0.5)

    # one-cycle gaps, then bursts with long gaps between them
    valid = [True, False] * single
    for gap in long_gaps:
        valid += [True] * burst + [False] * gap
    valid += [True] * burst
    valid = np.array(valid, dtype=bool)
    env.watchdog(len(valid) + 2000)
    await env.commit(MU_CMA=3)
    before = twin_taps(env)
    env.send_stream(source, valid=valid, gap_noise=rng)
    await env.settle()
    if all(np.array_equal(a, b) for a, b in zip(before, twin_taps(env))):
        env.fail("the taps did not adapt in the model")
    value = await env.read_reg("BEAT_COUNT")
    if value != n_beats:
        env.fail(f"BEAT_COUNT reads {value} after {n_beats} beats")
    await capture_and_read(env)
    env.check()
