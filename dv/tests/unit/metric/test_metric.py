import collections
import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from ncmodel import fixed
from ncmodel.config import (
    ANGLE_W,
    FMT_QPSK,
    GEOMETRY_ANGLES,
    MAG_W,
    METRIC_EUCLID,
    METRIC_PMAP,
    METRIC_W,
    NUM_RINGS,
    NUM_THR,
    PHASES,
    PROD_W,
    PWL_SEGS,
    RING_COUNT,
    RING_GEOMETRY,
    Config,
    pack_banks,
    pack_lanes,
    pack_tag,
    unpack_lanes,
    unpack_tag,
)

LANES = 8
LAT_METRIC = 12
COMMIT_LEAD = 4

# The metric's settings tree may take as long as a beat does in the block from
# commit to the metric (commit lead, input register, polar and tracker), so a
# bank is loaded this many cycles ahead of its first beat.
BANK_LEAD = COMMIT_LEAD + 1 + 7 + 2

WATCHDOG_CYCLES = 60000
FORMAT_SCALE = {0: 48, 1: 48, 2: 24, 3: 12}
SHIFTS = range(8)
PHASE_STEP = 32
DTHETA_MAX = 512
MAG_MAX = (1 << MAG_W) - 1
METRIC_MAX = (1 << METRIC_W) - 1
WEIGHT_MAX = fixed.WEIGHT_MAX
ROOT_IDX_W = fixed.ROOT_IDX_W
A_FRAC = fixed.A_FRAC
DT_DROP = fixed.DT_DROP
A_MAX = fixed.a_limit()
LADDER_RADIUS = 400


