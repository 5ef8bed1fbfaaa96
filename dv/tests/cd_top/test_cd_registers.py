import numpy as np

import cocotb

from cd_top_env import COUNTER_REGISTERS, CdEnv, coef_words, delay_set, model_offsets, valid_pattern
from cdmodel import regs as model_regs

READ_ONLY = ("ID", "VERSION", "STATUS") + COUNTER_REGISTERS
WRITE_ONLY = ("CTRL", "COMMIT")
COEF_ONES = 0x03FF03FF


def unmapped_addresses(env):
    fixed = (0x00C, 0x014, 0x018, 0x01C, 0x028, 0x02C, 0x034, 0x038, 0x03C, 0x048, 0x04C, 0x070, 0x400, 0x7FC)
    past = env.regs.coef(env.fft_n - 1) + 4
    return fixed + tuple(addr for addr in (past, past + 0x100, 0xFFC) if past <= addr < 0x1000)


MISALIGNED = (0x001, 0x002, 0x003, 0x026, 0x051, 0x802, 0x807)


async def expect_read(env, addr, value, note=""):
    seen = await env.read(addr)
    if seen != value:
        env.fail(f"{addr:#05x} reads {seen:#010x}, expected {value:#010x} {note}")
    return seen


@cocotb.test()
async def test_reset_values(dut):
    """Every register and staging coefficient reads its reset value, and the header matches the model."""
    env = CdEnv(dut)
    await env.start()
    env.watchdog(4 * env.fft_n + 2000)
    for name, offset in model_offsets().items():
        await expect_read(env, env.regs.offset(name), model_regs.reset_value(offset), f"({name} after reset)")
    for macro, value in (("NC_CD_ID_VALUE", model_regs.ID_VALUE), ("NC_CD_VERSION_VALUE", model_regs.VERSION_VALUE)):
        if env.regs.value(macro) != value:
            env.fail(f"{macro} is {env.regs.value(macro):#x} in the header, {value:#x} in the model")
    reset_words = coef_words(delay_set(env.config, 256))
    for index in range(env.fft_n):
        await expect_read(env, env.regs.coef(index), reset_words[index], f"(COEF[{index}] after reset)")
    await env.drain()
    env.check()


