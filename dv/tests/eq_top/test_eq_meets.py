import numpy as np

import cocotb

from eq_top_env import (CMD_CAPTURE, CMD_CENTRE, CMD_LOAD, CMD_ORTHO, COMMIT_HOLD, CONFIG, D_ADAPT, LATENCY,
                        MODE_CMA, MODE_RDE, TAP_WRITE, EqEnv, stream)
from eqmodel.fixed import COUNTERS
from test_eq_taps import random_taps

ACC_MAX = (1 << 23) - 1
COMMANDS = (CMD_LOAD, CMD_CAPTURE, CMD_CENTRE, CMD_ORTHO)
ERR_ACC_SAT = 2
ERR_OUT_SAT = 4
GAIN_ONE = 0x400000
GAIN_LOUD = 0x780000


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

    # reads set up from e + epm_write - 1 to + 1
    for register in ("EPM_X", "EPM_Y"):
        for setup in offsets:
            await env.write(ctrl, 1)
            entry = await one_beat(env, source)
            request = await env.apb(False, env.regs.offset(register), access=entry + CONFIG.epm_write + setup + 1)
            if (request.rdata == 0) != (setup <= 0):
                env.fail(f"read set up at epm_write {setup:+d} after a beat: {register} {request.rdata}")
            await quiet(env, entry)
    env.check()


async def clear_all(env):
    await env.write(env.regs.offset("ERRORS"), 7)
    await env.write(env.regs.offset("CTRL"), 1)


async def loud_polarization(env, pol):
    """Gain 1.875 into output polarization pol and 1 into the other, with the taps frozen."""
    for filt in (0, 3):
        value = GAIN_LOUD if filt == 3 * pol else GAIN_ONE
        await env.write(env.regs.tap_offset("TAP_STAGE", filt, 7, 0), value)
    await env.tap_command(CMD_LOAD)


async def loud_beats(env, source, count):
    """Send count copies of the first beat back to back; returns the first entry cycle."""
    await env.next_cycle()
    entry = env.cycle + 4
    env.send_idle(4)
    env.send_stream(source, beats=[0] * count)
    return entry