class Harness:
    """Drives on the falling edge and checks on the rising edge."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = np.random.default_rng(seed)
        random.seed(seed)
        self.banks = [Config.default(), Config.default()]
        self.expected = collections.deque()
        self.in_flight = [0, 0]
        self.cycle = 0
        self.checked = 0
        self.failures = []
        self.bank = 0
        self.epoch = 0
        self.watchdog = WATCHDOG_CYCLES

    async def start(self):
        dut = self.dut
        dut.i_rst_n.value = 0
        dut.i_tag.value = 0
        dut.i_mag.value = 0
        dut.i_angle.value = 0
        dut.i_bank.value = pack_banks(*self.banks)
        Clock(dut.i_clk, 2, unit="ns").start()
        for _ in range(3):
            await self.step(None, reset=True)

    def fail(self, text):
        self.failures.append(text)
        self.dut._log.error(text)

    async def step(self, beat=None, reset=False, bank=None):
        """One clock: beat is (mag, angle, first) or None for a gap."""
        dut = self.dut
        bank = self.bank if bank is None else bank
        self.watchdog -= 1
        if self.watchdog < 0:
            raise AssertionError(f"watchdog: no finish within {WATCHDOG_CYCLES} cycles")
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 0 if reset else 1
        dut.i_bank.value = pack_banks(*self.banks)
        if beat is None:
            dut.i_tag.value = pack_tag(0, random.getrandbits(1), random.getrandbits(8), random.getrandbits(1))
            dut.i_mag.value = random.getrandbits(MAG_W * LANES)
            dut.i_angle.value = random.getrandbits(ANGLE_W * LANES)
        else:
            mag, angle, first = beat
            dut.i_tag.value = pack_tag(1, bank, self.epoch, first)
            dut.i_mag.value = pack_lanes(mag, MAG_W)
            dut.i_angle.value = pack_lanes(angle, ANGLE_W)
        await RisingEdge(dut.i_clk)
        self.cycle += 1
        if reset:
            self.expected.clear()
            self.in_flight = [0, 0]
        elif beat is not None:
            mag, angle, first = beat
            cfg = self.banks[bank]
            tag = {"valid": 1, "bank": bank, "epoch": self.epoch, "first": first}
            want = fixed.metric(np.asarray(mag), np.asarray(angle), cfg)
            self.expected.append((self.cycle, tag, cfg, np.asarray(mag), np.asarray(angle), want))
            self.in_flight[bank] += 1
        await ReadOnly()
        self.check(reset)

    def check(self, reset):
        dut = self.dut
        try:
            tag = unpack_tag(dut.o_tag.value.to_unsigned())
        except ValueError:
            self.fail(f"cycle {self.cycle}: o_tag is not known")
            return
        if reset:
            if tag["valid"]:
                self.fail(f"cycle {self.cycle}: output valid during reset")
            return
        if not tag["valid"]:
            return
        if not self.expected:
            self.fail(f"cycle {self.cycle}: unexpected output beat {tag}")
            return
        sent_cycle, want_tag, cfg, mag, angle, want = self.expected.popleft()
        index = self.checked
        self.checked += 1
        self.in_flight[want_tag["bank"]] -= 1
        # a beat captured at edge n is presented after edge n + latency - 1
        if self.cycle != sent_cycle + LAT_METRIC - 1:
            self.fail(f"beat {index}: left at cycle {self.cycle}, expected {sent_cycle + LAT_METRIC - 1}")
        if tag != want_tag:
            self.fail(f"beat {index}: tag {tag}, expected {want_tag}")
        try:
            seen = unpack_lanes(dut.o_metric.value.to_unsigned(), METRIC_W, LANES * PHASES)
        except ValueError:
            self.fail(f"beat {index}: o_metric is not known")
            return
        seen = seen.reshape(LANES, PHASES)
        if not np.array_equal(seen, want):
            lane, phase = np.argwhere(seen != want)[0]
            self.fail(
                f"beat {index} bank {want_tag['bank']} lane {lane} phase {phase}: "
                f"mag {mag[lane]} angle {angle[lane]} fmt {cfg.fmt} metric {cfg.metric} "
                f"shift {cfg.metric_shift} {describe_cell(cfg, mag[lane], angle[lane], phase)}: "
                f"expected {want[lane, phase]}, seen {seen[lane, phase]} "
                f"({int((seen != want).sum())} cells differ)"
            )

    async def commit(self, cfg, valid_prob=1.0):
        """Load the idle bank once its beats have left, then switch to it."""
        target = self.bank ^ 1
        while self.in_flight[target]:
            await self.traffic(valid_prob)
        self.banks[target] = cfg
        for _ in range(BANK_LEAD):
            await self.traffic(valid_prob)
        self.bank = target
        self.epoch = (self.epoch + 1) % 256

    async def load(self, bank0, bank1):
        """Load both banks once every beat has left."""
        while self.expected:
            await self.step(None)
        self.banks = [bank0, bank1]
        for _ in range(BANK_LEAD):
            await self.step(None)
        self.epoch = (self.epoch + 1) % 256

    async def traffic(self, valid_prob):
        if self.rng.random() < valid_prob:
            mag, angle = random_beat(self.rng, self.banks[self.bank])
            await self.step((mag, angle, 0))
        else:
            await self.step(None)

    async def play(self, plan):
        first = 0
        for step in plan.steps:
            if step[0] == "commit":
                await self.commit(step[1])
                first = 1
            elif step[0] == "load":
                await self.load(step[1], step[2])
                first = 1
            elif step[0] == "gap":
                await self.step(None)
            else:
                _, mag, angle, bank = step
                await self.step((mag, angle, first), bank=bank)
                first = 0

    async def finish(self):
        for _ in range(LAT_METRIC + 3):
            await self.step(None)
        if self.expected:
            self.fail(f"{len(self.expected)} beats did not leave")
        self.dut._log.info(f"{self.checked} beats checked")
        assert self.checked > 0, "no beat was checked"
        assert not self.failures, f"{len(self.failures)} mismatches, first: {self.failures[0]}"


class Plan:
    """Banks and beats of a directed test, built and checked on the model alone."""

    def __init__(self):
        self.steps = []
        self.bank = 0
        self.banks = [Config.default(), Config.default()]

    def commit(self, cfg):
        self.bank ^= 1
        self.banks[self.bank] = cfg
        self.steps.append(("commit", cfg))

    def load(self, bank0, bank1):
        self.banks = [bank0, bank1]
        self.steps.append(("load", bank0, bank1))

    def gap(self):
        self.steps.append(("gap",))

    def beat(self, mag, angle, bank=None):
        assert len(mag) == LANES and len(angle) == LANES
        mag = [int(m) for m in mag]
        angle = [int(a) for a in angle]
        self.steps.append(("beat", mag, angle, bank))
        cfg = self.banks[self.bank if bank is None else bank]
        return fixed.metric(np.asarray(mag), np.asarray(angle), cfg)

    def beats(self):
        return sum(step[0] == "beat" for step in self.steps)


# cell terms of the specification, from the model's helpers

def radial_raw(mag, radius, shift):
    return ((np.asarray(mag, dtype=np.int64) - radius) ** 2) >> shift


def angle_raw(w, shift, dtheta):
    """a before the limit at A_MAX"""
    root, sa = fixed.weight_root(w, shift)
    return (root * (np.asarray(dtheta, dtype=np.int64) >> DT_DROP)) >> sa


def angle_term(w, shift, dtheta):
    a = np.minimum(angle_raw(w, shift, dtheta), A_MAX)
    return (a * a) >> (2 * A_FRAC)


def root_index(v):
    v = int(v)
    e = 0 if v < 1 << ROOT_IDX_W else (v.bit_length() - ROOT_IDX_W + 1) // 2
    return v >> (2 * e)


def describe_cell(cfg, mag, angle, phase):
    """Internal values of the selected ring's candidate, for mismatch reports."""
    ring = int(fixed.ring_select(np.array([mag]), cfg)[0])
    radius = cfg.radius[ring]
    w = int(fixed.weight(np.array([radius * mag]), cfg)[0])
    dtheta = int(fixed.angle_distance(np.array([angle]), RING_GEOMETRY[cfg.fmt][ring])[0, phase])
    root, sa = fixed.weight_root(np.array([w]), cfg.metric_shift)
    raw = int(angle_raw(np.array([w]), cfg.metric_shift, dtheta)[0])
    rad = min(int(radial_raw(mag, radius, cfg.metric_shift)), METRIC_MAX)
    return f"(ring {ring}: rad {rad} w {w} root {int(root[0])} sa {int(sa[0])} dtheta {dtheta} a {min(raw, A_MAX)})"


