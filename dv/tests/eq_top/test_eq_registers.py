import numpy as np

import cocotb

from eq_top_env import COMMIT_HOLD, STAGING_REGISTERS, EqEnv, stream, valid_pattern
from eqmodel import regs as eqregs

# reset values, the staging copy from the model's reset bank
RESET_BANK = eqregs.Bank().to_words()
RESET_VALUES = {
    "ID": eqregs.ID_VALUE,
    "VERSION": eqregs.VERSION_VALUE,
    "CTRL": 0,
    "COMMIT": 0,
    "TAP_CMD": 0,
    "STATUS": 0,
    "ERRORS": 0,
    "BEAT_COUNT": 0,
    "SAT_COUNT_X": 0,
    "SAT_COUNT_Y": 0,
    "ACC_SAT_COUNT": 0,
    "COMMIT_COUNT": 0,
    "REFUSE_COUNT": 0,
    "EPM_X": 0,
    "EPM_Y": 0,
    "FREQ_X": 0,
    "FREQ_Y": 0,
    **{name: RESET_BANK[getattr(eqregs, name)] for name in STAGING_REGISTERS},
}
READ_ONLY = ("ID", "VERSION", "STATUS", "BEAT_COUNT", "SAT_COUNT_X", "SAT_COUNT_Y", "ACC_SAT_COUNT",
             "COMMIT_COUNT", "REFUSE_COUNT", "EPM_X", "EPM_Y")
WRITE_ONLY = ("CTRL", "COMMIT", "TAP_CMD")
STAGING_FIELDS = {
    "MODE": ("MODE", "FORMAT", "FREEZE", "CAR_N"),
    "GRID": ("G",),
    "R2": ("R2",),
    "MU": ("MU_CMA", "MU_RDE", "MU_DD", "LEAK"),
    "ERRSH": ("ERRSH_CMA", "ERRSH_RDE", "ERRSH_DD"),
    "FREQ_CTRL": ("FAVG", "ZSH", "FHOLD"),
    "LOS_THR": ("THR",),
}
UNMAPPED = (0x00C, 0x018, 0x01C, 0x028, 0x02C, 0x058, 0x05C, 0x0FC, 0x11C, 0x1FC, 0x3E0, 0x3FC,
            0x5E0, 0x5FC, 0x600, 0xFFC)
MISALIGNED = (0x001, 0x002, 0x003, 0x102, 0x203, 0x401, 0x051)


def field_mask(env, register):
    mask = 0
    for name in STAGING_FIELDS[register]:
        mask |= env.regs.value(f"NC_EQ_{register}_{name}_MASK")
    return mask


async def expect_read(env, register, value, note="", index=None):
    seen = await env.read_reg(register, index)
    if seen != value:
        env.fail(f"{register}{'' if index is None else f'[{index}]'} reads {seen:#010x}, "
                 f"expected {value:#010x} {note}")
    return seen


@cocotb.test()
async def test_reset_values(dut):
    """Every register and tap component reads its reset value."""
    env = EqEnv(dut)
    await env.start()
    env.watchdog(2000)
    for register, value in RESET_VALUES.items():
        await expect_read(env, register, value, "after reset")
    for kind in ("TAP_STAGE", "TAP_SNAP"):
        for index in range(120):
            await expect_read(env, kind, 0, "after reset", index)
    await env.drain()
    env.check()


