import numpy as np

import cocotb

from eq_top_env import (CMD_CAPTURE, CMD_CENTRE, CMD_LOAD, CMD_ORTHO, COMMIT_HOLD, D_ADAPT, FORMATS, MODE_DD,
                        MODE_RDE, TAP_WRITE, EqEnv, stream)
from test_eq_taps import check_orthogonal, random_taps

ACC_MAX = (1 << 23) - 1

# grid step per format
GRID = {"qpsk": 100, "qam16": 44, "qam64": 24, "qam256": 12}
FORMAT_BEATS = 40

# command offsets around a burst
OFFSETS = range(-3, 4)
BURST_BEATS = 6


async def snapshot_after_capture(env):
    await env.tap_command(CMD_CAPTURE)
    await env.wait_cycles(2)
    return np.array(await env.read_snapshot())


@cocotb.test()
async def test_saturated_and_zero_input(dut):
    """Inputs at full scale through a gain of 1.875, then all-zero input that is not suspended."""
    env = EqEnv(dut)
    await env.start()
    rng = np.random.default_rng(171)
    env.watchdog(3000)
    for filt in (0, 3):
        await env.write(env.regs.tap_offset("TAP_STAGE", filt, 7, 0), 0x780000)
    await env.tap_command(CMD_LOAD)
    await env.commit(MU_CMA=8)
    extreme = [np.where(rng.random((30, env.samples)) < 0.5, -256, 255) for _ in range(4)]
    env.send(extreme)
    env.send([np.zeros((20, env.samples), dtype=np.int64)] * 4)
    await env.settle()
    sat_x = await env.read_reg("SAT_COUNT_X")
    sat_y = await env.read_reg("SAT_COUNT_Y")
    if sat_x < 30 * env.lanes // 2 or sat_y < 30 * env.lanes // 2:
        env.fail(f"full-scale input counted {sat_x} and {sat_y} saturated symbols")

    await env.commit(THR=0)
    env.send([np.zeros((50, env.samples), dtype=np.int64)] * 4)
    await env.settle()
    status = await env.read_reg("STATUS")
    if env.regs.unpack("STATUS", status, "LOS_X") or env.regs.unpack("STATUS", status, "LOS_Y"):
        env.fail(f"STATUS reads {status:#x} with a threshold of zero")
    env.check()


@cocotb.test()
async def test_tap_saturation(dut):
    """The largest step size saturates the accumulators, then an orthogonal restart of saturated taps."""
    env = EqEnv(dut)
    await env.start()
    env.watchdog(3000)
    source = stream("qam16", 120, env.lanes, seed=181, esn0_db=20.0, level=44.0, dgd=0.5)
    await env.commit(MU_CMA=0, ERRSH_CMA=0)
    env.send_stream(source, beats=slice(0, 60))
    await env.settle()
    errors = await env.read_reg("ERRORS")
    count = await env.read_reg("ACC_SAT_COUNT")
    env.log.info(f"ERRORS {errors:#x}, ACC_SAT_COUNT {count} after 60 beats at the largest step")
    if not errors & 2 or count == 0:
        env.fail(f"no accumulator saturation recorded: ERRORS {errors:#x}, ACC_SAT_COUNT {count}")
    snapshot = await snapshot_after_capture(env)
    if np.abs(snapshot).max() > ACC_MAX:
        env.fail(f"a captured component is {snapshot[np.argmax(np.abs(snapshot))]}, outside the symmetric range")
    if not np.any(np.abs(snapshot) == ACC_MAX):
        env.fail("no captured component sits at the saturation limit")

    # orthogonal restart of saturated taps
    env.send_stream(source, beats=slice(60, 120))
    await env.wait_cycles(10)
    ortho = await env.tap_command(CMD_ORTHO)
    await env.tap_command(CMD_CAPTURE, access=ortho.access_cycle + 2)
    await env.wait_cycles(2)
    check_orthogonal(env, await env.read_snapshot(), "saturated taps")
    await env.settle()
    count_after = await env.read_reg("ACC_SAT_COUNT")
    if count_after < count:
        env.fail(f"ACC_SAT_COUNT went back from {count} to {count_after}")
    env.check()


