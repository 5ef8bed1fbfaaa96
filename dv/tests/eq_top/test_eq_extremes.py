import numpy as np

import cocotb

from eq_top_env import CMD_CAPTURE, CMD_CENTRE, CMD_LOAD, COMMIT_HOLD, TAP_WRITE, EqEnv, signed32, stream
from eqmodel import regs as eqregs
from eqmodel.fixed import CENTRE, HALF_LEVELS, RING_Q, EqConfig, Geometry, freq_sum, freq_update, mean_shift

CONFIG = EqConfig()
ACC_MAX = CONFIG.acc_max
SPIKE = CONFIG.spike
ERR_MIN = -(1 << (CONFIG.err_w - 1))
ERR_MAX = (1 << (CONFIG.err_w - 1)) - 1
R2_MAX = (1 << 18) - 1
LOS_THR_MAX = (1 << 24) - 1
CORNER = -256 - 256j
COMPONENTS = 120

MODE_CMA, MODE_RDE, MODE_DD = eqregs.MODE_CMA, eqregs.MODE_RDE, eqregs.MODE_DD
QPSK, QAM16, QAM64, QAM256 = range(4)


def rs(value, shift):
    if shift == 0:
        return value
    magnitude = (abs(value) + (1 << (shift - 1))) >> shift
    return magnitude if value >= 0 else -magnitude


def component(filt, tap, part):
    return 2 * (15 * filt + tap) + part


def real_components():
    return [component(filt, tap, 0) for filt in range(4) for tap in range(15)]


CENTRE_COMPONENTS = (component(0, CENTRE, 0), component(3, CENTRE, 0))


