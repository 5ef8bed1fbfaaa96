"""Bit-exact fixed-point twin of the CD compensator.

Cycles are counted from the first cycle after reset (cycle 0). A call of
``CdTwin.cycle`` is one clock cycle: a beat given to it enters in that cycle,
and every change that the specification places at the end of a cycle is
applied before the call returns.

Complex sample arrays hold integer values in complex128 (exact up to 2^53).
Inside the transforms the real and imaginary parts are int64 arrays.
"""

from collections import deque
from dataclasses import dataclass
from functools import lru_cache

import numpy as np

# the equalizer's transfer, so that one testbench helper drives both blocks
from eqmodel.fixed import Apb, strobe_mask  # noqa: F401

from . import regs

PLACES = regs.PLACES
PLACE_FWD, PLACE_MUL, PLACE_INV, PLACE_OUT = range(4)
POLS = 2
TW_TABLE_N = 512


# flow graph

def bitrev(value, bits):
    result = 0
    for _ in range(bits):
        result = (result << 1) | (value & 1)
        value >>= 1
    return result


def twiddle_exp(n, column, position):
    """Exponent of W_N at output position p of a column, radix-8 groups from column 0."""
    bits = n.bit_length() - 1
    group, sub = divmod(column, 3)
    span = n >> (3 * group)
    radix_bits = min(3, bits - 3 * group)
    offset = position % span
    n_hi, n_lo = divmod(offset, span >> radix_bits)
    if sub == radix_bits - 1:
        return (n_lo * bitrev(n_hi, radix_bits) * (n // span)) % n
    if (n_hi >> (radix_bits - 1 - sub)) & 1:
        return (n_hi % (1 << (radix_bits - 1 - sub))) * (1 << sub) * (n >> radix_bits)
    return 0


@lru_cache(maxsize=None)
def flow_graph(n):
    """Per column: (span, trivial quarter turns q, non-trivial exponent r), arrays of n."""
    bits = n.bit_length() - 1
    columns = []
    for column in range(bits):
        exps = np.array([twiddle_exp(n, column, p) for p in range(n)], dtype=np.int64)
        columns.append((n >> (column + 1), exps // (n // 4), exps % (n // 4)))
    order = np.array([bitrev(k, bits) for k in range(n)], dtype=np.int64)
    return tuple(columns), order


def column_multiplies(n, column):
    return bool(np.any(flow_graph(n)[0][column][2]))


def halves(column, inverse):
    return column % 2 == (0 if inverse else 1)


def round_half_away(value):
    return np.sign(value) * np.floor(np.abs(value) + 0.5)


@lru_cache(maxsize=None)
def twiddle_table(tw_frac):
    """C and D of W_512^r for r in the first quadrant, round half away from zero."""
    theta = 2.0 * np.pi * np.arange(TW_TABLE_N // 4) / TW_TABLE_N
    scale = float(1 << tw_frac)
    return (round_half_away(scale * np.cos(theta)).astype(np.int64),
            round_half_away(scale * np.sin(theta)).astype(np.int64))


@dataclass(frozen=True)
class CdConfig:
    """Size, word lengths and cycle offsets, with the package values as defaults.

    A sample enters the transform word two bits below its top, so the input
    and output shifts follow ``fft_w``. The twiddle's fraction follows
    ``tw_w`` and the coefficient's unity is a quarter of the range of
    ``coef_w``. The multiply output is rounded and saturated at ``mul_w``
    bits (the transform word when None) and placed in the top bits of the
    transform word, so a shorter one keeps the range and drops low bits.
    """

    lanes: int = 128
    smp_w: int = 9
    fft_w: int = 14
    tw_w: int = 12
    coef_w: int = 10
    mul_w: int = None
    epoch_w: int = 8
    cnt_w: int = 32

    frame_lat: int = 1
    coef_lat: int = 3
    out_lat: int = 1

    @property
    def samples(self):
        return 2 * self.lanes

    @property
    def fft_n(self):
        return 2 * self.samples

    @property
    def fft_l(self):
        return self.fft_n.bit_length() - 1

    @property
    def ref_delay(self):
        return self.fft_n // 4

    @property
    def in_shift(self):
        return self.fft_w - self.smp_w - 2

    @property
    def out_shift(self):
        return self.in_shift

    @property
    def mul_width(self):
        return self.fft_w if self.mul_w is None else min(self.mul_w, self.fft_w)

    @property
    def tw_frac(self):
        return self.tw_w - 1

    @property
    def coef_frac(self):
        return self.coef_w - 2

    @property
    def fft_lat(self):
        return sum(3 if column_multiplies(self.fft_n, c) else 1 for c in range(self.fft_l))

    @property
    def latency(self):
        return self.frame_lat + 2 * self.fft_lat + self.coef_lat + self.out_lat

    @property
    def hold(self):
        return self.frame_lat + self.fft_lat


# arithmetic

def rnd(v, s):
    if s <= 0:
        return v << -s
    return (v + (1 << (s - 1))) >> s


def saturate(v, width):
    lo, hi = -(1 << (width - 1)), (1 << (width - 1)) - 1
    out = np.clip(v, lo, hi)
    return out, out != v


def _trivial(x, y, q, inverse):
    """(x + jy) times (-j)^q, or (+j)^q for the inverse, exactly."""
    if inverse:
        q = (-q) % 4
    re = np.select([q == 0, q == 1, q == 2], [x, y, -x], -y)
    im = np.select([q == 0, q == 1, q == 2], [y, -x, -y], x)
    return re, im


def _butterfly(re, im, span):
    shape = re.shape
    blocks = (*shape[:-1], shape[-1] // (2 * span), 2, span)
    re, im = re.reshape(blocks), im.reshape(blocks)
    out_re = np.empty_like(re)
    out_im = np.empty_like(im)
    out_re[..., 0, :] = re[..., 0, :] + re[..., 1, :]
    out_re[..., 1, :] = re[..., 0, :] - re[..., 1, :]
    out_im[..., 0, :] = im[..., 0, :] + im[..., 1, :]
    out_im[..., 1, :] = im[..., 0, :] - im[..., 1, :]
    return out_re.reshape(shape), out_im.reshape(shape)


def transform(re, im, inverse, config=None):
    """Fixed-point transform of frames in natural order, (..., N) int64 in and out.

    Returns (re, im, sat) with sat true for every frame in which a column or
    a twiddle multiply saturated.
    """
    config = config or CdConfig()
    n = re.shape[-1]
    columns, order = flow_graph(n)
    cos_table, sin_table = twiddle_table(config.tw_frac)
    step = TW_TABLE_N // n
    width = config.fft_w
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)
    sat = np.zeros(re.shape[:-1], dtype=bool)

    for column, (span, quarter, rest) in enumerate(columns):
        re, im = _butterfly(re, im, span)
        re, im = _trivial(re, im, quarter, inverse)

        # scaling of the exact sums
        if halves(column, inverse):
            re, im = rnd(re, 1), rnd(im, 1)
        re, hit_re = saturate(re, width)
        im, hit_im = saturate(im, width)
        sat |= np.any(hit_re | hit_im, axis=-1)

        # non-trivial twiddle
        if np.any(rest):
            c = cos_table[rest * step]
            d = sin_table[rest * step]
            if inverse:
                d = -d
            prod_re = rnd(re * c + im * d, config.tw_frac)
            prod_im = rnd(im * c - re * d, config.tw_frac)
            prod_re, hit_re = saturate(prod_re, width)
            prod_im, hit_im = saturate(prod_im, width)
            mask = rest != 0
            re = np.where(mask, prod_re, re)
            im = np.where(mask, prod_im, im)
            sat |= np.any((hit_re | hit_im) & mask, axis=-1)

    return re[..., order], im[..., order], sat


def transform_exact(x, inverse):
    """The same flow graph in floating point, with exact twiddles and no rounding."""
    x = np.asarray(x, dtype=complex)
    n = x.shape[-1]
    columns, order = flow_graph(n)
    sign = 1.0 if inverse else -1.0
    for column, (span, quarter, rest) in enumerate(columns):
        re, im = _butterfly(x.real.copy(), x.imag.copy(), span)
        x = re + 1j * im
        x = x * np.exp(sign * 2j * np.pi * (quarter * (n // 4) + rest) / n)
        if halves(column, inverse):
            x = x / 2.0
    return x[..., order]


def multiply(re, im, coef, config=None):
    """Bins times coefficients, rounded and saturated; returns (re, im, sat)."""
    config = config or CdConfig()
    hr = np.real(coef).astype(np.int64)
    hi = np.imag(coef).astype(np.int64)
    drop = config.fft_w - config.mul_width
    shift = config.coef_frac + drop
    out_re, hit_re = saturate(rnd(re * hr - im * hi, shift), config.mul_width)
    out_im, hit_im = saturate(rnd(re * hi + im * hr, shift), config.mul_width)
    sat = np.any(hit_re | hit_im, axis=-1)
    return out_re << drop, out_im << drop, sat


def frames(beats, history):
    """Frames of consecutive valid beats, (n, N) complex."""
    beats = np.asarray(beats)
    previous = np.concatenate([np.asarray(history)[None, :], beats[:-1]], axis=0)
    return np.concatenate([previous, beats], axis=1)


def filter_beats(beats, history, coef, config=None):
    """Output beats and saturation events of consecutive valid beats of one polarization.

    beats is (n, SAMPLES) complex with integer parts, history the beat before
    the first, coef the coefficients (N,) or one set per beat (n, N), complex
    integers in natural bin order. Returns (out, events): out (n, SAMPLES)
    complex integers and events (n, 4) bool in the order FWD, MUL, INV, OUT.
    """
    config = config or CdConfig()
    beats = np.atleast_2d(np.asarray(beats, dtype=complex))
    samples = config.samples
    if beats.shape[1] != samples:
        raise ValueError(f"a beat has {samples} samples")
    frame = frames(beats, history)
    re = rnd(frame.real.astype(np.int64), -config.in_shift)
    im = rnd(frame.imag.astype(np.int64), -config.in_shift)
    events = np.zeros((beats.shape[0], len(PLACES)), dtype=bool)

    re, im, events[:, PLACE_FWD] = transform(re, im, False, config)
    re, im, events[:, PLACE_MUL] = multiply(re, im, np.asarray(coef), config)
    re, im, events[:, PLACE_INV] = transform(re, im, True, config)

    smp = config.smp_w
    out_re, hit_re = saturate(rnd(re[:, samples:], config.out_shift), smp)
    out_im, hit_im = saturate(rnd(im[:, samples:], config.out_shift), smp)
    events[:, PLACE_OUT] = np.any(hit_re | hit_im, axis=1)
    return out_re + 1j * out_im, events


def pure_delay(config=None):
    """Reset coefficients 2^COEF_FRAC * (-j)^k."""
    config = config or CdConfig()
    k = np.arange(config.fft_n)
    unit = np.array([1, -1j, -1, 1j])[k % 4]
    return unit * (1 << config.coef_frac)


def coef_from_words(words, config=None):
    config = config or CdConfig()
    words = np.asarray(words, dtype=np.int64)
    i = words & regs.COEF_I_MASK
    q = (words >> regs.COEF_Q_SHIFT) & regs.COEF_I_MASK
    i = np.where(i >= 512, i - 1024, i)
    q = np.where(q >= 512, q - 1024, q)
    return i + 1j * q


def words_from_coef(coef):
    coef = np.asarray(coef)
    i = np.real(coef).astype(np.int64) & regs.COEF_I_MASK
    q = np.imag(coef).astype(np.int64) & regs.COEF_I_MASK
    return i | (q << regs.COEF_Q_SHIFT)


# cycle model

@dataclass
class _Frame:
    entry: int
    bank: int
    epoch: int
    beat: tuple
    history: tuple
    record: bool
    out: tuple = None
    events: np.ndarray = None


def _output(cycle, frame):
    x, y = frame.out
    return (cycle, frame.epoch, x.real.astype(np.int64), x.imag.astype(np.int64),
            y.real.astype(np.int64), y.imag.astype(np.int64))


@dataclass
class _Registers:
    """Readable state as it stands during one cycle."""

    active_bank: int
    holding: bool
    epoch: int
    errors: int
    counters: dict
    staging: np.ndarray


@dataclass
class _Write:
    addr: int
    data: int
    strb: int
    refused: bool = False


class CdTwin:
    """The CD compensator, cycle by cycle, from the first cycle after reset."""

    def __init__(self, lanes=128, config=None):
        self.config = config or CdConfig(lanes=lanes)
        if self.config.lanes != lanes:
            raise ValueError("config.lanes differs from lanes")
        self.lanes = lanes
        self.reset()

    # state

    def reset(self):
        cfg = self.config
        self.cycle_count = 0
        self.outputs = []
        self.output_events = []
        reset_coef = pure_delay(cfg)
        self.staging = words_from_coef(reset_coef)
        self.banks = [reset_coef.copy(), reset_coef.copy()]
        self.active_bank = 0
        self.epoch = 0
        self.errors = 0
        self.counters = {name: 0 for name in regs.COUNTERS.values()}
        self.history = [np.zeros(cfg.samples, dtype=complex) for _ in range(POLS)]
        self.last_commit = None
        self._pipe = deque()
        self._select = deque()
        self._events = deque()
        self._write = None
        self._during = self._capture()

    def reset_cycle(self, apb=None):
        """The cycle at whose end i_rst_n is first seen low, then reset.

        An access completing in it is decoded as usual, but a write has no
        effect. The beat whose output cycle it is still leaves. Returns
        (response, leaving): the access's (prdata, pslverr) or None, and the
        output tuples of this cycle, which are not kept in ``outputs``.
        """
        response = None
        if apb is not None:
            if self.cycle_count == 0:
                raise ValueError("no access phase can complete in the first cycle after reset")
            response = self._access(apb)
        now = self.cycle_count
        leaving = []
        for frame in self._pipe:
            if frame.entry + self.config.latency == now:
                if frame.out is None:
                    self._filter(frame, self.banks[frame.bank])
                leaving.append(_output(now, frame))
        self.reset()
        return response, leaving

    def holding(self, cycle=None):
        cycle = self.cycle_count if cycle is None else cycle
        return (self.last_commit is not None
                and self.last_commit < cycle < self.last_commit + self.config.hold)

    def _capture(self):
        return _Registers(self.active_bank, self.holding(), self.epoch, self.errors,
                          dict(self.counters), self.staging)

    def read_value(self, addr, state=None):
        """Value of a register as it stands now, or in a captured state."""
        state = state or self._capture()
        if addr in (regs.ID, regs.VERSION):
            return regs.reset_value(addr)
        if addr in regs.WO_REGS:
            return 0
        if addr == regs.STATUS:
            return (state.active_bank | int(state.holding) << 1
                    | state.epoch << regs.STATUS_EPOCH_SHIFT)
        if addr == regs.ERRORS:
            return state.errors
        if addr in regs.COUNTERS:
            return state.counters[regs.COUNTERS[addr]]
        if regs.is_mapped(addr, self.lanes) and addr >= regs.COEF_BASE:
            return int(state.staging[(addr - regs.COEF_BASE) // 4])
        raise ValueError(f"unmapped address 0x{addr:03x}")

    @property
    def staging_coef(self):
        return coef_from_words(self.staging, self.config)

    # one cycle

    def cycle(self, valid, x_i=None, x_q=None, y_i=None, y_q=None, apb=None):
        """Advance one clock cycle; returns (prdata, pslverr) of apb, or None."""
        response = None
        if apb is not None:
            if self.cycle_count == 0:
                raise ValueError("no access phase can complete in the first cycle after reset")
            response = self._access(apb)
        samples = None
        if valid:
            samples = [np.asarray(a, dtype=np.int64) for a in (x_i, x_q, y_i, y_q)]
            if any(a.shape != (self.config.samples,) for a in samples):
                raise ValueError(f"a beat has {self.config.samples} samples per component")
            samples = (samples[0] + 1j * samples[1], samples[2] + 1j * samples[3])
        self._step(bool(valid), samples, record=True)
        return response

    def run(self, valid, x_i, x_q, y_i, y_q):
        """Fast path without APB: returns (x_i, x_q, y_i, y_q), each (beats, SAMPLES).

        The sample arrays hold one row per valid cycle. Outputs are returned
        by beat, not appended to ``outputs``, including those of beats still
        inside the block when the call returns.
        """
        cfg = self.config
        valid = np.asarray(valid, dtype=bool)
        arrays = [np.asarray(a, dtype=np.int64) for a in (x_i, x_q, y_i, y_q)]
        beats = int(valid.sum())
        if any(a.shape != (beats, cfg.samples) for a in arrays):
            raise ValueError(f"sample arrays must have shape ({beats}, {cfg.samples})")
        pols = (arrays[0] + 1j * arrays[1], arrays[2] + 1j * arrays[3])

        # the bank cannot change while no access is made
        coef = self.banks[self.active_bank]
        results = [filter_beats(pols[pol], self.history[pol], coef, cfg) if beats else None
                   for pol in range(POLS)]

        out = np.zeros((4, beats, cfg.samples), dtype=np.int64)
        index = 0
        for flag in valid:
            if not flag:
                self._step(False, None, record=False)
                continue
            frame = self._step(True, (pols[0][index], pols[1][index]), record=False)
            frame.out = (results[0][0][index], results[1][0][index])
            frame.events = np.stack([results[0][1][index], results[1][1][index]])
            for pol in range(POLS):
                out[2 * pol, index] = frame.out[pol].real
                out[2 * pol + 1, index] = frame.out[pol].imag
            index += 1
        return out[0], out[1], out[2], out[3]

    def _step(self, valid, samples, record):
        cfg = self.config
        now = self.cycle_count
        self._during = self._capture()

        # entry
        frame = None
        if valid:
            frame = _Frame(now, self.active_bank, self.epoch, samples,
                           tuple(self.history), record)
            self.history = [samples[0], samples[1]]
            self._pipe.append(frame)
            self._select.append(frame)

        # coefficient select with the bank as it stands in this cycle
        while self._select and self._select[0].entry + cfg.hold <= now:
            selected = self._select.popleft()
            if selected.out is None:
                self._filter(selected, self.banks[selected.bank])

        # output
        while self._pipe and self._pipe[0].entry + cfg.latency <= now:
            leaving = self._pipe.popleft()
            if leaving.record:
                self.outputs.append(_output(now, leaving))
                self.output_events.append((now, leaving.events.copy()))
            if leaving.events.any():
                self._events.append((now + 1, leaving.events.copy()))

        self._end_of_cycle(now, valid)
        self.cycle_count = now + 1
        return frame

    def _filter(self, frame, coef):
        out = []
        events = np.zeros((POLS, len(PLACES)), dtype=bool)
        for pol in range(POLS):
            beat_out, beat_events = filter_beats(frame.beat[pol][None, :], frame.history[pol],
                                                 coef, self.config)
            out.append(beat_out[0])
            events[pol] = beat_events[0]
        frame.out = tuple(out)
        frame.events = events

    def _end_of_cycle(self, now, valid):
        mask = (1 << self.config.cnt_w) - 1
        write = self._write
        self._write = None

        # events of this cycle
        if valid:
            self.counters["beat"] = (self.counters["beat"] + 1) & mask
        flags = 0
        while self._events and self._events[0][0] <= now:
            _, events = self._events.popleft()
            for pol, place in zip(*np.nonzero(events)):
                name = regs.counter_name(pol, place)
                self.counters[name] = (self.counters[name] + 1) & mask
                flags |= regs.err_sat(pol, place)
        self.errors |= flags

        if write is None:
            return
        if write.refused:
            self.counters["refuse"] = (self.counters["refuse"] + 1) & mask
            self.errors |= regs.ERR_REFUSED
            return

        # register write of this cycle
        byte_mask = strobe_mask(write.strb)
        data = write.data & byte_mask
        if write.addr == regs.CTRL:
            if data & regs.CTRL_CLEAR:
                self.counters = {name: 0 for name in self.counters}
                self.errors = 0
        elif write.addr == regs.COMMIT:
            if data & regs.COMMIT_GO:
                idle = self.active_bank ^ 1
                self.banks[idle] = coef_from_words(self.staging, self.config)
                self.active_bank = idle
                self.epoch = (self.epoch + 1) % (1 << self.config.epoch_w)
                self.last_commit = now
                self.counters["commit"] = (self.counters["commit"] + 1) & mask
        elif write.addr == regs.ERRORS:
            self.errors &= ~(data & regs.ERRORS_MASK & ~flags)
        elif write.addr >= regs.COEF_BASE:
            index = (write.addr - regs.COEF_BASE) // 4
            staging = self.staging.copy()
            merged = (int(staging[index]) & ~byte_mask) | data
            staging[index] = merged & regs.COEF_MASK
            self.staging = staging

    # register port

    def _access(self, apb):
        """Decode an access in this cycle; its effects land at the end of the cycle."""
        addr = apb.addr
        if not regs.is_mapped(addr, self.lanes):
            return 0, True
        if not apb.write:
            return self.read_value(addr, self._during), False
        if regs.is_read_only(addr):
            return 0, True
        go = addr == regs.COMMIT and apb.strb & 1 and apb.data & regs.COMMIT_GO
        if go and self.holding():
            self._write = _Write(addr, apb.data, apb.strb, refused=True)
            return 0, True
        self._write = _Write(addr, apb.data, apb.strb)
        return 0, False