@cocotb.test()
async def test_dd_formats(dut):
    """DD in every format with a 200 MHz offset, at carrier windows N = 0 and N = 7."""
    env = EqEnv(dut)
    await env.start()
    env.watchdog(len(FORMATS) * 2 * (FORMAT_BEATS + 60) + 2000)
    for index, fmt in enumerate(FORMATS):
        for car_n in (0, 7):
            source = stream(fmt, FORMAT_BEATS, env.lanes, seed=190 + index, esn0_db=30.0, level=GRID[fmt],
                            jones_in=np.eye(2), jones_out=np.eye(2), freq=200e6)
            await env.commit(MODE=MODE_DD, FORMAT=index, G=GRID[fmt], CAR_N=car_n, MU_DD=9, FAVG=6)
            env.send_stream(source)
            await env.wait_idle()
            await env.wait_cycles(TAP_WRITE)
        env.log.info(f"{fmt}: FREQ_X {await env.read_reg('FREQ_X')}, FREQ_Y {await env.read_reg('FREQ_Y')}")
    await env.settle()
    env.check()


@cocotb.test()
async def test_refusals_under_traffic(dut):
    """A refused commit inside the hold, reserved codes and unmapped addresses under traffic change nothing."""
    env = EqEnv(dut)
    await env.start()
    source = stream("qam16", 160, env.lanes, seed=201, esn0_db=22.0, level=44.0, dgd=0.5)
    env.watchdog(3000)
    env.send_stream(source)
    first = await env.commit(MU_CMA=4)
    await env.commit(MODE=MODE_RDE, MU_RDE=2, expect_error=True, access=first.access_cycle + 20)
    await env.write_reg("MODE", 0x00050013, expect_error=True)
    for command in (5, 6, 7):
        await env.write_reg("TAP_CMD", command, expect_error=True)
    for addr in (0x00C, 0x058, 0x3E0, 0x5E0, 0x102):
        await env.write(addr, 0xFFFFFFFF, expect_error=True)
        await env.read(addr, expect_error=True)
    await env.wait_until(first.access_cycle + COMMIT_HOLD + 3)
    await env.write_reg("COMMIT", 1)
    await env.settle()
    for register, want in (("COMMIT_COUNT", 2), ("REFUSE_COUNT", 1), ("ERRORS", 1)):
        value = await env.read_reg(register)
        if register == "ERRORS":
            value &= 1
        if value != want:
            env.fail(f"{register} reads {value:#x}, expected {want:#x}")
    env.check()


@cocotb.test()
async def test_command_offsets(dut):
    """Load, centre and orthogonal restart on every cycle offset around the start and the end of a burst."""
    env = EqEnv(dut)
    await env.start()
    rng = np.random.default_rng(211)
    source = stream("qam16", BURST_BEATS, env.lanes, seed=212, esn0_db=22.0, level=44.0, dgd=0.5)
    staged = random_taps(rng)
    commands = (CMD_LOAD, CMD_CENTRE, CMD_ORTHO)
    env.watchdog(2 * len(OFFSETS) * len(commands) * (BURST_BEATS + D_ADAPT + 30) + 3000)
    await env.commit(MU_CMA=2)
    await env.load_taps(staged)

    for edge in ("first entry", "last update"):
        for offset in OFFSETS:
            for command in commands:
                await env.tap_command(CMD_LOAD)
                await env.wait_cycles(2)
                start = env.cycle + 8
                env.send_idle(8)
                env.send_stream(source)
                anchor = start if edge == "first entry" else start + BURST_BEATS - 1 + TAP_WRITE
                # the command acts at the end of the cycle after its access
                await env.tap_command(command, access=anchor + offset - 1)
                await env.wait_until(start + BURST_BEATS + D_ADAPT + 4)
    await env.settle()
    env.check()
