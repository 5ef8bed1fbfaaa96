import cocotb

from nc_top_env import COMMIT_LEAD, POLS, channel, config_for
from test_commit import PMAP_K, settle, setup


@cocotb.test()
async def test_commit_at_switch_beat(dut):
    """A request in the access cycle that takes the switch beat is refused as busy, and the next one is accepted."""
    env, model, bus = await setup(dut)
    regs = env.regs
    lanes = env.lanes
    switch = 10
    streams = {pol: channel("qam16", 40, lanes, 18.0, 2e-4, seed=801 + n) for n, pol in enumerate(POLS)}
    env.watchdog(4000)

    await bus.stage(config_for("qam16", win_n=7))
    assert await bus.commit(switch), "target commit refused"
    await bus.stage(config_for("qam16", metric="pmap", k=PMAP_K, win_n=3))
    for pol in POLS:
        env.send(pol, streams[pol].sym_i[: switch - 1], streams[pol].sym_q[: switch - 1])
    await env.wait_idle()

    # beat S - 1 enters with the setup phase and beat S with the access phase
    for pol in POLS:
        env.send(pol, streams[pol].sym_i[switch - 1 : switch + 6], streams[pol].sym_q[switch - 1 : switch + 6])
    request = await bus.write(regs.offset("COMMIT"), regs.pack("COMMIT", go=1, immediate=1))
    access = bus.access_edge(request)
    entered = {pol: env.pols[pol].segment.in_cycle[switch] for pol in POLS}
    assert all(edge == access for edge in entered.values()), (
        f"access cycle ends at {access}, beat {switch} entered at {entered}"
    )
    assert request.slverr, "request in the cycle of the switch beat accepted"
    await bus.check_read(regs.offset("ERRORS"), model.errors_word, "ERRORS after the refusal")

    await bus.wait_free()
    assert await bus.commit(), "immediate commit refused after the switch"
    await env.wait_cycles(COMMIT_LEAD + 2)
    for pol in POLS:
        env.send(pol, streams[pol].sym_i[switch + 6 : switch + 16], streams[pol].sym_q[switch + 6 : switch + 16])
    await env.drain()
    settle(env, model)
    assert [epoch.start for epoch in model.epochs[1:]] == [{pol: switch for pol in POLS}, {pol: switch + 6 for pol in POLS}]
    assert not env.errors, env.errors[0]


@cocotb.test()
async def test_immediate_commit_y_ahead(dut):
    """An immediate commit while Y is ahead switches both polarizations at the beat count of Y."""
    env, model, bus = await setup(dut)
    lanes = env.lanes
    ahead = {"x": 5, "y": 12}
    streams = {pol: channel("qam16", 40, lanes, 18.0, 2e-4, seed=811 + n) for n, pol in enumerate(POLS)}
    env.watchdog(4000)

    for pol in POLS:
        env.send(pol, streams[pol].sym_i[: ahead[pol]], streams[pol].sym_q[: ahead[pol]])
    await env.wait_idle()
    await bus.stage(config_for("qam16", metric="pmap", k=PMAP_K, win_n=4))
    assert await bus.commit(), "immediate commit refused"
    await env.wait_cycles(COMMIT_LEAD + 2)
    for pol in POLS:
        env.send(pol, streams[pol].sym_i[ahead[pol] : 24], streams[pol].sym_q[ahead[pol] : 24])
    await env.drain()
    settle(env, model)
    assert model.epochs[1].start == {pol: ahead["y"] for pol in POLS}, f"switched at {model.epochs[1].start}"
    assert not env.errors, env.errors[0]
