import numpy as np

from eqmodel import channel

LANES = 8
BEATS = 200


def quiet(**changes):
    options = dict(fmt="qam16", n_beats=BEATS, lanes=LANES, level=24.0, seed=3,
                   jones_in=np.eye(2), jones_out=np.eye(2))
    options.update(changes)
    return channel.make_stream(**options)


def correlation(samples, sym, shift):
    """|sum of sample 2k - 6 + shift times conj(sent symbol k)| over the whole symbols."""
    k = np.arange(8, sym.size - 8)
    return abs(np.vdot(sym[k], samples[2 * k - 6 + shift]))


def test_rrc_energy_and_nyquist():
    for rolloff in (0.1, 0.2, 0.5):
        pulse = channel.rrc_pulse(rolloff)
        assert abs(np.sum(pulse**2) - 1.0) < 1e-12
        raised = np.convolve(pulse, pulse)
        centre = raised.size // 2
        symbols = raised[centre % 2::2]
        zero = symbols[np.arange(symbols.size) != centre // 2]
        assert np.max(np.abs(zero)) < 0.02 * raised[centre]


def test_jones_unitary():
    rng = np.random.default_rng(1)
    for _ in range(20):
        jones = channel.random_jones(rng)
        assert np.allclose(jones @ jones.conj().T, np.eye(2))


def test_rotation_keeps_power():
    plain = quiet()
    turned = quiet(jones_in=None, jones_out=None, rotation_rate=5e6, dgd=0.5)
    power = [np.sum(s.x_i.astype(float)**2 + s.x_q**2 + s.y_i**2 + s.y_q**2.0)
             for s in (plain, turned)]
    assert abs(power[1] / power[0] - 1.0) < 0.02


def test_centre_spike_alignment():
    stream = quiet()
    x = (stream.x_i + 1j * stream.x_q).reshape(-1)
    sym = stream.sym[0].reshape(-1)
    scores = [correlation(x, sym, shift) for shift in range(-4, 5)]
    assert int(np.argmax(scores)) == 4
    assert stream.delay == 0

    # output lane j of a beat takes sample 2j+1-7 through the centre tap
    k = np.arange(8, sym.size - 8)
    gain = np.vdot(sym[k], x[2 * k - 6]) / np.vdot(sym[k], sym[k])
    assert abs(abs(gain) - 24.0) < 0.5


def test_dgd_delay():
    stream = quiet(dgd=2.0)
    x = (stream.x_i + 1j * stream.x_q).reshape(-1)
    y = (stream.y_i + 1j * stream.y_q).reshape(-1)
    shifts = list(range(-6, 7))
    best_x = shifts[int(np.argmax([correlation(x, stream.sym[0].reshape(-1), s) for s in shifts]))]
    best_y = shifts[int(np.argmax([correlation(y, stream.sym[1].reshape(-1), s) for s in shifts]))]
    assert (best_x, best_y) == (-2, 2)


def test_quantization_range():
    stream = quiet(level=200.0, esn0_db=15.0)
    for part in (stream.x_i, stream.x_q, stream.y_i, stream.y_q):
        assert part.dtype == np.int64
        assert part.shape == (BEATS, 2 * LANES)
        assert part.min() >= -256 and part.max() <= 255
    assert stream.clipped > 0
    assert quiet().clipped == 0
