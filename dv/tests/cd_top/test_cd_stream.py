import numpy as np

import cocotb

from cd_top_env import CdEnv, valid_pattern
from cdmodel import channel, coef
from eqmodel.channel import PULSE_SPAN

# the overlap holds 2,400 ps/nm at 128 lanes, and a smaller frame takes a dispersion and taper scaled with it
DISPERSION = 2400.0
TAPER = 16
ESN0_DB = 22.0
LEVEL = 50.0

# beats before and after the commit, and the share of valid cycles while the coefficients are written
BEATS = {128: (300, 140), 8: (30, 1200)}
WRITE_VALID = 0.3


def scaled_dispersion(lanes):
    return DISPERSION * lanes / 128


def compensator(env, dispersion):
    taper = max(1, TAPER * env.lanes // 128)
    return coef.quantize(coef.response(dispersion, env.config, taper=taper), env.config)


@cocotb.test()
async def test_qam16_dispersion(dut):
    """16-QAM through the dispersion with ASE and random gaps, the set written and committed under traffic."""
    env = CdEnv(dut, keep_outputs=True)
    await env.start()
    rng = np.random.default_rng(7)
    before, after = BEATS[env.lanes]
    dispersion = scaled_dispersion(env.lanes)
    source = channel.make_stream("qam16", before + after, env.lanes, dispersion=dispersion, esn0_db=ESN0_DB,
                                 level=LEVEL, seed=8)
    env.log.info(f"{dispersion:.0f} ps/nm, {source.clipped} input components clipped to 9 bits")
    valid = np.concatenate([valid_pattern(before, rng, WRITE_VALID, 12), valid_pattern(after, rng, 0.8, 6)])
    env.watchdog(len(valid) + 2 * env.fft_n + 3000)
    env.send_complex(source.x, source.y, valid=valid, gap_noise=rng)

    # the set goes in while the first beats flow
    await env.stage(compensator(env, dispersion))
    request = await env.commit()
    switch = int(np.searchsorted(env.entry_cycles, request.access_cycle, side="right"))
    env.log.info(f"commit in cycle {request.access_cycle}, beat {switch} is the first under the new set")
    if switch >= before + after - after // 2:
        env.fail(f"the commit came after beat {switch}, too late for the receiver")
    await env.drain()
    values = await env.read_counters()
    env.log.info(", ".join(f"{name} {value:#x}" for name, value in values.items() if value))
    env.check()

    # receiver on the block's own output
    out_x, out_y = env.output_complex()
    skip = switch * env.lanes + 2 * PULSE_SPAN
    ber = channel.ber(out_x, out_y, source, env.config.ref_delay, skip=skip)
    uncompensated = channel.ber(source.x, source.y, source, 0, skip=skip)
    env.log.info(f"measured: use case 1, BER {ber:.2e} after the commit, {uncompensated:.2e} without the "
                 f"compensator, {(before + after) * env.lanes - skip} symbols per polarization")
    if ber != 0.0:
        env.fail(f"BER {ber:.2e} at Es/N0 {ESN0_DB} dB under the compensating set")
    if uncompensated < 1e-2:
        env.fail(f"the link without the compensator gives BER {uncompensated:.2e}, so the case is too easy")
    assert not env.errors, env.errors[0]
