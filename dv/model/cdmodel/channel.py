"""Dispersive link ahead of the CD compensator, and the receiver that counts its BER.

The transmitter is the equalizer model's (root-raised-cosine pulse at two
samples per symbol). Dispersion is applied to the whole field in the
frequency domain with the response of ``coef.fibre``. Laser phase noise and
a frequency offset are applied at the receiver's local oscillator, after the
fibre, so they pass through the compensator. ASE is set by Es/N0 at the
output of a matched filter, and the field is scaled so that every I and Q
component has the set rms level before it is rounded and clipped to 9 bits.
"""

import dataclasses
import math

import numpy as np

from eqmodel.channel import BAUD, SPS, energy, rrc_pulse, source
from ncmodel.channel import gray
from ncmodel.config import LEVELS, fmt_code

from . import coef

SYM_MAX = 255
SYM_MIN = -256
GUARD = 1024


@dataclasses.dataclass
class Stream:
    """Input samples of both polarizations and what was sent.

    x and y are (beats, SAMPLES) complex with integer parts. Sent symbol k of
    polarization p is sym[p, k] (odd integers in each part) and peaks at input
    sample 2k. phase[k] is the oscillator's phase at that sample, and scale
    the matched filter's output for a sent point of 1.
    """

    x: np.ndarray
    y: np.ndarray
    sym: np.ndarray
    phase: np.ndarray
    scale: float
    clipped: int
    fmt: str
    rolloff: float


def make_stream(fmt, n_beats, lanes=128, dispersion=0.0, esn0_db=None, level=64.0,
                rolloff=0.2, dvts=0.0, freq=0.0, seed=0):
    """Two independent polarizations through a link of D ps/nm, quantized to 9 bits."""
    rng = np.random.default_rng(seed)
    samples = SPS * lanes
    count = n_beats * lanes
    total = count + 2 * GUARD
    pulse = rrc_pulse(rolloff)
    half = (pulse.size - 1) // 2

    # pulse shaping, kept symbol k peaking at sample 2k of the kept window
    point = np.stack([source(fmt, total, rng)[0] for _ in range(2)])
    upsampled = np.zeros((2, total * SPS), dtype=complex)
    upsampled[:, ::SPS] = point
    field = np.stack([np.convolve(upsampled[pol], pulse)[half:half + total * SPS]
                      for pol in range(2)])

    # fibre, circular over the guarded block
    spectrum = np.fft.fft(field, axis=1)
    spectrum *= coef.fibre(dispersion, np.fft.fftfreq(field.shape[1], 1.0 / (SPS * BAUD)))
    field = np.fft.ifft(spectrum, axis=1)
    kept = slice(SPS * GUARD, SPS * GUARD + count * SPS)
    field = field[:, kept]
    point = point[:, GUARD:GUARD + count]

    # oscillator phase and offset
    time = np.arange(count * SPS) / (SPS * BAUD)
    steps = rng.normal(0.0, math.sqrt(math.pi * dvts), count * SPS)
    steps[0] = 0.0
    carrier = np.cumsum(steps) + 2.0 * math.pi * freq * time
    field = field * np.exp(1j * carrier)[None, :]

    # ASE
    if esn0_db is not None:
        sigma2 = energy(fmt) / 10.0 ** (esn0_db / 10.0)
        field = field + math.sqrt(sigma2 / 2.0) * (rng.normal(size=field.shape)
                                                   + 1j * rng.normal(size=field.shape))

    # 9-bit input at the set level
    scale = level / math.sqrt(np.mean(np.abs(field) ** 2) / 2.0)
    field = field * scale
    parts = np.floor(np.stack([field.real, field.imag]) + 0.5)
    clipped = int(np.count_nonzero((parts > SYM_MAX) | (parts < SYM_MIN)))
    parts = np.clip(parts, SYM_MIN, SYM_MAX)
    x = (parts[0, 0] + 1j * parts[1, 0]).reshape(n_beats, samples)
    y = (parts[0, 1] + 1j * parts[1, 1]).reshape(n_beats, samples)
    return Stream(x, y, point, carrier[::SPS].copy(), scale, clipped, fmt, rolloff)


def matched_symbols(out, stream, delay):
    """Matched filter output at every symbol instant, derotated and scaled to sent units.

    out is one polarization's output, (beats, SAMPLES) or flat, in which sent
    symbol k peaks at sample 2k + delay. Symbols whose filter span leaves the
    output are NaN.
    """
    flat = np.asarray(out, dtype=complex).reshape(-1)
    pulse = rrc_pulse(stream.rolloff)
    half = (pulse.size - 1) // 2
    filtered = np.convolve(flat, pulse[::-1])
    count = stream.sym.shape[1]
    centre = SPS * np.arange(count) + delay
    index = centre + half
    valid = (centre - half >= 0) & (centre + half < flat.size)
    result = np.full(count, np.nan + 0j)
    result[valid] = filtered[index[valid]] * np.exp(-1j * stream.phase[valid]) / stream.scale
    return result


def component_bits(value, levels):
    """Gray-coded index of each component of a point (odd integers), clamped to the grid."""
    top = 2 * levels - 1
    index = (np.clip(value, -top, top) + top) // 2
    return gray(index.astype(np.int64))


def slicer(value, levels):
    top = 2 * levels - 1
    return np.clip(2.0 * np.floor(value / 2.0) + 1.0, -top, top)


def bit_errors(symbols, sent, fmt):
    """(errors, bits) of a slicer on the square grid, Gray-coded per component."""
    levels = LEVELS[fmt_code(fmt)]
    bits = int(math.log2(2 * levels))
    keep = ~np.isnan(symbols)
    symbols, sent = symbols[keep], sent[keep]
    errors = 0
    for part in (np.real, np.imag):
        decided = component_bits(slicer(part(symbols), levels), levels)
        truth = component_bits(np.rint(part(sent)), levels)
        diff = np.bitwise_xor(decided, truth)
        errors += int(sum(((diff >> bit) & 1).sum() for bit in range(bits)))
    return errors, 2 * bits * int(keep.sum())


def ber(out_x, out_y, stream, delay, skip=None):
    """BER of both polarizations, leaving out the symbols before skip (default two beats)."""
    lanes = stream.x.shape[1] // SPS
    skip = 2 * lanes if skip is None else skip
    errors = 0
    bits = 0
    for pol, out in enumerate((out_x, out_y)):
        symbols = matched_symbols(out, stream, delay)
        result = bit_errors(symbols[skip:], stream.sym[pol, skip:], stream.fmt)
        errors += result[0]
        bits += result[1]
    return errors / bits
