import re
from pathlib import Path

import numpy as np
import pytest

from cdmodel import channel, coef, fixed, floatcd, regs
from cdmodel.fixed import Apb, CdConfig, CdTwin

RTL = Path(__file__).resolve().parents[3] / "rtl"


def idle(twin, cycles):
    for _ in range(cycles):
        twin.cycle(False)


def access(twin, apb):
    """Setup phase in one cycle, access phase in the next; returns the response."""
    twin.cycle(False)
    return twin.cycle(False, apb=apb)


def write(twin, addr, data, strb=0xF):
    return access(twin, Apb(True, addr, data, strb))


def read(twin, addr):
    return access(twin, Apb(False, addr))


def random_beats(rng, beats, samples, rms=64.0):
    parts = np.clip(np.round(rng.normal(0.0, rms, (2, beats, samples))), -256, 255)
    return parts[0] + 1j * parts[1]


def delayed(beats, delay):
    """The stream of beats delayed by a number of samples, zeros before it."""
    flat = beats.reshape(-1)
    shifted = np.concatenate([np.zeros(delay, dtype=complex), flat])[:flat.size]
    return shifted.reshape(beats.shape)


# package and flow graph

def sv_localparams(text, lanes):
    text = re.sub(r"`ifdef NC_LANES(.*?)`else.*?`endif", r"\1", text, flags=re.S)
    text = text.replace("`NC_LANES", str(lanes))
    values = {}
    for name, expr in re.findall(r"localparam\s+int\s+(\w+)\s*=\s*([^;]+);", text):
        expr = expr.replace("$clog2", "clog2").replace("/", "//")
        try:
            values[name] = eval(expr, {"clog2": lambda v: (v - 1).bit_length()}, dict(values))
        except (NameError, SyntaxError):
            pass
    return values


@pytest.mark.parametrize("lanes, fft_lat, latency, hold", [(128, 19, 43, 20), (8, 9, 23, 10)])
def test_package_constants(lanes, fft_lat, latency, hold):
    pkg = sv_localparams((RTL / "nc_cd_pkg.sv").read_text(), lanes)
    cfg = CdConfig(lanes=lanes)
    assert pkg["CD_LANES"] == lanes
    assert pkg["CD_SAMPLES"] == cfg.samples
    assert pkg["CD_FFT_N"] == cfg.fft_n
    assert pkg["CD_FFT_L"] == cfg.fft_l
    assert pkg["CD_REF_DELAY"] == cfg.ref_delay
    assert pkg["CD_IN_SHIFT"] == cfg.in_shift == 3
    assert pkg["CD_OUT_SHIFT"] == cfg.out_shift == 3
    for name in ("SMP_W", "FFT_W", "TW_W", "TW_FRAC", "COEF_W", "COEF_FRAC", "EPOCH_W", "CNT_W",
                 "FRAME_LAT", "COEF_LAT", "OUT_LAT"):
        assert pkg[f"CD_{name}"] == getattr(cfg, name.lower()), name
    assert (cfg.fft_lat, cfg.latency, cfg.hold) == (fft_lat, latency, hold)
    assert latency <= 48


def test_multiplying_columns():
    assert [c for c in range(9) if fixed.column_multiplies(512, c)] == [0, 2, 3, 5, 6]
    assert [c for c in range(5) if fixed.column_multiplies(32, c)] == [0, 2]


