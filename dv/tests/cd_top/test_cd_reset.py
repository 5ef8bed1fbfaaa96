import numpy as np

import cocotb

from cd_top_env import COUNTER_REGISTERS, CdEnv, check_delay, coef_words, delay_set, valid_pattern
from cdmodel import channel
from test_cd_commit import TOLERANCE, perturbed_set
from test_cd_stream import LEVEL

START_BEATS = 24
RESET_BEATS = 50

# first transfer after reset
FIRST_ACCESSES = ("status", "commit", "coefficient", "errors", "clear", "count")


@cocotb.test()
async def test_start_state(dut):
    """From the simulator's start state, reset leaves known outputs, reset registers and a bit-exact stream."""
    env = CdEnv(dut)
    await env.start(reset_cycles=2)
    env.watchdog(4000)
    for register in ("STATUS", "ERRORS") + COUNTER_REGISTERS:
        value = await env.read_reg(register)
        if value != 0:
            env.fail(f"{register} reads {value:#x} after reset from a random state")
    reset_words = coef_words(delay_set(env.config, 256))
    for index in (0, 1, 2, 3, env.fft_n // 2 + 1, env.fft_n - 1):
        value = await env.read(env.regs.coef(index))
        if value != reset_words[index]:
            env.fail(f"COEF[{index}] reads {value:#x} after reset from a random state")

    rng = np.random.default_rng(101)
    source = channel.make_stream("qam16", START_BEATS, env.lanes, dispersion=500.0 * env.lanes / 128,
                                 esn0_db=20.0, level=LEVEL, seed=102)
    env.send_complex(source.x, source.y, valid=valid_pattern(START_BEATS, rng, 0.7, 4))
    await env.stage(perturbed_set(env, delay_set(env.config, 256), rng))
    await env.commit()
    await env.drain()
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
    if kind == "coefficient":
        return env.apb_request(True, regs.coef(5), 0x01230077)
    if kind == "errors":
        return env.apb_request(False, regs.offset("ERRORS"))
    if kind == "clear":
        return env.apb_request(True, regs.offset("CTRL"), 1)
    return env.apb_request(False, regs.offset("BEAT_COUNT"))


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset alone under traffic and a hold, with a transfer and a beat in the first cycle after it."""
    env = CdEnv(dut)
    await env.start()
    rng = np.random.default_rng(111)
    source = channel.make_stream("qam16", RESET_BEATS, env.lanes, dispersion=800.0 * env.lanes / 128,
                                 esn0_db=20.0, level=LEVEL, seed=112)
    env.watchdog(len(FIRST_ACCESSES) * (RESET_BEATS + 300) + 4000)

    for round_index, kind in enumerate(FIRST_ACCESSES):
        hold = round_index % 2 == 0
        await env.stage(perturbed_set(env, delay_set(env.config, 256), rng, count=4))
        first = await env.commit()
        env.send_complex(source.x, source.y, valid=valid_pattern(RESET_BEATS, rng, 0.8 if round_index % 2 else 1.0, 3))

        # reset mid-stream, in some rounds inside a hold
        await env.wait_cycles(int(rng.integers(env.latency // 2, env.latency + 10)))
        if round_index % 3 == 0:
            await env.commit(access=max(env.cycle + 2, first.access_cycle + env.hold))
        if hold:
            env.send_complex(source.x[:3], source.y[:3])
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
        await env.drain()

        values = await env.read_counters()
        if values["COMMIT_COUNT"] != int(kind == "commit"):
            env.fail(f"{kind}: COMMIT_COUNT reads {values['COMMIT_COUNT']} after reset")
        if values["REFUSE_COUNT"] != 0:
            env.fail(f"{kind}: REFUSE_COUNT reads {values['REFUSE_COUNT']} after reset")
        env.log.info(f"{kind}: BEAT_COUNT {values['BEAT_COUNT']} after reset, beats held over reset {hold}")
        await env.reset()
    env.check()


@cocotb.test()
async def test_beat_in_first_cycle(dut):
    """A beat in the first cycle after reset sees a zero history and leaves through the reset delay."""
    env = CdEnv(dut, keep_outputs=True)
    await env.start()
    rng = np.random.default_rng(121)
    n_beats = 4
    env.watchdog(1000)
    parts = [rng.integers(-200, 200, (n_beats, env.samples)) for _ in range(4)]

    # traffic and a commit before the reset leave nothing behind it
    env.send(parts)
    await env.stage(perturbed_set(env, delay_set(env.config, 256), rng, count=4))
    await env.commit()
    env.hold_in_reset = True
    env.send(parts)
    await env.reset(2)
    await env.drain()
    env.check()
    if env.entry_cycles[-n_beats] != 0:
        env.fail(f"the first beat after reset entered in cycle {env.entry_cycles[-n_beats]}")
    out = env.output_array()[-n_beats:]
    if [int(e) for e in env.out_epochs[-n_beats:]] != [0] * n_beats:
        env.fail(f"beats after reset carry epochs {env.out_epochs[-n_beats:]}")
    sent = [part[0] + 1j * part[1] for part in (parts[:2], parts[2:])]
    for pol in range(2):
        got = out[:, 2 * pol] + 1j * out[:, 2 * pol + 1]
        check_delay(env, sent[pol].reshape(n_beats, env.samples), got, [1.0] * n_beats, TOLERANCE, "xy"[pol])
    assert not env.errors, env.errors[0]


@cocotb.test()
async def test_setup_in_reset(dut):
    """A transfer set up in the last cycle of reset takes one wait state and acts once, in cycle 1."""
    env = CdEnv(dut)
    await env.start()
    rng = np.random.default_rng(131)
    env.watchdog(2000)
    parts = [rng.integers(-100, 100, (4, env.samples)) for _ in range(4)]
    for kind in ("commit", "coefficient", "status", "clear"):
        env.send(parts, valid=valid_pattern(4, rng, 0.5, 2))
        env.setup_in_reset = True
        env.reset_begin(2)
        request = first_access(env, kind)
        await env.reset_done.wait()
        env.setup_in_reset = False
        await request.done.wait()
        if request.access_cycle != 1 or request.slverr:
            env.fail(f"{kind}: a transfer set up in reset ended in cycle {request.access_cycle} with PSLVERR "
                     f"{request.slverr}, expected cycle 1 without error")
        env.send(parts)
        await env.drain()
        values = await env.read_counters()
        if values["COMMIT_COUNT"] != int(kind == "commit"):
            env.fail(f"{kind}: COMMIT_COUNT reads {values['COMMIT_COUNT']}")
    env.check()


@cocotb.test()
async def test_access_as_reset_begins(dut):
    """An access phase in the cycle in which reset goes low completes normally, and its write has no effect."""
    env = CdEnv(dut)
    await env.start()
    rng = np.random.default_rng(141)
    env.watchdog(3000)
    regs = env.regs
    transfers = ((True, regs.offset("COMMIT"), 1), (True, regs.coef(2), 0x00770123), (False, regs.offset("ID"), 0),
                 (False, regs.coef(1), 0), (True, regs.offset("ID"), 5), (False, 0x00C, 0))
    for write, addr, data in transfers:
        await env.write(regs.coef(2), 0x00110022)
        env.send([rng.integers(-100, 100, (6, env.samples)) for _ in range(4)])
        access = env.cycle + 4
        request = env.apb_request(write, addr, data, access=access)
        await env.wait_until(access)
        env.reset_begin(2)
        await request.done.wait()
        if request.aborted or request.access_cycle != access:
            env.fail(f"{addr:#05x}: the access in the first cycle of reset ended in cycle {request.access_cycle}")
        await env.reset_done.wait()
        values = await env.read_counters()
        coefficient = await env.read(regs.coef(2))
        if values["COMMIT_COUNT"] or coefficient != coef_words(delay_set(env.config, 256))[2]:
            env.fail(f"{addr:#05x}: COMMIT_COUNT {values['COMMIT_COUNT']} and COEF[2] {coefficient:#x} after reset")
    await env.drain()
    env.check()