@cocotb.test()
async def test_access_types(dut):
    """Read-only, write-only and read-write registers, unmapped and misaligned addresses, refused codes."""
    env = EqEnv(dut)
    await env.start()
    env.watchdog(4000)
    regs = env.regs

    # read-only registers
    for register in READ_ONLY:
        for strb in (0xF, 0x1, 0x0):
            await env.write_reg(register, 0xFFFFFFFF, strb=strb, expect_error=True)
        await expect_read(env, register, RESET_VALUES[register], "after a refused write")
    for index in (0, 57, 119):
        await env.write(regs.offset("TAP_SNAP", index), 0x123456, expect_error=True)
        await expect_read(env, "TAP_SNAP", 0, "after a refused write", index)

    # write-only registers
    for register in WRITE_ONLY:
        await expect_read(env, register, 0)
        await env.write_reg(register, 0)
    await expect_read(env, "COMMIT_COUNT", 0, "after a write of 0 to COMMIT")
    await expect_read(env, "STATUS", 0, "after a write of 0 to COMMIT")

    # staging field masks
    for register in STAGING_REGISTERS:
        mask = field_mask(env, register)
        await env.write_reg(register, 0xFFFFFFFC if register == "MODE" else 0xFFFFFFFF)
        await expect_read(env, register, mask & (0xFFFFFFFC if register == "MODE" else 0xFFFFFFFF), "after ones")
        await env.write_reg(register, 0)
        await expect_read(env, register, 0, "after zero")
        await env.write_reg(register, RESET_VALUES[register])

    # reserved codes
    await env.write_reg("MODE", 0x00070133, expect_error=True)
    await expect_read(env, "MODE", RESET_VALUES["MODE"], "after MODE = 3")
    for command in (5, 6, 7):
        await env.write_reg("TAP_CMD", command, expect_error=True)
    await env.write_reg("TAP_CMD", 0xFFFFFFF8)

    # frequency estimates
    for value, want in ((0x00001234, 0x00001234), (0xFFFF8000, 0xFFFF8000), (0xABCD7FFF, 0x00007FFF),
                        (0x0000FFFF, 0xFFFFFFFF)):
        await env.write_reg("FREQ_X", value)
        await env.write_reg("FREQ_Y", value ^ 0x00000F00)
        await expect_read(env, "FREQ_X", want, f"after writing {value:#010x}")
        want_y = ((want & 0xFFFF) ^ 0x0F00)
        want_y = want_y | 0xFFFF0000 if want_y & 0x8000 else want_y
        await expect_read(env, "FREQ_Y", want_y, f"after writing {value ^ 0xF00:#010x}")

    # staged taps
    for index, value in ((0, 0xFFFFFFFF), (1, 0x00800000), (118, 0x007FFFFF), (119, 0x12345678)):
        await env.write(regs.offset("TAP_STAGE", index), value)
        await expect_read(env, "TAP_STAGE", value & 0xFFFFFF, "", index)

    # unmapped and misaligned
    for addr in UNMAPPED + MISALIGNED:
        await env.write(addr, 0xFFFFFFFF, expect_error=True)
        data = await env.read(addr, expect_error=True)
        if data != 0:
            env.fail(f"read of unmapped {addr:#05x} returned {data:#x}")
    for register in ("STATUS", "ERRORS", "COMMIT_COUNT", "REFUSE_COUNT", "MODE", "GRID", "LOS_THR"):
        await expect_read(env, register, RESET_VALUES[register], "after unmapped accesses")

    # protection bits ignored
    for prot in range(8):
        request = await env.apb(False, regs.offset("ID"), prot=prot)
        if request.slverr or request.rdata != RESET_VALUES["ID"]:
            env.fail(f"read of ID with PPROT {prot}: {request.rdata}, PSLVERR {request.slverr}")
    await env.drain()
    env.check()


@cocotb.test()
async def test_strobes(dut):
    """Byte strobes on staging registers and on the write-only and write-one-to-clear registers."""
    env = EqEnv(dut)
    await env.start()
    env.watchdog(4000)
    regs = env.regs

    for register in STAGING_REGISTERS:
        mask = field_mask(env, register)
        value = RESET_VALUES[register]
        for byte in range(4):
            data = 0xA5C3E1F0 ^ (0x11111111 * byte)
            strb = 1 << byte
            await env.write_reg(register, data, strb=strb)
            lane = 0xFF << (8 * byte)
            value = ((value & ~lane) | (data & lane)) & mask
            await expect_read(env, register, value, f"after strobe {strb:#x}")
        await env.write_reg(register, 0xFFFFFFFF, strb=0)
        await expect_read(env, register, value, "after strobe 0")
        await env.write_reg(register, RESET_VALUES[register])
    await env.write(regs.offset("TAP_STAGE", 5), 0x00ABCDEF, strb=0x2)
    await expect_read(env, "TAP_STAGE", 0x0000CD00, "after strobe 0x2", 5)

    # capture strobes
    await env.write_reg("TAP_CMD", 2, strb=0xE)
    await env.wait_cycles(3)
    await expect_read(env, "TAP_SNAP", 0, "after a capture with strobe 0 low", 14)
    await env.write_reg("TAP_CMD", 2, strb=0x1)
    await env.wait_cycles(3)
    await expect_read(env, "TAP_SNAP", 1 << 22, "after a capture", 14)
    await expect_read(env, "TAP_SNAP", 1 << 22, "after a capture", 104)

    # commit strobes
    await env.write_reg("COMMIT", 1, strb=0xE)
    await expect_read(env, "COMMIT_COUNT", 0, "after a commit with strobe 0 low")
    await expect_read(env, "STATUS", 0, "after a commit with strobe 0 low")

    # refusal flag and its clear
    first = await env.write_reg("COMMIT", 1)
    await env.write_reg("COMMIT", 1, expect_error=True)
    await env.wait_cycles(2)
    await expect_read(env, "ERRORS", 1, "after a refused commit")
    await expect_read(env, "REFUSE_COUNT", 1, "after a refused commit")
    await env.write_reg("ERRORS", 1, strb=0xE)
    await expect_read(env, "ERRORS", 1, "after a clear with strobe 0 low")
    await env.write_reg("ERRORS", 0xFFFFFFFE)
    await expect_read(env, "ERRORS", 1, "after writing 0 to REFUSED")
    await env.write_reg("ERRORS", 1)
    await expect_read(env, "ERRORS", 0, "after writing 1 to REFUSED")

    # counter clear strobes
    await env.write_reg("CTRL", 1, strb=0xE)
    await expect_read(env, "COMMIT_COUNT", 1, "after a clear with strobe 0 low")
    await env.write_reg("CTRL", 1)
    await expect_read(env, "COMMIT_COUNT", 0, "after a clear")
    await expect_read(env, "REFUSE_COUNT", 0, "after a clear")
    if first.access_cycle is None:
        env.fail("the first commit did not complete")
    await env.drain()
    env.check()