class Bench:
    """The block's environment with whole-bank commits and a stream that shows chosen symbols at the output."""

    def __init__(self, env):
        self.env = env
        self.lanes = env.lanes
        self.samples = env.samples
        geometry = env.twin.geometry
        self.a0 = geometry.a0
        self.adapt = geometry.adapt_lanes
        self.s0 = geometry.s0
        self.s1 = geometry.s1
        self.last_commit = None
        self.staged = np.zeros(COMPONENTS, dtype=np.int64)
        env.twin.trace_on = True

    # settings

    async def stage(self, **fields):
        """Write every staging register from a bank of reset values with fields changed."""
        bank = eqregs.Bank(**fields)
        for addr, word in bank.to_words().items():
            await self.env.write(addr, word)
        return bank

    async def commit(self, access=None, **fields):
        env = self.env
        bank = await self.stage(**fields)
        if self.last_commit is not None and access is None:
            await env.wait_until(self.last_commit + COMMIT_HOLD - 1)
        request = await env.write(env.regs.offset("COMMIT"), 1, access=access)
        self.last_commit = request.access_cycle
        return bank

    async def write_freq(self, f_x, f_y):
        await self.env.write_reg("FREQ_X", f_x & 0xFFFF)
        await self.env.write_reg("FREQ_Y", f_y & 0xFFFF)

    # taps

    async def stage_taps(self, values):
        values = np.asarray(values, dtype=np.int64)
        for index in np.flatnonzero(values != self.staged):
            await self.env.write_reg("TAP_STAGE", int(values[index]) & 0xFFFFFF, index=int(index))
        self.staged = values.copy()

    async def capture(self, access=None):
        await self.env.tap_command(CMD_CAPTURE, access=access)
        await self.env.wait_cycles(2)
        return np.array(await self.env.read_snapshot())

    # stimulus

    def stream(self, sym_x, sym_y, odd_x=None, odd_y=None):
        """Samples whose outputs under the centre spike are sym_x, sym_y (beats x LANES, complex).

        A lead beat goes first, because lanes 0 to 2 of a beat take their samples from the beat
        before. odd_x and odd_y (beats x SAMPLES/2) fill the odd samples of the designed beats,
        which only the gradient reads; the lead beat's odd samples are zero.
        """
        parts = []
        for sym, odd in ((sym_x, odd_x), (sym_y, odd_y)):
            sym = np.asarray(sym, dtype=np.complex128).reshape(-1, self.lanes)
            beats = sym.shape[0]
            flat = np.concatenate([np.zeros(self.lanes), sym.reshape(-1)])
            samples = np.zeros((beats + 1) * self.samples, dtype=np.complex128)
            # output lane t of the flat stream is the even sample 2t - 6
            index = 2 * np.arange(3, flat.size) - 6
            samples[index] = flat[3:]
            samples = samples.reshape(beats + 1, self.samples)
            if odd is not None:
                samples[1:, 1::2] = np.asarray(odd, dtype=np.complex128).reshape(beats, -1)
            for values in (samples.real, samples.imag):
                values = np.round(values).astype(np.int64)
                if values.min() < -256 or values.max() > 255:
                    raise ValueError("a designed sample is outside 9 bits")
                parts.append(values)
        return parts

    def probe_odd(self, beats):
        """Odd samples with a unit impulse at sample 2*A0 + 1 of the last beat, so that h[2(k - A0)] takes -e[k]."""
        odd = np.zeros((beats, self.samples // 2), dtype=np.complex128)
        odd[-1, self.a0] = 1
        return odd

    async def beats_after_command(self, command, parts):
        """A command, then the beats, the first of which sees the taps the command set."""
        env = self.env
        await env.tap_command(command)
        env.send_idle(3)
        env.send(parts)
        await env.wait_idle()

    def errors_of_last(self, count):
        """Errors (2, ADAPT_LANES) complex of the last count beats through the error stage of the twin."""
        trace = self.env.twin.trace[-count:]
        return [entry["err_i"] + 1j * entry["err_q"] for entry in trace]


def full_size(env):
    """At 128 lanes the cases that do not need the full size run shorter."""
    return env.lanes > 8


def full_scale(bench, beats):
    """Every sample of both polarizations at -256-256j."""
    return [np.full((beats, bench.samples), -256, dtype=np.int64) for _ in range(4)]


def gradient_gain(bench):
    """Shift that brings ADAPT_LANES * 2^20 to 2^23."""
    return bench.adapt.bit_length() - 1 - 3


@cocotb.test()
async def test_gradient_corner_and_clamps(dut):
    """Errors of -2048-2048j against samples of -256-256j give a gradient of ADAPT_LANES * 2^20 on every tap.

    The accumulators then land exactly on -(2^23 - 1) and +(2^23 - 1) without a saturation, and one
    count further, at -2^23 and 2^23, with one.
    """
    env = EqEnv(dut)
    await env.start()
    bench = Bench(env)
    env.watchdog(20000)
    shift = gradient_gain(bench)
    lead = full_scale(bench, 1)
    probe = full_scale(bench, 1)

    # e_raw = -256 * 2^17 = -2^25, so e = -2048 at ERRSH 14 without a clamp
    # and the gradient is ADAPT_LANES * ((-2048)(-256) + (-2048)(-256)) = ADAPT_LANES * 2^20 in the real part
    cases = (
        ("lower limit", 0, shift, 1, -ACC_MAX, False),
        ("below the lower limit", 0, shift, 0, -ACC_MAX, True),
    )
    # with R2 at its largest, e_raw = 2^25 - 256 rounds to 2048 and clamps at 2047
    upper_gradient = -bench.adapt * 2 * ERR_MAX * 256
    upper_shift = shift + 3
    upper_step = rs(upper_gradient, upper_shift)
    cases += (
        ("upper limit", R2_MAX, upper_shift, ACC_MAX + upper_step, ACC_MAX, False),
        ("above the upper limit", R2_MAX, upper_shift, ACC_MAX + upper_step + 1, ACC_MAX, True),
    )

    saturations = 0
    committed = None
    for name, r2, mu, start, want, saturated in cases:
        if committed != (r2, mu):
            await bench.commit(mode=MODE_CMA, r2=r2, errsh_cma=14, mu_cma=mu, los_thr=0, fhold=1)
            committed = (r2, mu)
        values = np.zeros(COMPONENTS, dtype=np.int64)
        values[real_components()] = start
        values[list(CENTRE_COMPONENTS)] = SPIKE
        await bench.stage_taps(values)

        # the lead beat fills the sample history and the load discards its update
        env.send(lead)
        await env.wait_idle()
        await bench.beats_after_command(CMD_LOAD, probe)
        await env.wait_cycles(TAP_WRITE + 4)

        errors = bench.errors_of_last(1)[0]
        if not np.all(errors == (ERR_MAX + 1j * ERR_MAX if r2 else ERR_MIN + 1j * ERR_MIN)):
            env.fail(f"{name}: the twin formed errors {errors} instead of the corner")
        acc = env.twin.acc_re
        others = np.ones((4, 15), dtype=bool)
        others[0, CENTRE] = others[3, CENTRE] = False
        if not np.all(acc[others] == want) or np.any(env.twin.acc_im != 0):
            env.fail(f"{name}: the twin holds {np.unique(acc[others])}, the rule gives {want}")
        saturations += int(saturated)
        count = await env.read_reg("ACC_SAT_COUNT")
        if count != saturations:
            env.fail(f"{name}: ACC_SAT_COUNT reads {count}, {saturations} saturations expected")
        await bench.capture()
    await env.settle()
    env.check()


@cocotb.test()
async def test_update_terms_at_extremes(dut):
    """Accumulator, gradient and leak all at their limits in one update, so the unclamped sum is -(2^24 + 1).

    Loaded components of +(2^23 - 1) take a gradient step of +2^23 and a leak of +2^22 in each of two
    updates whose leak reads the loaded value, and the snapshot is taken between the two updates.
    """
    env = EqEnv(dut)
    await env.start()
    bench = Bench(env)
    env.watchdog(20000)
    shift = gradient_gain(bench)

    # alternating real parts keep every output at -256-256j; the imaginary parts test the leak rounding
    values = np.zeros(COMPONENTS, dtype=np.int64)
    leak_values = (0, 1, -1, 2, -2, 3, -3, 1 << 22, -(1 << 22), ACC_MAX, -ACC_MAX, 5, -5, 7, -7)
    for filt in range(4):
        for tap in range(15):
            values[component(filt, tap, 0)] = ACC_MAX if tap % 2 == 0 else -ACC_MAX
            values[component(filt, tap, 1)] = leak_values[tap]
    await bench.commit(mode=MODE_CMA, r2=0, errsh_cma=0, mu_cma=shift, leak=1, los_thr=0, fhold=1)
    await bench.stage_taps(values)
    env.send(full_scale(bench, 1))
    await env.wait_idle()
    await bench.beats_after_command(CMD_LOAD, full_scale(bench, 2))
    first = env.entry_cycles[-2]

    # each update: h - 2^23 - rs(h_prev, 1), with h_prev the loaded value in both
    loaded = values.astype(object)
    gradient = np.zeros(COMPONENTS, dtype=object)
    gradient[real_components()] = 1 << 23
    after = []
    h, h_prev = loaded.copy(), loaded.copy()
    for _ in range(2):
        unclamped = np.array([int(a) - int(g) - rs(int(p), 1) for a, g, p in zip(h, gradient, h_prev)], dtype=object)
        h_prev = h
        h = np.array([min(max(v, -ACC_MAX), ACC_MAX) for v in unclamped], dtype=object)
        after.append((unclamped, h.copy()))
    if min(after[1][0]) != -(1 << 24) - 1:
        env.fail(f"the second update reaches {min(after[1][0])}, not -(2^24 + 1)")

    # snapshot between the two updates, then after both
    snapshot = await bench.capture(access=first + TAP_WRITE)
    if not np.array_equal(snapshot, after[0][1].astype(np.int64)):
        env.fail("the snapshot between the updates differs from the rule (the environment reports the twin)")
    await env.wait_cycles(4)
    snapshot = await bench.capture()
    if not np.array_equal(snapshot, after[1][1].astype(np.int64)):
        index = int(np.flatnonzero(snapshot != after[1][1].astype(np.int64))[0])
        env.fail(f"after both updates component {index} is {snapshot[index]}, the rule gives {after[1][1][index]}")
    count = await env.read_reg("ACC_SAT_COUNT")
    if count != 2:
        env.fail(f"ACC_SAT_COUNT reads {count} after two saturating updates")
    await env.settle()
    env.check()


@cocotb.test()
async def test_leak_rounding(dut):
    """A zero error and every leak shift class on values at and around 2^(LEAK-1) and the limits."""
    env = EqEnv(dut)
    await env.start()
    bench = Bench(env)
    rng = np.random.default_rng(501)
    env.watchdog(40000)
    for leak in (1, 23, 24, 31) if full_size(env) else (1, 2, 12, 22, 23, 24, 30, 31):
        half = 1 << (leak - 1)
        base = [ACC_MAX, half, half - 1, half + 1, 3 * half, 2 * half - 1, 1, 0, 5 * half - 1]
        pattern = [value for v in base for value in (v, -v)]
        values = np.array([min(max(pattern[i % len(pattern)], -ACC_MAX), ACC_MAX) for i in range(COMPONENTS)])
        rng.shuffle(values)

        # ERRSH of 31 rounds every error to zero, so each update is the leak alone
        await bench.commit(mode=MODE_CMA, errsh_cma=31, mu_cma=0, leak=leak, los_thr=0, fhold=1)
        await bench.stage_taps(values)
        parts = [rng.integers(-256, 256, (4, env.samples)) for _ in range(4)]
        env.send([part[:1] for part in parts])
        await env.wait_idle()
        await bench.beats_after_command(CMD_LOAD, [part[1:] for part in parts])
        await env.wait_cycles(TAP_WRITE + 4)

        # three updates, the leak of each on the value one update earlier
        h, h_prev = [int(v) for v in values], [int(v) for v in values]
        for _ in range(3):
            h, h_prev = [min(max(a - rs(p, leak), -ACC_MAX), ACC_MAX) for a, p in zip(h, h_prev)], h
        snapshot = await bench.capture()
        if not np.array_equal(snapshot, np.array(h)):
            index = int(np.flatnonzero(snapshot != np.array(h))[0])
            env.fail(f"LEAK {leak}: component {index} loaded {values[index]} is {snapshot[index]} "
                     f"after three updates, the rule gives {h[index]}")
    await env.settle()
    env.check()


def all_powers():
    """Every p = a^2 + b^2 of a 9-bit symbol, with one symbol for each."""
    values = np.arange(-256, 256)
    a, b = np.meshgrid(values, values, indexing="ij")
    p = (a * a + b * b).reshape(-1)
    order = np.argsort(p, kind="stable")
    return p[order], (a.reshape(-1) + 1j * b.reshape(-1))[order]


POWERS, POWER_SYMBOLS = all_powers()


def ring_edges(fmt, grid):
    """Symbols with the largest p below and the smallest p at or above each RDE ring boundary."""
    q = np.array(RING_Q[fmt])
    symbols = []
    for mid in (q[:-1] + q[1:]) // 2 * grid * grid:
        above = np.searchsorted(POWERS, mid)
        for index in (above - 1, above):
            if 0 <= index < POWERS.size:
                symbols.append(POWER_SYMBOLS[index])
    return symbols


def slicer_edges(fmt, grid):
    """Symbols whose components sit on and one below each slicer edge |w| = 8*G*j, and on the points."""
    values = []
    for level in range(1, HALF_LEVELS[fmt]):
        edge = 2 * grid * level
        values += [edge, edge - 1, -edge, -edge + 1]
    values += [(2 * m + 1) * grid for m in range(HALF_LEVELS[fmt])]
    values = [v for v in values if -256 <= v <= 255]
    return values


def rounding_symbols():
    return [1, -1, 1 + 1j, -1 - 1j, 1j, -1j, 2, -2, 2 - 1j, -3 + 2j, 0, 3j]


EXTREME_SYMBOLS = [CORNER, 255 + 255j, -256 + 255j, 255 - 256j, -256, -256j, 255, -1 - 256j, 0, -1 - 1j]


def error_cases(lanes):
    """Banks and the symbols put on their adaptation lanes."""
    cases = [
        (dict(mode=MODE_CMA, r2=0, errsh_cma=0), EXTREME_SYMBOLS),
        (dict(mode=MODE_CMA, r2=R2_MAX, errsh_cma=14), EXTREME_SYMBOLS),
        (dict(mode=MODE_CMA, r2=1 << 17, errsh_cma=12), EXTREME_SYMBOLS + [CORNER + 1, CORNER + 1j]),
        (dict(mode=MODE_CMA, r2=0, errsh_cma=25), EXTREME_SYMBOLS),
        (dict(mode=MODE_CMA, r2=0, errsh_cma=26), EXTREME_SYMBOLS),
        (dict(mode=MODE_CMA, r2=R2_MAX, errsh_cma=31), EXTREME_SYMBOLS),
        (dict(mode=MODE_CMA, r2=R2_MAX, errsh_cma=26), EXTREME_SYMBOLS),
        (dict(mode=MODE_CMA, r2=R2_MAX, errsh_cma=15), EXTREME_SYMBOLS),
        (dict(mode=MODE_CMA, r2=R2_MAX, errsh_cma=16), EXTREME_SYMBOLS),
    ]

    # e_raw of +-2^(s-1) and its neighbours for the small symbols
    for shift in (1, 5, 12, 17, 18):
        cases.append((dict(mode=MODE_CMA, r2=(1 << (shift - 1)) + 1, errsh_cma=shift),
                      rounding_symbols() + EXTREME_SYMBOLS[:4]))

    cases += [
        (dict(mode=MODE_RDE, fmt=QAM256, grid=255, errsh_rde=12), EXTREME_SYMBOLS),
        (dict(mode=MODE_RDE, fmt=QAM16, grid=0, errsh_rde=14), EXTREME_SYMBOLS),
        (dict(mode=MODE_RDE, fmt=QPSK, grid=255, errsh_rde=0), EXTREME_SYMBOLS),
        (dict(mode=MODE_RDE, fmt=QAM64, grid=1, errsh_rde=0), ring_edges(QAM64, 1) + rounding_symbols()),
        (dict(mode=MODE_RDE, fmt=QAM256, grid=14, errsh_rde=6), ring_edges(QAM256, 14)),
        (dict(mode=MODE_RDE, fmt=QAM16, grid=48, errsh_rde=12), ring_edges(QAM16, 48) + EXTREME_SYMBOLS),
        (dict(mode=MODE_RDE, fmt=QAM256, grid=128, errsh_rde=15), ring_edges(QAM256, 128) + EXTREME_SYMBOLS),
        (dict(mode=MODE_RDE, fmt=QAM64, grid=100, errsh_rde=16), ring_edges(QAM64, 100) + EXTREME_SYMBOLS),
        (dict(mode=MODE_RDE, fmt=QAM256, grid=91, errsh_rde=13), ring_edges(QAM256, 91) + EXTREME_SYMBOLS),
    ]

    # DD, with F written and held
    for fmt, grid, freq, errsh, car_n in ((QPSK, 255, -32768, 0, 7), (QAM256, 18, 0, 0, 7), (QAM16, 48, 0, 0, 7),
                                          (QAM64, 36, 0, 0, 0), (QAM64, 0, 32767, 0, 3),
                                          (QAM256, 1, -32768, 4, 7), (QAM16, 255, 16383, 7, 5),
                                          (QAM256, 25, -32768, 0, 7), (QAM16, 255, -32768, 17, 7),
                                          (QAM64, 1, 32767, 31, 7)):
        edges = slicer_edges(fmt, grid)
        symbols = [complex(a, b) for a in edges for b in edges[:4]] + EXTREME_SYMBOLS
        cases.append((dict(mode=MODE_DD, fmt=fmt, grid=grid, errsh_dd=errsh, car_n=car_n, freq=freq), symbols))

    # F = -32768 turns the lanes an odd number of eighths from C by 45 degrees, so -256-256j derotates
    # to |v_i| = 1448 = 8 * 181 and reaches level 1 at G = 181, a decision of -543
    for fmt, grid, car_n in ((QAM16, 181, 0), (QAM16, 182, 0), (QAM64, 90, 0), (QAM256, 60, 1), (QAM256, 181, 7)):
        cases.append((dict(mode=MODE_DD, fmt=fmt, grid=grid, errsh_dd=0, car_n=car_n, freq=-32768), [CORNER]))
    return cases


async def probe_errors(bench, sym_x, sym_y, mu=0):
    """One beat under the centre spike with an impulse on the odd samples; returns its errors (2, ADAPT_LANES).

    Tap 2(k - A0) of each filter takes exactly -rs(e[k], MU) of its output, which is checked here as
    well as by the twin.
    """
    env = bench.env
    odd = bench.probe_odd(1)
    parts = bench.stream(sym_x[None], sym_y[None], odd, odd)
    env.send([part[:1] for part in parts])
    await env.wait_idle()
    await bench.beats_after_command(CMD_CENTRE, [part[1:] for part in parts])
    await env.wait_cycles(TAP_WRITE + 4)
    errors = bench.errors_of_last(1)[0]
    snapshot = await bench.capture()
    shown = min(bench.adapt, 8)
    for pol, filters in ((0, (0, 1)), (1, (2, 3))):
        for filt in filters:
            taps = np.array([snapshot[component(filt, 2 * k, 0)] + 1j * snapshot[component(filt, 2 * k, 1)]
                             for k in range(shown)])
            want = np.array([-rs(int(e.real), mu) - 1j * rs(int(e.imag), mu) for e in errors[pol, :shown]])
            if not np.array_equal(taps, want):
                env.fail(f"filter {filt}: even taps {taps} after one update at MU {mu}, "
                         f"errors of the twin {errors[pol, :shown]}")
    return errors


@cocotb.test()
async def test_error_terms_through_taps(dut):
    """CMA, RDE and DD errors at their corners, each lane's error read back from the taps."""
    env = EqEnv(dut)
    await env.start()
    bench = Bench(env)
    rng = np.random.default_rng(511)
    cases = error_cases(env.lanes)
    env.watchdog(len(cases) * 1500 + 2000)
    seen = []
    for fields, symbols in cases:
        fields = dict(fields)
        freq = fields.pop("freq", 0)
        await bench.write_freq(freq, -freq - 1 if freq else 0)
        await bench.commit(mu_cma=0, mu_rde=0, mu_dd=0, los_thr=0, fhold=1, **fields)
        pool = np.array(symbols, dtype=np.complex128)
        order = rng.permutation(pool.size)
        probes = min(1 if full_size(env) else 3, -(-2 * pool.size // (2 * bench.adapt)))
        for probe in range(probes):
            lanes = []
            for pol in range(2):
                chosen = pool[rng.integers(0, pool.size, env.lanes)]
                start = (2 * probe + pol) * bench.adapt
                picked = pool[order[np.arange(start, start + bench.adapt) % pool.size]]
                chosen[bench.a0:bench.a0 + bench.adapt] = picked
                lanes.append(chosen)
            errors = await probe_errors(bench, lanes[0], lanes[1])
            seen.append(errors)
        env.log.info(f"{fields}: errors {np.unique(np.concatenate([e.reshape(-1) for e in seen[-probes:]]))[:12]}")

    # the corners were formed
    decisions = [np.abs(entry["dec_i"]).max() for entry in env.twin.trace if entry["dec_i"] is not None]
    if max(decisions) != 3 * 181:
        env.fail(f"the largest decision of the twin is {max(decisions)}, not 3 * 181")
    values = np.concatenate([e.reshape(-1) for e in seen])
    for want in (ERR_MIN + 1j * ERR_MIN, ERR_MAX + 1j * ERR_MAX, 0, -1, 1):
        if not np.any(values == want):
            env.fail(f"no error of {want} was formed")
    await env.settle()
    env.check()


@cocotb.test()
async def test_error_power_limits(dut):
    """EPM at P = 2^23 from errors of -2048-2048j, then a clear, a slow rise and a decay to zero."""
    env = EqEnv(dut)
    await env.start()
    bench = Bench(env)
    env.watchdog(8000)
    epm = (env.regs.offset("EPM_X"), env.regs.offset("EPM_Y"))

    async def run(parts, reads):
        requests = []
        env.send(parts)
        while not env.idle():
            requests.append(env.apb_request(False, epm[len(requests) % 2]))
            await requests[-1].done.wait()
            await env.wait_cycles(reads)
        await env.wait_cycles(TAP_WRITE)
        await env.read(epm[0])
        await env.read(epm[1])

    # X at -2048-2048j in every lane, Y at 2024+2024j
    await bench.commit(mode=MODE_CMA, freeze=1, r2=0, errsh_cma=14, los_thr=0)
    beats = 40
    parts = [np.full((beats, env.samples), -256)] * 2 + [np.full((beats, env.samples), 255)] * 2
    await run(parts, 1)
    if env.twin.epm[0] == 0 or env.twin.trace[-1]["err_i"][0].min() != ERR_MIN:
        env.fail("the twin did not form errors of -2048 on X")

    # a clear, then P = 1800 on X and 0 on Y
    await env.write_reg("CTRL", 1)
    await bench.commit(mode=MODE_CMA, freeze=1, r2=(1 << 17) - 1920, errsh_cma=14, los_thr=0)
    beats = 80
    parts = [np.full((beats, env.samples), -256)] * 2 + [np.zeros((beats, env.samples), dtype=np.int64)] * 2
    await run(parts, 5)
    peak = env.twin.epm[0]

    # errors of zero: EPM falls by (0 - EPM) >> 8, at least one a beat, down to zero
    await bench.commit(mode=MODE_CMA, freeze=1, errsh_cma=31, los_thr=0)
    beats = peak + 40
    parts = [np.full((beats, env.samples), -256)] * 2 + [np.zeros((beats, env.samples), dtype=np.int64)] * 2
    await run(parts, 9)
    env.log.info(f"EPM_X rose to {peak} and fell to {env.twin.epm[0]}")
    if peak < 256 or env.twin.epm != [0, 0]:
        env.fail(f"EPM of the twin rose to {peak} and ended at {env.twin.epm}")
    await env.settle()
    env.check()


def unit_sum_symbol(target):
    """A symbol z1 of 9 bits whose fourth power z4 is target, at ZSH 0 after a symbol of 1."""
    values = np.arange(-255, 256)
    a, b = np.meshgrid(values, values, indexing="ij")
    z2_i = (a * a - b * b + 512) >> 10
    z2_q = (2 * a * b + 512) >> 10
    z4_i = (z2_i * z2_i - z2_q * z2_q + 512) >> 10
    z4_q = (2 * z2_i * z2_q + 512) >> 10
    hits = np.argwhere((z4_i == target[0]) & (z4_q == target[1]))
    if hits.size == 0:
        return None
    i, q = hits[0]
    return complex(values[i], values[q])


def rotating(lanes, step, radius=255.0):
    turn = radius * np.exp(1j * step * np.arange(lanes))
    return np.clip(np.round(turn.real), -256, 255) + 1j * np.clip(np.round(turn.imag), -256, 255)


@cocotb.test()
async def test_frequency_extremes(dut):
    """The fourth power at z1 = -4096-4096j, at z1 = -4096 +- 1j and at z of 2^17, with FREQ read throughout."""
    env = EqEnv(dut)
    await env.start()
    bench = Bench(env)
    rng = np.random.default_rng(521)
    env.watchdog(20000)
    freq = (env.regs.offset("FREQ_X"), env.regs.offset("FREQ_Y"))

    async def run(sym_x, sym_y, gap):
        env.send(bench.stream(sym_x, sym_y))
        count = 0
        while not env.idle():
            request = env.apb_request(False, freq[count % 2])
            count += 1
            await request.done.wait()
            await env.wait_cycles(gap)
        await env.wait_cycles(50)
        await env.read(freq[0])
        await env.read(freq[1])

    # z = 65025 at -135 degrees clamps to -4096-4096j, so z4 = -2^20 in every pair
    await bench.commit(mode=MODE_CMA, freeze=1, zsh=0, favg=15, los_thr=0)
    beats = 600
    sym_x = np.tile(rotating(env.lanes, -0.75 * np.pi), (beats, 1))
    pair = np.array([255 + 1j, -256 - 1j])
    sym_y = np.tile(np.resize(pair, env.lanes), (beats, 1))
    await run(sym_x, sym_y, 6)
    shift = mean_shift(*env.twin.freq_acc[0])
    env.log.info(f"averaging registers {env.twin.freq_acc}, mean shift {shift}, F {env.twin.freq}")
    if shift < 4:
        env.fail(f"the X averaging register {env.twin.freq_acc[0]} needs a shift of only {shift}")

    # z of 2^17 rounds to 4096 at ZSH 5 and clamps to 4095, among lanes that turn the sum
    await bench.commit(mode=MODE_CMA, freeze=1, zsh=5, favg=0, los_thr=0)
    beats = 40
    sym_x = np.full((beats, env.lanes), CORNER)
    sym_x[:, -3:] = rng.integers(-256, 256, (beats, 3)) + 1j * rng.integers(-256, 256, (beats, 3))
    sym_y = rng.choice(np.array(EXTREME_SYMBOLS), (beats, env.lanes))
    await run(sym_x, sym_y, 1)

    # the largest input shift leaves every sum at zero, and FAVG of 0 puts the register at zero
    await bench.commit(mode=MODE_CMA, freeze=1, zsh=15, favg=0, los_thr=0)
    sym_x = rng.integers(-256, 256, (beats, env.lanes)) + 1j * rng.integers(-256, 256, (beats, env.lanes))
    await run(sym_x, np.full((beats, env.lanes), CORNER), 1)
    if env.twin.freq_acc != [(0, 0), (0, 0)]:
        env.fail(f"the averaging registers of the twin are {env.twin.freq_acc}, not zero")

    # sums of one count on each axis reach the CORDIC as they are
    await bench.commit(mode=MODE_CMA, freeze=1, zsh=0, favg=0, los_thr=0)
    reached = []
    for target in ((1, 0), (-1, 0), (0, 1), (0, -1), (-1, -1), (1, -1)):
        z1 = unit_sum_symbol(target)
        if z1 is None:
            env.fail(f"no 9-bit z1 gives z4 = {target}")
            continue
        lanes = np.zeros(env.lanes, dtype=np.complex128)
        lanes[bench.s0] = 1
        lanes[bench.s0 + 1] = z1
        await run(np.tile(lanes, (6, 1)), np.tile(np.conj(lanes), (6, 1)), 1)
        reached.append(env.twin.freq_acc[0])
    if reached != [(1, 0), (-1, 0), (0, 1), (0, -1), (-1, -1), (1, -1)]:
        env.fail(f"the X averaging register of the twin went through {reached}")

    # the estimate near half a turn drives the carrier search of DD
    await bench.commit(mode=MODE_CMA, freeze=1, zsh=0, favg=2, los_thr=0)
    sym_x = np.tile(rotating(env.lanes, -0.75 * np.pi), (beats, 1))
    await run(sym_x, np.tile(rotating(env.lanes, 0.75 * np.pi, 200.0), (beats, 1)), 3)
    env.log.info(f"F before DD {env.twin.freq}")
    await bench.commit(mode=MODE_DD, fmt=QPSK, grid=96, mu_dd=10, car_n=7, fhold=1, los_thr=0)
    sym_x = rng.choice(np.array([96 + 96j, -96 + 96j, 96 - 96j, -96 - 96j, CORNER]), (beats, env.lanes))
    await run(sym_x, sym_x[::-1], 3)
    await bench.capture()
    await env.settle()
    env.check()


@cocotb.test()
async def test_input_power_limit(dut):
    """Input power at its largest, ADAPT_LANES * 2^18 from samples of -256-256j, against thresholds around it."""
    env = EqEnv(dut)
    await env.start()
    bench = Bench(env)
    env.watchdog(6000)
    full = bench.adapt * (1 << 18)
    loud = bench.adapt * 4 * 255 * 255
    cases = ((full - 1, -256, -256), (full, -256, 255), (full + 1, -256, -256), (loud, 255, -256),
             (loud + 1, 255, -256), (LOS_THR_MAX, -256, -256), (0, -256, 255))
    for threshold, x_value, y_value in cases:
        await bench.commit(mode=MODE_CMA, r2=0, errsh_cma=14, mu_cma=20, los_thr=threshold, fhold=1)
        parts = [np.full((3, env.samples), x_value)] * 2 + [np.full((3, env.samples), y_value)] * 2
        env.send(parts)
        await env.wait_idle()
        await env.wait_cycles(TAP_WRITE + 2)
        status = await env.read_reg("STATUS")
        power = [bench.adapt * 4 * v * v for v in (x_value, y_value)]
        want = tuple(int(p < threshold) for p in power)
        seen = (env.regs.unpack("STATUS", status, "LOS_X"), env.regs.unpack("STATUS", status, "LOS_Y"))
        if seen != want:
            env.fail(f"LOS_THR {threshold}: STATUS reads LOS {seen} for powers {power}, expected {want}")

        # the monitors run for suspended beats too
        await env.read_reg("EPM_X")
        await env.read_reg("EPM_Y")
    await bench.capture()
    await env.settle()
    env.check()


@cocotb.test()
async def test_step_rounding(dut):
    """rs(g, MU) half away from zero on small odd errors, and on the corner gradient at the largest shifts."""
    env = EqEnv(dut)
    await env.start()
    bench = Bench(env)
    rng = np.random.default_rng(531)
    env.watchdog(20000)
    pool = np.array(rounding_symbols() + [5 + 3j, -7 - 5j, 9 - 11j, -13 + 15j], dtype=np.complex128)
    for mu in (1, 2, 3):
        await bench.commit(mode=MODE_CMA, r2=2, errsh_cma=0, mu_cma=mu, los_thr=0, fhold=1)
        for _ in range(2):
            lanes = [pool[rng.integers(0, pool.size, env.lanes)] for _ in range(2)]
            await probe_errors(bench, lanes[0], lanes[1], mu)

    # the corner gradient of 2^23 at the shift of one half, and beyond it
    shift = gradient_gain(bench)
    for mu, step in ((shift + 24, 1), (shift + 25, 0), (31, 0)):
        await bench.commit(mode=MODE_CMA, r2=0, errsh_cma=14, mu_cma=mu, los_thr=0, fhold=1)
        env.send(full_scale(bench, 1))
        await env.wait_idle()
        await bench.beats_after_command(CMD_CENTRE, full_scale(bench, 1))
        await env.wait_cycles(TAP_WRITE + 4)
        want = np.zeros((4, 15), dtype=np.int64) - step
        want[0, CENTRE] += SPIKE
        want[3, CENTRE] += SPIKE
        if not np.array_equal(env.twin.acc_re, want):
            env.fail(f"MU {mu}: the twin holds {np.unique(env.twin.acc_re)}, the rule gives a step of {step}")
        await bench.capture()
    await env.settle()
    env.check()


@cocotb.test()
async def test_commit_at_gap_edges(dut):
    """Commits placed on every cycle from two before a gap to the first beat after it, for gaps of 0 to 6 cycles."""
    env = EqEnv(dut)
    await env.start()
    bench = Bench(env)
    banks = (dict(mode=MODE_CMA, mu_cma=3, favg=3, los_thr=0),
             dict(mode=MODE_RDE, mu_rde=4, favg=9, zsh=4, leak=9, los_thr=0, freeze=1, fhold=1))
    if full_size(env):
        trials = [(gap, offset) for gap in (0, 6) for offset in (-1, 0, gap)]
    else:
        trials = [(gap, offset) for gap in range(7) for offset in range(-2, gap + 1)]
    before, after = 24, 26
    source = stream_beats(env, len(trials) * (before + after), seed=541)
    env.watchdog(len(trials) * 120 + 3000)
    beat = 0
    for index, (gap, offset) in enumerate(trials):
        await bench.stage(**banks[index % 2])
        await env.wait_idle()
        valid = np.array([True] * before + [False] * gap + [True] * after)
        first = env.cycle + len(env.queue)
        entered = len(env.entry_cycles)
        env.send([part[beat:beat + before + after] for part in source], valid=valid)
        beat += before + after
        gap_start = first + before
        request = await env.write(env.regs.offset("COMMIT"), 1, access=gap_start + offset)
        bench.last_commit = request.access_cycle
        await env.wait_idle()
        if env.entry_cycles[entered] != first:
            env.fail(f"gap {gap}: the burst entered in cycle {env.entry_cycles[entered]}, not {first}")
        await env.read_reg("STATUS")
        await env.read_reg("FREQ_X")
    await env.settle()
    await env.read_reg("FREQ_X")
    await env.read_reg("FREQ_Y")
    await env.read_reg("COMMIT_COUNT")
    await bench.capture()
    env.check()


def stream_beats(env, beats, seed):
    source = stream("qam16", beats, env.lanes, seed=seed, esn0_db=22.0, level=44.0, dgd=0.5, freq=100e6)
    return [source.x_i, source.x_q, source.y_i, source.y_q]


@cocotb.test()
async def test_every_strobe_pattern(dut):
    """All 16 strobe patterns on the staging registers, a staged tap and FREQ_X/Y while F updates every beat."""
    env = EqEnv(dut)
    await env.start()
    bench = Bench(env)
    rng = np.random.default_rng(551)
    env.watchdog(12000)
    await bench.commit(mode=MODE_CMA, favg=1, zsh=3, los_thr=0)
    regs = env.regs
    names = ("MODE", "GRID", "R2", "MU", "ERRSH", "FREQ_CTRL", "LOS_THR")
    addresses = [regs.offset(name) for name in names]
    addresses += [regs.offset("TAP_STAGE", 0), regs.offset("TAP_STAGE", 119)]
    addresses += [regs.offset("FREQ_X"), regs.offset("FREQ_Y")]
    if full_size(env):
        addresses = addresses[-2:]
    source = stream_beats(env, 16 * 4 * len(addresses) + 60, seed=552)
    env.send(source)

    for addr in addresses:
        for strb in range(16):
            data = int(rng.integers(0, 1 << 32))
            if addr == regs.offset("MODE"):
                data &= ~1
            await env.write(addr, data, strb=strb)
            await env.read(addr)

    # the staged words, whatever they hold, go live under traffic
    await env.write(regs.offset("MODE"), 0x00070011)
    await env.wait_until(bench.last_commit + COMMIT_HOLD - 1)
    await env.write(regs.offset("COMMIT"), 1)
    await env.wait_idle()
    await env.settle()
    await bench.capture()
    env.check()


@cocotb.test()
async def test_frequency_mean_shift(dut):
    """The averaging register grown at FAVG 15 from the largest sums until the CORDIC takes a shift of 10."""
    env = EqEnv(dut)
    await env.start()
    bench = Bench(env)
    beats = {8: 14500, 128: 3500}[env.lanes]
    env.watchdog(beats + 3000)

    # six of seven pairs at z4 = -2^20, one small turned pair, so that the angle is off the axis
    lanes = rotating(env.lanes, -0.75 * np.pi)
    last = bench.s1
    lanes[last] = np.round(16 * np.exp(0.3j) * lanes[last - 1] / abs(lanes[last - 1]))
    await bench.commit(mode=MODE_CMA, freeze=1, zsh=0, favg=15, los_thr=0)
    env.send(bench.stream(np.tile(lanes, (beats, 1)), np.tile(np.conj(lanes), (beats, 1))))
    shifts = set()
    count = 0
    while not env.idle():
        request = env.apb_request(False, env.regs.offset("FREQ_Y" if count % 2 else "FREQ_X"))
        count += 1
        await request.done.wait()
        shifts.add(mean_shift(*env.twin.freq_acc[0]))
        await env.wait_cycles(14)
    await env.settle()
    await env.read_reg("FREQ_X")
    await env.read_reg("FREQ_Y")
    env.log.info(f"mean shifts {sorted(shifts)}, averaging registers {env.twin.freq_acc}, F {env.twin.freq}")
    if max(shifts) < 10:
        env.fail(f"the mean shift of the twin reached only {max(shifts)}")
    env.check()


# (even, odd) sample pairs against taps of 511 and 1: s = 511*even + odd on each side of the rounding
# and clamp edges, 65407 -> 255, 65408 -> 256 clamped, -65664 -> -256, -65665 -> -257 clamped
CLAMP_PAIRS = ((128, -1), (128, 0), (-129, 255), (-129, 254), (0, 127), (0, 128), (0, -128), (0, -129),
               (-256, -256), (255, 255), (127, 255), (-128, -256))


def pair_stream(even, odd, lanes, samples):
    """Samples that give symbol t the even sample 2t - 6 and the odd sample 2t - 5, after a lead beat."""
    beats = len(even) // lanes
    stream_values = np.zeros((beats + 1) * samples, dtype=np.int64)
    flat_even = np.concatenate([np.zeros(lanes, dtype=np.int64), even])
    flat_odd = np.concatenate([np.zeros(lanes, dtype=np.int64), odd])
    t = np.arange(3, flat_even.size)
    stream_values[2 * t - 6] = flat_even[3:]
    stream_values[2 * t - 5] = flat_odd[3:]
    return stream_values.reshape(beats + 1, samples)


@cocotb.test()
async def test_output_clamp_edges(dut):
    """Filter sums one count inside and outside the output clamp and on the rounding half, with the count checked."""
    env = EqEnv(dut)
    await env.start()
    bench = Bench(env)
    rng = np.random.default_rng(561)
    env.watchdog(6000)
    values = np.zeros(COMPONENTS, dtype=np.int64)
    for filt in (0, 3):
        values[component(filt, CENTRE, 0)] = 511 << 14
        values[component(filt, CENTRE - 1, 0)] = 1 << 14
    await bench.commit(mode=MODE_CMA, freeze=1, los_thr=0, fhold=1)
    await bench.stage_taps(values)
    await env.tap_command(CMD_LOAD)
    await env.wait_cycles(2)

    beats = 12
    symbols = beats * env.lanes
    parts = []
    for _ in range(4):
        chosen = rng.integers(0, len(CLAMP_PAIRS), symbols)
        pairs = np.array(CLAMP_PAIRS)[chosen]
        parts.append(pair_stream(pairs[:, 0], pairs[:, 1], env.lanes, env.samples))
    env.send(parts)
    await env.settle()

    # expected saturations of the designed beats, from the rule alone
    counts = []
    for pol in range(2):
        clamped = np.zeros(symbols, dtype=bool)
        for part in parts[2 * pol: 2 * pol + 2]:
            flat = part.reshape(-1)
            t = np.arange(env.lanes, env.lanes + symbols)
            s = 511 * flat[2 * t - 6] + flat[2 * t - 5]
            r = (s + 128) >> 8
            clamped |= (r > 255) | (r < -256)
        counts.append(int(clamped.sum()))
    seen = [await env.read_reg("SAT_COUNT_X"), await env.read_reg("SAT_COUNT_Y")]
    outputs = env.twin.outputs
    if not any(np.any(beat[1] == 255) for beat in outputs) or not any(np.any(beat[1] == -256) for beat in outputs):
        env.fail("the twin never put a symbol on the clamp values")
    env.log.info(f"SAT_COUNT {seen}, {counts} clamped symbols in the designed beats")
    if seen != counts:
        env.fail(f"SAT_COUNT_X and SAT_COUNT_Y read {seen}, the rule gives {counts} for the designed beats")
    env.check()


@cocotb.test()
async def test_reset_as_writes_act(dut):
    """One-cycle resets in the cycle in which a tap command, an F write, a commit or a staging write acts."""
    env = EqEnv(dut)
    await env.start()
    bench = Bench(env)
    rng = np.random.default_rng(571)
    env.watchdog(12000)
    source = stream_beats(env, 700, seed=572)
    regs = env.regs
    beat = 0

    async def traffic(count):
        nonlocal beat
        env.send([part[beat:beat + count] for part in source])
        beat += count

    staged = rng.integers(-(1 << 20), 1 << 20, COMPONENTS)
    actions = (("load", regs.offset("TAP_CMD"), CMD_LOAD), ("centre", regs.offset("TAP_CMD"), CMD_CENTRE),
               ("orthogonal", regs.offset("TAP_CMD"), 4), ("capture", regs.offset("TAP_CMD"), CMD_CAPTURE),
               ("freq", regs.offset("FREQ_X"), 0x8000), ("commit", regs.offset("COMMIT"), 1),
               ("stage", regs.offset("MU"), 0x1F1F1F1F), ("clear", regs.offset("CTRL"), 1))
    burst = 60
    if full_size(env):
        actions = actions[::3]
        burst = 30
    for name, addr, data in actions:
        await bench.commit(mode=MODE_RDE, mu_rde=3, fhold=name == "freq", los_thr=0)
        bench.staged = np.zeros(COMPONENTS, dtype=np.int64)
        await bench.stage_taps(staged)
        await traffic(burst)
        await env.wait_cycles(burst - 15)

        # the reset is low in the cycle after the access, where the write acts
        request = await env.write(addr, data)
        if env.cycle != request.access_cycle + 1:
            env.fail(f"{name}: the reset starts in cycle {env.cycle}, not in the cycle after the access")
        env.reset_begin(1)
        await env.reset_done.wait()
        bench.last_commit = None
        await traffic(20)
        await env.wait_idle()
        for register in ("STATUS", "FREQ_X", "COMMIT_COUNT", "MU", "TAP_STAGE"):
            await env.read_reg(register, index=5 if register == "TAP_STAGE" else None)
        snapshot = await bench.capture()
        env.log.info(f"{name} acted in cycle {request.access_cycle + 1} under reset, "
                     f"xx[7] {snapshot[14]}, TAP_SNAP[1] {snapshot[1]}")
    await env.settle()
    env.check()


def pair_table():
    """Real parts of z4 for z1 = 16*m over every 9-bit m, one m for each value."""
    values = np.arange(-255, 256)
    a, b = np.meshgrid(values, values, indexing="ij")
    z1_i, z1_q = 16 * a.reshape(-1), 16 * b.reshape(-1)
    z2_i = (z1_i * z1_i - z1_q * z1_q + 512) >> 10
    z2_q = (2 * z1_i * z1_q + 512) >> 10
    z4_i = (z2_i * z2_i - z2_q * z2_q + 512) >> 10
    found, first = np.unique(z4_i, return_index=True)
    return found, (a.reshape(-1) + 1j * b.reshape(-1))[first]


class MeanPlanner:
    """Beats of eight search symbols that steer the X averaging register onto a chosen real part.

    Coarse beats put k pairs at z4 = -2^20 (or +261888), and a last beat makes the remainder from
    three pairs of 16 and m, z1 = 16*m, at ZSH 0. The other search lanes stay at zero.
    """

    def __init__(self):
        self.values, self.symbols = pair_table()
        self.geometry = Geometry.of(8)
        turn = 255 * np.exp(-0.75j * np.pi * np.arange(8))
        self.turn = np.round(turn.real) + 1j * np.round(turn.imag)

    def sum_of(self, lanes):
        return freq_sum(lanes.real.astype(np.int64), lanes.imag.astype(np.int64), 0, self.geometry)

    def coarse(self, pairs, sign):
        base = self.turn.copy() if sign < 0 else np.full(8, 255 + 0j)
        masks = {7: [1] * 8, 3: [1, 1, 0, 1, 1, 0, 1, 1], 2: [1, 1, 0, 1, 1, 0, 0, 0], 1: [1, 1, 0, 0, 0, 0, 0, 0],
                 0: [0] * 8}
        return base * np.array(masks[pairs])

    def remainder(self, total):
        for last in self.values[np.argsort(np.abs(self.values - total / 3))][:200]:
            hits = np.flatnonzero(np.isin(total - last - self.values, self.values))
            if hits.size:
                first = self.values[hits[0]]
                picks = [self.symbols[np.searchsorted(self.values, v)] for v in (first, total - last - first, last)]
                return np.array([16, picks[0], 0, 16, picks[1], 0, 16, picks[2]], dtype=np.complex128)
        return None

    def plan(self, target, favg):
        sign = -1 if target < 0 else 1
        margin, reach = (2_000_000, 2_500_000) if sign < 0 else (400_000, 700_000)
        acc_re, acc_im = 0, 0
        beats = []
        while len(beats) < 400:
            need = target - (acc_re - (acc_re >> favg))
            if 0 <= sign * need <= reach:
                lanes = self.remainder(need)
                if lanes is not None:
                    beats.append(lanes)
                    return beats
            for pairs in (7, 3, 2, 1, 0):
                lanes = self.coarse(pairs, sign)
                sum_re, sum_im = self.sum_of(lanes)
                if sign * (target - (acc_re - (acc_re >> favg) + sum_re)) > margin or pairs == 0:
                    break
            beats.append(lanes)
            acc_re, acc_im = acc_re - (acc_re >> favg) + sum_re, acc_im - (acc_im >> favg) + sum_im
        return None


@cocotb.test()
async def test_frequency_word_edges(dut):
    """The averaging register steered onto -2^27, -2^27 - 1, -2^28, 2^27 - 1 and 2^27, where the shift t changes."""
    env = EqEnv(dut)
    await env.start()
    bench = Bench(env)
    planner = MeanPlanner()
    env.watchdog(12000)
    favg = 10
    for target in (-(1 << 27), -(1 << 27) - 1, -(1 << 28), (1 << 27) - 1, 1 << 27):
        beats = planner.plan(target, favg)
        if beats is None:
            env.fail(f"no beats reach a register of {target}")
            continue

        # FAVG of 0 and a silent beat clear the register
        await bench.commit(mode=MODE_CMA, freeze=1, zsh=0, favg=0, los_thr=0)
        zero = np.zeros((1, env.lanes), dtype=np.complex128)
        env.send(bench.stream(zero, zero))
        await env.settle()
        await bench.commit(mode=MODE_CMA, freeze=1, zsh=0, favg=favg, los_thr=0)
        sym = np.zeros((len(beats), env.lanes), dtype=np.complex128)
        sym[:, bench.s0:bench.s0 + 8] = np.array(beats)
        env.send(bench.stream(sym, np.conj(sym)))
        count = 0
        while not env.idle():
            request = env.apb_request(False, env.regs.offset("FREQ_Y" if count % 2 else "FREQ_X"))
            count += 1
            await request.done.wait()
        await env.settle()
        acc = env.twin.freq_acc
        env.log.info(f"target {target}: registers {acc}, shift {mean_shift(*acc[0])}, F {env.twin.freq}")
        if acc[0][0] != target:
            env.fail(f"the twin's X register is {acc[0]}, the beats aimed at {target}")
        await env.read_reg("FREQ_X")
        await env.read_reg("FREQ_Y")
    env.check()


@cocotb.test()
async def test_freq_byte_write_meets_update(dut):
    """A one-byte FREQ write whose access cycle ends with an update, while F changes in both bytes every cycle."""
    env = EqEnv(dut)
    await env.start()
    bench = Bench(env)
    env.watchdog(4000)
    freq_write = CONFIG.freq_write

    # FAVG of 0: F of each beat is the angle of its own sum, 4 * arg(z1) with z1 = 16*m
    targets = (0x1234, -0x5678)
    patterns = []
    for target in targets:
        angle = 2 * np.pi * target / (4 * 65536)
        lanes = np.zeros(env.lanes, dtype=np.complex128)
        lanes[bench.s0] = 16
        lanes[bench.s0 + 1] = np.round(255 * np.cos(angle)) + 1j * np.round(255 * np.sin(angle))
        patterns.append(lanes)
    await bench.commit(mode=MODE_CMA, freeze=1, zsh=0, favg=0, los_thr=0)
    beats = 400
    sym = np.array([patterns[index % 2] for index in range(beats)])
    entered = len(env.entry_cycles)
    env.send(bench.stream(sym, sym))
    await env.wait_cycles(80)

    # F of each pattern as the twin forms it
    landed = {}
    checks = []
    for round_index, (register, strb, data) in enumerate(((("FREQ_X", 0x1, 0x99), ("FREQ_X", 0x2, 0x4400),
                                                            ("FREQ_Y", 0x1, 0x0F), ("FREQ_Y", 0x2, 0x8100)) * 4)):
        access = env.cycle + 3 + round_index % 2
        write = env.apb_request(True, env.regs.offset(register), data, strb=strb, access=access)
        read = env.apb_request(False, env.regs.offset(register), access=access + 3)
        await read.done.wait()
        checks.append((register, strb, data, access, read.rdata))
        await env.wait_cycles(5)
    await env.wait_idle()
    await env.settle()

    # F in a cycle is the value written by the update of the beat that entered FREQ_WRITE + 1 cycles earlier
    lead = env.entry_cycles[entered]
    values = []
    for target, lanes in zip(targets, patterns):
        values.append(freq_update(0, 0, lanes.real.astype(np.int64), lanes.imag.astype(np.int64), 0, 0,
                                  env.twin.geometry)[2])
    env.log.info(f"F of the two patterns {values}")
    checked = 0
    for register, strb, data, access, seen in checks:
        entry = access - freq_write - 1
        index = entry - (lead + 1)
        during = values[index % 2] if index >= 0 else None
        pol = 0 if register == "FREQ_X" else 1
        if during is None:
            continue
        checked += 1
        mask = 0xFF if strb == 1 else 0xFF00
        merged = ((during & 0xFFFF) & ~mask) | (data & mask)
        want = merged - 0x10000 if merged & 0x8000 else merged
        if seen is None or signed32(seen) != want:
            env.fail(f"{register} written {data:#06x} with strobe {strb:#x} in cycle {access}: reads "
                     f"{None if seen is None else signed32(seen)}, the rule gives {want} "
                     f"from F {during} of the access cycle")
    if checked < len(checks):
        env.fail(f"only {checked} of {len(checks)} writes met an update of a designed beat")
    env.check()


@cocotb.test()
async def test_commit_hold_cleared_by_reset(dut):
    """A commit, a one-cycle reset inside its hold, and a commit as the first transfer after the reset."""
    env = EqEnv(dut)
    await env.start()
    bench = Bench(env)
    env.watchdog(3000)
    half = 50 if full_size(env) else 150
    source = stream_beats(env, 2 * half, seed=581)
    env.send([part[:half] for part in source])
    for delay in (1, 5, COMMIT_HOLD - 2):
        await bench.stage(mode=MODE_RDE, mu_rde=5, los_thr=0)
        await env.write_reg("COMMIT", 1)
        await env.wait_cycles(delay - 1)
        env.reset_begin(1)

        # queued during the reset, so that its setup phase is the first cycle after it
        request = env.apb_request(True, env.regs.offset("COMMIT"), 1)
        await env.reset_done.wait()
        await request.done.wait()
        if request.access_cycle != 1 or request.slverr != 0:
            env.fail(f"delay {delay}: the commit after reset ended in cycle {request.access_cycle} "
                     f"with PSLVERR {request.slverr}")
        for register in ("STATUS", "COMMIT_COUNT", "REFUSE_COUNT", "MODE"):
            await env.read_reg(register)
        await env.wait_until(request.access_cycle + COMMIT_HOLD)
    env.send([part[half:] for part in source])
    await env.settle()
    env.check()


@cocotb.test()
async def test_carrier_phase_ties(dut):
    """Window sums that tie between test phases b and 32 - b in different halves of the argmin tree.

    Lanes repeat y, conj(y) and 0, so that the sum of every window is symmetric about phase 16, and
    y is large enough for the far phases to clamp. The lower phase must win.
    """
    env = EqEnv(dut)
    await env.start()
    bench = Bench(env)
    env.watchdog(8000)
    step = 2 * np.pi * 32 / 4096
    for phase in (5, 6, 9):
        for radius, grid in ((200, 141), (250, 176)):
            angle = np.pi / 4 + phase * step
            y = np.round(radius * np.cos(angle)) + 1j * np.round(radius * np.sin(angle))
            lanes = np.resize(np.array([y, np.conj(y), 0]), env.lanes)
            await bench.commit(mode=MODE_DD, fmt=QPSK, grid=grid, car_n=7, errsh_dd=0, mu_dd=0, los_thr=0, fhold=1)
            await probe_errors(bench, lanes, np.roll(lanes, 1))
            winners = set(int(p) // 32 for p in env.twin.trace[-1]["phase"].reshape(-1))
            env.log.info(f"b = {phase}, |y| = {radius}, G = {grid}: phases won {sorted(winners)}")
            if phase not in winners:
                env.fail(f"b = {phase}, G = {grid}: the twin chose phases {sorted(winners)}")
    await env.settle()
    env.check()
