import numpy as np

import cocotb

from eq_top_env import (CMD_CAPTURE, CMD_CENTRE, CMD_LOAD, CMD_ORTHO, COMMIT_HOLD, CONFIG, D_ADAPT, LATENCY,
                        MODE_CMA, MODE_RDE, TAP_WRITE, EqEnv, stream)
from test_eq_taps import random_taps

ACC_MAX = (1 << 23) - 1
COMMANDS = (CMD_LOAD, CMD_CAPTURE, CMD_CENTRE, CMD_ORTHO)
ERR_ACC_SAT = 2
ERR_OUT_SAT = 4


async def snapshot_now(env):
    await env.tap_command(CMD_CAPTURE)
    await env.wait_cycles(2)
    return np.array(await env.read_snapshot())


@cocotb.test()
async def test_command_beside_commit(dut):
    """Each tap command right after a commit and right before one, each pair inside a full-rate burst."""
    env = EqEnv(dut)
    await env.start()
    rng = np.random.default_rng(401)
    burst = 2 * COMMIT_HOLD + 30
    source = stream("qam16", burst * len(COMMANDS), env.lanes, seed=402, esn0_db=22.0, level=44.0, dgd=0.5)
    env.watchdog(len(COMMANDS) * (burst + 600) + 2000)
    await env.load_taps(random_taps(rng))
    await env.stage(MU_CMA=3, MU_RDE=4)

    # two transfers are at least two cycles apart, so each pair is as close as the port allows
    modes = (MODE_RDE, MODE_CMA)
    flip = 0
    for index, command in enumerate(COMMANDS):
        env.send_stream(source, beats=slice(burst * index, burst * (index + 1)))
        await env.wait_cycles(10)
        first = await env.commit(MODE=modes[flip])
        flip ^= 1
        await env.tap_command(command, access=first.access_cycle + 2)
        await env.wait_cycles(COMMIT_HOLD)
        await env.stage(MODE=modes[flip])
        flip ^= 1
        access = env.cycle + 1
        await env.tap_command(command, access=access)
        await env.write(env.regs.offset("COMMIT"), 1, access=access + 2)
        await env.wait_idle()
        await env.wait_cycles(TAP_WRITE)
        await snapshot_now(env)
    await env.settle()
    count = await env.read_reg("COMMIT_COUNT")
    if count != 2 * len(COMMANDS):
        env.fail(f"COMMIT_COUNT reads {count}, {2 * len(COMMANDS)} commits were made")
    env.check()


