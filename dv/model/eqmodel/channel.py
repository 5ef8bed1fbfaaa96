import dataclasses
import math

import numpy as np

from ncmodel.channel import gray
from ncmodel.config import LEVELS, fmt_code

BAUD = 61.44e9
SPS = 2
CENTRE = 7
PULSE_SPAN = 16
SYM_MAX = 255
SYM_MIN = -256


@dataclasses.dataclass
class Stream:
    """Samples as the equalizer takes them, and what was sent.

    x_i .. y_q are (beats, 2*lanes) integers. sym holds the sent points of
    both polarizations, (2, beats, lanes), in units of the grid step (odd
    integers), and dec their decoder outputs. With the centre spike, output
    lane j of beat t carries symbol t*lanes + j - delay. phase is the carrier
    phase at each symbol in radians.
    """

    x_i: np.ndarray
    x_q: np.ndarray
    y_i: np.ndarray
    y_q: np.ndarray
    sym: np.ndarray
    dec: np.ndarray
    phase: np.ndarray
    delay: int
    scale: float
    clipped: int


def rrc_pulse(rolloff, span=PULSE_SPAN, sps=SPS):
    """Root-raised-cosine taps over +-span symbols, unit energy."""
    t = np.arange(-span * sps, span * sps + 1) / sps
    pulse = np.empty(t.size)
    beta = rolloff
    for i, value in enumerate(t):
        if abs(value) < 1e-12:
            pulse[i] = 1.0 - beta + 4.0 * beta / math.pi
        elif beta > 0 and abs(abs(value) - 1.0 / (4.0 * beta)) < 1e-9:
            pulse[i] = beta / math.sqrt(2.0) * (
                (1.0 + 2.0 / math.pi) * math.sin(math.pi / (4.0 * beta))
                + (1.0 - 2.0 / math.pi) * math.cos(math.pi / (4.0 * beta)))
        else:
            num = (math.sin(math.pi * value * (1.0 - beta))
                   + 4.0 * beta * value * math.cos(math.pi * value * (1.0 + beta)))
            pulse[i] = num / (math.pi * value * (1.0 - (4.0 * beta * value) ** 2))
    return pulse / math.sqrt(np.sum(pulse**2))


def random_jones(rng):
    """Haar-random 2x2 unitary."""
    z = (rng.normal(size=(2, 2)) + 1j * rng.normal(size=(2, 2))) / math.sqrt(2.0)
    q, r = np.linalg.qr(z)
    return q * (np.diag(r) / np.abs(np.diag(r)))


def source(fmt, count, rng):
    """Points and decoder outputs of a differentially encoded stream."""
    levels = LEVELS[fmt_code(fmt)]
    bits = int(math.log2(levels))
    dq = rng.integers(0, 4, count)
    ka = rng.integers(0, levels, count)
    kc = rng.integers(0, levels, count)
    dec = gray(dq) | gray(ka) << 2 | gray(kc) << (2 + bits)
    quadrant = np.cumsum(dq) % 4
    point = ((2 * ka + 1) + 1j * (2 * kc + 1)) * (1j ** quadrant)
    return point, dec.astype(np.int64)


def energy(fmt):
    levels = LEVELS[fmt_code(fmt)]
    odd = 2 * np.arange(levels) + 1
    return 2.0 * np.mean(odd.astype(float) ** 2)


def fractional_delay(signal, delay):
    """Delay a sample stream by a real number of samples, circularly."""
    n = signal.size
    freq = np.fft.fftfreq(n)
    return np.fft.ifft(np.fft.fft(signal) * np.exp(-2j * math.pi * freq * delay))


def make_stream(fmt, n_beats, lanes, esn0_db=None, level=48.0, rolloff=0.2, dgd=0.0,
                rotation_rate=0.0, jones_in=None, jones_out=None, dvts=0.0, freq=0.0,
                seed=0):
    """Dual-polarization samples at two per symbol, quantized to 9 bits.

    esn0_db is Es/N0 at the output of a matched filter (None for no ASE).
    level is the grid step that the centre spike shows at the symbol
    instants. dgd is the differential group delay in symbols between the
    principal states of jones_in. rotation_rate turns the output rotation in
    rad/s at the nominal baud, freq is the carrier offset in Hz and dvts the
    linewidth times symbol time. The Jones matrices are drawn at random when
    not given.
    """
    rng = np.random.default_rng(seed)
    samples = SPS * lanes
    count = n_beats * lanes
    pulse = rrc_pulse(rolloff)
    half = (pulse.size - 1) // 2
    lead = PULSE_SPAN + 8
    total = count + 2 * lead

    # symbols of both polarizations, sent symbol k peaks at sample 2k - 6
    point = np.empty((2, total), dtype=complex)
    dec = np.empty((2, total), dtype=np.int64)
    for pol in range(2):
        point[pol], dec[pol] = source(fmt, total, rng)

    # pulse shaping
    upsampled = np.zeros((2, total * SPS), dtype=complex)
    upsampled[:, ::SPS] = point
    field = np.stack([np.convolve(upsampled[pol], pulse) for pol in range(2)])

    # first-order PMD between the input principal states
    if jones_in is None:
        jones_in = random_jones(rng)
    if jones_out is None:
        jones_out = random_jones(rng)
    field = jones_in @ field
    if dgd:
        field[0] = fractional_delay(field[0], -dgd * SPS / 2.0)
        field[1] = fractional_delay(field[1], dgd * SPS / 2.0)
    field = jones_in.conj().T @ field

    # keep the samples of the output window
    first = SPS * lead + half + CENTRE - 1
    field = field[:, first:first + count * SPS]
    kept = slice(lead, lead + count)
    point = point[:, kept]
    dec = dec[:, kept]

    # rotation turning at a set rate
    time = np.arange(count * SPS) / (SPS * BAUD)
    theta = rotation_rate * time
    c = np.cos(theta)
    s = np.sin(theta)
    turned = np.stack([c * field[0] - s * field[1], s * field[0] + c * field[1]])
    field = jones_out @ turned

    # carrier phase common to both polarizations
    steps = rng.normal(0.0, math.sqrt(math.pi * dvts), count * SPS)
    steps[0] = rng.uniform(-math.pi, math.pi)
    carrier = np.cumsum(steps) + 2.0 * math.pi * freq * time
    field = field * np.exp(1j * carrier)[None, :]

    # ASE
    if esn0_db is not None:
        sigma2 = energy(fmt) / 10.0 ** (esn0_db / 10.0)
        field = field + rng.normal(0.0, math.sqrt(sigma2 / 2.0), field.shape) \
            + 1j * rng.normal(0.0, math.sqrt(sigma2 / 2.0), field.shape)

    # 9-bit input
    scale = level / pulse[half]
    field = field * scale
    parts = [np.floor(part + 0.5)
             for part in (field[0].real, field[0].imag, field[1].real, field[1].imag)]
    clipped = int(sum(np.count_nonzero((p > SYM_MAX) | (p < SYM_MIN)) for p in parts))
    x_i, x_q, y_i, y_q = (np.clip(p, SYM_MIN, SYM_MAX).astype(np.int64).reshape(n_beats, samples)
                          for p in parts)
    phase = carrier[np.maximum(SPS * np.arange(count) - (CENTRE - 1), 0)]
    shape = (2, n_beats, lanes)
    return Stream(x_i, x_q, y_i, y_q, point.reshape(shape), dec.reshape(shape),
                  phase.reshape(n_beats, lanes), 0, scale, clipped)
