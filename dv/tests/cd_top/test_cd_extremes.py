import itertools

import numpy as np

import cocotb

from cd_top_env import COUNTER_REGISTERS, SAT_REGISTERS, CdEnv, delay_set, expected_epochs, valid_pattern
from cdmodel import fixed
from cdmodel import regs as model_regs

LOW = -8192
HIGH = 8191
COEF_LOW = -512
COEF_HIGH = 511
SMP_LOW = -256
SMP_HIGH = 255

# choices of an input sample and of a product, corners and axes, since an eighth-turn weight favours an axis
BOX = np.array([complex(re, im) for re in (SMP_LOW, 0, SMP_HIGH) for im in (SMP_LOW, 0, SMP_HIGH)])
RAILS = np.array([complex(re, im) for re in (LOW, 0, HIGH) for im in (LOW, 0, HIGH)])
QUADRANTS = ((-1, -1), (-1, 1), (1, -1), (1, 1))
PHASE_DRAWS = 64
STEER_GAINS = (1.0, 1.03, 1.1, 1.25, 1.5, 2.0)
TURNS = (0.0, 0.3, -0.3, 0.6, -0.6)
SCALES = (1.0, 0.97, 0.94, 0.9, 0.86, 0.8, 0.75, 0.7, 0.62, 0.55, 0.5, 0.47)

# rnd(v, 1) of a halving column and sat(t, 14) of any other: both sides of each clamp
HALVING_EDGES = (16382, 16383, 16384, -16383, -16384)
PLAIN_EDGES = (8191, 8192, -8192, -8193)

# rnd(v, 11) of a twiddle product and rnd(v, 8) of the multiply, one each side of a clamp
ROUNDED_EDGES = (8191, 8192, -8192, -8193)

# rnd(z, 3) of the kept inverse output, last value inside and first outside the 9-bit range
OUTPUT_EDGES = (2043, 2044, -2052, -2053)
OUTPUT_GAIN = 257 + 3j


def required_corners():
    """Corners that the stimuli must reach, per lane count; the rest of what they reach is logged."""
    quadrant_keys = [(sx, sy) for sx, sy in QUADRANTS]
    multiply = [("multiply", "operands", *bins, *coefs) for bins in quadrant_keys for coefs in quadrant_keys]
    multiply += [("multiply", "product", part, edge) for part in ("re", "im") for edge in ROUNDED_EDGES]
    output = [("output", edge) for edge in OUTPUT_EDGES] + [("output", "discarded only")]
    small = {
        "forward": [("forward", 3, "sum", edge) for edge in (16382, 16383, -16383, -16384)]
        + [("forward", column, "sum", edge) for column in (2, 4) for edge in PLAIN_EDGES]
        + [("forward", 2, "product", edge) for edge in ROUNDED_EDGES]
        + [("forward", 2, "clamped product", r, sign) for r in (1, 4) for sign in (-1, 1)],
        "inverse": [("inverse", 0, "operands", 4, sx, sy) for sx, sy in QUADRANTS]
        + [("inverse", column, "clamped product", r, sign) for column, r in ((0, 4), (2, 1), (2, 4))
           for sign in (-1, 1)]
        + [("inverse", 2, "operands", r, sx, sy) for r in (2, 3, 4, 5, 6) for sx, sy in QUADRANTS]
        + [("inverse", 2, "lowest operands", r) for r in (2, 4, 6)]
        + [("inverse", column, "sum", edge) for column in (0, 2, 4) for edge in (16382, 16383, -16383, -16384)]
        + [("inverse", column, "sum", edge) for column in (1, 3) for edge in PLAIN_EDGES],
        "multiply": multiply,
        "output": output,
    }
    large = {
        "forward": [("forward", 5, "operands", 8, sx, sy) for sx, sy in QUADRANTS]
        + [("forward", 6, "operands", 64, sx, sy) for sx, sy in QUADRANTS]
        + [("forward", 6, "lowest operands", 64)]
        + [("forward", column, "sum", edge) for column in (3, 5) for edge in (16383, -16383, -16384)]
        + [("forward", column, "clamped product", r, sign) for column, r in ((2, 1), (3, 64), (5, 8), (6, 64))
           for sign in (-1, 1)],
        "inverse": [("inverse", column, "operands", 64, sx, sy) for column in (0, 3) for sx, sy in QUADRANTS]
        + [("inverse", 5, "operands", 16, sx, sy) for sx, sy in QUADRANTS]
        + [("inverse", 3, "lowest operands", 64), ("inverse", 5, "lowest operands", 8)]
        + [("inverse", column, "clamped product", r, sign) for column, r in ((0, 64), (3, 64), (5, 8))
           for sign in (-1, 1)]
        + [("inverse", column, "sum", edge) for column in (0, 2, 4, 6, 8) for edge in (16383, -16384)],
        "multiply": multiply,
        "output": output,
    }
    return {8: small, 128: large}


REQUIRED = required_corners()

# stimulus search per lane count: random draws per aim, positions per twiddle exponent, exponents per column,
# levels of each aim, the largest inverse support refined bin by bin, and the most sets committed
SEARCH = {
    8: {"draws": 12, "positions": None, "exponents": None, "scales": SCALES, "inverse_draws": 2, "refine": 32,
        "sets": 64},
    128: {"draws": 1, "positions": 1, "exponents": 4, "scales": (1.0, 0.9, 0.75), "inverse_draws": 1,
          "refine": 8, "sets": 12},
}
CHUNK = 512

