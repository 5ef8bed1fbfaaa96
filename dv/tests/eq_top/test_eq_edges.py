import numpy as np

import cocotb

from eq_top_env import CMD_LOAD, EqEnv, signed32, stream
from eqmodel import channel
from eqmodel.fixed import EqConfig, mean_shift

FREQ_WRITE = EqConfig().freq_write

# every tap at -512-512j, every sample at -256-256j
CORNER_TAP = 0x800001
CORNER_MODE = 0x00050110
CORNER_BEATS = 12

# 0.002 turn per symbol, and beats enough at FAVG 15 for acc >> 4 to leave 28 bits
OFFSET_HZ = 0.002 * channel.BAUD
BUILD_BEATS = {8: 1000, 128: 300}
FAVG_BUILD = 15
FAVG_READ = 4
FREQ_READS = 80
FREQ_SPREAD = 400

# a register built at FAVG 4 and the nominal ZSH, read at FAVG 15
FREQ_CTRL_LOW = 0x54
FREQ_CTRL_HIGH = 0x5F
FAVG_HIGH = 15
LOW_BEATS = 300
ANGLE_TOLERANCE = 8

# centre taps of xx and yy at a gain of about 1.9
HOT_TAP = 0x799999
HOT_COMPONENTS = (14, 104)
RESET_ROUNDS = 8
ROUND_BEATS = 40


def circular(a, b):
    return (a - b + 32768) % 65536 - 32768


@cocotb.test()
async def test_product_corner(dut):
    """Taps and samples at their negative limits give exact products, so every symbol is (0, +255)."""
    env = EqEnv(dut, keep_outputs=True)
    await env.start()
    env.watchdog(1000)
    await env.write_reg("MODE", CORNER_MODE)
    await env.write_reg("COMMIT", 1)
    await env.load_taps([CORNER_TAP] * 120)
    await env.tap_command(CMD_LOAD)
    await env.wait_cycles(2)

    corner = np.full((CORNER_BEATS, env.samples), -256)
    env.send([corner] * 4)
    await env.settle()

    outputs = env.output_array()
    if outputs.shape[0] != CORNER_BEATS:
        env.fail(f"{outputs.shape[0]} output beats kept, expected {CORNER_BEATS}")
    for pol, name in ((0, "X"), (1, "Y")):
        real = outputs[:, 2 * pol]
        imag = outputs[:, 2 * pol + 1]
        wrong = np.flatnonzero((real != 0) | (imag != 255))
        if wrong.size:
            beat, lane = divmod(int(wrong[0]), env.lanes)
            env.fail(f"{name} beat {beat} lane {lane} is ({real[beat, lane]}, {imag[beat, lane]}), "
                     f"expected (0, 255), {wrong.size} symbols wrong")

    # every symbol is clamped in its imaginary part
    for register in ("SAT_COUNT_X", "SAT_COUNT_Y"):
        value = await env.read_reg(register)
        if value != CORNER_BEATS * env.lanes:
            env.fail(f"{register} reads {value}, expected {CORNER_BEATS * env.lanes}")
    errors = await env.read_reg("ERRORS")
    if not env.regs.unpack("ERRORS", errors, "OUT_SAT"):
        env.fail(f"ERRORS reads {errors:#x} without OUT_SAT")
    env.check()


@cocotb.test()
async def test_mean_after_favg_drop(dut):
    """A commit that lowers FAVG under traffic keeps F at the angle of the running mean."""
    env = EqEnv(dut)
    await env.start()
    build = BUILD_BEATS[env.lanes]
    total = build + FREQ_READS + FREQ_WRITE + 40
    source = stream("qam16", total, env.lanes, seed=311, esn0_db=30.0, level=60.0, dgd=0.5, freq=OFFSET_HZ)
    env.watchdog(total + 1000)
    await env.write_reg("FREQ_CTRL", FAVG_BUILD)
    await env.write_reg("COMMIT", 1)
    env.send_stream(source)

    # switch with traffic going on
    while env.beats_in < build:
        await env.next_cycle()
    await env.write_reg("FREQ_CTRL", FAVG_READ)
    before = signed32(await env.read_reg("FREQ_X"))
    shift = mean_shift(*env.twin.freq_acc[0])
    env.log.info(f"FREQ_X {before} with acc {env.twin.freq_acc[0]}, mean shift {shift}")
    if shift <= FAVG_READ:
        env.fail(f"the averaging register {env.twin.freq_acc[0]} fits 28 bits after a shift of {FAVG_READ}")
    await env.write_reg("COMMIT", 1)

    # back-to-back reads, one every other cycle
    requests = [env.apb_request(False, env.regs.offset("FREQ_X")) for _ in range(FREQ_READS)]
    seen = []
    for request in requests:
        await request.done.wait()
        seen.append(signed32(request.rdata) if request.rdata is not None else None)
    env.log.info(f"FREQ_X after the commit: {seen}")
    for index, value in enumerate(seen):
        if value is None or abs(circular(value, before)) > FREQ_SPREAD:
            env.fail(f"read {index} of FREQ_X after the commit is {value}, {before} before it")
            break
    await env.settle()
    await env.read_reg("FREQ_X")
    await env.read_reg("FREQ_Y")
    env.check()


