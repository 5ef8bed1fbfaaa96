import cocotb

from eq_err_env import LANES, Harness, Source, random_bank, swap_bank, traffic
from eqmodel.regs import Bank


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def test_full_size(dut):
    """every mode at 128 lanes with gaps, an offset and F writes"""
    assert LANES == 128
    harness = Harness(dut, 11)
    await harness.start()
    source = Source(harness.rng)
    rng = harness.rng
    source.step = 0.006
    for index, mode in enumerate((2, 0, 1, 2)):
        bank = Bank(mode=mode, fmt=index % 4, grid=(48, 40, 20, 10)[index % 4],
                    car_n=(7, 5, 5, 0)[index], favg=3)
        await swap_bank(harness, source, index % 2, bank, valid_prob=0.9)
        await traffic(harness, source, 20, valid_prob=0.8, kinds=("qam", "qam", "corner"),
                      freq_wr_prob=0.03)
    await swap_bank(harness, source, 0, random_bank(rng, mode=2))
    await traffic(harness, source, 20, kinds=("qam", "uniform"), clear_prob=0.05)
    await harness.drain()
    harness.finish()