# counters, strobes and resets
CANDIDATES = 16
COUNTING_BEATS = 48
STROBE_PATTERNS = 16
UNUSED_BITS = 0xFC00FC00
WRITE_DATA = (0x00000000, 0x00000001, 0xFFFFFFFE, 0xFFFFFFFF, 0x00000100, 0x01010101)


def rail(sign):
    return LOW if sign < 0 else HIGH


def near_rail(values, sign):
    return values <= LOW + 1 if sign < 0 else values == HIGH


def trace(re, im, inverse, config):
    """The twin's transform, column by column, keeping every exact sum, scaled word and rounded product.

    It only tells which corners a stimulus reaches. Expected values come from
    the twin, and the callers check that this walk ends where the twin does.
    """
    n = re.shape[-1]
    columns, order = fixed.flow_graph(n)
    cos_table, sin_table = fixed.twiddle_table(config.tw_frac)
    step = fixed.TW_TABLE_N // n
    records = []
    for column, (span, quarter, rest) in enumerate(columns):
        re, im = fixed._butterfly(re, im, span)
        re, im = fixed._trivial(re, im, quarter, inverse)
        record = {"column": column, "rest": rest, "sums": (re, im), "halves": fixed.halves(column, inverse)}
        if record["halves"]:
            re, im = fixed.rnd(re, 1), fixed.rnd(im, 1)
        re = fixed.saturate(re, config.fft_w)[0]
        im = fixed.saturate(im, config.fft_w)[0]
        record["words"] = (re, im)
        if np.any(rest):
            c = cos_table[rest * step]
            d = sin_table[rest * step]
            if inverse:
                d = -d
            product_re = re * c + im * d
            product_im = im * c - re * d
            record["products"] = (fixed.rnd(product_re, config.tw_frac), fixed.rnd(product_im, config.tw_frac))
            mask = rest != 0
            re = np.where(mask, fixed.saturate(record["products"][0], config.fft_w)[0], re)
            im = np.where(mask, fixed.saturate(record["products"][1], config.fft_w)[0], im)
        records.append(record)
    return re[..., order], im[..., order], records