@cocotb.test()
async def test_access_types(dut):
    """Read-only and write-only registers, unmapped and misaligned addresses, and ignored protection bits."""
    env = CdEnv(dut)
    await env.start()
    env.watchdog(6000)
    regs = env.regs

    # read-only registers
    for register in READ_ONLY:
        for strb in (0xF, 0x1, 0x0):
            await env.write_reg(register, 0xFFFFFFFF, strb=strb, expect_error=True)
        await env.read_reg(register)
    for register in READ_ONLY:
        offset = regs.offset(register)
        await expect_read(env, offset, model_regs.reset_value(offset), f"({register} after refused writes)")

    # write-only registers
    for register in WRITE_ONLY:
        await expect_read(env, regs.offset(register), 0, f"({register})")
        await env.write_reg(register, 0)
    await expect_read(env, regs.offset("COMMIT_COUNT"), 0, "after a write of 0 to COMMIT")
    await expect_read(env, regs.offset("STATUS"), 0, "after a write of 0 to COMMIT")

    # coefficient field masks
    for index in (0, 1, env.fft_n // 2, env.fft_n - 1):
        await env.write(regs.coef(index), 0xFFFFFFFF)
        await expect_read(env, regs.coef(index), COEF_ONES, f"(COEF[{index}] after ones)")
        await env.write(regs.coef(index), 0xFC00FC00)
        await expect_read(env, regs.coef(index), 0, f"(COEF[{index}] after ones outside the fields)")
        await env.write(regs.coef(index), 0x02000200)
        await expect_read(env, regs.coef(index), 0x02000200, f"(COEF[{index}] after -512)")

    # unmapped and misaligned
    for addr in unmapped_addresses(env) + MISALIGNED:
        await env.write(addr, 0xFFFFFFFF, expect_error=True)
        data = await env.read(addr, expect_error=True)
        if data != 0:
            env.fail(f"read of unmapped {addr:#05x} returned {data:#x}")
    for register in ("STATUS", "ERRORS", "COMMIT_COUNT", "REFUSE_COUNT", "BEAT_COUNT"):
        await env.read_reg(register)

    # protection bits
    for prot in range(8):
        request = await env.apb(False, regs.offset("ID"), prot=prot)
        if request.slverr or request.rdata != model_regs.ID_VALUE:
            env.fail(f"read of ID with PPROT {prot}: {request.rdata}, PSLVERR {request.slverr}")
        await env.apb(True, regs.coef(3), data=0x00050007 + prot, prot=prot)
        await expect_read(env, regs.coef(3), 0x00050007 + prot, f"after a write with PPROT {prot}")
    await env.drain()
    env.check()


@cocotb.test()
async def test_strobes(dut):
    """Byte strobes on the coefficients, and on CTRL, COMMIT and ERRORS, where strobe 0 carries every field."""
    env = CdEnv(dut)
    await env.start()
    env.watchdog(4000)
    regs = env.regs

    # coefficient bytes
    for index in (2, env.fft_n - 3):
        offset = regs.coef(index)
        value = await env.read(offset)
        for strb in (0x1, 0x2, 0x4, 0x8, 0x3, 0xC, 0x5, 0xA, 0x0):
            data = 0x5A3C81C7 ^ (0x11111111 * strb)
            await env.write(offset, data, strb=strb)
            mask = sum(0xFF << (8 * byte) for byte in range(4) if strb >> byte & 1)
            value = ((value & ~mask) | (data & mask)) & COEF_ONES
            await expect_read(env, offset, value, f"(COEF[{index}] after strobe {strb:#x})")

    # commit with strobe 0 low
    await env.write_reg("COMMIT", 1, strb=0xE)
    await expect_read(env, regs.offset("COMMIT_COUNT"), 0, "after a commit with strobe 0 low")
    await expect_read(env, regs.offset("STATUS"), 0, "after a commit with strobe 0 low")

    # refusal flag and its clear
    first = await env.commit()
    await env.commit(expect_error=True)
    await expect_read(env, regs.offset("REFUSE_COUNT"), 1, "after a refused commit")
    errors = await env.read_reg("ERRORS")
    if not errors & model_regs.ERR_REFUSED:
        env.fail(f"ERRORS reads {errors:#x} after a refused commit")
    await env.write_reg("ERRORS", 0xFFFFFFFF, strb=0xE)
    await env.read_reg("ERRORS")
    await env.write_reg("ERRORS", 0xFFFFFFFE)
    await env.read_reg("ERRORS")
    await env.write_reg("ERRORS", 1)
    await expect_read(env, regs.offset("ERRORS"), 0, "after writing 1 to REFUSED")

    # counter clear with strobe 0 low
    await env.write_reg("CTRL", 1, strb=0xE)
    await expect_read(env, regs.offset("COMMIT_COUNT"), 1, "after a clear with strobe 0 low")
    await env.write_reg("CTRL", 1)
    for register in ("COMMIT_COUNT", "REFUSE_COUNT", "ERRORS"):
        await expect_read(env, regs.offset(register), 0, "after a clear")
    if first.access_cycle is None:
        env.fail("the first commit did not complete")
    await env.drain()
    env.check()


@cocotb.test()
async def test_commit_hold(dut):
    """STATUS through the hold, a commit refused in its last cycle and accepted in the first after it."""
    env = CdEnv(dut)
    await env.start()
    env.watchdog(256 * (env.hold + 4) + 2000)
    regs = env.regs
    hold = env.hold
    status = regs.offset("STATUS")

    async def status_at(setup, holding, bank, epoch):
        read = await env.apb(False, status, access=setup + 1)
        word = read.rdata or 0
        seen = (word >> 1 & 1, word & 1, word >> 8 & 0xFF)
        if seen != (holding, bank, epoch):
            env.fail(f"STATUS set up in cycle {setup} reads {word:#x}, expected HOLDING {holding}, "
                     f"ACTIVE_BANK {bank}, EPOCH {epoch}")

    # hold edges
    first = (await env.commit()).access_cycle
    await status_at(first + 1, 1, 1, 1)
    await env.commit(expect_error=True, access=first + hold - 1)
    await status_at(first + hold, 0, 1, 1)
    second = (await env.commit(access=first + hold + 3)).access_cycle
    await status_at(second + hold - 3, 1, 0, 2)
    third = (await env.commit(access=second + hold)).access_cycle
    await env.commit(expect_error=True, access=third + 2)
    fourth = (await env.commit(access=third + hold)).access_cycle
    await expect_read(env, regs.offset("COMMIT_COUNT"), 4)
    await expect_read(env, regs.offset("REFUSE_COUNT"), 2)
    setup = env.cycle + 1
    await status_at(setup, int(setup - fourth < hold), 0, 4)

    # epoch wraps after 256 commits
    for _ in range(252):
        await env.commit(access=env.cycle + hold + 1)
    await status_at(env.cycle + hold + 1, 0, 0, 0)
    await expect_read(env, regs.offset("COMMIT_COUNT"), 256)
    await env.drain()
    env.check()


@cocotb.test()
async def test_clear_meets_events(dut):
    """CTRL.CLEAR and an ERRORS write in the cycle of a counted event and beside it."""
    env = CdEnv(dut)
    await env.start()
    regs = env.regs
    env.watchdog(12000)
    offsets = (-1, 0, 1)
    n_beats = 12
    quiet = np.zeros((n_beats, env.samples), dtype=np.int64)
    loud = np.full((2, env.samples), 255, dtype=np.int64)
    spaced = np.array([True] + [False] * 10 + [True])

    # a beat counts at the end of its entry cycle
    for offset in offsets:
        await env.next_cycle()
        start = env.cycle + 3
        env.send_idle(3)
        env.send([quiet] * 4)
        clear = start + 5 + offset
        await env.write_reg("CTRL", 1, access=clear)
        await env.drain()
        value = await env.read_reg("BEAT_COUNT")
        want = n_beats - 6 - offset
        if value != want:
            env.fail(f"clear in cycle {clear - start} of a {n_beats}-beat burst: BEAT_COUNT {value}, "
                     f"expected {want}")

    # A saturating beat counts at the end of the cycle after it leaves. A full-scale beat after a zero
    # history does not saturate a 32-point transform, so a loud beat ahead of it gives it a loud history.
    for offset in offsets:
        await env.write_reg("CTRL", 1)
        await env.next_cycle()
        entry = env.cycle + 3 + len(spaced) - 1
        env.send_idle(3)
        env.send([loud] * 4, valid=spaced)
        counted = entry + env.latency + 1
        await env.write_reg("CTRL", 1, access=counted + offset)
        await env.drain()
        value = await env.read_reg("SAT_COUNT_FWD_X")
        errors = await env.read_reg("ERRORS")
        want = 1 if offset < 0 else 0
        if value != want or bool(errors & regs.err_sat(0, 0)) != bool(want):
            env.fail(f"clear at {offset:+d} from the count of a saturating beat: SAT_COUNT_FWD_X {value}, "
                     f"ERRORS {errors:#x}")

    # an event wins over a write of 1 to its flag in the same cycle
    for offset in offsets:
        await env.write_reg("CTRL", 1)
        await env.next_cycle()
        entry = env.cycle + 3 + len(spaced) - 1
        env.send_idle(3)
        env.send([loud] * 4, valid=spaced)
        counted = entry + env.latency + 1
        await env.write_reg("ERRORS", 0xFFF, access=counted + offset)
        await env.drain()
        errors = await env.read_reg("ERRORS")
        want = offset <= 0
        if bool(errors & regs.err_sat(0, 0)) != want:
            env.fail(f"ERRORS written {offset:+d} from a saturation event reads {errors:#x}")

    # a clear between two refusals
    first = await env.commit()
    refusal = first.access_cycle + 2
    await env.commit(expect_error=True, access=refusal)
    await env.write_reg("CTRL", 1, access=refusal + 2)
    await env.commit(expect_error=True, access=refusal + 4)
    await env.read_counters()
    await env.drain()
    env.check()


@cocotb.test()
async def test_staging_during_traffic(dut):
    """Staging writes and reads back under traffic and in a hold leave every output beat unchanged."""
    env = CdEnv(dut)
    await env.start()
    rng = np.random.default_rng(41)
    n_beats = 60
    env.watchdog(3 * env.fft_n + 4000)
    parts = [rng.integers(-120, 120, (n_beats, env.samples)) for _ in range(4)]
    env.send(parts, valid=valid_pattern(n_beats, rng, 0.7, 4))
    await env.commit()
    for index in rng.choice(env.fft_n, size=min(env.fft_n, 24), replace=False):
        await env.write(env.regs.coef(int(index)), int(rng.integers(0, 1 << 32)))
        await env.read(env.regs.coef(int(index)))
    await env.drain()
    env.check()


@cocotb.test()
async def test_saturation_counters(dut):
    """Each saturation counter reads its own count when places and polarizations count differently."""
    env = CdEnv(dut)
    await env.start()
    env.watchdog(8 * env.fft_n + 6000)
    rng = np.random.default_rng(23)
    n_beats = 6
    loud = np.full((n_beats, env.samples), 255, dtype=np.int64)
    quiet = np.zeros((n_beats, env.samples), dtype=np.int64)

    # X alone saturates its forward transform under the reset bank
    env.send([loud, loud, quiet, quiet])
    await env.drain()

    # Y alone saturates the multiply under a delay of gain 2
    await env.stage(delay_set(env.config, 508))
    await env.commit()
    await env.wait_idle()
    noise = [rng.integers(-256, 256, size=(n_beats, env.samples)) for _ in range(2)]
    env.send([np.zeros_like(noise[0]), np.zeros_like(noise[0]), noise[0], noise[1]])
    await env.drain()

    values = await env.read_counters()
    counts = [values[name] for name in values if name.startswith("SAT_COUNT_")]
    if len(set(counts)) < 4 or counts[0] == counts[1]:
        env.fail(f"the stimulus did not give the places different counts: {counts}")
    env.log.info(f"measured: {', '.join(f'{name} {values[name]}' for name in values if 'SAT' in name)}")
    await env.drain()
    env.check()
