import numpy as np

import cocotb

from eq_top_env import COMMIT_HOLD, MODE_CMA, MODE_DD, MODE_RDE, EqEnv, stream, valid_pattern
from eqmodel.fixed import EqConfig

FREQ_WRITE = EqConfig().freq_write

# cycles between commits
SEGMENT = {128: 60, 8: 240}

# mode changes
SCHEDULE = (
    {"MODE": MODE_RDE, "MU_RDE": 5},
    {"MODE": MODE_DD, "MU_DD": 7, "CAR_N": 3},
    {"MODE": MODE_CMA, "MU_CMA": 4},
    {"MODE": MODE_DD, "MU_DD": 9, "FREEZE": 0, "LEAK": 10},
    {"MODE": MODE_RDE, "MU_RDE": 6, "ERRSH_RDE": 11},
)


async def run_schedule(env, source, valid, schedule, segment):
    env.send_stream(source, valid=valid)
    banks = []
    for fields in schedule:
        await env.wait_cycles(segment)
        request = await env.commit(**fields)
        banks.append(request.access_cycle)
        status = await env.read_reg("STATUS")
        if env.regs.unpack("STATUS", status, "ACTIVE_BANK") != (len(banks) + 1) % 2:
            env.fail(f"STATUS reads {status:#x} after commit {len(banks)}")
    await env.settle()
    count = await env.read_reg("COMMIT_COUNT")
    return banks, count


@cocotb.test()
async def test_mode_changes_full_rate(dut):
    """CMA, RDE, DD and back under a full-rate stream, each mode with its step size in the same commit."""
    env = EqEnv(dut)
    await env.start()
    segment = SEGMENT[env.lanes]
    n_beats = segment * (len(SCHEDULE) + 1) + 20
    source = stream("qam16", n_beats, env.lanes, seed=111, esn0_db=24.0, level=44.0, dgd=0.25,
                    jones_in=np.eye(2), jones_out=np.eye(2), freq=200e6)
    env.watchdog(n_beats + 3000)
    await env.commit(MU_CMA=5, FAVG=8)
    banks, count = await run_schedule(env, source, None, SCHEDULE, segment)
    if count != len(SCHEDULE) + 1:
        env.fail(f"COMMIT_COUNT reads {count}, {len(SCHEDULE) + 1} commits were made")
    if min(np.diff(banks)) < COMMIT_HOLD:
        env.fail("two commits closer than the hold interval")
    env.check()


@cocotb.test()
async def test_mode_changes_with_gaps(dut):
    """The same mode changes under random gaps, with every commit landing between beats or on one."""
    env = EqEnv(dut)
    await env.start()
    rng = np.random.default_rng(121)
    segment = SEGMENT[env.lanes]
    n_beats = segment * (len(SCHEDULE) + 1) // 2 + 20
    source = stream("qam16", n_beats, env.lanes, seed=122, esn0_db=24.0, level=44.0, dgd=0.25, freq=100e6)
    valid = valid_pattern(n_beats, rng, p_valid=0.5, max_gap=5)
    env.watchdog(len(valid) + 3000)
    await env.commit(MU_CMA=5)
    await run_schedule(env, source, valid, SCHEDULE, segment)
    env.check()