# stimulus helpers

def qpsk(shift, radius=LADDER_RADIUS, metric=METRIC_PMAP):
    cfg = Config.default()
    cfg.fmt = FMT_QPSK
    cfg.metric = metric
    cfg.metric_shift = shift
    cfg.radius = [radius] + [0] * (NUM_RINGS - 1)
    return cfg


def ladder(shift, weights, radius=LADDER_RADIUS):
    """QPSK bank in which magnitude radius - 4 + s falls in weight segment s.

    Every slope is zero, so segment s gives exactly the weight weights[s], and
    lane s of a ladder beat sits within four counts of the radius.
    """
    cfg = qpsk(shift, radius)
    cfg.pwl_bp = [0] + [radius * (radius - 4 + s) for s in range(1, PWL_SEGS)]
    assert cfg.pwl_bp[-1] < 1 << PROD_W
    cfg.pwl_slope = [0] * PWL_SEGS
    cfg.pwl_icpt = [int(w) for w in weights]
    return cfg


def flat(shift, w, radius=LADDER_RADIUS):
    cfg = qpsk(shift, radius)
    cfg.pwl_slope = [0] * PWL_SEGS
    cfg.pwl_icpt = [int(w)] * PWL_SEGS
    return cfg


def ladder_mags(radius=LADDER_RADIUS):
    return [radius - 4 + s for s in range(LANES)]


def check_ladder(cfg, weights):
    mags = np.array(ladder_mags(cfg.radius[0]))
    assert np.array_equal(fixed.weight(cfg.radius[0] * mags, cfg), weights)


def angle_at(dtheta, phase, quadrant=0):
    """Angle whose cell phase lies dtheta from the single point (512) of a QPSK ring."""
    angle = (GEOMETRY_ANGLES[0][0] + dtheta + PHASE_STEP * phase) % 1024 + 1024 * quadrant
    assert fixed.angle_distance(np.array([angle]), 0)[0, phase] == dtheta
    return angle


def first_reaching(w, shift, target):
    """Smallest dtheta whose raw angle distance reaches target, or None."""
    raw = angle_raw(np.full(DTHETA_MAX + 1, w), shift, np.arange(DTHETA_MAX + 1))
    hits = np.flatnonzero(raw >= target)
    return int(hits[0]) if hits.size else None


