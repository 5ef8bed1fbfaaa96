import cocotb
import numpy as np

from eq_err_env import BANK_LEAD, FREQ_WRITE, Harness, Source, random_bank, swap_bank, traffic
from eqmodel.regs import Bank

@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_every_mode_and_format(dut):
    """CMA, RDE and DD in every format with N = 0 and 7, both banks, at full rate"""
    harness = Harness(dut, 1)
    await harness.start()
    source = Source(harness.rng)
    rng = harness.rng
    tag = 0
    for mode in (0, 1, 2):
        for fmt in range(4):
            for car_n in ((0, 7) if mode == 2 else (5,)):
                bank = Bank(mode=mode, fmt=fmt, car_n=car_n, grid=(48, 40, 20, 10)[fmt],
                            errsh_cma=12, errsh_rde=12, errsh_dd=int(rng.choice([0, 2])))
                await swap_bank(harness, source, tag, bank)
                await traffic(harness, source, 30, tags=(0, 1), kinds=("qam", "qam", "uniform"))
                tag ^= 1
    await harness.drain()
    harness.finish()


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def test_random_settings_and_gaps(dut):
    """random banks, a tag per beat, gaps, corner values, F writes and monitor clears"""
    harness = Harness(dut, 2)
    await harness.start()
    source = Source(harness.rng)
    rng = harness.rng
    for round_index in range(30):
        tag = round_index % 2
        source.step = float(rng.uniform(-0.02, 0.02))
        await swap_bank(harness, source, tag, random_bank(rng), valid_prob=0.8,
                        kinds=("qam", "uniform", "corner"), freq_wr_prob=0.05)
        await traffic(harness, source, 60, valid_prob=float(rng.choice([1.0, 0.7, 0.3])),
                      kinds=("qam", "qam", "uniform", "corner"), freq_wr_prob=0.05,
                      clear_prob=0.02)
    await harness.drain()
    harness.finish()


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def test_frequency_ramp(dut):
    """DD with a blind estimate following an offset ramp, then F held and written"""
    harness = Harness(dut, 3)
    await harness.start()
    source = Source(harness.rng)
    for fmt in (1, 2):
        bank = Bank(mode=2, fmt=fmt, grid=(48, 40, 20, 10)[fmt], car_n=5, favg=3)
        await swap_bank(harness, source, 0, bank)
        await swap_bank(harness, source, 1, bank.with_(fhold=1))
        for index in range(200):
            source.step = 0.01 * np.sin(index / 40.0)
            await traffic(harness, source, 1, tags=(0,), kinds=("qam",))
        # held: writes stand until a beat of the other bank updates F again
        for index in range(60):
            write = 3 if index % 20 == 5 else 0
            await harness.step(source.beat(harness.banks[1], "qam"), 1, write,
                               int(source.step * 2 ** 18) & 0xFFFF)
        await traffic(harness, source, 30, tags=(0,))
    await harness.drain()
    harness.finish()


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_write_meets_update(dut):
    """an F write in the cycle in which a beat's update lands wins"""
    harness = Harness(dut, 4)
    await harness.start()
    source = Source(harness.rng)
    source.step = 0.005
    for offset in range(FREQ_WRITE - 2, FREQ_WRITE + 3):
        await harness.step(source.beat(harness.banks[0], "qam"), 0)
        for cycle in range(1, 30):
            write = 3 if cycle == offset else (1 if cycle == offset + 1 else 0)
            await harness.step(None, 0, write, 0x1234 + cycle)
    await harness.drain()
    harness.finish()


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_reset_mid_traffic(dut):
    """a reset with beats in flight clears F, the estimate and the monitors"""
    harness = Harness(dut, 5)
    await harness.start()
    source = Source(harness.rng)
    source.step = 0.008
    await traffic(harness, source, 50, kinds=("qam", "uniform"))
    for _ in range(2):
        await harness.step(source.beat(harness.banks[0], "qam"), 0, reset=True)
    harness.banks = [Bank(), Bank()]
    harness.last_use = [-1000, -1000]
    harness.bank_changed = [-1000, -1000]
    await traffic(harness, source, 60, valid_prob=0.8, kinds=("qam", "uniform"), clear_prob=0.03)
    await harness.drain()
    harness.finish()


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_alternate_banks(dut):
    """two banks in alternate cycles, differing in ZSH and every field of the error stages"""
    harness = Harness(dut, 6)
    await harness.start()
    source = Source(harness.rng)
    pairs = [
        (Bank(mode=0, fmt=1, grid=48, r2=30413, errsh_cma=0, errsh_rde=7, errsh_dd=2, zsh=0),
         Bank(mode=1, fmt=2, grid=20, r2=45472, errsh_cma=9, errsh_rde=12, errsh_dd=0, zsh=5)),
        (Bank(mode=1, fmt=3, grid=10, r2=46491, errsh_cma=4, errsh_rde=0, errsh_dd=1, zsh=15),
         Bank(mode=2, fmt=0, grid=96, r2=18432, errsh_cma=12, errsh_rde=5, errsh_dd=3, zsh=3)),
        (Bank(mode=2, fmt=1, grid=40, r2=30413, errsh_cma=31, errsh_rde=2, errsh_dd=0, zsh=0),
         Bank(mode=0, fmt=3, grid=255, r2=(1 << 18) - 1, errsh_cma=20, errsh_rde=31, errsh_dd=6,
              zsh=1)),
        (Bank(mode=1, fmt=1, grid=48, r2=30413, errsh_cma=12, errsh_rde=12, errsh_dd=0, zsh=5),
         Bank(mode=1, fmt=2, grid=20, r2=45472, errsh_cma=12, errsh_rde=22, errsh_dd=0, zsh=4)),
    ]
    for first, second in pairs:
        await swap_bank(harness, source, 0, first)
        await swap_bank(harness, source, 1, second)
        await traffic(harness, source, BANK_LEAD + 1, tags=(0,))
        for cycle in range(80):
            tag = cycle % 2
            kind = "qam" if cycle % 8 < 6 else "uniform"
            await harness.step(source.beat(harness.banks[tag], kind), tag)
    await harness.drain()
    harness.finish()
