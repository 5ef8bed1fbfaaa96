from dataclasses import dataclass

import numpy as np

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from nc_top_env import COMMIT_LEAD, POLS, TopEnv, channel, nc_config, scaled, valid_pattern
from test_commit import counts, setup, start_traffic, stop_traffic, wait_switch

RESET_BEATS = 40

# reset offsets from the access cycle of a commit, and the access set up in the first cycle after reset
WINDOW_OFFSETS = range(0, 9)
FIRST_ACCESSES = ("status", "stage", "commit", "target")


@dataclass
class Access:
    kind: str
    write: bool
    addr: int
    data: int = 0


def window_config(rng):
    """A bank that differs from the reset bank in a few registers, so that staging stays short."""
    cfg = nc_config.Config.default()
    cfg.metric = int(rng.integers(0, 2))
    cfg.win_n = int(rng.choice([1, 2, 3, 8, 11, 15]))
    cfg.metric_shift = int(rng.choice([3, 5]))
    cfg.slip_thr = int(rng.integers(6, 17))
    cfg.level = 96 + int(rng.integers(-3, 4))
    cfg.radius[1] += int(rng.choice([-4, -3, -2, 2, 3, 4]))
    cfg.fot_kp = int(rng.integers(0, 4))
    cfg.fot_ki = int(rng.integers(0, 4))
    return cfg


def first_access(env, model, kind, upcoming):
    regs = env.regs
    if kind == "status":
        return Access(kind, False, regs.offset("STATUS"))
    if kind == "target":
        return Access(kind, False, regs.offset("COMMIT_TARGET"))
    if kind == "stage":
        offset = regs.offset("CFG")
        return Access(kind, True, offset, model.staging.words_of(upcoming)[offset])
    return Access(kind, True, regs.offset("COMMIT"), regs.pack("COMMIT", go=1, immediate=1))


async def mid_cycle(env):
    """Wait for the middle of the next cycle and return the edge that ends it.

    The harness picks up a reset or an APB request queued now in the cycle
    after this one.
    """
    await FallingEdge(env.dut.i_clk)
    await ReadOnly()
    return env.cycle + 1


