"""Convergence and tracking targets of the equalizer, on the fixed-point twin.

Reset defaults of the step sizes, error shifts and frequency averaging. They
were chosen on 16-QAM at the nominal scale (G = 48, R2 = 30413, input level
48, so that the centre spike shows a grid step of 48), DGD of half a symbol,
dvTs 1e-4, random rotations and Es/N0 20 dB. Effective SNR is measured
against the sent symbols turned by the true carrier phase.

=========  =====  ===========================================================
field      value  figures behind it
=========  =====  ===========================================================
MU_CMA     6      twin, six rotations: open (13 dB) after 150 to 900 beats,
                  16.2 to 16.6 dB after 1,500. At 5 no rotation settles
                  (below 7 dB throughout), at 7 up to 1,500 beats, at 10
                  only 10.9 dB after 2,250 beats (floating point). Twenty
                  rotations in this script: median 425 beats, worst 950.
MU_RDE     6      not swept. RDE errors are smaller than CMA errors on the
                  same scale, so the loop gain is at most that of CMA.
MU_DD      8      twin, 1,000 DD beats after CMA: 18.3 dB against 18.1 at
                  10 and 17.8 at 12 (a 15-tap Wiener filter gives 20.0).
                  Holds 200 krad/s and loses 500 krad/s, where 6 holds at
                  0.3 dB less.
ERRSH_CMA  12     CMA errors of about 550 counts, so the 12-bit error
                  saturates only on outliers.
ERRSH_RDE  12     as CMA.
ERRSH_DD   0      16*(y - d) is about 320 counts at a BER of 1e-2.
FAVG       8      floating point, 16-QAM, 17 dB, 200 MHz: 19.5 % wrong DD
                  decisions at 4, 5.0 % at 8 and 4.7 % at 10, against 5.5 %
                  with no offset. F scatters by 1,700 counts at 4 and 470 at
                  8. The offset runs take every format's own row
                  (eqmodel.formats).
=========  =====  ===========================================================
"""

import argparse
import math
import multiprocessing
import sys
import time
import traceback

import numpy as np

from ncmodel.config import LEVELS, fmt_code

from . import channel, fixed, floateq, formats, regs, sweep

DEFAULTS = {
    "mu_cma": 6,
    "mu_rde": 6,
    "mu_dd": 8,
    "errsh_cma": 12,
    "errsh_rde": 12,
    "errsh_dd": 0,
    "favg": 8,
}

LANES = 128
SNR_DB = 20.0
DGD = 0.5
DVTS = 1e-4
OPEN_DB = 13.0
BLOCK = 50
ROTATIONS = 20
CMA_BEATS = 3000
DD_BEATS = 1000
ROTATION_TARGET = 1e5
ROTATION_RATES = (1e5, 2e5, 5e5, 1e6, 2e6, 5e6, 1e7)
PENALTY_SNR = np.arange(16.0, 21.01, 1.0)
OFFSET_HZ = 200e6
OFFSET_SEEDS = (500, 600)
# the rows with the reset step sizes, which stay in the run as printed rows
DEFAULT_STEP_ROWS = {"qam256": {"favg": 12}}
LOS_CYCLES = 480000
LOS_LEAK = 12


def q_function(x):
    return 0.5 * math.erfc(x / math.sqrt(2.0))


def snr_for_ber(fmt, target=1e-2):
    """Es/N0 (dB) of a BER on an ideal channel, Gray-mapped square QAM."""
    m = (2 * LEVELS[fmt_code(fmt)]) ** 2
    k = math.log2(m)

    def ber(db):
        es = 10.0 ** (db / 10.0)
        return 4.0 / k * (1.0 - 1.0 / math.sqrt(m)) * q_function(math.sqrt(3.0 * es / (m - 1)))

    lo, hi = 0.0, 40.0
    for _ in range(60):
        mid = (lo + hi) / 2.0
        lo, hi = (mid, hi) if ber(mid) > target else (lo, mid)
    return (lo + hi) / 2.0


def blocks(out, stream, first, last):
    """Effective SNR and sent polarization of both outputs per block of beats."""
    rows = []
    for start in range(first, last - BLOCK + 1, BLOCK):
        match = sweep.match(out, stream, range(start, start + BLOCK))
        rows.append((start, [m[0] for m in match], [m[1] for m in match]))
    return rows


