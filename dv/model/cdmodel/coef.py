"""Coefficients of the CD compensator for an accumulated dispersion.

Sign convention. D is the accumulated dispersion of the link in ps/nm, and
standard single-mode fibre has positive D (about 17 ps/nm/km at 1550 nm).
Positive D delays longer wavelengths, so the group delay of the fibre falls
with baseband frequency f as tau(f) = -D * lambda^2 * f / c. Baseband
frequency f is optical frequency f0 + f, with bin k of the transform at
f_k = k * Fs / N for k < N/2 and f_k = (k - N) * Fs / N from N/2 on, which
is the order in which software writes COEF[k].

The fibre's response is

    H_fibre(f) = exp(+j * pi * D * lambda^2 * f^2 / c)

and the coefficient set is its inverse times the pure delay of CD_REF_DELAY
samples, band limited and then held within the overlap:

    G[k] = W(f_k) * exp(-j * pi * D * lambda^2 * f_k^2 / c) * exp(-j * 2 * pi * k * CD_REF_DELAY / N)
    g[n] = T(n) * (1 / N) * sum_k G[k] * exp(+j * 2 * pi * k * n / N)
    H[k] = sum_n g[n] * exp(-j * 2 * pi * k * n / N)

with lambda = 1550 nm, c = 299,792.458 nm/ps, Fs = 122.88 GS/s (61.44 GBd
at two samples per symbol), N = CD_FFT_N and S = CD_SAMPLES. W is the band
limit: W(f) = 1 for |f| <= F_PASS, 0 for |f| >= F_STOP and
(1 + cos(pi * (|f| - F_PASS) / (F_STOP - F_PASS))) / 2 between them, with
F_PASS = 0.56 * Fs / 2 and F_STOP = 0.64 * Fs / 2. Without it the impulse
response of 2,400 ps/nm over the whole sampled band would be about 290
samples, longer than the overlap. T keeps g within samples 0 to S of the
frame, where overlap-save is exact, and tapers only its outer TAPER = 16
samples at each end: T(n) = (1 - cos(pi * (n + 1) / (TAPER + 1))) / 2 for
n < TAPER, T(S - n) = T(n), T(n) = 1 for TAPER <= n <= S - TAPER, and
T(n) = 0 for n > S.

The register value is H quantized to 10-bit I and Q with unity 256,
round half away from zero and clamped to -512 to 511.
"""

import numpy as np

from eqmodel.channel import BAUD, SPS

from . import regs
from .fixed import CdConfig

WAVELENGTH_NM = 1550.0
LIGHT_NM_PS = 299792.458
SAMPLE_RATE = SPS * BAUD
F_PASS = 0.56 * SAMPLE_RATE / 2.0
F_STOP = 0.64 * SAMPLE_RATE / 2.0
TAPER = 16


def frequencies(config=None):
    """Baseband frequency of every bin in Hz, natural order."""
    config = config or CdConfig()
    return np.fft.fftfreq(config.fft_n, 1.0 / SAMPLE_RATE)


def fibre(dispersion, freq):
    """Response of a link of accumulated dispersion D (ps/nm) at baseband frequencies (Hz)."""
    freq_thz = np.asarray(freq, dtype=float) * 1e-12
    return np.exp(1j * np.pi * dispersion * WAVELENGTH_NM**2 * freq_thz**2 / LIGHT_NM_PS)


def band_limit(freq, f_pass=F_PASS, f_stop=F_STOP):
    mag = np.abs(np.asarray(freq, dtype=float))
    if f_stop <= f_pass:
        return (mag <= f_pass).astype(float)
    edge = np.clip((mag - f_pass) / (f_stop - f_pass), 0.0, 1.0)
    return 0.5 * (1.0 + np.cos(np.pi * edge))


def time_window(config=None, taper=TAPER):
    config = config or CdConfig()
    n = np.arange(config.fft_n)
    window = (n <= config.samples).astype(float)
    if taper:
        ramp = 0.5 * (1.0 - np.cos(np.pi * (np.arange(taper) + 1) / (taper + 1)))
        window[:taper] = ramp
        window[config.samples - taper + 1:config.samples + 1] = ramp[::-1]
    return window


def response(dispersion, config=None, f_pass=F_PASS, f_stop=F_STOP, taper=TAPER):
    """Coefficient set for D ps/nm with unity 1, natural bin order."""
    config = config or CdConfig()
    freq = frequencies(config)
    k = np.arange(config.fft_n)
    delay = np.exp(-2j * np.pi * k * config.ref_delay / config.fft_n)
    target = band_limit(freq, f_pass, f_stop) * np.conj(fibre(dispersion, freq)) * delay
    impulse = np.fft.ifft(target) * time_window(config, taper)
    return np.fft.fft(impulse)


def quantize(h, config=None):
    """Integer coefficients, unity 2^COEF_FRAC, clamped to the coefficient width."""
    config = config or CdConfig()
    scale = float(1 << config.coef_frac)
    lo, hi = -(1 << (config.coef_w - 1)), (1 << (config.coef_w - 1)) - 1

    def part(v):
        return np.clip(np.sign(v) * np.floor(np.abs(v) * scale + 0.5), lo, hi)

    h = np.asarray(h)
    return part(h.real) + 1j * part(h.imag)


def words(h_int):
    """COEF register words, I in bits 9:0 and Q in bits 25:16."""
    h_int = np.asarray(h_int)
    return np.array([regs.pack_coef(int(v.real), int(v.imag)) for v in h_int.ravel()],
                    dtype=np.int64).reshape(h_int.shape)


def coefficients(dispersion, config=None):
    """Integer coefficient set for D ps/nm, ready for the twin or the registers."""
    return quantize(response(dispersion, config), config)
