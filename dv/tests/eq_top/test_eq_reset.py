import numpy as np

import cocotb

from eq_top_env import CMD_CAPTURE, COMMIT_HOLD, MODE_RDE, EqEnv, stream, valid_pattern

START_BEATS = 24
RESET_BEATS = 60

# first transfer after reset
FIRST_ACCESSES = ("status", "commit", "capture", "stage", "freq")


@cocotb.test()
async def test_start_state(dut):
    """From the simulator's start state, reset leaves known outputs, reset registers and a bit-exact stream."""
    env = EqEnv(dut)
    await env.start(reset_cycles=2)
    env.watchdog(3000)
    for register in ("STATUS", "ERRORS", "BEAT_COUNT", "SAT_COUNT_X", "SAT_COUNT_Y", "ACC_SAT_COUNT",
                     "COMMIT_COUNT", "REFUSE_COUNT", "EPM_X", "EPM_Y", "FREQ_X", "FREQ_Y"):
        value = await env.read_reg(register)
        if value != 0:
            env.fail(f"{register} reads {value:#x} after reset from a random state")
    for index in (0, 14, 15, 104, 119):
        value = await env.read_reg("TAP_SNAP", index)
        if value != 0:
            env.fail(f"TAP_SNAP[{index}] reads {value:#x} after reset from a random state")

    rng = np.random.default_rng(81)
    source = stream("qam16", START_BEATS, env.lanes, seed=82, esn0_db=20.0, level=44.0, dgd=0.5)
    await env.commit(MU_CMA=3)
    env.send_stream(source, valid=valid_pattern(START_BEATS, rng, 0.7, 4))
    await env.settle()
    value = await env.read_reg("BEAT_COUNT")
    if value != START_BEATS:
        env.fail(f"BEAT_COUNT reads {value} after {START_BEATS} beats")
    env.check()


def first_access(env, kind):
    regs = env.regs
    if kind == "status":
        return env.apb_request(False, regs.offset("STATUS"))
    if kind == "commit":
        return env.apb_request(True, regs.offset("COMMIT"), 1)
    if kind == "capture":
        return env.apb_request(True, regs.offset("TAP_CMD"), CMD_CAPTURE)
    if kind == "stage":
        return env.apb_request(True, regs.offset("MODE"), 0x00030011)
    return env.apb_request(True, regs.offset("FREQ_X"), 0x0000F123)


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset alone under traffic and adaptation, with a transfer and a beat in the first cycle after it."""
    env = EqEnv(dut)
    await env.start()
    rng = np.random.default_rng(91)
    source = stream("qam16", RESET_BEATS, env.lanes, seed=92, esn0_db=20.0, level=44.0, dgd=0.5, freq=200e6)
    env.watchdog(len(FIRST_ACCESSES) * (RESET_BEATS + 200) + 3000)

    for round_index, kind in enumerate(FIRST_ACCESSES):
        hold = round_index % 2 == 0
        await env.commit(MU_CMA=3, MODE=MODE_RDE if round_index % 3 == 2 else 0, LEAK=round_index)
        await env.commit(MU_RDE=4, access=env.cycle + COMMIT_HOLD + 3)
        env.send_stream(source, valid=valid_pattern(RESET_BEATS, rng, 0.8 if round_index % 2 else 1.0, 3))

        # reset mid-stream
        await env.wait_cycles(int(rng.integers(20, 45)))
        await env.tap_command(CMD_CAPTURE)
        env.hold_in_reset = hold
        env.reset_begin(int(rng.integers(1, 4)))
        before = len(env.entry_cycles)
        request = first_access(env, kind)
        await env.reset_done.wait()
        await request.done.wait()
        if request.access_cycle != 1 or request.slverr:
            env.fail(f"{kind}: first transfer after reset ended in cycle {request.access_cycle} "
                     f"with PSLVERR {request.slverr}, expected cycle 1 without error")
        if hold and (len(env.entry_cycles) <= before or env.entry_cycles[before] != 0):
            env.fail(f"{kind}: no beat entered in the first cycle after reset")
        env.hold_in_reset = False
        await env.wait_idle()
        await env.settle()

        value = await env.read_reg("COMMIT_COUNT")
        if value != int(kind == "commit"):
            env.fail(f"{kind}: COMMIT_COUNT reads {value} after reset")
        value = await env.read_reg("REFUSE_COUNT")
        if value != 0:
            env.fail(f"{kind}: REFUSE_COUNT reads {value} after reset")
        env.log.info(f"{kind}: BEAT_COUNT {await env.read_reg('BEAT_COUNT')} after reset, held queue {hold}")
        await env.reset()
    env.check()


@cocotb.test()
async def test_beat_in_first_cycle(dut):
    """A beat in the first cycle after reset leaves eight cycles later through the centre spike."""
    env = EqEnv(dut, keep_outputs=True)
    await env.start()
    source = stream("qam16", 4, env.lanes, seed=101, esn0_db=25.0, level=44.0)
    env.watchdog(500)
    env.hold_in_reset = True
    env.send_stream(source)
    await env.reset(2)
    await env.settle()
    env.check()
    if env.entry_cycles[-4] != 0:
        env.fail(f"the first beat after reset entered in cycle {env.entry_cycles[-4]}")
    first = env.output_array()[-4]
    # the centre spike passes sample 2j - 6 of the beat to lane j, and lanes 0 to 2 see the cleared history
    lanes = np.arange(3, env.lanes)
    for part, samples in enumerate((source.x_i, source.x_q, source.y_i, source.y_q)):
        if not np.array_equal(first[part][lanes], samples[0][2 * lanes - 6]):
            env.fail(f"output {part} of the first beat is not its input through the centre spike")
        if np.any(first[part][:3]):
            env.fail(f"output {part} of the first beat reaches into samples from before the reset")
    assert not env.errors, env.errors[0]
