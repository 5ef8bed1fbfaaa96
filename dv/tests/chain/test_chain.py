import sys
import time
from pathlib import Path

import numpy as np

import cocotb

from eq_top.eq_top_env import APB_INPUTS, MODE_DD, SYMBOL_PORTS, EqEnv
from eqmodel import channel as eq_channel
from eqmodel import targets

# nc_top_env takes its register map from its own folder
sys.path.append(str(Path(__file__).resolve().parents[1] / "top"))
from nc_top_env import POLS, TopEnv  # noqa: E402

RESET_CYCLES = 4

# channel
FORMAT = "qam16"
ESN0_DB = 26.0
DGD = 0.5
DVTS = 1e-4
OFFSET_HZ = 200e6

# The input is scaled so that the centre spike shows a grid step of 40 rather than the nominal 48.
# At 48 the pulse peaks clip at the 9-bit input and the compressed corner points give decision
# errors at any SNR. CMA then raises the gain to the grid step of 48 that Neath-CPR expects.
INPUT_LEVEL = 40.0

# Seed, beats sent, beat of the commit to DD and the shortest error-free window. The channel that
# a seed draws depends on the stream length, so the two are chosen together. In the model this
# channel opens the equalizer at beat 400, the median over 12 seeds, and Neath-CPR's F comes
# within 10% of the offset between beats 820 and 880, depending on the equalizer's latencies.
SCHEDULE = {128: (3, 1000, 500, 100)}

# beats before the window on which the polarization, delay and quadrant are found
MATCH_BEATS = 16
DELAYS = range(-4, 5)

# the half-spacing of Neath-CPR's reset bank, which the equalizer's grid step of 48 matches
HALF_SPACING = 48
LEVELS_PER_HALF_AXIS = 2

# Neath-CPR counts as pulled in once F stays within this share of the offset
LOCK_SHARE = 0.1


class Sink:
    """An nc_top input that the equalizer drives inside the testbench, so writes go nowhere."""

    def __init__(self, width=1):
        self.width = width
        self.value = 0

    def __len__(self):
        return self.width


class Ports:
    """The testbench's ports under the names that one block's environment expects."""

    def __init__(self, dut, names):
        self._dut = dut
        self._names = names
        self._log = dut._log

    def __getattr__(self, name):
        target = self._names.get(name, name)
        if isinstance(target, Sink):
            return target
        return getattr(self._dut, target)


def apb_names(prefix):
    names = {name: f"i_{prefix}_{name[2:]}" for name in APB_INPUTS}
    names.update({name: f"o_{prefix}_{name[2:]}" for name in ("o_pready", "o_prdata", "o_pslverr")})
    return names


def eq_ports(dut):
    names = apb_names("eq")
    names.update({name: f"o_eq_{name[2:]}" for name in SYMBOL_PORTS + ("o_valid",)})
    return Ports(dut, names)


def cpr_ports(dut):
    width = len(dut.o_x_sym_i)
    names = apb_names("nc")
    names["i_rst_n"] = Sink()
    for pol in POLS:
        names[f"i_{pol}_valid"] = Sink()
        names[f"i_{pol}_sym_i"] = Sink(width)
        names[f"i_{pol}_sym_q"] = Sink(width)
    return Ports(dut, names)


class TimedTwin:
    """Counts the wall time spent in the equalizer's twin."""

    def __init__(self, twin):
        self.twin = twin
        self.seconds = 0.0
        self.step = twin.cycle
        twin.cycle = self.cycle

    def cycle(self, *args, **options):
        start = time.perf_counter()
        try:
            return self.step(*args, **options)
        finally:
            self.seconds += time.perf_counter() - start


def feed_cpr(eq, nc):
    """Give Neath-CPR's scoreboard the twin's equalizer outputs as its input beats.

    A twin output of equalizer cycle c is on o_eq_* in that cycle and is sampled
    by nc_top at its closing edge, which Neath-CPR's side counts as cycle c + offset.
    """
    offset = eq.total - eq.cycle + 1
    for cycle, x_i, x_q, y_i, y_q in eq.twin.outputs:
        for pol, sym_i, sym_q in (("x", x_i, x_q), ("y", y_i, y_q)):
            state = nc.pols[pol]
            segment = state.segment
            segment.sym_i.append(np.asarray(sym_i, dtype=np.int64))
            segment.sym_q.append(np.asarray(sym_q, dtype=np.int64))
            segment.cfgs.append(state.tag_next_beat())
            segment.in_cycle.append(cycle + offset)


