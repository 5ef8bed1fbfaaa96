import numpy as np

import cocotb

from eq_top_env import (CMD_CAPTURE, CMD_CENTRE, CMD_LOAD, CMD_ORTHO, MODE_CMA, MODE_RDE, TAP_WRITE, EqEnv,
                        stream)

ACC_MAX = (1 << 23) - 1
TAP_BEATS = {128: 260, 8: 600}


def random_taps(rng, spread=1 << 17):
    """Staged components near a centre spike of 0.9, with one component of -2^23."""
    values = rng.integers(-spread, spread, 120)
    values[2 * 7] = values[2 * (45 + 7)] = 15 << 18
    values[2 * (15 + 3) + 1] = -(1 << 23)
    return values


def components(values):
    values = np.asarray(values, dtype=np.int64)
    return values[0::2].reshape(4, 15) + 1j * values[1::2].reshape(4, 15)


def check_orthogonal(env, snapshot, note):
    taps = components(snapshot)
    if not np.array_equal(taps[3], np.conj(taps[0][::-1])) or not np.array_equal(taps[2], -np.conj(taps[1][::-1])):
        env.fail(f"{note}: the snapshot after an orthogonal restart breaks h_yy = conj(h_xx) reversed "
                 f"or h_yx = -conj(h_xy) reversed")


@cocotb.test()
async def test_tap_commands_under_traffic(dut):
    """Load, capture, centre and orthogonal restart under an adapting stream, bit-exact, with snapshot checks."""
    env = EqEnv(dut)
    await env.start()
    rng = np.random.default_rng(131)
    n_beats = TAP_BEATS[env.lanes]
    source = stream("qam16", n_beats, env.lanes, seed=132, esn0_db=22.0, level=44.0, dgd=0.5, freq=200e6)
    env.watchdog(n_beats + 4000)
    staged = random_taps(rng)
    await env.commit(MU_CMA=3)
    await env.load_taps(staged)
    env.send_stream(source)

    # load, then capture at once
    load = await env.tap_command(CMD_LOAD)
    await env.tap_command(CMD_CAPTURE, access=load.access_cycle + 2)
    await env.wait_cycles(2)
    snapshot = await env.read_snapshot()
    want = np.maximum(staged, -ACC_MAX)
    if not np.array_equal(snapshot, want):
        index = int(np.flatnonzero(np.asarray(snapshot) != want)[0])
        env.fail(f"snapshot after load and capture: component {index} is {snapshot[index]}, loaded {want[index]}")

    # capture, then load at once
    capture = await env.tap_command(CMD_CAPTURE)
    await env.tap_command(CMD_LOAD, access=capture.access_cycle + 2)
    await env.read_snapshot()
    await env.tap_command(CMD_CAPTURE)
    await env.wait_cycles(2)
    await env.read_snapshot()

    # centre, then capture
    centre = await env.tap_command(CMD_CENTRE)
    await env.tap_command(CMD_CAPTURE, access=centre.access_cycle + 2)
    await env.wait_cycles(2)
    snapshot = np.array(await env.read_snapshot())
    spike = np.zeros(120, dtype=np.int64)
    spike[2 * 7] = spike[2 * (45 + 7)] = 1 << 22
    if not np.array_equal(snapshot, spike):
        env.fail("snapshot after centre and capture is not the centre spike")

    # orthogonal restart
    await env.wait_cycles(60)
    ortho = await env.tap_command(CMD_ORTHO)
    await env.tap_command(CMD_CAPTURE, access=ortho.access_cycle + 2)
    await env.wait_cycles(2)
    check_orthogonal(env, await env.read_snapshot(), "adapted taps")

    await env.settle()
    env.check()


@cocotb.test()
async def test_command_meets_update(dut):
    """A command in the cycle in which a beat's update lands, and reads of TAP_SNAP around a capture."""
    env = EqEnv(dut)
    await env.start()
    rng = np.random.default_rng(141)
    source = stream("qam16", 200, env.lanes, seed=142, esn0_db=22.0, level=44.0, dgd=0.5)
    env.watchdog(3000)
    await env.commit(MU_CMA=2)
    await env.load_taps(random_taps(rng))
    await env.tap_command(CMD_LOAD)
    await env.wait_cycles(4)
    start = env.cycle
    env.send_stream(source)

    # commands as updates land
    for offset, command in enumerate((CMD_CAPTURE, CMD_LOAD, CMD_CAPTURE, CMD_ORTHO, CMD_CAPTURE, CMD_CENTRE)):
        entry = start + 5 + 12 * offset
        await env.tap_command(command, access=entry + TAP_WRITE - 1)
    await env.tap_command(CMD_CAPTURE)
    await env.read_snapshot()

    # read during a capture
    address = env.regs.offset("TAP_SNAP", 2 * 7)
    await env.wait_cycles(20)
    capture = await env.tap_command(CMD_CAPTURE)
    first = await env.apb(False, address, access=capture.access_cycle + 4)
    await env.wait_cycles(20)
    capture = await env.tap_command(CMD_CAPTURE)
    during = await env.apb(False, address, access=capture.access_cycle + 2)
    await env.apb(False, address, access=capture.access_cycle + 4)
    if during.rdata != first.rdata:
        env.fail(f"TAP_SNAP read set up in the capture cycle returned {during.rdata:#x}, "
                 f"the previous snapshot holds {first.rdata:#x}")
    await env.settle()
    env.check()


@cocotb.test()
async def test_full_scale_taps(dut):
    """Accumulators loaded at both limits under step and leak shifts around the gradient's width."""
    env = EqEnv(dut)
    await env.start()
    rng = np.random.default_rng(151)
    source = stream("qam16", 80, env.lanes, seed=152, esn0_db=22.0, level=44.0, dgd=0.5)
    env.watchdog(3000)
    staged = np.where(rng.random(120) < 0.5, ACC_MAX, -ACC_MAX)
    await env.load_taps(staged)
    await env.tap_command(CMD_LOAD)

    # Shifts of 27 and above leave rs(g, MU) and rs(h_prev, LEAK) at zero for every gradient
    # and accumulator, so the loaded taps must come through the traffic unchanged.
    shifts = ((MODE_CMA, {"MU_CMA": 31, "LEAK": 31}), (MODE_RDE, {"MU_RDE": 28, "LEAK": 27}))
    for index, (mode, fields) in enumerate(shifts):
        await env.commit(MODE=mode, **fields)
        env.send_stream(source, beats=slice(40 * index, 40 * index + 40))
        await env.settle()
        await env.tap_command(CMD_CAPTURE)
        await env.wait_cycles(2)
        snapshot = np.array(await env.read_snapshot())
        if not np.array_equal(snapshot, staged):
            first = int(np.flatnonzero(snapshot != staged)[0])
            env.fail(f"{fields}: component {first} is {snapshot[first]} after traffic, loaded {staged[first]}")
    env.check()