async def reset_in_window(env, model, bus, form, offset, reset_cycles, access):
    """Accept a commit, assert reset offset cycles after its access cycle, then make one access.

    The access is set up in the first cycle after reset. Returns the state
    that the commit had reached when reset was first sampled.
    """
    regs = env.regs
    edge = await mid_cycle(env)
    if form == "target":
        # four edges pass before the access cycle, each of which can take a beat
        target = max(counts(env).values()) + 4 + COMMIT_LEAD
        accept = edge + 4
    else:
        accept = edge + 2

    async def requests():
        if form == "target":
            await bus.write(regs.offset("COMMIT_TARGET"), target)
        word = regs.pack("COMMIT", go=1, immediate=int(form == "immediate"))
        return await bus.write(regs.offset("COMMIT"), word)

    commit = cocotb.start_soon(requests())
    reset_edge = accept + offset
    while edge < reset_edge - 1:
        edge = await mid_cycle(env)
    env.reset_begin(reset_cycles)
    after = cocotb.start_soon(env.apb(access.write, access.addr, access.data, after_reset=True))
    request = await commit
    await env.reset_done.wait()

    label = f"{form} commit with reset {offset} cycles after it"
    done = request.setup_edge + request.cycles
    first_reset = env.release_edge - reset_cycles
    assert done == accept and first_reset == reset_edge, (
        f"{label}: access cycle ended at {done}, expected {accept}, reset first sampled at {first_reset}, "
        f"expected {reset_edge}"
    )
    assert not request.slverr, f"{label}: refused"
    epoch = model.epochs[-1]
    taken = {pol: len(env.pols[pol].segments[-2].sym_i) for pol in POLS}
    discarded = model.after_reset()
    if epoch in discarded:
        state = "discarded"
    elif any(taken[pol] > epoch.start[pol] for pol in POLS):
        state = "switched"
    else:
        state = "pending"
    env.log.info(f"{label}: {state} at the reset, {taken} beats taken, {reset_cycles} reset cycles")

    # first access after reset
    after_request = await after
    after_edge = after_request.setup_edge + after_request.cycles
    for pol in POLS:
        entered = env.pols[pol].segment.in_cycle
        assert entered and entered[0] == env.release_edge, f"{label}: pol {pol} took no beat right after reset"
    if after_request.setup_edge != env.release_edge or after_request.cycles != 1:
        env.fail(
            f"{label}: {access.kind} access set up at {after_request.setup_edge} with {after_request.cycles} "
            f"access cycles, reset released at {env.release_edge}"
        )
    if access.kind == "commit":
        model.request_commit(after_request, after_edge)
        return state
    if after_request.slverr:
        env.fail(f"{label}: {access.kind} access after reset ended with PSLVERR")
    if access.kind == "stage":
        model.record_write(after_request, after_edge)
    elif access.kind == "status":
        want = model.status_word(after_request.setup_edge)
        if after_request.rdata != want:
            env.fail(f"{label}: STATUS reads {after_request.rdata:#010x} after reset, expected {want:#010x}")
    elif after_request.rdata != model.target_word:
        env.fail(f"{label}: COMMIT_TARGET reads {after_request.rdata:#010x} after reset, expected 0")
    return state


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset under traffic, a beat and an APB read in the first cycle after it, then defaults and one new field."""
    env = TopEnv(dut)
    await env.start()
    n_beats = scaled(RESET_BEATS)
    env.watchdog(8 * n_beats + 3000)
    rng = np.random.default_rng(80)
    first_part = n_beats // 2
    streams = {}
    for number, pol in enumerate(POLS):
        streams[pol] = channel("qam16", n_beats, env.lanes, snr_db=18.0, dvts=2e-4, seed=81 + number, freq=0.001)
        head = slice(0, first_part)
        tail = slice(first_part, n_beats)
        env.send(pol, streams[pol].sym_i[head], streams[pol].sym_q[head], valid_pattern(first_part, rng, 0.8, 4))
        # full rate across the reset, so that a beat enters in the first cycle after it
        env.send(pol, streams[pol].sym_i[tail], streams[pol].sym_q[tail])

    while env.pols["x"].beat_count < first_part + 4 or env.pols["y"].beat_count < first_part + 4:
        await env.wait_cycles(1)
    env.reset_begin(3)
    id_read = cocotb.start_soon(env.apb(False, env.regs.offset("ID"), after_reset=True))
    await env.reset_done.wait()
    request = await id_read
    assert request.setup_edge == env.release_edge, (
        f"ID read set up at cycle {request.setup_edge}, reset released at {env.release_edge}"
    )
    assert request.cycles == 1, f"first access after reset took {request.cycles} access cycles"
    assert request.slverr == 0 and request.rdata == env.regs.value("NC_ID_VALUE"), (
        f"ID read after reset gave {request.rdata:#x} with PSLVERR {request.slverr}"
    )
    for pol in POLS:
        first = env.pols[pol].segment.in_cycle
        assert first and first[0] == env.release_edge, f"pol {pol}: no beat entered in the first cycle after reset"

    await env.drain()
    await env.check_counters()

    # staging copy after reset holds the reset bank, read at the ends of every array
    default = nc_config.Config.default()
    regs = env.regs
    sampled = [regs.offset(name) for name in ("CFG", "SLICER", "FOT")]
    for name, count in (("THR", "NC_THR_COUNT"), ("RADIUS", "NC_RADIUS_COUNT"), ("PWL_BP", "NC_PWL_COUNT"),
                        ("PWL_SLOPE", "NC_PWL_COUNT"), ("PWL_ICPT", "NC_PWL_COUNT")):
        last = regs.value(count) - 1
        sampled += [regs.offset(name, index) for index in sorted({0, 1, 2, 3, last})]
    expected = env.staging_words(default)
    for offset in sampled:
        word = expected[offset]
        seen = await env.read(offset)
        if seen != word:
            env.fail(f"staging register {offset:#05x} reads {seen:#x} after reset, reset value {word:#x}")

    # one field written, the rest committed from the reset values
    changed = default.copy()
    changed.win_n = 3
    cfg_word = regs.pack(
        "CFG",
        format=changed.fmt,
        metric=changed.metric,
        win_n=changed.win_n,
        metric_shift=changed.metric_shift,
        slip_thr=changed.slip_thr,
    )
    await env.write(regs.offset("CFG"), cfg_word)
    await env.commit_immediate(changed)
    for number, pol in enumerate(POLS):
        stream = channel("qam16", n_beats // 2, env.lanes, snr_db=18.0, dvts=2e-4, seed=85 + number)
        env.send(pol, stream.sym_i, stream.sym_q, valid_pattern(n_beats // 2, rng, 0.8, 4))
    await env.drain()
    await env.check_counters()
    env.check()


@cocotb.test()
async def test_reset_holds_ports(dut):
    """During reset PREADY stays low on a pending access, input beats are ignored and no output is valid."""
    env = TopEnv(dut)
    await env.start()
    n_beats = scaled(RESET_BEATS)
    env.watchdog(4 * n_beats + 2000)
    streams = {}
    for number, pol in enumerate(POLS):
        streams[pol] = channel("qam16", n_beats, env.lanes, snr_db=18.0, dvts=2e-4, seed=91 + number)
        env.send(pol, streams[pol].sym_i, streams[pol].sym_q)
    await env.wait_cycles(n_beats // 4)

    reset_cycles = 6
    env.reset_begin(reset_cycles)
    status = await env.apb(False, env.regs.offset("ID"))
    assert env.apb_pready_low_in_reset >= reset_cycles - 1, (
        f"PREADY low in {env.apb_pready_low_in_reset} of {reset_cycles} reset cycles of a pending access"
    )
    assert status.slverr == 0 and status.rdata == env.regs.value("NC_ID_VALUE"), "access held over reset failed"
    assert status.setup_edge < env.release_edge, "the access did not start during reset"

    await env.drain()
    await env.check_counters()
    env.check()
    for pol in POLS:
        taken = len(env.pols[pol].segment.sym_i) + len(env.pols[pol].segments[0].sym_i)
        assert taken < n_beats, f"pol {pol}: every beat was taken although some were sent during reset"


@cocotb.test()
async def test_reset_in_commit_window(dut):
    """Reset 0 to 8 cycles after an immediate or a target commit under traffic, then an access and a clean commit."""
    env, model, bus = await setup(dut)
    regs = env.regs
    rng = np.random.default_rng(700)
    cases = [(offset, form) for offset in WINDOW_OFFSETS for form in ("immediate", "target")]
    n_beats = len(cases) * 200 + 400
    streams = {
        pol: channel("qam16", n_beats, env.lanes, snr_db=18.0, dvts=2e-4, seed=701 + number)
        for number, pol in enumerate(POLS)
    }
    valids = {pol: np.ones(n_beats, dtype=bool) for pol in POLS}
    env.watchdog(n_beats + 4000)
    feeders = start_traffic(env, streams, valids)

    upcoming = window_config(rng)
    committed = False
    states = set()
    for number, (offset, form) in enumerate(cases):
        # the commit after reset, unless the first access was one
        if not committed:
            await bus.stage(upcoming)
            if number % 2:
                accepted = await bus.commit(max(counts(env).values()) + COMMIT_LEAD + 6)
            else:
                accepted = await bus.commit()
            assert accepted, f"case {number}: commit after reset refused"
        pol = POLS[number % 2]
        request = await bus.read_request(regs.offset(f"BEAT_COUNT_{pol.upper()}"))
        want = model.count_at(pol, request.setup_edge - 1)
        if request.rdata != want:
            env.fail(f"BEAT_COUNT_{pol.upper()} reads {request.rdata}, {want} beats since reset")
        await bus.check_read(regs.offset("ERRORS"), model.errors_word, "ERRORS after reset")
        await bus.check_read(regs.offset("REFUSE_COUNT"), model.refuse_count, "REFUSE_COUNT after reset")

        await bus.stage(window_config(rng))
        await bus.wait_free()
        await bus.check_read(regs.offset("STATUS"), model.status_word, "STATUS after the commit past reset")

        # at 8 lanes every other case commits once more, so that reset meets either bank active with its own
        # settings; at 128 lanes the extra drain would double the run time
        if env.lanes <= 8 and (offset + number) % 2:
            assert await bus.commit(), f"case {number}: second commit refused"
            await bus.stage(window_config(rng))
            await bus.wait_free()

        upcoming = window_config(rng)
        access = first_access(env, model, FIRST_ACCESSES[number % len(FIRST_ACCESSES)], upcoming)
        reset_cycles = 1 + number % 3
        state = await reset_in_window(env, model, bus, form, offset, reset_cycles, access)
        states.add((form, state))
        committed = access.kind == "commit"

    if not committed:
        await bus.stage(upcoming)
        assert await bus.commit(), "commit after the last reset refused"
    await wait_switch(env, model)
    await stop_traffic(env, feeders, 2 * env.hold + 2)
    model.finish()
    await env.check_counters()
    await bus.check_read(regs.offset("STATUS"), model.status_word, "STATUS at the end")
    env.check()
    missing = {(form, state) for form in ("immediate", "target") for state in ("discarded", "pending", "switched")}
    missing -= states
    assert not missing, f"reset never met these commit states: {sorted(missing)}"
