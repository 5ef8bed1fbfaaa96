import dataclasses

import numpy as np

import cocotb

from eq_top_env import CMD_CAPTURE, TAP_WRITE, EqEnv, decision_errors, stream

# traffic, zero input, traffic
SPELLS = {128: (400, 60, 200), 8: (1500, 300, 1200)}
TAIL_BEATS = {128: 50, 8: 300}

# watched components
WATCHED = (0, 1, 14, 15, 28, 44, 58, 74, 88, 104, 105, 118)


async def capture(env, access=None):
    await env.tap_command(CMD_CAPTURE, access=access)
    await env.wait_cycles(2)
    return np.array([await env.read_reg("TAP_SNAP", index) for index in WATCHED])


@cocotb.test()
async def test_zero_input_with_leak(dut):
    """Zero input with valid high and the leak on suspends adaptation, then CMA carries on with the twin."""
    env = EqEnv(dut, keep_outputs=True)
    await env.start()
    first, zeros, last = SPELLS[env.lanes]
    n_beats = first + zeros + last
    source = stream("qam16", n_beats, env.lanes, seed=151, esn0_db=26.0, level=40.0, dgd=0.5, dvts=1e-5)
    for part in (source.x_i, source.x_q, source.y_i, source.y_q):
        part[first:first + zeros] = 0
    env.watchdog(n_beats + 4000)
    await env.commit(MU_CMA=6, LEAK=12)
    start = env.cycle
    env.send_stream(source)

    # suspended updates
    zero_start = start + first
    zero_end = zero_start + zeros - 1
    await env.wait_until(zero_start + TAP_WRITE + 2)
    status = await env.read_reg("STATUS")
    if env.regs.unpack("STATUS", status, "LOS_X") != 1 or env.regs.unpack("STATUS", status, "LOS_Y") != 1:
        env.fail(f"STATUS reads {status:#x} during zero input")
    before = await capture(env)
    after = await capture(env, access=zero_end + TAP_WRITE - 2)
    if not np.array_equal(before, after):
        env.fail("the taps changed while the input was zero")

    await env.wait_until(zero_end + TAP_WRITE + 8)
    status = await env.read_reg("STATUS")
    if env.regs.unpack("STATUS", status, "LOS_X") or env.regs.unpack("STATUS", status, "LOS_Y"):
        env.fail(f"STATUS reads {status:#x} after the signal returned")
    await env.settle()
    env.check()

    outputs = env.output_array()[first + zeros:]
    tail = TAIL_BEATS[env.lanes]
    restarted = dataclasses.replace(source, dec=source.dec[:, first + zeros:])
    for pol, (sent, shift, counts) in enumerate(decision_errors(outputs, restarted, env.lanes, window_beats=tail)):
        env.log.info(f"measured: after {zeros} beats of zero input, output {'xy'[pol]} carries "
                     f"sent {'xy'[sent]} shifted {shift}, BPS symbol errors per {tail} beats: {counts}")
        if counts[-1] != 0:
            env.fail(f"output {'xy'[pol]}: {counts[-1]} symbol errors in the last {tail} beats after the signal returned")
    assert not env.errors, env.errors[0]


@cocotb.test()
async def test_one_polarization_lost(dut):
    """Zero X input alone sets LOS_X only and still suspends every update, bit-exact."""
    env = EqEnv(dut)
    await env.start()
    n_beats = 80
    source = stream("qam16", n_beats, env.lanes, seed=161, esn0_db=22.0, level=44.0, dgd=0.5)
    spell = slice(20, 70)
    source.x_i[spell] = 0
    source.x_q[spell] = 0
    env.watchdog(n_beats + 2000)
    await env.commit(MU_CMA=4, LEAK=5, THR=2000)
    start = env.cycle
    env.send_stream(source)
    await env.wait_until(start + 20 + TAP_WRITE + 2)
    status = await env.read_reg("STATUS")
    if (env.regs.unpack("STATUS", status, "LOS_X"), env.regs.unpack("STATUS", status, "LOS_Y")) != (1, 0):
        env.fail(f"STATUS reads {status:#x} with zero X input alone")

    # threshold of zero
    await env.commit(THR=0)
    await env.settle()
    env.check()