@cocotb.test()
async def test_frequency_hold_and_write(dut):
    """DD with the estimate held and written by software, then a write in the cycle of an update."""
    env = EqEnv(dut)
    await env.start()
    n_beats = 200
    source = stream("qam16", n_beats, env.lanes, seed=131, esn0_db=26.0, level=44.0,
                    jones_in=np.eye(2), jones_out=np.eye(2), freq=200e6)
    env.watchdog(n_beats + 3000)
    await env.commit(MODE=MODE_DD, FAVG=6)
    start = env.cycle
    env.send_stream(source)

    # software estimate, 853 counts for 200 MHz
    await env.wait_cycles(50)
    await env.commit(FHOLD=1)

    # beats that entered before the commit still write F until FREQ_WRITE cycles after their entry
    await env.wait_cycles(FREQ_WRITE + 2)
    await env.write_reg("FREQ_X", 853)
    await env.write_reg("FREQ_Y", 0xFFFFFCAB)
    await env.wait_cycles(40)
    for register, want in (("FREQ_X", 853), ("FREQ_Y", 0xFFFFFCAB)):
        value = await env.read_reg(register)
        if value != want:
            env.fail(f"{register} reads {value:#x} under FHOLD, {want:#x} was written")

    # write meeting an update
    hold_off = await env.commit(FHOLD=0)
    entry = hold_off.access_cycle + 10
    await env.write_reg("FREQ_X", 0x0100, access=entry + FREQ_WRITE - 1)
    await env.settle()
    if env.entry_cycles[-1] - start != n_beats - 1:
        env.fail("the stream did not run at full rate")
    env.check()


# random traffic
RANDOM_BEATS = {128: 300, 8: 2500}
RANDOM_FIELDS = {
    "MODE": (MODE_CMA, MODE_RDE, MODE_DD),
    "FREEZE": (0, 0, 0, 1),
    "CAR_N": tuple(range(8)),
    "MU_CMA": tuple(range(3, 11)),
    "MU_RDE": tuple(range(3, 11)),
    "MU_DD": tuple(range(5, 12)),
    "LEAK": (0, 0, 9, 14),
    "ERRSH_CMA": (11, 12, 13),
    "FAVG": (2, 4, 6, 8),
    "FHOLD": (0, 0, 0, 1),
    "THR": (0, 1024, 1024, 200000),
}


@cocotb.test()
async def test_random_settings_and_commands(dut):
    """Random commits, tap commands, reads and writes under a gapped stream, refusals predicted by the hold."""
    env = EqEnv(dut)
    await env.start()
    rng = np.random.default_rng(141)
    n_beats = RANDOM_BEATS[env.lanes]
    source = stream("qam16", n_beats, env.lanes, seed=142, esn0_db=22.0, level=44.0, dgd=0.5, freq=150e6)
    valid = valid_pattern(n_beats, rng, p_valid=0.85, max_gap=4)
    env.watchdog(2 * len(valid) + 4000)
    env.send_stream(source, valid=valid)
    regs = env.regs
    last_commit = None
    accepted = refused = 0
    readable = ("STATUS", "BEAT_COUNT", "COMMIT_COUNT", "REFUSE_COUNT", "FREQ_X", "FREQ_Y", "MODE", "MU")

    while not env.idle():
        await env.wait_cycles(int(rng.integers(1, 30)))
        action = rng.random()
        if action < 0.35:
            fields = {name: int(rng.choice(values)) for name, values in RANDOM_FIELDS.items() if rng.random() < 0.4}
            await env.stage(**fields)
            access = env.cycle + 1
            late = last_commit is not None and access < last_commit + COMMIT_HOLD
            request = await env.write(regs.offset("COMMIT"), 1, expect_error=late, access=access)
            if late:
                refused += 1
            else:
                accepted += 1
                last_commit = request.access_cycle
        elif action < 0.6:
            await env.tap_command(int(rng.integers(1, 5)))
        elif action < 0.7:
            await env.write_reg(("FREQ_X", "FREQ_Y")[int(rng.integers(0, 2))], int(rng.integers(-1200, 1200)) & 0xFFFF)
        elif action < 0.75:
            await env.write(regs.offset("TAP_STAGE", int(rng.integers(0, 120))), int(rng.integers(0, 1 << 24)))
        else:
            await env.read_reg(readable[int(rng.integers(0, len(readable)))])
    await env.settle()
    for register, want in (("COMMIT_COUNT", accepted), ("REFUSE_COUNT", refused)):
        value = await env.read_reg(register)
        if value != want:
            env.fail(f"{register} reads {value}, {want} expected")
    env.log.info(f"{accepted} commits accepted, {refused} refused")
    env.check()