@cocotb.test()
async def test_clear_meets_saturation(dut):
    """CTRL.CLEAR and ERRORS writes around the cycle in which an output or accumulator saturation is counted.

    An output saturation is counted at the end of output cycle t + 2, and an accumulator saturation at the
    end of the cycle after its update lands. Every read around them is compared with the model.
    """
    env = EqEnv(dut)
    await env.start()
    rng = np.random.default_rng(441)
    regs = env.regs
    env.watchdog(40000)

    # output saturation on one polarization at a time
    await env.commit(FREEZE=1)
    loud = stream("qam16", 1, env.lanes, seed=442, esn0_db=20.0, level=60.0)
    counted = CONFIG.out_sat_delay - LATENCY - 1
    for pol, counters in enumerate((("SAT_COUNT_X", "SAT_COUNT_Y"), ("SAT_COUNT_Y", "SAT_COUNT_X"))):
        own, other = counters
        await loud_polarization(env, pol)

        # the model must count the loud polarization alone, or the reads below test little
        for _ in range(2):
            await clear_all(env)
            entry = await loud_beats(env, loud, 1)
            await quiet(env, entry)
        single = env.twin.counters[COUNTERS[regs.offset(own)]]
        if not single or env.twin.counters[COUNTERS[regs.offset(other)]]:
            env.fail(f"{own}: the model counts {env.twin.counters} for one beat")

        # reads set up from output cycle t - 1 to t + 5
        for register in (own, other, "ERRORS"):
            mask = ERR_OUT_SAT if register == "ERRORS" else 0xFFFFFFFF
            shown = []
            for setup in range(-1, 6):
                await clear_all(env)
                entry = await loud_beats(env, loud, 1)
                request = await env.apb(False, regs.offset(register), access=entry + LATENCY + setup + 1)
                shown.append(bool((request.rdata or 0) & mask))
                await quiet(env, entry)
            want = [register != other and setup > counted for setup in range(-1, 6)]
            if shown != want:
                env.fail(f"{register} shows an output saturation of {own} at setup offsets "
                         f"{[k for k, s in zip(range(-1, 6), shown) if s]}, expected from {counted + 1}")

        # a clear or a write of 1 to ERRORS at t + 1, t + 2 and t + 3
        for offset in (1, 2, 3):
            for target in ("CTRL", "ERRORS"):
                await clear_all(env)
                entry = await loud_beats(env, loud, 1)
                data = 1 if target == "CTRL" else ERR_OUT_SAT
                await env.write(regs.offset(target), data, access=entry + LATENCY + offset)
                for register in (own, other, "ERRORS"):
                    await env.read_reg(register)
                await quiet(env, entry)
                values = {register: await env.read_reg(register) for register in (own, other, "ERRORS")}

                # a clear wins over a count in its cycle, and a flag's event over a write of 1
                want = {
                    own: single if target == "ERRORS" or offset < counted else 0,
                    other: 0,
                    "ERRORS": ERR_OUT_SAT if target == "CTRL" or offset <= counted else 0,
                }
                if values != want:
                    env.fail(f"{target} write at output cycle +{offset} of {own}: read {values}, expected {want}")

        # two beats one cycle apart with a clear at t + 2 of the first and an ERRORS write at t + 4
        await clear_all(env)
        entry = await loud_beats(env, loud, 2)
        await env.write(regs.offset("CTRL"), 1, access=entry + LATENCY + counted)
        await env.write(regs.offset("ERRORS"), ERR_OUT_SAT, access=entry + LATENCY + counted + 2)
        await env.settle()
        values = {register: await env.read_reg(register) for register in (own, other, "ERRORS")}
        want = {own: single, other: 0, "ERRORS": 0}
        if values != want:
            env.fail(f"clear between two saturated beats of {own}: read {values}, expected {want}")

    # accumulator saturation of one update from taps at full scale
    await env.commit(FREEZE=0, MU_CMA=0, ERRSH_CMA=4)
    await env.load_taps(np.where(rng.random(120) < 0.5, ACC_MAX, -ACC_MAX))
    source = stream("qam16", 1, env.lanes, seed=443, esn0_db=22.0, level=44.0, dgd=0.5)
    counted = CONFIG.acc_sat_delay - TAP_WRITE - 1
    sent = [0, env.twin.acc_sat_updates]

    async def saturating_beat():
        await clear_all(env)
        await env.tap_command(CMD_LOAD)
        sent[0] += 1
        return await one_beat(env, source)

    # reads set up from landing cycle - 1 to + 5
    for register, mask in (("ACC_SAT_COUNT", 0xFFFFFFFF), ("ERRORS", ERR_ACC_SAT)):
        shown = []
        for setup in range(-1, 6):
            entry = await saturating_beat()
            request = await env.apb(False, regs.offset(register), access=entry + TAP_WRITE + setup + 1)
            shown.append(bool((request.rdata or 0) & mask))
            await quiet(env, entry)
        want = [setup > counted for setup in range(-1, 6)]
        if shown != want:
            env.fail(f"{register} shows an accumulator saturation at setup offsets "
                     f"{[k for k, s in zip(range(-1, 6), shown) if s]} from the landing cycle, "
                     f"expected from {counted + 1}")

    # a clear or a write of 1 to ERRORS at landing + 0, + 1 and + 2
    for offset in (0, 1, 2):
        for target in ("CTRL", "ERRORS"):
            entry = await saturating_beat()
            data = 1 if target == "CTRL" else ERR_ACC_SAT
            await env.write(regs.offset(target), data, access=entry + TAP_WRITE + offset)
            await env.read_reg("ACC_SAT_COUNT")
            await env.read_reg("ERRORS")
            await quiet(env, entry)
            values = {"ACC_SAT_COUNT": await env.read_reg("ACC_SAT_COUNT"),
                      "ERRORS": (await env.read_reg("ERRORS") or 0) & ERR_ACC_SAT}

            # a clear wins over a count in its cycle, and a flag's event over a write of 1
            want = {
                "ACC_SAT_COUNT": 1 if target == "ERRORS" or offset < counted else 0,
                "ERRORS": ERR_ACC_SAT if target == "CTRL" or offset <= counted else 0,
            }
            if values != want:
                env.fail(f"{target} write at landing cycle +{offset}: read {values}, expected {want}")
    if env.twin.acc_sat_updates - sent[1] != sent[0]:
        env.fail(f"{env.twin.acc_sat_updates - sent[1]} of {sent[0]} beats saturated an accumulator in the model")
    env.check()