def twin_output(eq, lanes):
    beats = [entry[1:] for entry in eq.twin.outputs]
    parts = np.array(beats, dtype=np.int64).reshape(len(beats), 4, lanes)
    return np.stack([parts[:, 0] + 1j * parts[:, 1], parts[:, 2] + 1j * parts[:, 3]])


def slice_points(values):
    """Odd level index of each component on the grid of Neath-CPR's reset bank."""
    index = np.floor(np.asarray(values) / (2 * HALF_SPACING)).astype(np.int64)
    top = LEVELS_PER_HALF_AXIS - 1
    return 2 * np.clip(index, -top - 1, top) + 1


def shifted(sent, delay, first, last):
    """Sent values for output symbols first .. last-1 under a delay, -1 where none was sent."""
    index = np.arange(first, last) - delay
    inside = (index >= 0) & (index < sent.size)
    return np.where(inside, sent[np.clip(index, 0, sent.size - 1)], -1)


def find_mapping(dec, points, source, first, last):
    """Sent polarization, delay and quarter turns of each output, over symbols first .. last-1."""
    sent_dec = source.dec.reshape(2, -1)
    sent_points = source.sym.reshape(2, -1)
    mapping = []
    for pol in range(2):
        best = None
        for sent in range(2):
            for delay in DELAYS:
                errors = int(np.count_nonzero(dec[pol, first:last] != shifted(sent_dec[sent], delay, first, last)))
                if best is None or errors < best[0]:
                    best = (errors, sent, delay)
        _, sent, delay = best
        want = shifted(sent_points[sent], delay, first, last)
        seen = points[pol, first:last]
        turns = min(range(4), key=lambda quarter: int(np.count_nonzero(seen != want * 1j**quarter)))
        mapping.append((sent, delay, turns))
    return mapping