@cocotb.test()
async def test_commit_hold(dut):
    """STATUS.HOLDING through the hold, a commit refused in its last cycle and accepted in the first after it."""
    env = EqEnv(dut)
    await env.start()
    env.watchdog(4000)
    regs = env.regs
    status = regs.offset("STATUS")
    commit = regs.offset("COMMIT")

    async def status_at(setup, holding, bank):
        read = await env.apb(False, status, access=setup + 1)
        seen = (regs.unpack("STATUS", read.rdata, "HOLDING"), regs.unpack("STATUS", read.rdata, "ACTIVE_BANK"))
        if seen != (holding, bank):
            env.fail(f"STATUS set up in cycle {setup} reads {read.rdata:#x}, expected HOLDING {holding} "
                     f"and ACTIVE_BANK {bank}")

    # hold edges
    first = (await env.write(commit, 1)).access_cycle
    await status_at(first + 1, 1, 1)
    await env.write(commit, 1, expect_error=True, access=first + COMMIT_HOLD - 1)
    await status_at(first + COMMIT_HOLD, 0, 1)
    second = (await env.write(commit, 1, access=first + COMMIT_HOLD + 3)).access_cycle
    await status_at(second + COMMIT_HOLD - 1, 1, 0)
    third = (await env.write(commit, 1, access=second + COMMIT_HOLD + 2)).access_cycle

    # commit at the end of the hold
    await env.write(commit, 1, access=third + COMMIT_HOLD)
    await env.wait_cycles(2)
    await expect_read(env, "COMMIT_COUNT", 4)
    await expect_read(env, "REFUSE_COUNT", 1)
    await expect_read(env, "ERRORS", 1)
    await status_at(env.cycle + 1, 1, 0)
    await env.drain()
    env.check()


@cocotb.test()
async def test_counters_under_traffic(dut):
    """Beat count, saturation counts and the counter clear under a short stream with a gain of 1.875."""
    env = EqEnv(dut)
    await env.start()
    rng = np.random.default_rng(41)
    regs = env.regs
    n_beats = 24
    source = stream("qam16", n_beats, env.lanes, seed=42, esn0_db=20.0, level=60.0)
    env.watchdog(3000)

    await env.commit(FREEZE=1)
    for filt in (0, 3):
        await env.write(regs.tap_offset("TAP_STAGE", filt, 7, 0), 0x780000)
    await env.tap_command(1)
    env.send_stream(source, valid=np.concatenate([[False] * 3, np.ones(n_beats, dtype=bool)]))
    await env.settle()
    await expect_read(env, "BEAT_COUNT", n_beats)
    sat_x = await env.read_reg("SAT_COUNT_X")
    sat_y = await env.read_reg("SAT_COUNT_Y")
    errors = await env.read_reg("ERRORS")
    env.log.info(f"gain 1.875: SAT_COUNT_X {sat_x}, SAT_COUNT_Y {sat_y}, ERRORS {errors:#x}")
    if sat_x == 0 or sat_y == 0 or not errors & 4:
        env.fail("a stream at a gain of 1.875 counted no output saturation")

    await env.write_reg("CTRL", 1)
    for register in ("BEAT_COUNT", "SAT_COUNT_X", "SAT_COUNT_Y", "EPM_X", "EPM_Y"):
        await expect_read(env, register, 0, "after a clear")
    await expect_read(env, "ERRORS", 4, "after a clear, which leaves the sticky flags")
    env.send_stream(source, beats=slice(0, 8), valid=valid_pattern(8, rng, 0.5, 3))
    await env.drain()
    await expect_read(env, "BEAT_COUNT", 8, "after 8 more beats")
    env.check()


@cocotb.test()
async def test_frequency_strobes(dut):
    """FREQ_X and FREQ_Y written one byte at a time, each read once F has taken the write."""
    env = EqEnv(dut)
    await env.start()
    env.watchdog(2000)
    writes = ((0x5A3C81C7, 0x3), (0x0000FF00, 0x1), (0x000012AB, 0x2), (0xFFFF0000, 0xC),
              (0x00004400, 0x2), (0x00000066, 0x1), (0x12345678, 0x4), (0xFFFFFFFF, 0x8))
    for register, flip in (("FREQ_X", 0), ("FREQ_Y", 0x0F0F)):
        value = 0
        for data, strb in writes:
            data ^= flip
            await env.write_reg(register, data, strb=strb)
            await env.wait_cycles(1)
            mask = sum(0xFF << (8 * byte) for byte in range(2) if strb >> byte & 1)
            value = (value & ~mask) | (data & mask)
            want = value | 0xFFFF0000 if value & 0x8000 else value
            await expect_read(env, register, want, f"after writing {data:#010x} with strobe {strb:#x}")
    await env.drain()
    env.check()