def corners_reached(records, inverse):
    """Per frame, the corners of one transform that it reaches."""
    name = "inverse" if inverse else "forward"
    frames = records[0]["sums"][0].shape[0]
    reached = [set() for _ in range(frames)]

    def mark(hits, key):
        for index in np.flatnonzero(hits):
            reached[index].add(key)

    for record in records:
        column = record["column"]
        sums_re, sums_im = record["sums"]
        edges = HALVING_EDGES if record["halves"] else PLAIN_EDGES
        for edge in edges:
            mark(np.any((sums_re == edge) | (sums_im == edge), axis=-1), (name, column, "sum", edge))
        if "products" not in record:
            continue
        words_re, words_im = record["words"]
        products_re, products_im = record["products"]
        exponents = sorted(set(record["rest"].tolist()) - {0})
        for r in exponents:
            mask = record["rest"] == r
            for sx, sy in QUADRANTS:
                # a halved difference stops at -8191, so the last step below is counted apart
                hits = near_rail(words_re[:, mask], sx) & near_rail(words_im[:, mask], sy)
                mark(np.any(hits, axis=-1), (name, column, "operands", r, sx, sy))
                if sx < 0 and sy < 0:
                    hits = (words_re[:, mask] == LOW) & (words_im[:, mask] == LOW)
                    mark(np.any(hits, axis=-1), (name, column, "lowest operands", r))

            # the largest cosine and the eighth turn, whose two products are equal
            if r in (min(exponents), len(record["rest"]) // 8):
                clamped = np.concatenate([products_re[:, mask], products_im[:, mask]], axis=-1)
                mark(np.any(clamped < LOW, axis=-1), (name, column, "clamped product", r, -1))
                mark(np.any(clamped > HIGH, axis=-1), (name, column, "clamped product", r, 1))
        mask = record["rest"] != 0
        for edge in ROUNDED_EDGES:
            hits = (products_re[:, mask] == edge) | (products_im[:, mask] == edge)
            mark(np.any(hits, axis=-1), (name, column, "product", edge))
    return reached


def linear_map(n, inverse, column):
    """Exact weights of every input in the scaled words of a column, (inputs, positions)."""
    columns, _ = fixed.flow_graph(n)
    sign = 1.0 if inverse else -1.0
    x = np.eye(n, dtype=complex)
    for index, (span, quarter, rest) in enumerate(columns):
        re, im = fixed._butterfly(x.real.copy(), x.imag.copy(), span)
        x = (re + 1j * im) * np.exp(sign * 0.5j * np.pi * quarter)
        if fixed.halves(index, inverse):
            x = x / 2.0
        if index == column:
            return x
        x = x * np.exp(sign * 2j * np.pi * rest / n)
    raise ValueError(f"no column {column}")


def aligned(weights, sx, sy, choices, turn=0.0):
    """Per input, the choice that drives the weighted sum furthest towards the quadrant (sx, sy).

    The aim is the quadrant's diagonal turned by turn radians, because a sum
    of eighth-turn weights on the diagonal can fill one component and leave
    the other short of its clamp.
    """
    aim = complex(sx, sy) * np.exp(1j * turn)
    gain = weights[:, None] * choices[None, :]
    return choices[np.argmax(aim.real * gain.real + aim.imag * gain.imag, axis=1)]


def scaled(values, scale):
    return np.round(values.real * scale) + 1j * np.round(values.imag * scale)


def clip_box(values):
    return np.clip(values.real, SMP_LOW, SMP_HIGH) + 1j * np.clip(values.imag, SMP_LOW, SMP_HIGH)


def aimed_positions(n, column, rng, per_exponent=None, exponents=None):
    """Positions of a column, at most per_exponent of each of at most exponents twiddle exponents.

    The smallest non-zero exponent, whose cosine is the largest, is always kept.
    """
    rest = fixed.flow_graph(n)[0][column][2]
    values = np.unique(rest)
    if exponents is not None and values.size > exponents:
        keep = [int(values[0])] + ([int(values[1])] if values.size > 1 else [])
        others = [int(r) for r in values if r not in keep]
        keep += rng.choice(others, size=max(0, exponents - len(keep)), replace=False).tolist()
        values = np.array(sorted(keep))
    chosen = []
    for r in values:
        places = np.flatnonzero(rest == r)
        count = places.size if per_exponent is None else min(per_exponent, places.size)
        chosen.extend(rng.choice(places, size=count, replace=False).tolist())
    return sorted(chosen)


def forward_frames(config, rng, search):
    """Frames aimed at the operands and clamps of every column of the forward transform.

    Each aim is also taken at random levels with a small random offset, so
    that sums and products fall exactly on both sides of every clamp.
    """
    n = config.fft_n
    frames = []
    for column in range(config.fft_l):
        weights = linear_map(n, False, column)
        for position in aimed_positions(n, column, rng, search["positions"], search["exponents"]):
            for (sx, sy), turn in itertools.product(QUADRANTS, TURNS):
                base = aligned(weights[:, position], sx, sy, BOX, turn)
                frames.extend(scaled(base, scale) for scale in search["scales"])
                for scale in rng.uniform(0.6, 1.0, search["draws"]):
                    offset = rng.integers(-1, 2, n) + 1j * rng.integers(-1, 2, n)
                    frames.append(clip_box(scaled(base, scale) + offset))
    return np.array(frames)


def transform_corners(re, im, inverse, config):
    """Corners reached by each input of one transform, and whether the walk ends where the twin does."""
    reached = []
    agree = True
    for start in range(0, len(re), CHUNK):
        part_re, part_im = re[start:start + CHUNK], im[start:start + CHUNK]
        out_re, out_im, records = trace(part_re, part_im, inverse, config)
        twin_re, twin_im, _ = fixed.transform(part_re, part_im, inverse, config)
        agree &= bool(np.array_equal(out_re, twin_re) and np.array_equal(out_im, twin_im))
        reached.extend(corners_reached(records, inverse))
    return reached, agree


def forward_reached(frames, config):
    return transform_corners(frames.real.astype(np.int64) << config.in_shift,
                             frames.imag.astype(np.int64) << config.in_shift, False, config)


def inverse_reached(products_in, config):
    return transform_corners(products_in.real.astype(np.int64), products_in.imag.astype(np.int64), True, config)


def inverse(bins, config):
    return trace(np.real(bins).astype(np.int64), np.imag(bins).astype(np.int64), True, config)


def spectrum(frames, config):
    """Forward output of frames, natural bin order, as the twin gives it."""
    re, im, _ = fixed.transform(frames.real.astype(np.int64) << config.in_shift,
                                frames.imag.astype(np.int64) << config.in_shift, False, config)
    return re + 1j * im


def snap(values):
    return np.where(values.real >= 0, SMP_HIGH, SMP_LOW) + 1j * np.where(values.imag >= 0, SMP_HIGH, SMP_LOW)


def steer(bins, wanted, config):
    """Per bin, the coefficient whose product comes nearest the wanted one, as the multiply gives it.

    A wanted product on a rail can be overdriven, so larger and clipped aims
    are tried beside the exact one.
    """
    with np.errstate(divide="ignore", invalid="ignore"):
        ideal = np.where(np.abs(bins) > 0, 256.0 * wanted / bins, 0)
    trials = []
    for gain in STEER_GAINS:
        aim = ideal * gain
        peak = np.maximum(np.maximum(np.abs(aim.real), np.abs(aim.imag)), 1e-9)
        shrink = np.minimum(1.0, COEF_HIGH / peak)
        trials.append(np.round(aim.real * shrink) + 1j * np.round(aim.imag * shrink))
        trials.append(np.clip(np.round(aim.real), COEF_LOW, COEF_HIGH)
                      + 1j * np.clip(np.round(aim.imag), COEF_LOW, COEF_HIGH))
    trials = np.array(trials)
    re, im, _ = fixed.multiply(np.broadcast_to(bins.real.astype(np.int64), trials.shape),
                               np.broadcast_to(bins.imag.astype(np.int64), trials.shape), trials, config)
    miss = np.abs(re - wanted.real) + np.abs(im - wanted.imag)
    return trials[np.argmin(miss, axis=0), np.arange(bins.size)]


def refine(wanted, support, column, position, sx, sy, config, rounds=2):
    """Products chosen bin by bin to push both components of one inverse word onto its rails.

    The linear aim cannot see the clamps of the columns in between, so each
    fed bin in turn takes the choice that gives the best word after them.
    """
    wanted = wanted.copy()
    for _ in range(rounds):
        for bin_index in support:
            trials = np.repeat(wanted[None, :], RAILS.size, axis=0)
            trials[:, bin_index] = RAILS
            _, _, records = inverse(trials, config)
            re, im = records[column]["words"]
            x, y = sx * re[:, position], sy * im[:, position]
            wanted = trials[int(np.argmax(4 * np.minimum(x, y) + x + y))]
    return wanted


def strong_frame(support, config, rng, cache, keep=4):
    """A frame of tones on the fed bins, one of the few of many phase draws whose weakest fed bin is strongest."""
    key = tuple(support.tolist())
    if key not in cache:
        phases = rng.uniform(0, 2 * np.pi, (PHASE_DRAWS, support.size))
        index = np.arange(config.fft_n)
        angles = 2 * np.pi * np.outer(support, index) / config.fft_n
        frames = snap(np.exp(1j * (angles[None, :, :] + phases[:, :, None])).sum(axis=1))
        spectra = spectrum(frames, config)
        best = np.argsort(-np.abs(spectra[:, support]).min(axis=1))[:keep]
        cache[key] = (frames[best], spectra[best])
    frames, spectra = cache[key]
    choice = int(rng.integers(len(frames)))
    return frames[choice], spectra[choice]


def inverse_stimuli(config, rng, search):
    """Frames and coefficient sets aimed at the operands and clamps of every inverse column.

    The products that the inverse transform takes are aimed through the
    coefficients: a frame of tones puts energy in the bins that feed the
    aimed position, and each bin's coefficient turns it towards the wanted
    product, which the multiply clamps when it is large.
    """
    n = config.fft_n
    stimuli = []
    cache = {}
    for column in range(config.fft_l):
        weights = linear_map(n, True, column)
        for position in aimed_positions(n, column, rng, search["positions"], search["exponents"]):
            support = np.flatnonzero(np.abs(weights[:, position]) > 1e-9)
            refined = fixed.column_multiplies(n, column) and support.size <= search["refine"]
            turns = (0.0,) if refined else TURNS
            for (sx, sy), turn in itertools.product(QUADRANTS, turns):
                wanted = np.zeros(n, dtype=complex)
                wanted[support] = aligned(weights[support, position], sx, sy, RAILS, turn)
                if refined:
                    wanted = refine(wanted, support, column, position, sx, sy, config)
                for _ in range(search["inverse_draws"]):
                    frame, bins = strong_frame(support, config, rng, cache)
                    level = float(rng.choice((1.0, 1.0, rng.uniform(0.45, 1.0))))
                    coef = np.zeros(n, dtype=complex)
                    coef[support] = steer(bins[support], level * wanted[support], config)
                    stimuli.append((frame, coef))
    return stimuli


def products(frames, coefs, config):
    """Forward bins and multiply outputs of frames, each under its own set."""
    bins = spectrum(frames, config)
    re, im, _ = fixed.multiply(bins.real.astype(np.int64), bins.imag.astype(np.int64), coefs, config)
    return bins, re + 1j * im


def tone_frame(n, bin_index, sx, sy):
    """Samples on the corners of the range that put one bin far past both rails of the quadrant."""
    index = np.arange(n)
    return snap(np.exp(1j * (2 * np.pi * bin_index * index / n + np.angle(complex(sx, sy)))))


def multiply_stimuli(config, rng):
    """One coefficient set and the frames that reach every corner of the multiply.

    Bins 0 to 3 carry the four coefficient corners and are driven onto the
    four rail quadrants by tones. Further bins carry coefficients solved so
    that a product lands one step each side of a clamp for a frame of many
    tones.
    """
    n = config.fft_n
    coef = np.zeros(n, dtype=complex)
    corners = [complex(re, im) for re in (COEF_LOW, COEF_HIGH) for im in (COEF_LOW, COEF_HIGH)]
    coef[:4] = corners
    frames = [tone_frame(n, bin_index, sx, sy) for bin_index in range(4) for sx, sy in QUADRANTS]

    support = np.arange(4, n)
    frame, bins = strong_frame(support, config, rng, {})
    grid = np.arange(COEF_LOW, COEF_HIGH + 1)
    hr, hi = np.meshgrid(grid, grid, indexing="ij")
    free = list(support)
    for edge, part in itertools.product(ROUNDED_EDGES, (0, 1)):
        for bin_index in free:
            br, bi = int(bins[bin_index].real), int(bins[bin_index].imag)
            sums = br * hr - bi * hi if part == 0 else br * hi + bi * hr
            hits = np.argwhere(fixed.rnd(sums, config.coef_frac) == edge)
            if hits.size:
                pick = hits[int(rng.integers(len(hits)))]
                coef[bin_index] = complex(grid[pick[0]], grid[pick[1]])
                free.remove(bin_index)
                break
    for bin_index in free:
        coef[bin_index] = complex(*rng.choice((COEF_LOW, COEF_HIGH, 0, -256, 256), 2))
    frames.append(frame)
    return coef, np.array(frames)


def multiply_corners(bins, coef, config):
    """Per frame, the corners of the multiply that it reaches under one set."""
    reached = [set() for _ in range(len(bins))]
    br, bi = bins.real.astype(np.int64), bins.imag.astype(np.int64)
    hr, hi = coef.real.astype(np.int64), coef.imag.astype(np.int64)
    corner = (np.abs(hr) >= COEF_HIGH) & (np.abs(hi) >= COEF_HIGH)
    for index in range(len(bins)):
        for k in np.flatnonzero(corner):
            for sx, sy in QUADRANTS:
                if br[index, k] == rail(sx) and bi[index, k] == rail(sy):
                    reached[index].add(("multiply", "operands", sx, sy, int(np.sign(hr[k])), int(np.sign(hi[k]))))
        re = fixed.rnd(br[index] * hr - bi[index] * hi, config.coef_frac)
        im = fixed.rnd(br[index] * hi + bi[index] * hr, config.coef_frac)
        for edge in ROUNDED_EDGES:
            if np.any(re == edge):
                reached[index].add(("multiply", "product", "re", edge))
            if np.any(im == edge):
                reached[index].add(("multiply", "product", "im", edge))
    return reached


def chain(frames, coef, config):
    """Inverse output words of frames under one set, before the output rounding."""
    bins = spectrum(frames, config)
    re, im, _ = fixed.multiply(bins.real.astype(np.int64), bins.imag.astype(np.int64), coef, config)
    re, im, _ = fixed.transform(re, im, True, config)
    return re, im


def output_corners(re, im, config):
    """Per frame, the output roundings that it reaches, and a clamp confined to the discarded half."""
    samples = config.samples
    reached = [set() for _ in range(len(re))]
    for index in range(len(re)):
        kept = np.concatenate([re[index, samples:], im[index, samples:]])
        dropped = np.concatenate([re[index, :samples], im[index, :samples]])
        for edge in OUTPUT_EDGES:
            if np.any(kept == edge):
                reached[index].add(("output", edge))
        clamped = fixed.saturate(fixed.rnd(dropped, config.out_shift), config.smp_w)[1]
        inside = not np.any(fixed.saturate(fixed.rnd(kept, config.out_shift), config.smp_w)[1])
        if np.any(clamped) and inside:
            reached[index].add(("output", "discarded only"))
    return reached


def output_stimuli(config, rng, draws=400):
    """A delay set with a gain a little above unity and frames near full scale.

    The small imaginary part of the gain mixes the components, so that the
    inverse output falls on every value next to the output clamps. The last
    frame has its only full-scale samples in its last CD_REF_DELAY places,
    which the delay moves into the discarded half.
    """
    n = config.fft_n
    samples = config.samples
    coef = np.round(fixed.pure_delay(config) * OUTPUT_GAIN / (1 << config.coef_frac))
    level = rng.choice((-1, 1), (draws, n)) * rng.integers(236, 256, (draws, n))
    other = rng.integers(SMP_LOW, SMP_HIGH + 1, (draws, n))
    frames = np.where(rng.random((draws, n)) < 0.5, level + 1j * other, other + 1j * level)
    frames = clip_box(frames)
    delay = config.ref_delay
    discarded = rng.integers(-120, 120, n) + 1j * rng.integers(-120, 120, n)
    late = np.arange(n - delay, n)
    discarded[rng.choice(late, 2, replace=False)] = (SMP_HIGH + 1j * SMP_LOW, SMP_LOW + 1j * SMP_HIGH)
    return coef, np.vstack([frames, discarded[None, :]])


def cover(reached):
    """Indices of a small set of stimuli that reaches every corner any of them reaches, greedily."""
    left = set().union(*reached) if reached else set()
    chosen = []
    while left:
        best = max(range(len(reached)), key=lambda index: len(reached[index] & left))
        chosen.append(best)
        left -= reached[best]
    return chosen


def frame_beats(frames, samples):
    """Beats that present each frame whole: its first half as a beat, then its second half."""
    return np.asarray(frames).reshape(-1, samples)


def missing(reached, required):
    return sorted(set(required) - set().union(*reached), key=str)


def events(frames, coef, config):
    """Saturation events of frames under one set, (frames, 4) in the order FWD, MUL, INV, OUT."""
    re = frames.real.astype(np.int64) << config.in_shift
    im = frames.imag.astype(np.int64) << config.in_shift
    re, im, forward_hit = fixed.transform(re, im, False, config)
    re, im, multiply_hit = fixed.multiply(re, im, coef, config)
    re, im, inverse_hit = fixed.transform(re, im, True, config)
    kept = np.concatenate([re[:, config.samples:], im[:, config.samples:]], axis=1)
    output_hit = np.any(fixed.saturate(fixed.rnd(kept, config.out_shift), config.smp_w)[1], axis=1)
    return np.stack([forward_hit, multiply_hit, inverse_hit, output_hit], axis=1)


def saturating_beats(config, coef, count, rng):
    """Beats of full-scale corners, each of which saturates all four places under coef after the one before it."""
    samples = config.samples
    history = np.zeros(samples, dtype=complex)
    beats = []
    while len(beats) < count:
        candidates = (rng.choice((SMP_LOW, SMP_HIGH), (CANDIDATES, samples))
                      + 1j * rng.choice((SMP_LOW, SMP_HIGH), (CANDIDATES, samples)))
        frames = np.hstack([np.broadcast_to(history, (CANDIDATES, samples)), candidates])
        hits = np.flatnonzero(events(frames, coef, config).all(axis=1))
        if hits.size:
            history = candidates[hits[0]]
            beats.append(history)
    return np.array(beats)


async def commit_set(env, coef, last):
    """Stage a set and commit it in the first cycle that the hold of the last commit allows."""
    await env.stage(coef)
    await env.wait_idle()
    access = env.cycle + 2 if last is None else max(env.cycle + 2, last + env.hold)
    request = await env.commit(access=access)
    if request.slverr:
        env.fail(f"the commit in cycle {request.access_cycle} was refused")
    return request.access_cycle


def log_corners(env, name, reached, chosen):
    env.log.info(f"{name}: {len(set().union(*reached))} corners reached by {len(chosen)} of {len(reached)} stimuli")


@cocotb.test()
async def test_forward_corners(dut):
    """Frames aimed at every clamp and rounding edge of the forward transform, under the reset set."""
    env = CdEnv(dut)
    await env.start()
    rng = np.random.default_rng(211)
    config = env.config
    frames = forward_frames(config, rng, SEARCH[env.lanes])
    reached, agree = forward_reached(frames, config)
    if not agree:
        env.fail("the column walk of the stimulus search differs from the twin's transform")
    chosen = cover(reached)
    log_corners(env, "forward", reached, chosen)
    for key in missing(reached, REQUIRED[env.lanes]["forward"]):
        env.fail(f"no stimulus reaches {key}")

    # y takes the same frames in the opposite order
    x = frames[chosen]
    y = x[::-1]
    n_beats = 2 * len(chosen)
    env.watchdog(4 * n_beats + 3000)
    env.send_complex(frame_beats(x, env.samples), frame_beats(y, env.samples),
                     valid=valid_pattern(n_beats, rng, 0.7, 3))
    await env.drain()
    await env.read_counters()
    env.check()


@cocotb.test()
async def test_inverse_corners(dut):
    """Products steered by the coefficients onto every clamp and rounding edge of the inverse transform."""
    env = CdEnv(dut)
    await env.start()
    rng = np.random.default_rng(221)
    config = env.config
    search = SEARCH[env.lanes]
    stimuli = inverse_stimuli(config, rng, search)
    frames = np.array([frame for frame, _ in stimuli])
    coefs = np.array([coef for _, coef in stimuli])
    _, products_in = products(frames, coefs, config)
    reached, agree = inverse_reached(products_in, config)
    if not agree:
        env.fail("the column walk of the stimulus search differs from the twin's transform")
    chosen = cover(reached)
    log_corners(env, "inverse", reached, chosen)

    # the sets that reach most come first, and a full-size run takes only as many as it can afford
    chosen = chosen[:search["sets"]]
    for key in missing([reached[index] for index in chosen], REQUIRED[env.lanes]["inverse"]):
        env.fail(f"no committed stimulus reaches {key}")

    # one set per stimulus, with the next stimulus's frame in y under it
    env.watchdog(len(chosen) * (4 * env.fft_n + 4 * env.hold + 40) + 3000)
    last = None
    for number, index in enumerate(chosen):
        last = await commit_set(env, coefs[index], last)
        other = chosen[(number + 1) % len(chosen)]
        valid = valid_pattern(2, rng, 0.6, 2)
        env.send_complex(frame_beats(frames[index][None, :], env.samples),
                         frame_beats(frames[other][None, :], env.samples), valid=valid)
    await env.drain()
    await env.read_counters()
    env.check()


@cocotb.test()
async def test_multiply_corners(dut):
    """Rail bins of all four quadrants times the four coefficient corners, and products one step from a clamp."""
    env = CdEnv(dut)
    await env.start()
    rng = np.random.default_rng(231)
    config = env.config
    coef, frames = multiply_stimuli(config, rng)
    reached = multiply_corners(spectrum(frames, config), coef, config)
    env.log.info(f"multiply: {len(set().union(*reached))} corners reached by {len(frames)} frames")
    for key in missing(reached, REQUIRED[env.lanes]["multiply"]):
        env.fail(f"no frame reaches {key}")

    env.watchdog(len(frames) * 8 + 4 * env.fft_n + 3000)
    await commit_set(env, coef, None)
    env.send_complex(frame_beats(frames, env.samples), frame_beats(frames[::-1], env.samples),
                     valid=valid_pattern(2 * len(frames), rng, 0.8, 2))
    await env.drain()
    values = await env.read_counters()
    for pol in ("X", "Y"):
        if values[f"SAT_COUNT_MUL_{pol}"] == 0:
            env.fail(f"no {pol} beat counted a multiply saturation")
    env.check()


@cocotb.test()
async def test_output_edges(dut):
    """Inverse outputs one step each side of the output clamps, and a clamp confined to the discarded half."""
    env = CdEnv(dut)
    await env.start()
    rng = np.random.default_rng(241)
    config = env.config
    coef, frames = output_stimuli(config, rng)
    re, im = chain(frames, coef, config)
    reached = output_corners(re, im, config)
    chosen = cover(reached)
    log_corners(env, "output", reached, chosen)
    for key in missing(reached, REQUIRED[env.lanes]["output"]):
        env.fail(f"no frame reaches {key}")

    # the full-scale samples of the discard frame would be kept by the frame after it, which is never sent
    last = len(frames) - 1
    if ("output", "discarded only") not in reached[last]:
        env.fail("the discard frame is clamped outside its discarded half")
    others = [index for index in chosen if index != last]
    env.watchdog(8 * len(chosen) + 4 * env.fft_n + 3000)
    await commit_set(env, coef, None)
    zero = np.zeros((1, env.samples), dtype=complex)
    x = np.vstack([frame_beats(frames[others], env.samples), zero])
    y = np.vstack([frame_beats(frames[others[::-1]], env.samples), zero])
    env.send_complex(x, y, valid=valid_pattern(len(x), rng, 0.7, 3))
    await env.drain()

    # the zero beat has taken the tail of the last frame, so the counts from here are the discard frame's
    await env.write_reg("CTRL", 1)
    beats = frame_beats(frames[last][None, :], env.samples)
    env.send_complex(beats, beats, valid=valid_pattern(len(beats), rng, 0.7, 3))
    await env.drain()
    values = await env.read_counters()
    if values["SAT_COUNT_OUT_X"] or values["SAT_COUNT_OUT_Y"]:
        env.fail(f"frames clamped only in their discarded half counted {values['SAT_COUNT_OUT_X']} and "
                 f"{values['SAT_COUNT_OUT_Y']} output saturations")
    env.check()


@cocotb.test()
async def test_counters_every_beat(dut):
    """Every counter counts in every cycle of a full-rate burst, read and cleared while it counts."""
    env = CdEnv(dut)
    await env.start()
    rng = np.random.default_rng(261)
    config = env.config
    coef = np.full(env.fft_n, complex(COEF_HIGH, COEF_HIGH))
    x = saturating_beats(config, coef, COUNTING_BEATS, rng)
    y = saturating_beats(config, coef, COUNTING_BEATS, rng)
    env.watchdog(8 * COUNTING_BEATS + 4 * env.fft_n + 3000)
    await commit_set(env, coef, None)
    await env.write_reg("CTRL", 1)

    # reads and clears land while the saturation counts of the burst arrive, one a cycle
    env.send_complex(x, y)
    start = env.cycle
    await env.wait_until(start + env.latency - 1)
    for step in range(COUNTING_BEATS // 2 - 4):
        if step in (3, 10):
            await env.write_reg("CTRL", 1)
        else:
            await env.read_reg(COUNTER_REGISTERS[step % len(COUNTER_REGISTERS)])
    clear = await env.write_reg("CTRL", 1, access=max(env.cycle + 2, start + env.latency + COUNTING_BEATS - 6))
    await env.drain()
    values = await env.read_counters()

    # a beat counts at the end of the cycle after it leaves, so beats leaving after the clear's access cycle count
    leaving = [entry + env.latency + 1 for entry in env.entry_cycles]
    want = sum(1 for cycle in leaving if cycle > clear.access_cycle)
    for register in SAT_REGISTERS:
        if values[register] != want:
            env.fail(f"{register} reads {values[register]} after a burst of saturating beats, expected {want}")
    env.check()


@cocotb.test()
async def test_commit_around_gaps(dut):
    """A commit in each cycle from the beat before a gap to the beat after it, for every gap length to past the hold."""
    env = CdEnv(dut, keep_outputs=True)
    await env.start()
    rng = np.random.default_rng(271)

    # the two sets differ in every bin, so a bin that takes the wrong bank shows
    sets = (delay_set(env.config, 256), delay_set(env.config, -256))
    if env.lanes == 8:
        cases = [(gap, offset) for gap in range(env.hold + 3) for offset in range(gap + 2)]
    else:
        cases = [(gap, offset) for gap in (0, env.hold - 1) for offset in (0, 1, gap + 1)]
    env.watchdog(len(cases) * (4 * env.fft_n + 4 * env.hold + 60) + 3000)
    last = None
    for number, (gap, offset) in enumerate(cases):
        await env.stage(sets[(number + 1) % 2])
        await env.wait_idle()

        # idle, beat a, the gap, beat b and a beat after; offset 0 is a's cycle and gap + 1 is b's
        lead = 3 if last is None else max(3, last + env.hold - env.cycle - offset)
        first = env.cycle + lead
        valid = np.array([False] * lead + [True] + [False] * gap + [True, True])
        parts = rng.integers(-90, 90, (4, 3, env.samples))
        env.send(parts, valid=valid)
        request = await env.commit(access=first + offset)
        if request.slverr or request.access_cycle != first + offset:
            env.fail(f"gap {gap}, offset {offset}: the commit in cycle {request.access_cycle} failed")
        last = request.access_cycle
    await env.drain()
    await env.read_counters()
    env.check()
    want = expected_epochs(env.entry_cycles, env.accepted_commits())
    seen = np.array(env.out_epochs)
    if want.shape != seen.shape or np.any(want != seen):
        env.fail("output epochs differ from the entry cycles and the accepted commits")
    assert not env.errors, env.errors[0]


@cocotb.test()
async def test_strobes_in_use(dut):
    """Coefficients built from every strobe pattern, with rail values and unused bits set, then used at the rails."""
    env = CdEnv(dut)
    await env.start()
    rng = np.random.default_rng(281)
    config = env.config
    env.watchdog(40 * STROBE_PATTERNS + 8 * env.fft_n + 3000)
    rounds = ((COEF_HIGH, COEF_HIGH, COEF_LOW, COEF_LOW), (COEF_LOW, COEF_HIGH, COEF_HIGH, COEF_LOW))
    last = None
    for before_i, before_q, after_i, after_q in rounds:
        for strb in range(STROBE_PATTERNS):
            offset = env.regs.coef(strb)
            await env.write(offset, model_regs.pack_coef(before_i, before_q) | UNUSED_BITS)
            await env.write(offset, model_regs.pack_coef(after_i, after_q) | UNUSED_BITS, strb=strb)
            await env.read(offset)
        last = await commit_set(env, fixed.coef_from_words(env.twin.staging, config), last)
        frames = np.array([tone_frame(env.fft_n, index, *QUADRANTS[int(rng.integers(4))])
                           for index in range(STROBE_PATTERNS)])
        env.send_complex(frame_beats(frames, env.samples), frame_beats(frames[::-1], env.samples),
                         valid=valid_pattern(2 * len(frames), rng, 0.8, 2))
    await env.drain()
    await env.read_counters()
    env.check()


@cocotb.test()
async def test_single_cycle_resets(dut):
    """One-cycle resets under saturating traffic, at each edge of a hold and of a beat's exit and count."""
    env = CdEnv(dut)
    await env.start()
    rng = np.random.default_rng(291)
    config = env.config
    coef = np.full(env.fft_n, complex(COEF_LOW, COEF_LOW))
    beats = [saturating_beats(config, coef, 6, rng) for _ in range(2)]
    moments = ([("hold", offset) for offset in (0, 1, env.hold - 1, env.hold)]
               + [("exit", offset) for offset in (-1, 0, 1, 2)])
    if env.lanes != 8:
        moments = moments[::3]
    env.watchdog(len(moments) * (3 * env.fft_n + 200) + 3000)
    for kind, offset in moments:
        await env.stage(coef)
        await env.wait_idle()
        access = env.cycle + 3
        commit = env.apb_request(True, env.regs.offset("COMMIT"), 1, access=access)
        entry = env.cycle
        env.send_complex(beats[0], beats[1])
        moment = access + offset if kind == "hold" else entry + env.latency + offset
        await env.wait_until(moment)
        if env.cycle != moment:
            env.fail(f"reset at {kind} {offset:+d}: meant for cycle {moment}, but cycle {env.cycle} has begun")

        # Reset is low in cycle moment alone, with beats and a commit queued for the cycles after it. Around an
        # exit the first queued beat is driven in the reset cycle and must be dropped.
        env.hold_in_reset = kind == "hold"
        env.send_complex(beats[0][:3], beats[1][:3])
        env.reset_begin(1)
        request = env.apb_request(True, env.regs.offset("COMMIT"), 1)
        await env.reset_done.wait()
        env.hold_in_reset = False
        await request.done.wait()
        if commit.slverr or commit.access_cycle != access or commit.aborted:
            env.fail(f"reset at {kind} {offset:+d}: the commit before it ended in cycle {commit.access_cycle}")
        if request.slverr or request.access_cycle != 1:
            env.fail(f"reset at {kind} {offset:+d}: the first commit after it ended in cycle "
                     f"{request.access_cycle} with PSLVERR {request.slverr}")
        await env.drain()
        values = await env.read_counters()

        # the beats held over the reset enter from cycle 0 on, one a cycle
        first = len(env.entry_cycles) - 1 - env.entry_cycles[::-1].index(0)
        after = env.entry_cycles[first:]
        if after != list(range(len(after))) or len(after) < 2:
            env.fail(f"reset at {kind} {offset:+d}: the beats held over it entered in cycles {after}")
        if values["COMMIT_COUNT"] != 1 or values["BEAT_COUNT"] != len(after):
            env.fail(f"reset at {kind} {offset:+d}: COMMIT_COUNT {values['COMMIT_COUNT']} and BEAT_COUNT "
                     f"{values['BEAT_COUNT']}, expected 1 and {len(after)}")
        await env.reset()
    env.check()


@cocotb.test()
async def test_epoch_wrap(dut):
    """Commits at the first cycle each hold allows, through the wrap of the epoch, with beats around the wrap."""
    env = CdEnv(dut, keep_outputs=True)
    await env.start()
    rng = np.random.default_rng(301)

    # the sets differ in every bin at 8 lanes and in a few at full size, where each word costs two cycles
    sets = (delay_set(env.config, 256), delay_set(env.config, 256))
    changed = np.arange(env.fft_n) if env.lanes == 8 else rng.choice(env.fft_n, 16, replace=False)
    sets[1][changed] = -sets[1][changed]
    commits = (1 << 8) + 4
    env.watchdog(commits * (env.hold + 4) + 40 * (4 * env.fft_n) + 3000)

    # beats flow and the set changes only across the wrap
    last = None
    for number in range(commits):
        epoch = (number + 1) % (1 << 8)
        if epoch == 250:
            env.send(rng.integers(-100, 100, (4, 9 * (env.hold + 2 * len(changed) + 8), env.samples)))
        if last is not None and epoch in (254, 255, 0, 1):
            await env.commit(expect_error=True, access=last + env.hold - 1)
        if epoch >= 250 or epoch <= 4:
            await env.stage(sets[number % 2])
        access = env.cycle + 2 if last is None else max(env.cycle + 2, last + env.hold)
        request = await env.commit(access=access)
        if request.slverr:
            env.fail(f"commit {number + 1} in cycle {request.access_cycle} was refused")
        last = request.access_cycle
        if epoch in (255, 0, 1):
            status = await env.read_reg("STATUS")
            if status >> 8 & 0xFF != epoch:
                env.fail(f"STATUS reads epoch {status >> 8 & 0xFF} after commit {number + 1}, expected {epoch}")
    await env.drain()
    values = await env.read_counters()
    if values["COMMIT_COUNT"] != commits:
        env.fail(f"COMMIT_COUNT reads {values['COMMIT_COUNT']} after {commits} commits")
    env.check()
    want = expected_epochs(env.entry_cycles, env.accepted_commits())
    seen = np.array(env.out_epochs)
    if want.shape != seen.shape or np.any(want != seen):
        env.fail("output epochs differ from the entry cycles and the accepted commits")
    wrapped = np.flatnonzero((seen[:-1] == 255) & (seen[1:] == 0))
    if wrapped.size == 0:
        env.fail("no output beat of epoch 255 is followed by one of epoch 0")
    assert not env.errors, env.errors[0]


@cocotb.test()
async def test_write_only_strobes(dut):
    """COMMIT, CTRL and ERRORS written with every strobe pattern and data inside and outside a hold."""
    env = CdEnv(dut)
    await env.start()
    env.watchdog(STROBE_PATTERNS * len(WRITE_DATA) * (3 * env.hold + 40) + 3000)
    regs = env.regs
    x = np.full((2, env.samples), complex(SMP_HIGH, SMP_LOW))
    writes = list(itertools.product(range(STROBE_PATTERNS), WRITE_DATA))
    if env.lanes != 8:
        writes = writes[::4]
    for strb, data in writes:
        # a refusal and a saturating beat give ERRORS and the counters something to clear
        first = await env.commit(access=env.cycle + 2 if not env.accepted_commits() else
                                 max(env.cycle + 2, env.accepted_commits()[-1] + env.hold))
        await env.commit(expect_error=True)
        env.send_complex(x, x)
        await env.write(regs.offset("COMMIT"), data, strb=strb, expect_error=bool(strb & 1 and data & 1),
                        access=first.access_cycle + 4)
        await env.wait_until(first.access_cycle + env.hold)
        await env.write(regs.offset("COMMIT"), data, strb=strb)
        await env.drain(extra=2)
        await env.write(regs.offset("ERRORS"), data, strb=strb)
        await env.read_reg("ERRORS")
        await env.write(regs.offset("CTRL"), data, strb=strb)
        await env.read_counters()
    env.check()