@pytest.mark.parametrize("n", [512, 32])
def test_exact_flow_graph_is_the_dft(n):
    rng = np.random.default_rng(n)
    x = rng.normal(size=(4, n)) + 1j * rng.normal(size=(4, n))
    bits = n.bit_length() - 1
    forward = fixed.transform_exact(x, inverse=False)
    inverse = fixed.transform_exact(x, inverse=True)
    assert np.allclose(forward, np.fft.fft(x, axis=1) / 2 ** (bits // 2), atol=1e-9)
    assert np.allclose(inverse, np.fft.ifft(x, axis=1) * n / 2 ** ((bits + 1) // 2), atol=1e-9)


def test_twiddle_table():
    cos_table, sin_table = fixed.twiddle_table(11)
    assert cos_table.size == 128
    assert (cos_table[0], sin_table[0]) == (2048, 0)
    # 2048*cos(2*pi/512) = 2047.846, 2048*sin(2*pi*64/512) = 1448.155
    assert cos_table[1] == 2048 and sin_table[64] == 1448 and cos_table[64] == 1448
    assert sin_table[1] == 25 and sin_table[127] == 2048
    assert np.all((cos_table >= 0) & (cos_table < 4096) & (sin_table >= 0))


@pytest.mark.parametrize("n", [512, 32])
def test_fixed_transform_close_to_dft(n):
    rng = np.random.default_rng(7)
    x = np.round(rng.normal(0.0, 1000.0, (8, n))) + 1j * np.round(rng.normal(0.0, 1000.0, (8, n)))
    cfg = CdConfig(lanes=n // 4)
    bits = n.bit_length() - 1
    re, im, sat = fixed.transform(x.real.astype(np.int64), x.imag.astype(np.int64), False, cfg)
    ref = np.fft.fft(x, axis=1) / 2 ** (bits // 2)
    assert not sat.any()
    error = np.abs(re + 1j * im - ref)
    assert np.sqrt(np.mean(error**2)) < 4.0 and np.max(error) < 16.0


def test_halving_and_saturation():
    cfg = CdConfig(lanes=8)
    re = np.zeros((1, 32), dtype=np.int64)
    im = np.zeros((1, 32), dtype=np.int64)
    # an impulse passes every column unchanged in magnitude: bins 8191 / 4 after two halvings
    re[0, 0] = 8191
    out_re, out_im, sat = fixed.transform(re, im, False, cfg)
    assert not sat[0]
    assert np.all(out_re == 2048) and np.all(out_im == 0)
    # a full-scale constant sums to 32 * 8191 / 4 in bin 0, far past the word
    re[0, :] = 8191
    _, _, sat = fixed.transform(re, im, False, cfg)
    assert sat[0]


def test_halving_column_clamps():
    cfg = CdConfig(lanes=8)
    for top, clamped in ((8191, True), (8190, False)):
        re = np.zeros((1, 32), dtype=np.int64)
        re[0, 0], re[0, 16] = top, -8192
        # column 0 of the inverse halves 8191 - (-8192) = 16383 to 8192, one past the word
        _, _, sat = fixed.transform(re, np.zeros_like(re), True, cfg)
        assert sat[0] == clamped


# frame function

@pytest.mark.parametrize("lanes, dispersion, min_snr", [(128, 2400.0, 42.0), (8, 60.0, 37.0)])
def test_twin_close_to_floating_point(lanes, dispersion, min_snr):
    cfg = CdConfig(lanes=lanes)
    stream = channel.make_stream("qam16", 24, lanes, dispersion=dispersion, level=64.0, seed=3)
    h = coef.response(dispersion, cfg)
    twin, events = fixed.filter_beats(stream.x, np.zeros(cfg.samples), coef.quantize(h, cfg), cfg)
    ref = floatcd.filter_stream(stream.x, h, cfg)
    assert not events.any()
    error = twin - ref
    snr = 10.0 * np.log10(np.mean(np.abs(ref) ** 2) / np.mean(np.abs(error) ** 2))
    assert snr > min_snr
    assert np.max(np.abs(error.real)) < 2.0 and np.max(np.abs(error.imag)) < 2.0


@pytest.mark.parametrize("lanes", [128, 8])
def test_pure_delay_bank(lanes):
    cfg = CdConfig(lanes=lanes)
    rng = np.random.default_rng(lanes)
    beats = random_beats(rng, 12, cfg.samples)
    marks = rng.choice(beats.size, 6, replace=False)
    beats.reshape(-1)[marks] = -256 - 256j
    out, events = fixed.filter_beats(beats, np.zeros(cfg.samples), fixed.pure_delay(cfg), cfg)
    error = out - delayed(beats, cfg.ref_delay)
    assert not events.any()
    assert np.max(np.abs(error.real)) <= 3 and np.max(np.abs(error.imag)) <= 3

    # a lone -256 marker is exact and no saturation
    single = np.zeros((3, cfg.samples), dtype=complex)
    single[1, 3] = -256 - 256j
    out, events = fixed.filter_beats(single, np.zeros(cfg.samples), fixed.pure_delay(cfg), cfg)
    assert not events.any()
    assert np.array_equal(out, delayed(single, cfg.ref_delay))


def test_frame_uses_history_and_coefficients_per_beat():
    cfg = CdConfig(lanes=8)
    rng = np.random.default_rng(11)
    beats = random_beats(rng, 6, cfg.samples)
    history = random_beats(rng, 1, cfg.samples)[0]
    sets = np.stack([fixed.pure_delay(cfg), coef.coefficients(40.0, cfg)] * 3)
    whole, _ = fixed.filter_beats(beats, history, sets, cfg)
    for index in range(6):
        previous = history if index == 0 else beats[index - 1]
        one, _ = fixed.filter_beats(beats[index:index + 1], previous, sets[index], cfg)
        assert np.array_equal(one[0], whole[index])


# coefficients

def test_coefficient_sign_and_support():
    cfg = CdConfig()
    freq = coef.frequencies(cfg)
    # positive D: group delay falls with frequency
    phase = np.unwrap(np.angle(coef.fibre(2400.0, np.array([10e9, 10.01e9, 20e9, 20.01e9]))))
    delay_low = -(phase[1] - phase[0]) / (2 * np.pi * 0.01e9)
    delay_high = -(phase[3] - phase[2]) / (2 * np.pi * 0.01e9)
    assert delay_high < delay_low

    h = coef.response(2400.0, cfg)
    impulse = np.fft.ifft(h)
    assert np.max(np.abs(impulse[cfg.samples + 1:])) < 1e-12
    band = np.abs(freq) < 0.5 * coef.SAMPLE_RATE / 2
    product = h * coef.fibre(2400.0, freq)
    delay = (-1j) ** np.arange(cfg.fft_n)
    assert np.max(np.abs(product[band] - delay[band])) < 0.02
    assert np.all(np.abs(h) < 1.01)


def test_coefficient_words():
    cfg = CdConfig(lanes=8)
    assert coef.words(fixed.pure_delay(cfg))[:4].tolist() == [0x100, 0x03000000, 0x300, 0x01000000]
    assert coef.quantize(np.array([3.0 + 0.5j, -3.0 - 1j / 512]), cfg).tolist() == [
        511 + 128j, -512 - 1j]
    assert regs.unpack_coef(regs.pack_coef(-3, 511)) == (-3, 511)
    assert coef.words(coef.quantize(np.array([-1.0 + 0.25j]), cfg))[0] == 0x00400300


def test_header_reader(tmp_path):
    assert regs.read_header(tmp_path / "none.h") is None
    header = tmp_path / "regs.h"
    header.write_text("#ifndef X\n#define X\n/* offsets */\n#define NC_CD_ID_OFFSET 0x000u\n"
                      "#define NC_CD_COEF_BASE 0x800u // staging\n"
                      "#define NC_CD_COEF_OFFSET(k) (0x800u + 4u * (unsigned)(k))\n"
                      "#define NC_CD_ERRORS_OUT_SAT_Y_MASK (1u << 11)\n#endif\n")
    values = regs.read_header(header)
    assert values == {"NC_CD_ID_OFFSET": 0, "NC_CD_COEF_BASE": 0x800,
                      "NC_CD_ERRORS_OUT_SAT_Y_MASK": 0x800}


def test_offsets_match_header():
    header = regs.read_header()
    assert header is not None, "sw/nc_cd_regs.h is missing"
    for addr, name in regs.NAMES.items():
        assert header[f"NC_CD_{name}_OFFSET"] == addr, name
    assert header["NC_CD_ID_VALUE"] == regs.ID_VALUE
    assert header["NC_CD_VERSION_VALUE"] == regs.VERSION_VALUE
    assert header["NC_CD_COEF_BASE"] == regs.COEF_BASE
    assert header["NC_CD_ERRORS_REFUSED_MASK"] == regs.ERR_REFUSED
    for pol, pol_name in enumerate(regs.POLS):
        for place, place_name in enumerate(regs.PLACES):
            mask = header[f"NC_CD_ERRORS_{place_name}_SAT_{pol_name}_MASK"]
            assert mask == regs.err_sat(pol, place)
    assert header["NC_CD_STATUS_EPOCH_MASK"] == regs.STATUS_EPOCH_MASK
    assert header["NC_CD_STATUS_HOLDING_MASK"] == regs.STATUS_HOLDING
    assert header["NC_CD_COEF_I_MASK"] | header["NC_CD_COEF_Q_MASK"] == regs.COEF_MASK
    for k in range(4):
        assert header[f"NC_CD_COEF_RESET_{k}"] == regs.reset_value(regs.coef_offset(k))


# cycle model

def program(twin, words):
    for k, word in enumerate(words):
        assert twin.cycle(False, apb=Apb(True, regs.coef_offset(k), int(word))) == (0, False)


def test_cycle_twin_against_frame_function():
    cfg = CdConfig(lanes=8)
    rng = np.random.default_rng(21)
    sets = [fixed.pure_delay(cfg)] + [coef.coefficients(d, cfg) for d in (30.0, -50.0, 80.0)]
    words = [fixed.words_from_coef(h) for h in sets]

    # staging writes on every other cycle, commits between and inside holds
    schedule = {}
    for set_index, first in ((1, 1), (2, 72), (3, 138)):
        for k in range(cfg.fft_n):
            schedule[first + 2 * k] = Apb(True, regs.coef_offset(k), int(words[set_index][k]))
    commits = {66: False, 70: True, 136: False, 202: False, 211: True, 212: False}
    for cycle in commits:
        schedule[cycle] = Apb(True, regs.COMMIT, 1)
    committed = [sets[1], sets[2], sets[3], sets[3]]
    accepted = [cycle for cycle, refused in commits.items() if not refused]

    cycles = 260
    valid = rng.random(cycles) < 0.7
    valid[-cfg.latency - 1:] = False
    valid[66] = valid[67] = valid[212] = valid[213] = True
    valid[136] = False
    beats_x = random_beats(rng, int(valid.sum()), cfg.samples)
    beats_y = random_beats(rng, int(valid.sum()), cfg.samples)

    twin = CdTwin(8)
    index = 0
    for cycle in range(cycles):
        samples = ()
        if valid[cycle]:
            samples = (beats_x[index].real, beats_x[index].imag,
                       beats_y[index].real, beats_y[index].imag)
            index += 1
        response = twin.cycle(valid[cycle], *samples, apb=schedule.get(cycle))
        if cycle in schedule:
            assert response == (0, commits.get(cycle, False)), cycle

    # expected by the contract: a beat takes the set of the last commit accepted before it
    entries = np.nonzero(valid)[0]
    chosen = []
    epochs = []
    for entry in entries:
        done = [i for i, cycle in enumerate(accepted) if cycle < entry]
        chosen.append(committed[done[-1]] if done else sets[0])
        epochs.append(len(done))
    chosen = np.stack(chosen)
    out_x, _ = fixed.filter_beats(beats_x, np.zeros(cfg.samples), chosen, cfg)
    out_y, _ = fixed.filter_beats(beats_y, np.zeros(cfg.samples), chosen, cfg)

    assert [o[0] for o in twin.outputs] == (entries + cfg.latency).tolist()
    assert [o[1] for o in twin.outputs] == epochs
    assert np.array_equal(np.array([o[2] + 1j * o[3] for o in twin.outputs]), out_x)
    assert np.array_equal(np.array([o[4] + 1j * o[5] for o in twin.outputs]), out_y)
    assert twin.counters["beat"] == valid.sum()
    assert (twin.counters["commit"], twin.counters["refuse"]) == (4, 2)
    assert (twin.active_bank, twin.epoch) == (0, 4)


def test_run_matches_cycle():
    cfg = CdConfig(lanes=8)
    rng = np.random.default_rng(5)
    valid = rng.random(120) < 0.6
    beats = [random_beats(rng, int(valid.sum()), cfg.samples) for _ in range(2)]
    parts = (beats[0].real, beats[0].imag, beats[1].real, beats[1].imag)
    fast = CdTwin(8)
    result = fast.run(valid, *parts)
    slow = CdTwin(8)
    index = 0
    for flag in valid:
        slow.cycle(flag, *(p[index] for p in parts) if flag else ())
        index += int(flag)
    idle(slow, cfg.latency + 1)
    idle(fast, cfg.latency + 1)
    for part in range(4):
        assert np.array_equal(result[part][:len(slow.outputs)],
                              np.array([o[2 + part] for o in slow.outputs]))
    assert len(slow.outputs) == valid.sum()
    assert fast.counters == slow.counters


def test_reset_values_and_first_cycle():
    twin = CdTwin(8)
    with pytest.raises(ValueError):
        twin.cycle(False, apb=Apb(False, regs.ID))
    assert twin.cycle_count == 0
    twin.cycle(False)
    assert twin.cycle(False, apb=Apb(False, regs.ID)) == (0x4E434344, False)
    assert read(twin, regs.VERSION) == (0x00010000, False)
    for addr in (regs.STATUS, regs.ERRORS, regs.BEAT_COUNT, regs.COMMIT_COUNT,
                 regs.REFUSE_COUNT, 0x050, 0x06C):
        assert read(twin, addr) == (0, False)
    expected = [0x00000100, 0x03000000, 0x00000300, 0x01000000]
    for k in range(8):
        assert read(twin, 0x800 + 4 * k) == (expected[k % 4], False)


def test_address_errors():
    twin = CdTwin(8)
    idle(twin, 1)
    assert read(twin, 0x00C) == (0, True)
    assert read(twin, 0x802) == (0, True)
    assert read(twin, 0x87C) == (0x01000000, False)
    assert read(twin, 0x880) == (0, True)
    assert read(twin, 0xFFC) == (0, True)
    assert read(twin, regs.CTRL) == (0, False)
    assert read(twin, regs.COMMIT) == (0, False)
    assert write(twin, regs.ID, 0) == (0, True)
    assert write(twin, regs.STATUS, 0) == (0, True)
    assert write(twin, 0x050, 0) == (0, True)
    assert write(twin, 0x880, 0x100) == (0, True)
    assert CdTwin(128).read_value(0xFFC) == 0x01000000


def test_coefficient_strobes():
    twin = CdTwin(8)
    idle(twin, 1)
    assert write(twin, 0x800, 0xFFFFFFFF, strb=0b0010) == (0, False)
    assert read(twin, 0x800) == (0x00000300, False)
    assert write(twin, 0x800, 0x12345678, strb=0b0101) == (0, False)
    assert read(twin, 0x800) == (0x00340378, False)
    assert write(twin, 0x804, 0xFFFFFFFF) == (0, False)
    assert read(twin, 0x804) == (0x03FF03FF, False)


def test_commit_hold_and_refusal():
    twin = CdTwin(8)
    hold = twin.config.hold
    idle(twin, 1)
    commit = twin.cycle_count
    assert twin.cycle(False, apb=Apb(True, regs.COMMIT, 1)) == (0, False)
    # setup in the commit's cycle: value before the commit
    assert twin.cycle(False, apb=Apb(False, regs.STATUS)) == (0x0000, False)
    assert twin.cycle(False, apb=Apb(False, regs.STATUS)) == (0x0103, False)
    assert twin.cycle(False, apb=Apb(True, regs.COMMIT, 1)) == (0, True)
    idle(twin, commit + hold - 1 - twin.cycle_count)
    assert twin.cycle_count == commit + hold - 1
    assert twin.cycle(False, apb=Apb(True, regs.COMMIT, 1)) == (0, True)
    assert twin.cycle(False, apb=Apb(False, regs.STATUS)) == (0x0103, False)
    assert twin.cycle(False, apb=Apb(False, regs.STATUS)) == (0x0101, False)
    assert read(twin, regs.REFUSE_COUNT) == (2, False)
    assert read(twin, regs.ERRORS) == (regs.ERR_REFUSED, False)
    assert read(twin, regs.COMMIT_COUNT) == (1, False)

    # GO low, or its byte not strobed, is no commit and no error, also in the hold
    commit = twin.cycle_count
    assert twin.cycle(False, apb=Apb(True, regs.COMMIT, 1)) == (0, False)
    assert twin.cycle(False, apb=Apb(True, regs.COMMIT, 0)) == (0, False)
    assert twin.cycle(False, apb=Apb(True, regs.COMMIT, 1, strb=0b1110)) == (0, False)
    idle(twin, commit + hold - twin.cycle_count)
    assert twin.cycle(False, apb=Apb(True, regs.COMMIT, 1)) == (0, False)
    assert read(twin, regs.STATUS) == (0x0303, False)
    assert read(twin, regs.COMMIT_COUNT) == (3, False)
    assert read(twin, regs.REFUSE_COUNT) == (2, False)

    # W1C of REFUSED
    assert write(twin, regs.ERRORS, 0xFFFFFFFF) == (0, False)
    assert read(twin, regs.ERRORS) == (0, False)


def test_commit_applies_from_next_beat():
    cfg = CdConfig(lanes=8)
    twin = CdTwin(8)
    smp = [np.zeros(16, dtype=np.int64)] * 4
    idle(twin, 1)
    twin.cycle(True, *smp)
    twin.cycle(True, *smp, apb=Apb(True, regs.COMMIT, 1))
    twin.cycle(True, *smp)
    # commit in a gap, just after the hold
    idle(twin, cfg.hold - 2)
    assert twin.cycle_count == 2 + cfg.hold
    assert twin.cycle(False, apb=Apb(True, regs.COMMIT, 1)) == (0, False)
    idle(twin, 20)
    gap_entry = twin.cycle_count
    twin.cycle(True, *smp)
    idle(twin, cfg.latency)
    assert [(o[0], o[1]) for o in twin.outputs] == [
        (1 + cfg.latency, 0), (2 + cfg.latency, 0), (3 + cfg.latency, 1),
        (gap_entry + cfg.latency, 2)]


def gain_set(cfg):
    """Pure delay times 511/256, so that an impulse of 200 leaves as 399 before clamping."""
    return 511 * (-1j) ** np.arange(cfg.fft_n)


def impulse_through(twin, impulse, apb_at_count=None):
    """An impulse in Y; returns the response of an access in the event's counting cycle."""
    zero = np.zeros(twin.config.samples, dtype=np.int64)
    twin.cycle(True, zero, zero, zero, zero)
    entry = twin.cycle_count
    twin.cycle(True, zero, zero, impulse, zero)
    idle(twin, twin.config.latency)
    assert twin.outputs[-1][0] == entry + twin.config.latency
    return twin.cycle(False, apb=apb_at_count)


def test_saturation_counting_and_clear():
    cfg = CdConfig(lanes=8)
    twin = CdTwin(8)
    idle(twin, 1)
    program(twin, fixed.words_from_coef(gain_set(cfg)))
    twin.cycle(False, apb=Apb(True, regs.COMMIT, 1))
    idle(twin, cfg.hold)
    impulse = np.zeros(16, dtype=np.int64)
    impulse[2] = 200
    out_y = regs.sat_count(1, fixed.PLACE_OUT)
    flag = regs.err_sat(1, fixed.PLACE_OUT)
    assert flag == 1 << 11

    # counted at the end of cycle o + 1, read with the setup there and after it
    assert impulse_through(twin, impulse) is None
    out = twin.outputs[-1]
    assert (out[4][2 + cfg.ref_delay], out[5][2 + cfg.ref_delay]) == (255, 0)
    assert twin.cycle(False, apb=Apb(False, out_y)) == (0, False)
    assert twin.cycle(False, apb=Apb(False, out_y)) == (1, False)
    assert read(twin, regs.ERRORS) == (flag, False)
    for pol in range(2):
        for place in range(4):
            if (pol, place) != (1, fixed.PLACE_OUT):
                assert read(twin, regs.sat_count(pol, place)) == (0, False)

    # W1C away from an event clears the flag, not the count
    assert write(twin, regs.ERRORS, flag) == (0, False)
    assert read(twin, regs.ERRORS) == (0, False)
    assert read(twin, out_y) == (1, False)

    # an event wins over a W1C in its counting cycle
    assert impulse_through(twin, impulse, Apb(True, regs.ERRORS, 0xFFF)) == (0, False)
    assert read(twin, regs.ERRORS) == (flag, False)
    assert read(twin, out_y) == (2, False)

    # a clear wins over the event
    assert impulse_through(twin, impulse, Apb(True, regs.CTRL, 1)) == (0, False)
    assert read(twin, regs.ERRORS) == (0, False)
    for addr in (out_y, regs.BEAT_COUNT, regs.COMMIT_COUNT):
        assert read(twin, addr) == (0, False)


def test_beat_count_and_clear():
    twin = CdTwin(8)
    smp = [np.zeros(16, dtype=np.int64)] * 4
    twin.cycle(True, *smp)
    twin.cycle(True, *smp)
    # setup in the second beat's entry cycle: it is not counted yet
    assert twin.cycle(False, apb=Apb(False, regs.BEAT_COUNT)) == (1, False)
    assert twin.cycle(False, apb=Apb(False, regs.BEAT_COUNT)) == (2, False)
    # a clear in an entry cycle loses that beat's count
    twin.cycle(True, *smp, apb=Apb(True, regs.CTRL, 1))
    assert twin.cycle(True, *smp, apb=Apb(False, regs.BEAT_COUNT)) == (2, False)
    assert twin.cycle(False, apb=Apb(False, regs.BEAT_COUNT)) == (0, False)
    assert twin.cycle(False, apb=Apb(False, regs.BEAT_COUNT)) == (1, False)
    # CTRL with byte 0 not strobed does nothing
    assert twin.cycle(False, apb=Apb(True, regs.CTRL, 1, strb=0b1110)) == (0, False)
    assert read(twin, regs.BEAT_COUNT) == (1, False)


def test_reset_drops_beats_in_flight():
    cfg = CdConfig(lanes=8)
    twin = CdTwin(8)
    smp = [np.full(16, 9, dtype=np.int64)] * 4
    idle(twin, 1)
    twin.cycle(False, apb=Apb(True, regs.COMMIT, 1))
    for _ in range(5):
        twin.cycle(True, *smp)
    twin.reset()
    idle(twin, cfg.latency + 3)
    assert twin.outputs == []
    assert read(twin, regs.STATUS) == (0, False)
    assert read(twin, regs.BEAT_COUNT) == (0, False)
    assert read(twin, regs.COMMIT_COUNT) == (0, False)

    # history cleared: the first beat after reset sees zeros before it
    twin.reset()
    twin.cycle(True, *smp)
    idle(twin, cfg.latency)
    assert len(twin.outputs) == 1 and twin.outputs[0][0] == cfg.latency
    expected = np.zeros(16, dtype=np.int64)
    expected[cfg.ref_delay:] = 9
    assert np.max(np.abs(twin.outputs[0][2] - expected)) <= 1


def test_reset_cycle():
    cfg = CdConfig(lanes=8)
    twin = CdTwin(8)
    smp = [np.full(16, 5, dtype=np.int64)] * 4
    for _ in range(4):
        twin.cycle(True, *smp)
    idle(twin, cfg.latency - 4)
    # the beat due in the cycle where reset is first seen still leaves, later ones never
    twin.cycle(False)
    assert twin.cycle_count == cfg.latency + 1
    response, leaving = twin.reset_cycle(Apb(False, regs.BEAT_COUNT))
    assert response == (4, False)
    assert [(out[0], out[1]) for out in leaving] == [(cfg.latency + 1, 0)]
    assert twin.cycle_count == 0 and twin.outputs == []
    idle(twin, cfg.latency + 4)
    assert twin.outputs == []

    # a write completing there has no effect, a refused commit no error count
    idle(twin, 1)
    twin.cycle(False, apb=Apb(True, regs.COMMIT, 1))
    assert twin.reset_cycle(Apb(True, regs.COMMIT, 1))[0] == (0, True)
    twin.cycle(False)
    assert twin.cycle(False, apb=Apb(False, regs.REFUSE_COUNT)) == (0, False)
    assert read(twin, regs.STATUS) == (0, False)


def test_epoch_wraps():
    twin = CdTwin(8)
    idle(twin, 1)
    for _ in range(257):
        assert twin.cycle(False, apb=Apb(True, regs.COMMIT, 1)) == (0, False)
        idle(twin, twin.config.hold - 1)
    assert read(twin, regs.STATUS) == (0x0101, False)
    assert read(twin, regs.COMMIT_COUNT) == (257, False)
    assert read(twin, regs.REFUSE_COUNT) == (0, False)


def test_full_size_latency():
    cfg = CdConfig()
    rng = np.random.default_rng(128)
    beats = random_beats(rng, 2, cfg.samples)
    twin = CdTwin(128)
    twin.cycle(True, beats[0].real, beats[0].imag, beats[1].real, beats[1].imag)
    idle(twin, 42)
    assert twin.outputs == []
    twin.cycle(False)
    assert [(out[0], out[1]) for out in twin.outputs] == [(43, 0)]
    expected, _ = fixed.filter_beats(beats[:1], np.zeros(cfg.samples), fixed.pure_delay(cfg), cfg)
    assert np.array_equal(twin.outputs[0][2] + 1j * twin.outputs[0][3], expected[0])
