import os

import numpy as np

import cocotb

from nc_top_env import COMMIT_LEAD, POLS, valid_pattern
from ncmodel import config as nc_config
from test_commit import settle, setup

# commits of the configuration sweep and steps of the control stress; the runs file may lower them
WILD_COMMITS = int(os.environ.get("NC_REVIEW_COMMITS", "12"))
STRESS_STEPS = int(os.environ.get("NC_REVIEW_STEPS", "300"))


def wild_config(rng):
    """A bank with every staging field drawn over its whole register range."""
    cfg = nc_config.Config()
    cfg.fmt = int(rng.integers(0, 4))
    cfg.metric = int(rng.integers(0, 2))
    cfg.win_n = int(rng.integers(0, 16))
    cfg.metric_shift = int(rng.integers(0, 8))
    cfg.slip_thr = int(rng.integers(0, 32))
    cfg.level = int(rng.choice([0, 1, 1023, int(rng.integers(0, 1024)), int(rng.integers(20, 200))]))
    cfg.fot_en = int(rng.integers(0, 2))
    cfg.fot_hold = int(rng.random() < 0.2)
    cfg.fot_clear = int(rng.random() < 0.2)
    cfg.fot_kp = int(rng.integers(0, 8))
    cfg.fot_ki = int(rng.integers(0, 8))
    thresholds = rng.integers(0, 1024, 31)
    if rng.random() < 0.5:
        thresholds = np.sort(thresholds)
    cfg.thr = [int(value) for value in thresholds]
    cfg.radius = [int(value) for value in rng.integers(0, 1024, 32)]
    cfg.pwl_bp = [int(value) for value in np.sort(rng.integers(0, 1 << 20, 8))]
    cfg.pwl_slope = [int(value) for value in rng.integers(-(1 << 15), 1 << 15, 8)]
    cfg.pwl_icpt = [int(value) for value in rng.integers(0, 1 << 14, 8)]
    return cfg


def random_beats(rng, count, lanes, zero_fraction=0.1):
    sym_i = rng.integers(-256, 256, (count, lanes))
    sym_q = rng.integers(-256, 256, (count, lanes))
    zero = rng.random((count, lanes)) < zero_fraction
    sym_i[zero] = 0
    sym_q[zero] = 0
    return sym_i, sym_q


@cocotb.test()
async def test_wild_configs(dut):
    """Banks with every field over its full range, all formats, zero and saturated symbols, gaps."""
    env, model, bus = await setup(dut)
    rng = np.random.default_rng(901)
    lanes = env.lanes
    env.watchdog(WILD_COMMITS * 800 + 4000)

    for _ in range(WILD_COMMITS):
        await bus.stage(wild_config(rng))
        await bus.wait_free()
        assert await bus.commit(), "immediate commit refused with the commit state free"
        count = int(rng.integers(5, 40))
        for pol in POLS:
            sym_i, sym_q = random_beats(rng, count, lanes)
            sym_i[0, 0], sym_q[0, 0] = -256, -256
            env.send(pol, sym_i, sym_q, valid_pattern(count, rng, p_valid=0.7, max_gap=5))
        await env.wait_idle()

    for pol in POLS:
        sym_i, sym_q = random_beats(rng, 4, lanes)
        env.send(pol, sym_i, sym_q)
    await env.drain()
    settle(env, model)
    assert len(model.epochs) == WILD_COMMITS + 1
    assert not env.errors, env.errors[0]


@cocotb.test()
async def test_control_stress(dut):
    """Independent traffic with long pauses, commits near the late limit, register traffic and short resets."""
    env, model, bus = await setup(dut)
    regs = env.regs
    rng = np.random.default_rng(902)
    lanes = env.lanes
    env.watchdog(STRESS_STEPS * 120 + 8000)
    running = [True]

    async def traffic(pol):
        while running[0]:
            queue = env.pols[pol].queue
            if len(queue) < 4:
                if rng.random() < 0.03:
                    queue.extend([None] * int(rng.integers(30, 300)))
                else:
                    count = int(rng.integers(1, 6))
                    sym_i, sym_q = random_beats(rng, count, lanes)
                    p_valid = float(rng.choice([1.0, 0.9, 0.5]))
                    env.send(pol, sym_i, sym_q, valid_pattern(count, rng, p_valid=p_valid, max_gap=3))
            await env.wait_cycles(1)

    for pol in POLS:
        cocotb.start_soon(traffic(pol))

    for _ in range(STRESS_STEPS):
        choice = rng.random()
        if choice < 0.15:
            await bus.stage(wild_config(rng))
        elif choice < 0.45:
            if rng.random() < 0.5:
                await bus.commit()
            else:
                ahead = max(env.pols[pol].beat_count for pol in POLS)
                await bus.commit(ahead + int(rng.integers(-2, 12)))
        elif choice < 0.55:
            await bus.check_read(regs.offset("STATUS"), model.status_word, "STATUS")
        elif choice < 0.62:
            await bus.check_read(regs.offset("ERRORS"), model.errors_word, "ERRORS")
        elif choice < 0.68:
            await bus.check_read(regs.offset("REFUSE_COUNT"), model.refuse_count, "REFUSE_COUNT")
        elif choice < 0.74:
            await bus.check_read(regs.offset("MISMATCH_COUNT"), model.mismatch_count, "MISMATCH_COUNT")
        elif choice < 0.80:
            pol = str(rng.choice(POLS))
            request = await bus.read_request(regs.offset(f"BEAT_COUNT_{pol.upper()}"))
            want = model.count_at(pol, request.setup_edge - 1)
            if request.rdata != want:
                env.fail(f"BEAT_COUNT_{pol.upper()} reads {request.rdata}, {want} beats before the setup cycle")
        elif choice < 0.84:
            await bus.write(regs.offset("ERRORS"), int(rng.integers(0, 8)), strb=int(rng.integers(0, 16)))
        elif choice < 0.87:
            await bus.write(regs.offset("CTRL"), 1, strb=int(rng.integers(0, 16)))
        elif choice < 0.90:
            word = int(rng.integers(0, 1 << 32))
            await bus.write(regs.offset("COMMIT_TARGET"), word, strb=int(rng.integers(0, 16)))
        elif choice < 0.92:
            await env.reset(int(rng.integers(1, 4)))
            model.after_reset()
        else:
            await env.wait_cycles(int(rng.integers(1, 40)))

    running[0] = False
    await env.wait_cycles(2)
    await env.wait_cycles(COMMIT_LEAD + 2)

    # enough beats for every polarization to pass the last beat S
    start = model.start_of(model.active)
    for pol in POLS:
        extra = max(0, start[pol] - env.pols[pol].beat_count) + env.hold + 1
        sym_i, sym_q = random_beats(rng, extra, lanes)
        env.send(pol, sym_i, sym_q)
    await env.drain()
    settle(env, model)
    accepted = len(model.epochs) - 1
    env.log.info(f"{len(model.attempts)} commit requests, {accepted} accepted since the last reset")
    assert not env.errors, env.errors[0]