@cocotb.test()
async def test_mean_after_favg_raise(dut):
    """A commit that raises FAVG under traffic keeps F at the angle of the running mean."""
    env = EqEnv(dut)
    await env.start()
    total = LOW_BEATS + FREQ_READS + FREQ_WRITE + 40
    source = stream("qam16", total, env.lanes, seed=313, esn0_db=30.0, freq=OFFSET_HZ)
    env.watchdog(total + 1000)
    await env.write_reg("FREQ_CTRL", FREQ_CTRL_LOW)
    await env.write_reg("COMMIT", 1)
    env.send_stream(source)

    while env.beats_in < LOW_BEATS:
        await env.next_cycle()
    await env.write_reg("FREQ_CTRL", FREQ_CTRL_HIGH)
    acc = env.twin.freq_acc[0]
    if max(abs(part) for part in acc) >= 1 << (FAVG_HIGH + 4):
        env.fail(f"the averaging register {acc} is too large to lose bits at a shift of {FAVG_HIGH}")
    await env.write_reg("COMMIT", 1)

    # every read is compared with the twin by the environment
    requests = [env.apb_request(False, env.regs.offset("FREQ_X")) for _ in range(FREQ_READS)]
    for request in requests:
        await request.done.wait()
    await env.settle()

    # the last F against the angle of the register, taken apart from the CORDIC
    acc = env.twin.freq_acc[0]
    want = int(round(np.angle(complex(*acc)) / (2 * np.pi) * 65536))
    seen = signed32(await env.read_reg("FREQ_X"))
    env.log.info(f"FREQ_X {seen} with acc {acc}, angle {want}")
    if abs(circular(seen, want)) > ANGLE_TOLERANCE:
        env.fail(f"FREQ_X is {seen}, the angle of the averaging register {acc} is {want}")
    await env.read_reg("FREQ_Y")
    env.check()


@cocotb.test()
async def test_short_reset_under_clamping(dut):
    """A one-cycle reset in mid-traffic while most outputs clamp leaves no saturation behind."""
    env = EqEnv(dut, keep_outputs=True)
    await env.start()
    rng = np.random.default_rng(321)
    env.watchdog(RESET_ROUNDS * (ROUND_BEATS + 200) + 1000)
    clamped = 0
    counted = 0

    for round_index in range(RESET_ROUNDS):
        for component in HOT_COMPONENTS:
            await env.write_reg("TAP_STAGE", HOT_TAP, index=component)
        await env.tap_command(CMD_LOAD)
        await env.wait_cycles(2)

        # reset for one cycle while beats keep coming
        traffic = [np.clip(np.round(rng.normal(0.0, 120.0, (ROUND_BEATS, env.samples))), -256, 255)
                   for _ in range(4)]
        kept = len(env.outputs)
        env.send(traffic)
        delay = int(rng.integers(8, 21))
        await env.wait_cycles(delay)
        env.reset_begin(1)
        await env.reset_done.wait()
        for beat in env.outputs[kept:]:
            edge = (beat == 255) | (beat == -256)
            clamped += int(np.count_nonzero(edge[0] | edge[1]) + np.count_nonzero(edge[2] | edge[3]))
            counted += 2 * env.lanes
        await env.settle()

        sat_x = await env.read_reg("SAT_COUNT_X")
        sat_y = await env.read_reg("SAT_COUNT_Y")
        errors = await env.read_reg("ERRORS")
        env.log.info(f"round {round_index}: reset {delay} cycles into traffic, "
                     f"SAT_COUNT_X {sat_x}, SAT_COUNT_Y {sat_y}, ERRORS {errors:#x}")

    # the symbols ahead of the resets did clamp
    env.log.info(f"{clamped} of {counted} output symbols clamped ahead of the resets")
    if counted == 0 or clamped < counted // 3:
        env.fail(f"only {clamped} of {counted} output symbols clamped ahead of the resets")
    env.check()