def saturation_weights(shift, count=LANES):
    """Weights whose raw distance lands exactly on A_MAX - 1, A_MAX and A_MAX + 1.

    The picks are spread over the exponents e of the root table.
    """
    w = np.arange(1, WEIGHT_MAX + 1)
    root, sa = fixed.weight_root(w, shift)
    exact = np.ones(w.shape, dtype=bool)
    for target in (A_MAX - 1, A_MAX, A_MAX + 1):
        dtheta = -(-(target << sa) // root) << DT_DROP
        exact &= (dtheta <= DTHETA_MAX) & (angle_raw(w, shift, dtheta) == target)
    groups = [list(w[exact & (sa == s)]) for s in sorted(set(sa[exact]))]
    assert groups, f"shift {shift}: no weight reaches A_MAX exactly"
    picks = []
    while len(picks) < count and any(groups):
        for group in groups:
            if group and len(picks) < count:
                picks.append(int(group.pop(len(group) // 2)))
    return [picks[index % len(picks)] for index in range(count)]


def random_phases(rng):
    return [int(p) for p in rng.integers(0, PHASES, LANES)]


def near_rings(rng, cfg, count):
    """Magnitudes near the programmed radii, thresholds and the range ends."""
    rings = RING_COUNT[cfg.fmt]
    points = list(cfg.radius[:rings]) + list(cfg.thr[: rings - 1]) + [0, MAG_MAX]
    base = rng.choice(points, count)
    return np.clip(base + rng.integers(-3, 4, count), 0, MAG_MAX)


def random_beat(rng, cfg):
    if rng.random() < 0.5:
        mag = near_rings(rng, cfg, LANES)
    else:
        mag = rng.integers(0, MAG_MAX + 1, LANES)
    angle = rng.integers(0, 4096, LANES)
    return mag, angle


def random_config(rng):
    fmt = int(rng.integers(0, 4))
    metric = int(rng.integers(0, 2))
    d = FORMAT_SCALE[fmt] * float(rng.uniform(0.8, 1.2))
    k = float(rng.choice([0.0, 1e-6, 4e-6, 2e-5])) if metric else 0.0
    return Config.for_format(fmt, d, "pmap" if metric else "euclid", k)


# directed plans

def weight_extremes_plan(rng):
    plan = Plan()
    mags = ladder_mags()
    table = fixed.root_table()

    for shift in SHIFTS:
        assert fixed.weight_root(np.array([0]), shift)[0][0] == 0
        for weights in ([0, WEIGHT_MAX] * 4, [WEIGHT_MAX, 0] * 4):
            cfg = ladder(shift, weights)
            check_ladder(cfg, weights)
            plan.commit(cfg)
            v = WEIGHT_MAX << (shift % 2)
            assert fixed.weight_root(np.array([WEIGHT_MAX]), shift)[0][0] == table[root_index(v)]
            for dtheta in (0, DTHETA_MAX, 1, DTHETA_MAX - 1, None):
                if dtheta is None:
                    angle = rng.integers(0, 4096, LANES)
                else:
                    angle = [angle_at(dtheta, p, q % 4) for q, p in enumerate(random_phases(rng))]
                want = plan.beat(mags, angle)
                zero = [lane for lane in range(LANES) if weights[lane] == 0]
                rad = np.minimum(radial_raw(np.array(mags)[zero], LADDER_RADIUS, shift), METRIC_MAX)
                assert np.array_equal(want[zero], np.repeat(rad[:, None], PHASES, axis=1))

        # magnitudes far from the radius reach the end segments
        plan.beat(rng.integers(0, MAG_MAX + 1, LANES), rng.integers(0, 4096, LANES))

    # weights clamped by a slope that drives past either limit
    for shift in (0, 3, 7):
        for icpt, slope, limit in ((WEIGHT_MAX, 32767, WEIGHT_MAX), (0, -32768, 0)):
            cfg = flat(shift, icpt)
            cfg.pwl_bp = [0] + [(1 << 20) - 1] * (PWL_SEGS - 1)
            cfg.pwl_slope = [slope] * PWL_SEGS
            plan.commit(cfg)
            for _ in range(3):
                mag = rng.integers(34, MAG_MAX + 1, LANES)
                assert np.all(fixed.weight(LADDER_RADIUS * mag, cfg) == limit)
                plan.beat(mag, rng.integers(0, 4096, LANES))

    # Euclidean weight at the largest product
    largest = int(fixed.weight(np.arange(MAG_MAX * MAG_MAX + 1), Config.default()).max())
    for shift in SHIFTS:
        cfg = qpsk(shift, MAG_MAX, METRIC_EUCLID)
        plan.commit(cfg)
        assert fixed.weight(np.array([MAG_MAX * MAG_MAX]), cfg)[0] == largest
        for dtheta in (DTHETA_MAX, None):
            mag = [MAG_MAX] * (LANES // 2) + list(rng.integers(MAG_MAX - 8, MAG_MAX + 1, LANES // 2))
            if dtheta is None:
                angle = rng.integers(0, 4096, LANES)
            else:
                angle = [angle_at(dtheta, p) for p in random_phases(rng)]
            plan.beat(mag, angle)
    return plan


def angle_saturation_plan(rng):
    plan = Plan()
    mags = ladder_mags()
    targets = (A_MAX - 1, A_MAX, A_MAX + 1)

    for shift in SHIFTS:
        weights = saturation_weights(shift)
        cfg = ladder(shift, weights)
        check_ladder(cfg, weights)
        plan.commit(cfg)
        rad = np.minimum(radial_raw(np.array(mags), LADDER_RADIUS, shift), METRIC_MAX)

        for target in targets:
            phases = random_phases(rng)
            dthetas = [first_reaching(w, shift, target) for w in weights]
            want = plan.beat(mags, [angle_at(d, p, rng.integers(0, 4)) for d, p in zip(dthetas, phases)])
            for lane in range(LANES):
                assert angle_raw(weights[lane], shift, dthetas[lane]) == target
                cell = want[lane, phases[lane]]
                if target < A_MAX:
                    term = (target * target) >> (2 * A_FRAC)
                    assert term < METRIC_MAX and cell == min(rad[lane] + term, METRIC_MAX)
                else:
                    assert cell == METRIC_MAX

        # dtheta 512 in cell p and 0 in cell p + 16
        phases = random_phases(rng)
        want = plan.beat(mags, [angle_at(DTHETA_MAX, p) for p in phases])
        for lane in range(LANES):
            assert want[lane, (phases[lane] + PHASES // 2) % PHASES] == rad[lane]
            assert want[lane, phases[lane]] == METRIC_MAX

        # random angles under the same weights
        plan.beat(mags, rng.integers(0, 4096, LANES))

    # the largest product root*dtheta that leaves a below A_MAX
    best = None
    for shift in SHIFTS:
        w = np.arange(WEIGHT_MAX + 1)
        root, _ = fixed.weight_root(w, shift)
        below = angle_raw(w, shift, DTHETA_MAX) < A_MAX
        product = np.where(below, root * (DTHETA_MAX >> DT_DROP), -1)
        index = int(np.argmax(product))
        if best is None or product[index] > best[0]:
            best = (int(product[index]), shift, int(w[index]))
    product, shift, w = best
    assert product.bit_length() == (int(fixed.root_table().max()) * (DTHETA_MAX >> DT_DROP)).bit_length()
    cfg = flat(shift, w)
    plan.commit(cfg)
    phases = random_phases(rng)
    want = plan.beat(mags, [angle_at(DTHETA_MAX, p) for p in phases])
    for lane in range(LANES):
        assert want[lane, phases[lane]] < METRIC_MAX
    return plan


def metric_saturation_plan(rng):
    plan = Plan()
    for shift in SHIFTS:
        w = saturation_weights(shift, 1)[0]
        gap = np.arange(MAG_MAX + 1)
        rad = gap**2 >> shift
        below = int(gap[rad < METRIC_MAX][-1])
        reach = int(gap[rad >= METRIC_MAX][0])
        over = int(gap[rad > METRIC_MAX][0])
        radial_gaps = [below, reach, over, MAG_MAX, below - 1, over + 1, 0, 1]

        dtheta = np.arange(DTHETA_MAX + 1)
        term = angle_term(w, shift, dtheta)
        a_below = first_reaching(w, shift, A_MAX - 1)
        a_max = first_reaching(w, shift, A_MAX)

        # radial and angular terms that each stay below 4095 and sum to about it
        sums = rad[:, None] + term[None, :]
        usable = (rad[:, None] >= 512) & (rad[:, None] < METRIC_MAX)
        usable = usable & (term[None, :] >= 512) & (term[None, :] < METRIC_MAX)
        pairs = []
        for target in (METRIC_MAX - 1, METRIC_MAX, METRIC_MAX + 1):
            hit = np.argwhere(usable & (sums == target))
            if not hit.size:
                hit = np.argwhere(usable & (sums >= target))
                hit = hit[sums[hit[:, 0], hit[:, 1]] == sums[hit[:, 0], hit[:, 1]].min()]
            balance = np.abs(rad[hit[:, 0]] - term[hit[:, 1]])
            pairs.append(tuple(int(v) for v in hit[int(np.argmin(balance))]))
        pairs += [
            (over, a_below),
            (over, a_max),
            (0, a_max),
            (0, a_below),
            (MAG_MAX, DTHETA_MAX),
        ]

        for radius, sign in ((0, 1), (MAG_MAX, -1)):
            cfg = flat(shift, w, radius)
            plan.commit(cfg)

            # radial term alone, in the cell with dtheta 0
            phases = random_phases(rng)
            want = plan.beat([radius + sign * g for g in radial_gaps], [angle_at(0, p) for p in phases])
            for lane, g in enumerate(radial_gaps):
                assert want[lane, phases[lane]] == min(int(rad[g]), METRIC_MAX)

            # sums, angular term alone and both saturated
            assert len(pairs) == LANES
            phases = random_phases(rng)
            mags = [radius + sign * g for g, _ in pairs]
            want = plan.beat(mags, [angle_at(d, p) for (_, d), p in zip(pairs, phases)])
            for lane, (g, d) in enumerate(pairs):
                expect = min(min(int(rad[g]), METRIC_MAX) + int(term[d]), METRIC_MAX)
                assert want[lane, phases[lane]] == expect
    return plan


def metric_shift_plan(rng):
    plan = Plan()
    half = 1 << (ROOT_IDX_W - 1)
    weights = [1, 2, half - 1, half, half + 1, 5000, (WEIGHT_MAX + 1) // 2 - 1, (WEIGHT_MAX + 1) // 2]
    formats = [
        Config.for_format(fmt, FORMAT_SCALE[fmt], metric, 4e-6 if metric == "pmap" else 0.0)
        for fmt in (1, 2)
        for metric in ("euclid", "pmap")
    ]
    stimulus = [(ladder_mags(), rng.integers(0, 4096, LANES)) for _ in range(3)]
    previous = None

    for shift in SHIFTS:
        # odd shifts take the root of v = 2w and shift by one more
        for w in weights:
            root, sa = fixed.weight_root(np.array([w]), shift)
            if shift % 2:
                root_even, sa_even = fixed.weight_root(np.array([2 * w]), shift - 1)
                assert root[0] == root_even[0] and sa[0] == sa_even[0] + 1
            assert root[0] == fixed.root_table()[root_index(w << (shift % 2))]

        cfg = ladder(shift, weights)
        check_ladder(cfg, weights)
        plan.commit(cfg)
        results = [plan.beat(mag, angle) for mag, angle in stimulus]
        if previous is not None:
            assert all(not np.array_equal(a, b) for a, b in zip(results, previous))
        previous = results

        for base in formats:
            cfg = base.copy()
            cfg.metric_shift = shift
            plan.commit(cfg)
            for _ in range(6):
                plan.beat(*random_beat(rng, cfg))
    return plan


def root_edges_plan(rng):
    plan = Plan()
    table = fixed.root_table()
    edge = 1 << ROOT_IDX_W
    largest = {0: WEIGHT_MAX, 1: WEIGHT_MAX << 1}

    # v at the first index, below and at each change of e, and the largest v
    for parity in (0, 1):
        values = [1 << parity, edge - 1 - parity, edge, edge + (1 << parity)]
        bit = ROOT_IDX_W + 1
        while (1 << bit) <= largest[parity]:
            values += [(1 << bit) - (1 << parity), 1 << bit]
            bit += 1
        values += [largest[parity] - (1 << parity), largest[parity]]
        values = sorted(set(values))
        for v in values:
            assert v % (1 << parity) == 0
        below, _ = fixed.weight_root(np.array([(edge - 1) >> parity]), parity)
        at, _ = fixed.weight_root(np.array([edge >> parity]), parity)
        assert below[0] == table[(edge - 1) & ~parity] and at[0] == table[edge >> 2]

        for group, start in enumerate(range(0, len(values), LANES)):
            chunk = values[start : start + LANES]
            chunk = [chunk[lane % len(chunk)] for lane in range(LANES)]
            weights = [v >> parity for v in chunk]
            shift = parity + 2 * (group % 4)
            cfg = ladder(shift, weights)
            check_ladder(cfg, weights)
            plan.commit(cfg)
            root, _ = fixed.weight_root(np.array(weights), shift)
            assert np.array_equal(root, table[[root_index(v) for v in chunk]])
            for dtheta in (DTHETA_MAX, 1, None):
                if dtheta is None:
                    angle = rng.integers(0, 4096, LANES)
                else:
                    angle = [angle_at(dtheta, p) for p in random_phases(rng)]
                plan.beat(ladder_mags(), angle)

    # Euclidean weights found by a scan of radius and magnitude
    euclid = Config.default()
    span = np.arange(MAG_MAX + 1)
    found = fixed.weight(span[:, None] * span[None, :], euclid)
    for shift in (0, 3, 4, 7):
        for target in ((edge - 1) >> (shift % 2), edge >> (shift % 2)):
            hits = np.argwhere(found == target)
            radius, mag = hits[int(np.argmin(np.abs(hits[:, 0] - hits[:, 1])))]
            mags = [int(m) for m in np.clip(mag - 3 + np.arange(LANES), 0, MAG_MAX)]
            cfg = qpsk(shift, int(radius), METRIC_EUCLID)
            assert target in fixed.weight(radius * np.array(mags), cfg)
            plan.commit(cfg)
            for dtheta in (DTHETA_MAX, None):
                if dtheta is None:
                    angle = rng.integers(0, 4096, LANES)
                else:
                    angle = [angle_at(dtheta, p) for p in random_phases(rng)]
                plan.beat(mags, angle)
    return plan


def alternate_banks_plan(rng):
    plan = Plan()
    spread = [255, 256, 511, 512, 1000, 5000, 8192, WEIGHT_MAX]
    rising = [100, 200, 300, 400, 500, 600, 700, 800]
    pairs = [
        (
            ladder(2, [0, 90, 255, 256, 1023, 4096, 9000, WEIGHT_MAX]),
            ladder(5, [WEIGHT_MAX, 7, 300, 128, 2048, 8191, 12000, 1]),
        ),
        (ladder(3, spread), ladder(4, spread)),
        (ladder(1, rising), ladder(1, rising[::-1])),
        (Config.for_format(1, 48, "euclid"), Config.for_format(2, 24, "pmap", 4e-6, metric_shift=1)),
        (Config.for_format(3, 12, "pmap", 2e-5, metric_shift=7), Config.for_format(0, 48, "euclid", metric_shift=0)),
    ]
    for _ in range(2):
        first, second = random_config(rng), random_config(rng)
        first.metric_shift, second.metric_shift = (int(v) for v in rng.choice(8, 2, replace=False))
        pairs.append((first, second))

    for bank0, bank1 in pairs:
        plan.load(bank0, bank1)
        for index in range(12):
            if all(cfg.fmt == FMT_QPSK and cfg.radius[0] == LADDER_RADIUS for cfg in (bank0, bank1)):
                mag = ladder_mags()
            else:
                cfg = [bank0, bank1][index % 2]
                mag = rng.choice(cfg.radius[: RING_COUNT[cfg.fmt]], LANES) + rng.integers(-20, 21, LANES)
                mag = np.clip(mag, 0, MAG_MAX)
            angle = rng.integers(0, 4096, LANES)
            first = plan.beat(mag, angle, bank=0)
            second = plan.beat(mag, angle, bank=1)
            assert not np.array_equal(first, second)

        # random banks with gaps
        for _ in range(16):
            if rng.random() < 0.25:
                plan.gap()
            bank = int(rng.integers(0, 2))
            plan.beat(*random_beat(rng, [bank0, bank1][bank]), bank=bank)
    return plan


async def run_stream(harness, cfgs, beats_per_cfg, valid_prob):
    rng = harness.rng
    for cfg in cfgs:
        await harness.commit(cfg, valid_prob)
        for index in range(beats_per_cfg):
            if rng.random() > valid_prob:
                await harness.step(None)
            mag, angle = random_beat(rng, cfg)
            await harness.step((mag, angle, int(index == 0)))


async def run_plan(dut, seed, build):
    harness = Harness(dut, seed)
    plan = build(np.random.default_rng(seed))
    dut._log.info(f"{plan.beats()} directed beats")
    await harness.start()
    await harness.play(plan)
    await harness.finish()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_formats_random(dut):
    """every format and both metrics, random magnitudes and angles, random gaps"""
    harness = Harness(dut, 101)
    await harness.start()
    cfgs = []
    for fmt in range(4):
        for metric in ("euclid", "pmap"):
            k = 4e-6 if metric == "pmap" else 0.0
            cfgs.append(Config.for_format(fmt, FORMAT_SCALE[fmt], metric, k))
    cfgs += [random_config(harness.rng) for _ in range(8)]
    await run_stream(harness, cfgs, 50, 0.75)
    await harness.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_full_rate(dut):
    """back-to-back beats, every beat leaves exactly LAT_METRIC cycles later"""
    harness = Harness(dut, 202)
    await harness.start()
    await run_stream(harness, [Config.for_format(2, 24, "pmap", 4e-6), Config.default()], 60, 1.0)
    await harness.finish()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_corners(dut):
    """zero and saturated magnitude, thresholds, radii, angle midpoints and quadrant edges"""
    harness = Harness(dut, 303)
    await harness.start()
    rng = harness.rng
    for fmt in range(4):
        for metric in ("euclid", "pmap"):
            cfg = Config.for_format(fmt, FORMAT_SCALE[fmt], metric, 2e-5 if metric == "pmap" else 0.0)
            await harness.commit(cfg)
            rings = RING_COUNT[fmt]
            mags = [0, 1, 1023, 1022, 597, 596]
            for c in range(rings):
                mags += [cfg.radius[c], cfg.radius[c] + 1]
            for i in range(rings - 1):
                mags += [cfg.thr[i] - 1, cfg.thr[i], cfg.thr[i] + 1]
            angles = [0, 1, 1023, 1024, 2047, 2048, 4095, 31, 32, 33]
            for g in RING_GEOMETRY[fmt]:
                points = GEOMETRY_ANGLES[g]
                for a, b in zip(points, points[1:]):
                    mid = (a + b) // 2
                    angles += [mid, mid + 1, a + 16, b - 16]
                angles += [points[0], points[-1]]
            pairs = [(m, a) for m in mags for a in angles]
            rng.shuffle(pairs)
            pairs += [(0, 0)] * (-len(pairs) % LANES)
            for start in range(0, min(len(pairs), 60 * LANES), LANES):
                chunk = pairs[start : start + LANES]
                await harness.step(([p[0] for p in chunk], [p[1] for p in chunk], int(start == 0)))
    await harness.finish()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_stale_thresholds(dut):
    """thresholds above R-2 left from 256-QAM have no effect under a smaller format"""
    harness = Harness(dut, 404)
    await harness.start()
    large = Config.for_format(3, 12)
    cfgs = []
    for fmt in range(3):
        for metric in ("euclid", "pmap"):
            cfg = Config.for_format(fmt, FORMAT_SCALE[fmt], metric, 4e-6 if metric == "pmap" else 0.0)
            rings = RING_COUNT[fmt]
            cfg.thr = list(cfg.thr[: rings - 1]) + list(large.thr[rings - 1 :])
            cfg.radius = list(cfg.radius[:rings]) + list(large.radius[rings:])
            cfgs.append(cfg)
    await run_stream(harness, cfgs, 40, 0.9)
    await harness.finish()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_random_banks(dut):
    """random content in every bank field, including ties between candidate rings"""
    harness = Harness(dut, 505)
    await harness.start()
    rng = harness.rng
    cfgs = []
    for index in range(10):
        cfg = random_config(rng)
        cfg.metric_shift = int(rng.integers(0, 8))
        if index % 2:
            cfg.metric = int(rng.integers(0, 2))
            cfg.thr = [int(v) for v in np.sort(rng.integers(0, 1024, NUM_THR))]
            cfg.radius = [int(v) for v in rng.integers(0, 1024, 32)]
            cfg.pwl_bp = [int(v) for v in np.sort(rng.integers(0, 1 << 20, PWL_SEGS))]
            cfg.pwl_slope = [int(v) for v in rng.integers(-(1 << 15), 1 << 15, PWL_SEGS)]
            cfg.pwl_icpt = [int(v) for v in rng.integers(0, 1 << 14, PWL_SEGS)]
        else:
            # equal neighbouring radii make candidate metrics tie
            for c in range(0, 31, 2):
                cfg.radius[c + 1] = cfg.radius[c]
        cfgs.append(cfg)
    await run_stream(harness, cfgs, 30, 0.8)
    await harness.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_reset_mid_stream(dut):
    """reset with beats in flight, then traffic from the first cycle after reset"""
    harness = Harness(dut, 606)
    await harness.start()
    await run_stream(harness, [Config.for_format(1, 48, "pmap", 4e-6)], 6, 1.0)
    for _ in range(2):
        mag, angle = random_beat(harness.rng, harness.banks[harness.bank])
        await harness.step((mag, angle, 0), reset=True)
    harness.banks = [Config.default(), Config.default()]
    harness.bank = 0
    harness.epoch = 0
    await run_stream(harness, [Config.for_format(3, 12)], 20, 0.8)
    await harness.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_breakpoint_products(dut):
    """a product equal to a breakpoint falls in the segment that starts there"""
    harness = Harness(dut, 707)
    await harness.start()
    rng = harness.rng
    cfg = Config.for_format(1, 48, "pmap", 0.0)
    mags = [200, 240, 250, 260, 300, 330, 340]
    cfg.pwl_bp = [0] + [cfg.radius[1] * m for m in mags]
    cfg.pwl_slope = [0] * PWL_SEGS
    cfg.pwl_icpt = [16383 if s % 2 else 0 for s in range(PWL_SEGS)]
    await harness.commit(cfg, 1.0)
    for index in range(20):
        mag = [mags[(index + lane) % len(mags)] for lane in range(LANES)]
        angle = rng.integers(0, 4096, LANES)
        await harness.step((mag, angle, int(index == 0)))
    await harness.finish()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_weight_extremes(dut):
    """w = 0 and w = 16383 in pMAP at every shift, clamped slopes, Euclidean at the largest product"""
    await run_plan(dut, 808, weight_extremes_plan)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_angle_saturation(dut):
    """a just below, at and above A_MAX at every shift, dtheta 0 and 512, the largest unsaturated product"""
    await run_plan(dut, 909, angle_saturation_plan)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_metric_saturation(dut):
    """radial term alone, angular term alone and their sum at and around 4095"""
    await run_plan(dut, 1010, metric_saturation_plan)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_metric_shift(dut):
    """every metric_shift with ladder weights and format banks, odd shifts taking v = 2w"""
    await run_plan(dut, 1111, metric_shift_plan)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_root_edges(dut):
    """v at the table edges and at every change of e, from pMAP intercepts and a Euclidean scan"""
    await run_plan(dut, 1212, root_edges_plan)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_alternate_banks(dut):
    """beats alternate between two banks that differ in shift, weights or format"""
    await run_plan(dut, 1313, alternate_banks_plan)