@cocotb.test()
async def test_chain(dut):
    """16-QAM through the channel, the equalizer from the centre spike to DD, and Neath-CPR at reset settings."""
    started = time.monotonic()
    eq = EqEnv(eq_ports(dut))
    nc = TopEnv(cpr_ports(dut))
    lanes = nc.lanes
    if eq.lanes != lanes:
        raise ValueError(f"equalizer has {eq.lanes} lanes, Neath-CPR {lanes}")
    if lanes not in SCHEDULE:
        raise ValueError(f"no schedule for {lanes} lanes")
    seed, n_beats, commit_beat, min_window = SCHEDULE[lanes]
    timed = TimedTwin(eq.twin)

    # one reset for both blocks, driven by the equalizer's side
    nc.reset_begin(RESET_CYCLES)
    cocotb.start_soon(nc._cycle_loop())
    await eq.start(RESET_CYCLES)
    eq.watchdog(n_beats + 2000)
    nc.watchdog(n_beats + 2000)

    source = eq_channel.make_stream(FORMAT, n_beats, lanes, esn0_db=ESN0_DB, level=INPUT_LEVEL, dgd=DGD,
                                    dvts=DVTS, freq=OFFSET_HZ, seed=seed)
    eq.log.info(f"{source.clipped} input components clipped to 9 bits")
    eq.send_stream(source)

    # CMA from the centre spike, then DD under traffic
    while eq.beats_in < commit_beat:
        await eq.next_cycle()
    request = await eq.commit(MODE=MODE_DD)
    dd_from = int(np.count_nonzero(np.asarray(eq.entry_cycles) <= request.access_cycle))

    await eq.settle()
    for register in ("BEAT_COUNT", "FREQ_X", "FREQ_Y", "COMMIT_COUNT"):
        await eq.read_reg(register)
    feed_cpr(eq, nc)
    await nc.drain()
    model_start = time.monotonic()
    expected = {pol: nc.expected(pol, 0) for pol in POLS}
    cpr_seconds = time.monotonic() - model_start
    await nc.check_counters()
    sim_seconds = time.monotonic() - started - cpr_seconds

    # equalizer convergence on the twin's output
    eq_out = twin_output(eq, lanes)
    rows_cma = targets.blocks(eq_out, source, 0, dd_from)
    rows_dd = targets.blocks(eq_out, source, dd_from, eq_out.shape[1])
    open_beat = targets.converge_beat(rows_cma)
    snr_cma = rows_cma[-1][1]
    snr_dd = rows_dd[-1][1]
    eq.log.info(f"measured: chain, {lanes} lanes, equalizer open from beat {open_beat} "
                f"({targets.OPEN_DB:g} dB in blocks of {targets.BLOCK}), commit to DD at beat {dd_from}, "
                f"effective SNR x/y {snr_cma[0]:.1f}/{snr_cma[1]:.1f} dB at the end of CMA, "
                f"{snr_dd[0]:.1f}/{snr_dd[1]:.1f} dB at the end of DD")
    if open_beat is None:
        eq.fail(f"the equalizer is not open by the commit at beat {dd_from}")
    closed = [row[0] for row in rows_dd if not targets.is_open(row)]
    if closed:
        eq.fail(f"the equalizer closes in DD, first in the block from beat {closed[0]}")

    # Neath-CPR's decisions against the sent data
    outputs = {pol: nc.pols[pol].segment.out for pol in POLS}
    n_out = min(len(outputs[pol]) for pol in POLS)
    dec = np.stack([np.array([beat["dec"] for beat in outputs[pol][:n_out]]).reshape(-1) for pol in POLS])
    points = np.stack([
        slice_points(np.array([beat["sym_i"] for beat in outputs[pol][:n_out]]).reshape(-1))
        + 1j * slice_points(np.array([beat["sym_q"] for beat in outputs[pol][:n_out]]).reshape(-1))
        for pol in POLS
    ])

    # the window opens once F has pulled in on both outputs
    offset_turns = OFFSET_HZ / eq_channel.BAUD
    pull_in = {}
    for pol in POLS:
        freq = np.asarray(expected[pol]["F"])[:n_out] / float(1 << 24)
        outside = np.flatnonzero(np.abs(freq - offset_turns) > LOCK_SHARE * offset_turns)
        pull_in[pol] = 0 if outside.size == 0 else int(outside[-1]) + 1
        nc.log.info(f"measured: chain, {lanes} lanes, output {pol}: F within {LOCK_SHARE:.0%} of "
                    f"{OFFSET_HZ / 1e6:.0f} MHz from beat {pull_in[pol]}")
    window_from = max(max(pull_in.values()), dd_from + MATCH_BEATS)
    window = n_out - window_from
    if window < min_window:
        nc.fail(f"F pulls in at beat {window_from}, which leaves {max(window, 0)} beats of the "
                f"{min_window} that the error-free window needs")
        window_from = n_out - min_window
        window = min_window

    mapping = find_mapping(dec, points, source, (window_from - MATCH_BEATS) * lanes, window_from * lanes)
    if mapping[0][0] == mapping[1][0]:
        nc.fail(f"both outputs carry sent polarization {'xy'[mapping[0][0]]}")
    for index, pol in enumerate(POLS):
        sent, delay, turns = mapping[index]
        want_dec = shifted(source.dec.reshape(2, -1)[sent], delay, 0, n_out * lanes)
        want_points = shifted(source.sym.reshape(2, -1)[sent], delay, 0, n_out * lanes) * 1j**turns
        wrong_dec = dec[index] != want_dec
        wrong_points = points[index] != want_points
        window_dec = int(np.count_nonzero(wrong_dec[window_from * lanes:]))
        window_points = int(np.count_nonzero(wrong_points[window_from * lanes:]))
        last_wrong = np.flatnonzero(wrong_dec)
        clean_from = 0 if last_wrong.size == 0 else int(last_wrong[-1]) // lanes + 1

        nc.log.info(f"measured: chain, {lanes} lanes, output {pol} carries sent {'xy'[sent]}, delay {delay} "
                    f"symbols, {turns} quarter turns, found over beats {window_from - MATCH_BEATS} to "
                    f"{window_from - 1}")
        nc.log.info(f"measured: chain, {lanes} lanes, output {pol}: decisions error-free from beat {clean_from}, "
                    f"window of beats {window_from} to {n_out - 1} ({window * lanes} symbols): "
                    f"{window_dec} decision errors, {window_points} symbol errors")
        if window_dec:
            nc.fail(f"output {pol}: {window_dec} decision errors in the window after convergence")
        if window_points:
            nc.fail(f"output {pol}: {window_points} symbols off the quadrant found at the window start")

    total = time.monotonic() - started
    nc.log.info(f"measured: chain, {lanes} lanes, {eq.beats_in} beats in, {eq.total} cycles, simulation "
                f"with the equalizer twin in lockstep {sim_seconds:.0f} s "
                f"({eq.total / max(sim_seconds, 1e-9):.2f} cycles/s, the twin {timed.seconds:.0f} s of it), "
                f"Neath-CPR twin {cpr_seconds:.0f} s, total {total:.0f} s")
    eq.check()
    nc.check()
    assert not nc.errors, nc.errors[0]