def is_open(row, floor=OPEN_DB):
    _, snrs, pols = row
    return min(snrs) >= floor and pols[0] != pols[1]


def converge_beat(rows, floor=OPEN_DB):
    """First beat from which every block is open, or None."""
    beat = None
    for row in rows:
        if is_open(row, floor):
            beat = row[0] if beat is None else beat
        else:
            beat = None
    return beat


def dd_held(rows_cma, rows_dd):
    """DD keeps both outputs on their polarizations, within 1 dB of the end of CMA."""
    _, snr_end, pols_end = rows_cma[-1]
    floor = min(snr_end) - 1.0
    worst = min(min(row[1]) for row in rows_dd)
    same = all(row[2] == pols_end for row in rows_dd)
    return same and worst >= floor and pols_end[0] != pols_end[1], worst


# convergence from the centre spike

def convergence_task(seed):
    stream = channel.make_stream("qam16", CMA_BEATS + DD_BEATS, LANES, esn0_db=SNR_DB, dgd=DGD,
                                 dvts=DVTS, seed=1000 + seed)
    phases = [(sweep.bank_for("qam16"), CMA_BEATS), (sweep.bank_for("qam16", "dd"), DD_BEATS)]
    out, _ = sweep.run_twin(stream, phases)
    rows_cma = blocks(out, stream, 0, CMA_BEATS)
    rows_dd = blocks(out, stream, CMA_BEATS, CMA_BEATS + DD_BEATS)
    beat = converge_beat(rows_cma)
    held, worst = dd_held(rows_cma, rows_dd)
    rate = sweep.ber(out, stream, "qam16", CMA_BEATS + DD_BEATS // 2)
    return seed, beat, held, min(rows_cma[-1][1]), worst, rate


def reset_bank_check():
    bank = regs.Bank()
    wrong = {name: (getattr(bank, name), value) for name, value in DEFAULTS.items()
             if getattr(bank, name) != value}
    if wrong:
        text = ", ".join(f"{name} {old} (found {new})" for name, (old, new) in wrong.items())
        print(f"reset bank against the defaults found here: {text}   FAIL")
        return False
    print("reset bank against the defaults found here: equal   PASS")
    return True


def report_convergence(results):
    print(f"\nconvergence from the centre spike, 16-QAM, Es/N0 {SNR_DB:g} dB, DGD {DGD} symbol, "
          f"dvTs {DVTS:g}, {len(results)} random rotations, CMA {CMA_BEATS} beats then DD "
          f"{DD_BEATS} beats")
    print(f"  open: both outputs at {OPEN_DB:g} dB effective SNR or more on different "
          f"polarizations, in every later block of {BLOCK} beats")
    print(f"  {'seed':>4s} {'beats':>6s} {'CMA dB':>7s} {'DD min dB':>10s} {'BER':>9s}  DD held")
    ok = True
    beats = []
    for seed, beat, held, cma_db, dd_db, rate in sorted(results):
        text = "never" if beat is None else f"{beat:6d}"
        print(f"  {seed:4d} {text:>6s} {cma_db:7.1f} {dd_db:10.1f} {rate:9.2e}  {'yes' if held else 'no'}")
        ok &= beat is not None and held
        if beat is not None:
            beats.append(beat)
    if beats:
        print(f"  beats to converge: median {int(np.median(beats))}, worst {max(beats)}")
    if len(results) < ROTATIONS:
        print(f"  only {len(results)} of {ROTATIONS} rotations were run")
        ok = False
    print(f"converges in CMA and holds DD in every rotation   {'PASS' if ok else 'FAIL'}")
    return ok


# rotation tracking

def rotation_task(task):
    rate, snr, seed, measure_ber = task
    beats = 2000 + 2000
    stream = channel.make_stream("qam16", beats, LANES, esn0_db=snr, dgd=DGD, dvts=DVTS,
                                 rotation_rate=rate, seed=seed)
    phases = [(sweep.bank_for("qam16"), 2000), (sweep.bank_for("qam16", "dd"), 2000)]
    out, _ = sweep.run_twin(stream, phases)
    if measure_ber:
        return rate, snr, sweep.ber(out, stream, "qam16", beats - 1563)
    held, worst = dd_held(blocks(out, stream, 1500, 2000), blocks(out, stream, 2000, beats))
    return rate, snr, (held, worst)


def report_rotation(held_results, ber_results):
    print(f"\nDD under a turning rotation, 16-QAM, Es/N0 {SNR_DB:g} dB, DGD {DGD} symbol, "
          f"dvTs {DVTS:g}, CMA 2000 beats then DD 2000 beats")
    fastest = None
    ok = True
    for rate, _, (held, worst) in sorted(held_results):
        print(f"  {rate / 1e3:8.0f} krad/s  DD min {worst:5.1f} dB  {'held' if held else 'lost'}")
        if held and (fastest is None or rate > fastest) and all(
                h for r, _, (h, _) in held_results if r <= rate):
            fastest = rate
        if rate == ROTATION_TARGET:
            ok = held
    print("  fastest rate held: " + ("none" if fastest is None else f"{fastest / 1e3:.0f} krad/s"))
    curves = {}
    for rate, snr, rate_ber in ber_results:
        curves.setdefault(rate, {})[snr] = rate_ber
    crossing = {}
    for rate in sorted(curves):
        snrs = sorted(curves[rate])
        bers = [curves[rate][snr] for snr in snrs]
        crossing[rate] = sweep.snr_at(snrs, bers)
        print(f"  BER at {rate / 1e3:.0f} krad/s: " + " ".join(
            f"{snr:.0f} dB {value:.2e}" for snr, value in zip(snrs, bers)))
    if crossing.get(0.0) is not None and crossing.get(ROTATION_TARGET) is not None:
        print(f"  penalty at {ROTATION_TARGET / 1e3:.0f} krad/s, BER 1e-2: "
              f"{crossing[ROTATION_TARGET] - crossing[0.0]:+.2f} dB")
    else:
        print("  penalty at BER 1e-2 not measured, a curve misses the target in the grid   FAIL")
        ok = False
    print(f"holds DD at {ROTATION_TARGET / 1e3:.0f} krad/s   {'PASS' if ok else 'FAIL'}")
    return ok


# residual frequency offset

def offset_run(fmt, snr, seed, cma_bank, dd_bank, cma_beats=CMA_BEATS, dd_beats=DD_BEATS):
    """DD after CMA with a 200 MHz offset, measured over the second half of DD.

    Returns whether DD held, its worst effective SNR, the shares of wrong DD
    decisions and of wrong decisions of a slicer given the true phase, the rms
    phase error of the carrier search against the true phase (degrees, taken
    modulo a quarter turn), the number of decisions and F of both outputs (MHz).
    """
    level = sweep.FORMAT_GRID[fmt]
    grid = dd_bank.grid
    stream = channel.make_stream(fmt, cma_beats + dd_beats, LANES, esn0_db=snr, level=level,
                                 dvts=DVTS, freq=OFFSET_HZ, seed=seed)
    out, twin = run_traced(stream, [(cma_bank, cma_beats), (dd_bank, dd_beats)])
    rows_cma = blocks(out, stream, cma_beats - 500, cma_beats)
    rows_dd = blocks(out, stream, cma_beats, cma_beats + dd_beats)
    held, worst = dd_held(rows_cma, rows_dd)

    first = cma_beats + dd_beats // 2
    mapping = sweep.match(out, stream, range(first, first + BLOCK))
    dd_trace = [entry for entry in twin.trace if entry["mode"] == regs.MODE_DD]
    g = twin.geometry
    lanes_a = np.arange(g.a0, g.a1 + 1)
    sym = stream.sym.reshape(2, -1)
    phase = stream.phase.reshape(-1)
    wrong = genie = total = 0
    squares = []
    for offset, entry in enumerate(dd_trace):
        beat = cma_beats + offset
        if beat < first:
            continue
        index = beat * LANES + lanes_a
        for pol_out, (_, pol, delay, gain) in enumerate(mapping):
            sent = index - delay
            theta = phase[index] + np.angle(gain)
            true = grid * sym[pol, sent] * np.exp(1j * theta)
            estimate = 2.0 * math.pi * entry["phase"][pol_out] / 4096.0
            target = (entry["dec_i"][pol_out] + 1j * entry["dec_q"][pol_out]) * np.exp(1j * estimate)
            wrong += int(np.count_nonzero(np.abs(target - true) > grid))
            y = out[pol_out, beat, lanes_a] * np.exp(-1j * theta)
            sliced = floateq.slice_grid(y, fmt, grid)
            genie += int(np.count_nonzero(np.abs(sliced - grid * sym[pol, sent]) > grid))
            total += lanes_a.size
            squares.append(np.angle(np.exp(4j * (estimate - theta))) / 4.0)
    error = math.degrees(math.sqrt(np.mean(np.concatenate(squares) ** 2))) if squares else math.nan
    freq = [f * 61.44e9 / 2**18 / 1e6 for f in twin.freq]
    total = max(total, 1)
    return held, worst, wrong / total, genie / total, error, total, freq


def offset_task(task):
    fmt, snr, seed, label = task
    if label == "table":
        cma_bank, dd_bank = formats.banks(fmt)
    else:
        cma_bank = sweep.bank_for(fmt, **DEFAULT_STEP_ROWS[fmt])
        dd_bank = cma_bank.with_(mode=regs.MODE_DD)
    return (fmt, snr, label, dd_bank) + offset_run(fmt, snr, seed, cma_bank, dd_bank)


def run_traced(stream, phases):
    lanes = stream.x_i.shape[1] // 2
    twin = fixed.EqTwin(lanes, trace=True)
    out = np.zeros((2, stream.x_i.shape[0], lanes), dtype=complex)
    start = 0
    for bank, beats in phases:
        sweep.program(twin, bank)
        twin.trace_on = bank.mode == regs.MODE_DD
        parts = [a[start:start + beats] for a in (stream.x_i, stream.x_q, stream.y_i, stream.y_q)]
        x_i, x_q, y_i, y_q = twin.run(np.ones(beats, dtype=bool), *parts)
        out[0, start:start + beats] = x_i + 1j * x_q
        out[1, start:start + beats] = y_i + 1j * y_q
        start += beats
    return out, twin


def report_offset(results):
    print(f"\nDD with a residual offset of {OFFSET_HZ / 1e6:.0f} MHz, DGD 0, dvTs {DVTS:g}, "
          f"random rotation, CMA {CMA_BEATS} beats then DD {DD_BEATS} beats, measured over "
          f"the last {DD_BEATS // 2} DD beats")
    print("  every format runs with its row of the settings table of the specification "
          "(eqmodel.formats)")
    print("  printed only: 256-QAM with the 16-QAM step sizes, which does not count towards the target")
    print("  MU is MU_CMA/MU_DD, FH is FHOLD in DD, phase err is the rms error of the carrier search "
          "against the true phase")
    print(f"  {'format':7s} {'settings':13s} {'Es/N0':>6s} {'G':>3s} {'MU':>5s} {'N':>2s} "
          f"{'FAVG':>4s} {'FH':>2s} {'DD wrong':>9s} {'true phase':>10s} {'phase err':>9s} "
          f"{'DD min dB':>9s} {'F (MHz)':>15s}  held")
    ok = True
    for fmt, snr, label, bank, held, worst, wrong, genie, error, total, freq in results:
        counted = label == "table"
        name = "table" if counted else "16-QAM steps"
        print(f"  {fmt:7s} {name:13s} {snr:6.1f} {bank.grid:3d} {bank.mu_cma:2d}/{bank.mu_dd:<2d} "
              f"{bank.car_n:2d} {bank.favg:4d} {bank.fhold:2d} {100 * wrong:8.2f}% "
              f"{100 * genie:9.2f}% {error:8.2f}d {worst:9.1f} {freq[0]:7.1f} {freq[1]:7.1f}  "
              f"{'yes' if held else 'no'}{'' if counted else ' (printed only)'}")
        if counted:
            ok &= held and total > 1
    print(f"holds DD with {OFFSET_HZ / 1e6:.0f} MHz in every format with the table's settings   "
          f"{'PASS' if ok else 'FAIL'}")
    return ok


# loss of signal

def los_task(cycles):
    stream = channel.make_stream("qam16", 4000, LANES, esn0_db=SNR_DB, dgd=DGD, dvts=DVTS,
                                 seed=77)
    bank = sweep.bank_for("qam16", leak=LOS_LEAK)
    out, twin = sweep.run_twin(stream, [(bank, 1500)])

    # updates in flight land in the first cycles of zero input
    chunk = 2000
    zeros = np.zeros((chunk, 2 * LANES), dtype=np.int64)
    settle = 2 * twin.config.d_adapt
    twin.run(np.ones(settle, dtype=bool), *(zeros[:settle],) * 4)
    before = twin.acc_re.copy(), twin.acc_im.copy()
    done = settle
    los_seen = True
    while done < cycles:
        count = min(chunk, cycles - done)
        twin.run(np.ones(count, dtype=bool), *(zeros[:count],) * 4)
        los_seen &= tuple(bool(v) for v in twin.los) == (True, True)
        done += count
    kept = bool(np.array_equal(before[0], twin.acc_re) and np.array_equal(before[1], twin.acc_im))

    parts = [a[1500:] for a in (stream.x_i, stream.x_q, stream.y_i, stream.y_q)]
    x_i, x_q, y_i, y_q = twin.run(np.ones(2500, dtype=bool), *parts)
    out[0, 1500:] = x_i + 1j * x_q
    out[1, 1500:] = y_i + 1j * y_q
    rows = blocks(out, stream, 1500, 4000)
    beat = converge_beat(rows)
    return done, los_seen, kept, None if beat is None else beat - 1500, min(rows[-1][1])


def report_los(result, cycles):
    done, los_seen, kept, beat, snr = result
    print(f"\nloss of signal: CMA with LEAK {LOS_LEAK}, 1500 beats of traffic, {done} cycles of "
          f"zero input with valid high, then 2500 beats of traffic")
    print(f"  loss-of-signal status through the zero input: {'set' if los_seen else 'not set'}")
    print(f"  taps through the zero input: {'kept' if kept else 'changed'}")
    print("  beats to re-converge: " + ("never" if beat is None else str(beat))
          + f", final effective SNR {snr:.1f} dB")
    ok = los_seen and beat is not None and done >= LOS_CYCLES
    if done < LOS_CYCLES:
        print(f"  only {done} of {LOS_CYCLES} cycles were run")
    print(f"re-converges in CMA after 1 ms of zero input   {'PASS' if ok else 'FAIL'}")
    return ok


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--los-cycles", type=int, default=LOS_CYCLES)
    parser.add_argument("--rotations", type=int, default=ROTATIONS)
    args = parser.parse_args(argv)
    start = time.time()

    print("defaults: " + ", ".join(f"{name.upper()} {value}" for name, value in DEFAULTS.items())
          + f"; D_ADAPT {fixed.EqConfig().d_adapt}, FREQ_WRITE {fixed.EqConfig().freq_write}")
    ok = reset_bank_check()

    offset_tasks = []
    for index, fmt in enumerate(formats.SETTINGS):
        base = snr_for_ber(fmt)
        for label in ("table", "default") if fmt in DEFAULT_STEP_ROWS else ("table",):
            offset_tasks += [(fmt, round(base + rise, 1), seed + index, label)
                             for rise, seed in zip((0.0, 3.0), OFFSET_SEEDS)]
    held_tasks = [(rate, SNR_DB, 700 + i, False) for i, rate in enumerate(ROTATION_RATES)]
    ber_tasks = [(rate, float(snr), 800 + i, True)
                 for rate in (0.0, ROTATION_TARGET) for i, snr in enumerate(PENALTY_SNR)]

    with multiprocessing.Pool(args.jobs) as pool:
        jobs = {
            "los": pool.apply_async(los_task, (args.los_cycles,)),
            "convergence": pool.map_async(convergence_task, range(args.rotations), chunksize=1),
            "held": pool.map_async(rotation_task, held_tasks, chunksize=1),
            "ber": pool.map_async(rotation_task, ber_tasks, chunksize=1),
            "offset": pool.map_async(offset_task, offset_tasks, chunksize=1),
        }
        results = {}
        for name, job in jobs.items():
            try:
                results[name] = job.get()
            except Exception:
                traceback.print_exc()
                results[name] = None

    reports = (
        ("convergence", ("convergence",), lambda: report_convergence(results["convergence"])),
        ("rotation", ("held", "ber"), lambda: report_rotation(results["held"], results["ber"])),
        ("offset", ("offset",), lambda: report_offset(results["offset"])),
        ("loss of signal", ("los",), lambda: report_los(results["los"], args.los_cycles)),
    )
    for name, needs, report in reports:
        try:
            if any(results[key] is None for key in needs):
                raise RuntimeError("a run ended in an error")
            ok &= report()
        except Exception as error:
            print(f"\n{name}: could not run ({error})   FAIL")
            ok = False

    print(f"\nrun time {time.time() - start:.0f} s on {args.jobs} processes")
    print("targets " + ("passed" if ok else "FAILED"))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