@cocotb.test()
async def test_command_in_discard_window(dut):
    """A second command early in, at the end of and just past the first one's discard window."""
    env = EqEnv(dut)
    await env.start()
    rng = np.random.default_rng(411)

    # the first update of a beat that read the new taps lands D_ADAPT cycles after the command acts
    pairs = ((CMD_LOAD, CMD_CENTRE, 2), (CMD_CENTRE, CMD_ORTHO, D_ADAPT - 1), (CMD_ORTHO, CMD_LOAD, D_ADAPT),
             (CMD_LOAD, CMD_ORTHO, D_ADAPT + 1), (CMD_LOAD, CMD_CAPTURE, D_ADAPT - 1),
             (CMD_ORTHO, CMD_CENTRE, D_ADAPT // 2))
    burst = 2 * D_ADAPT + 20
    source = stream("qam16", burst * len(pairs), env.lanes, seed=412, esn0_db=22.0, level=44.0, dgd=0.5)
    env.watchdog(len(pairs) * (burst + 600) + 2000)
    await env.load_taps(random_taps(rng))
    await env.commit(MU_CMA=3)
    for index, (first, second, distance) in enumerate(pairs):
        env.send_stream(source, beats=slice(burst * index, burst * (index + 1)))
        await env.wait_cycles(10)
        request = await env.tap_command(first)
        await env.tap_command(second, access=request.access_cycle + distance)
        if second == CMD_CAPTURE:
            await env.wait_cycles(2)
            await env.read_snapshot()
        await env.wait_idle()
        await env.wait_cycles(TAP_WRITE)
        await snapshot_now(env)
    await env.settle()
    env.check()


@cocotb.test()
async def test_refusal_then_first_accepted(dut):
    """A commit refused inside the hold, then one accepted in the first cycle the hold allows, under traffic."""
    env = EqEnv(dut)
    await env.start()
    regs = env.regs
    n_beats = 4 * COMMIT_HOLD + 100
    source = stream("qam16", n_beats, env.lanes, seed=421, esn0_db=22.0, level=44.0, dgd=0.5)
    env.watchdog(n_beats + 3000)
    env.send_stream(source)
    commit = regs.offset("COMMIT")

    # refused two cycles before the end of the hold, accepted at its end
    first = await env.commit(MU_CMA=4)
    await env.stage(MODE=MODE_RDE, MU_RDE=3)
    await env.write(commit, 1, expect_error=True, access=first.access_cycle + COMMIT_HOLD - 2)
    second = await env.write(commit, 1, access=first.access_cycle + COMMIT_HOLD)

    # refused in the last cycle of the hold, accepted in the next free access
    await env.stage(MODE=MODE_CMA, MU_CMA=5)
    await env.write(commit, 1, expect_error=True, access=second.access_cycle + COMMIT_HOLD - 1)
    await env.write(commit, 1, access=second.access_cycle + COMMIT_HOLD + 1)
    status = await env.read_reg("STATUS")
    if regs.unpack("STATUS", status, "ACTIVE_BANK") != 1 or not regs.unpack("STATUS", status, "HOLDING"):
        env.fail(f"STATUS reads {status:#x} after three accepted commits")
    await env.settle()
    for register, want in (("COMMIT_COUNT", 3), ("REFUSE_COUNT", 2), ("ERRORS", 1)):
        value = await env.read_reg(register)
        if register == "ERRORS":
            value &= 1
        if value != want:
            env.fail(f"{register} reads {value:#x}, expected {want:#x}")
    env.check()


async def one_beat(env, source, lead=4):
    """Send one beat after lead idle cycles; returns its entry cycle."""
    await env.next_cycle()
    entry = env.cycle + lead
    env.send_idle(lead)
    env.send_stream(source, beats=slice(0, 1))
    return entry


async def quiet(env, entry):
    await env.wait_idle()
    await env.settle()
    if env.entry_cycles[-1] != entry:
        env.fail(f"a beat meant for cycle {entry} entered in cycle {env.entry_cycles[-1]}")


@cocotb.test()
async def test_clear_meets_count(dut):
    """CTRL.CLEAR in the entry cycle of a counted beat and in the cycle of an error power update, and beside them."""
    env = EqEnv(dut)
    await env.start()
    ctrl = env.regs.offset("CTRL")
    env.watchdog(6000)
    offsets = (-1, 0, 1)

    # a beat is counted at the end of its entry cycle
    n_beats = 30
    source = stream("qam16", n_beats, env.lanes, seed=432, esn0_db=22.0, level=44.0, dgd=0.5)
    for offset in offsets:
        await env.next_cycle()
        start = env.cycle + 2
        env.send_idle(2)
        env.send_stream(source)
        clear = start + 10 + offset
        await env.write(ctrl, 1, access=clear)
        await quiet(env, start + n_beats - 1)
        value = await env.read_reg("BEAT_COUNT")
        want = n_beats - 11 - offset
        if value != want:
            env.fail(f"clear in cycle {clear - start} of a {n_beats}-beat stream: BEAT_COUNT {value}, expected {want}")

    # the error power update of beat e lands at the end of e + epm_write
    for offset in offsets:
        entry = await one_beat(env, source)
        await env.write(ctrl, 1, access=entry + CONFIG.epm_write + offset)
        await quiet(env, entry)
        for register in ("EPM_X", "EPM_Y"):
            value = await env.read_reg(register)
            if (value == 0) != (offset >= 0):
                env.fail(f"clear at epm_write {offset:+d} after a beat: {register} {value}")
    env.check()


async def first_shown(env, send, anchor_delay, register, mask, window):
    """First read setup cycle, relative to the anchor, at which register shows the event of one beat."""
    address = env.regs.offset(register)
    shown = []
    for setup in window:
        await env.write(env.regs.offset("ERRORS"), 7)
        await env.write(env.regs.offset("CTRL"), 1)
        entry = await send()
        request = await env.apb(False, address, access=entry + anchor_delay + setup + 1, exact=False)
        shown.append(bool(request.rdata & mask))
        await quiet(env, entry)
    env.log.info(f"{register} shows the event from setup offsets {[k for k, s in zip(window, shown) if s]}")
    if True not in shown:
        env.fail(f"{register} never showed the event within offsets {list(window)}")
        return None
    first = shown.index(True)
    if not all(shown[first:]):
        env.fail(f"{register} showed the event and then lost it: {shown}")
    return window[first]


async def meet(env, send, anchor_delay, register, mask, counted):
    """Writes one cycle before, in and one cycle after the cycle in which register takes the event."""
    clearing = register != "ERRORS"
    address = env.regs.offset("CTRL" if clearing else "ERRORS")
    for offset in (-1, 0, 1):
        await env.write(env.regs.offset("ERRORS"), 7)
        await env.write(env.regs.offset("CTRL"), 1)
        entry = await send()
        await env.write(address, 1 if clearing else mask, access=entry + anchor_delay + counted + offset)
        await quiet(env, entry)
        request = await env.apb(False, env.regs.offset(register), exact=False)
        kept = bool(request.rdata & mask)

        # a clear wins over a count in its cycle, and a flag's event over a write of 1
        want = offset < 0 if clearing else offset <= 0
        if kept != want:
            env.fail(f"{register} {request.rdata:#x} after a write at {offset:+d} from the cycle that takes the "
                     f"event (model {request.twin_data:#x})")


@cocotb.test()
async def test_clear_meets_saturation(dut):
    """CTRL.CLEAR and ERRORS writes in the cycle in which a saturation is counted or flagged, and beside it.

    The interface leaves that cycle open within four cycles of the output or the update, so it is
    found from reads first, and checked against that bound.
    """
    env = EqEnv(dut)
    await env.start()
    rng = np.random.default_rng(441)
    regs = env.regs
    env.watchdog(40000)
    window = range(-1, 7)
    bound = 4

    # output saturation of one beat through a gain of 1.875
    await env.commit(FREEZE=1)
    for filt in (0, 3):
        await env.write(regs.tap_offset("TAP_STAGE", filt, 7, 0), 0x780000)
    await env.tap_command(CMD_LOAD)
    loud = stream("qam16", 1, env.lanes, seed=442, esn0_db=20.0, level=60.0)

    async def send_loud():
        return await one_beat(env, loud)

    model = CONFIG.out_sat_delay - LATENCY - 1
    for register, mask in (("SAT_COUNT_X", 0xFFFFFFFF), ("SAT_COUNT_Y", 0xFFFFFFFF), ("ERRORS", ERR_OUT_SAT)):
        setup = await first_shown(env, send_loud, LATENCY, register, mask, window)
        if setup is None:
            continue
        if setup > bound:
            env.fail(f"{register} shows an output saturation from {setup} cycles after the output, above {bound}")
        if setup - 1 != model:
            env.log.warning(f"{register} takes an output saturation at the end of output cycle {setup - 1:+d}, "
                            f"the model at {model:+d}")
        await meet(env, send_loud, LATENCY, register, mask, setup - 1)

    # accumulator saturation of one update from taps at full scale
    await env.commit(FREEZE=0, MU_CMA=0, ERRSH_CMA=4)
    await env.load_taps(np.where(rng.random(120) < 0.5, ACC_MAX, -ACC_MAX))
    source = stream("qam16", 1, env.lanes, seed=443, esn0_db=22.0, level=44.0, dgd=0.5)

    sent = [0, env.twin.acc_sat_updates]

    async def send_saturating():
        await env.tap_command(CMD_LOAD)
        sent[0] += 1
        return await one_beat(env, source)

    model = CONFIG.acc_sat_delay - TAP_WRITE - 1
    for register, mask in (("ACC_SAT_COUNT", 0xFFFFFFFF), ("ERRORS", ERR_ACC_SAT)):
        setup = await first_shown(env, send_saturating, TAP_WRITE, register, mask, window)
        if setup is None:
            continue
        if setup > bound:
            env.fail(f"{register} shows an accumulator saturation from {setup} cycles after the update, above {bound}")
        if setup - 1 != model:
            env.log.warning(f"{register} takes an accumulator saturation at the end of cycle {setup - 1:+d} from "
                            f"the update, the model at {model:+d}")
        await meet(env, send_saturating, TAP_WRITE, register, mask, setup - 1)
    if env.twin.acc_sat_updates - sent[1] != sent[0]:
        env.fail(f"{env.twin.acc_sat_updates - sent[1]} of {sent[0]} beats saturated an accumulator in the model")
    env.check()
