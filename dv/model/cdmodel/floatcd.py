"""Floating-point overlap-save compensator, in the units of the fixed-point twin."""

import numpy as np

from .fixed import CdConfig, frames


def filter_beats(beats, history, h, config=None):
    """Output beats of consecutive valid beats of one polarization.

    beats is (n, SAMPLES) complex, history the beat before the first, and h
    the coefficients (N,) or (n, N) with unity 1, natural bin order. The frame
    is scaled by 2^CD_IN_SHIFT into the transform and back by the same factor
    after it, so the output is in input counts, neither rounded nor clipped.
    """
    config = config or CdConfig()
    beats = np.atleast_2d(np.asarray(beats, dtype=complex))
    frame = frames(beats, history) * 2.0 ** config.in_shift
    bins = np.fft.fft(frame, axis=1) * np.asarray(h)
    out = np.fft.ifft(bins, axis=1)[:, config.samples:]
    return out / 2.0 ** config.in_shift


def filter_stream(stream, h, config=None):
    """A whole stream of one polarization from reset, (beats, SAMPLES) in and out."""
    config = config or CdConfig()
    return filter_beats(stream, np.zeros(config.samples, dtype=complex), h, config)
