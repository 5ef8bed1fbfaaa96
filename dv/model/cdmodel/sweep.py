"""SNR penalty of the fixed-point CD compensator against the floating-point one."""

import argparse
import dataclasses
import math
import multiprocessing
import sys
import time

import numpy as np

from eqmodel.targets import snr_for_ber

from . import channel, coef, fixed, floatcd

LANES = 128
TARGET_BER = 1e-2
MAX_PENALTY_DB = 0.3
SWEEP_FMT = "qam16"
SWEEP_DISPERSION = 2400.0
LEVEL = 64.0
ROLLOFF = 0.2
# Es/N0 grid around the ideal channel's value at the target BER
GRID_BELOW = 1.0
GRID_ABOVE = 2.0
GRID_STEP = 0.5

FLOAT = "float"
NONE = "no dispersion"
PACKAGE = "package widths"


def variants():
    """(label, config changes): package widths, each word alone, then all together."""
    steps = (
        ("transform word", "fft_w", (12, 11, 10)),
        ("twiddle", "tw_w", (8, 6, 5)),
        ("coefficient", "coef_w", (8, 6, 5)),
        ("multiply output", "mul_w", (12, 11, 10)),
    )
    result = [(PACKAGE, {})]
    for name, key, widths in steps:
        for width in widths:
            result.append((f"{name} {width}", {key: width}))
    together = {key: widths[0] for _, key, widths in steps}
    result.append(("all together", together))
    return result


def snr_grid(fmt):
    centre = round(snr_for_ber(fmt, TARGET_BER) / GRID_STEP) * GRID_STEP
    return np.arange(centre - GRID_BELOW, centre + GRID_ABOVE + GRID_STEP / 2, GRID_STEP)


def snr_at(snrs, bers, target=TARGET_BER):
    """Es/N0 where the BER curve falls through the target, log-linear between points."""
    logs = np.log10(np.maximum(np.asarray(bers, dtype=float), 1e-12))
    goal = math.log10(target)
    for i in range(len(snrs) - 1):
        if logs[i] >= goal >= logs[i + 1]:
            if logs[i] == logs[i + 1]:
                return float(snrs[i])
            frac = (logs[i] - goal) / (logs[i] - logs[i + 1])
            return float(snrs[i] + frac * (snrs[i + 1] - snrs[i]))
    return None


# one point

def run_twin(stream, h, config):
    coef_int = coef.quantize(h, config)
    outputs = []
    saturated = np.zeros(len(fixed.PLACES), dtype=int)
    for samples in (stream.x, stream.y):
        out, events = fixed.filter_beats(samples, np.zeros(config.samples), coef_int, config)
        outputs.append(out)
        saturated += events.sum(axis=0)
    return outputs, saturated


def run_float(stream, h, config):
    return [floatcd.filter_stream(samples, h, config) for samples in (stream.x, stream.y)]


def run_point(task):
    """BER of every label at one Es/N0; a task is (fmt, D, Es/N0, symbols, seed, labels).

    labels holds (label, config changes) for twins, FLOAT and NONE. Every
    label sees the same symbols and noise.
    """
    fmt, dispersion, snr, symbols, seed, labels = task
    beats = -(-symbols // LANES) + 3
    result = {}
    streams = {}

    def stream_for(value):
        if value not in streams:
            streams[value] = channel.make_stream(fmt, beats, LANES, dispersion=value,
                                                 esn0_db=snr, level=LEVEL, rolloff=ROLLOFF,
                                                 seed=seed)
        return streams[value]

    for label, changes in labels:
        if label == NONE:
            stream = stream_for(0.0)
            result[label] = (channel.ber(stream.x, stream.y, stream, 0), None)
            continue
        stream = stream_for(dispersion)
        config = dataclasses.replace(fixed.CdConfig(lanes=LANES), **(changes or {}))
        h = coef.response(dispersion, config)
        delay = config.ref_delay
        if label == FLOAT:
            out_x, out_y = run_float(stream, h, config)
            result[label] = (channel.ber(out_x, out_y, stream, delay), None)
        else:
            (out_x, out_y), saturated = run_twin(stream, h, config)
            result[label] = (channel.ber(out_x, out_y, stream, delay), saturated)
    return (fmt, dispersion, snr), result


def point_tasks(fmt, dispersion, labels, symbols, seed, snrs=None):
    """Tasks of run_point over an Es/N0 grid, and the grid."""
    snrs = snr_grid(fmt) if snrs is None else snrs
    tasks = [(fmt, dispersion, float(snr), symbols, seed + index, labels)
             for index, snr in enumerate(snrs)]
    return tasks, snrs


def collect(done, fmt, dispersion, snrs, labels):
    """label -> (BER per grid point, Es/N0 at the target BER, saturated beats per point)."""
    table = {}
    for label, _ in labels:
        bers = [done[(fmt, dispersion, float(snr))][label][0] for snr in snrs]
        saturated = [done[(fmt, dispersion, float(snr))][label][1] for snr in snrs]
        table[label] = (bers, snr_at(snrs, bers), saturated)
    return table


def print_curves(title, snrs, table):
    print(title)
    print(f"{'':22s}" + "".join(f"{snr:>9.1f}" for snr in snrs))
    for label, (bers, _, _) in table.items():
        print(f"{label:22s}" + "".join(f"{value:>9.2e}" for value in bers))


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--symbols", type=int, default=200000,
                        help="symbols per polarization and point")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seed", type=int, default=41)
    args = parser.parse_args(argv)
    start = time.time()

    labels = [(FLOAT, None)] + variants()
    tasks, snrs = point_tasks(SWEEP_FMT, SWEEP_DISPERSION, labels, args.symbols, args.seed)
    with multiprocessing.Pool(args.jobs) as pool:
        done = dict(pool.map(run_point, tasks, chunksize=1))
    table = collect(done, SWEEP_FMT, SWEEP_DISPERSION, snrs, labels)

    print(f"{SWEEP_FMT}, {SWEEP_DISPERSION:+.0f} ps/nm, roll-off {ROLLOFF}, input rms {LEVEL:.0f} "
          f"counts, {args.symbols} symbols per polarization and point")
    print_curves("BER after the matched filter, both polarizations, against Es/N0 (dB)",
                 snrs, table)

    print(f"\nEs/N0 at BER {TARGET_BER:g} and penalty against the floating-point compensator")
    print(f"  {'word lengths':22s}{'Es/N0':>8s}{'penalty':>10s}   saturated beats FWD MUL INV OUT")
    failed = False
    reference = table[FLOAT][1]
    if reference is None:
        print(f"  {FLOAT:22s}not reached in the grid   FAIL")
        failed = True
    else:
        print(f"  {FLOAT:22s}{reference:7.2f} dB")
    for label, _ in labels[1:]:
        bers, value, saturated = table[label]
        counts = np.sum([s for s in saturated if s is not None], axis=0)
        sat_text = " ".join(f"{int(c):>3d}" for c in counts)
        if value is None or reference is None:
            verdict = "FAIL" if label == PACKAGE else ""
            failed |= label == PACKAGE
            print(f"  {label:22s}not reached in the grid   {verdict}".rstrip())
            continue
        penalty = value - reference
        verdict = ""
        if label == PACKAGE:
            verdict = "PASS" if penalty <= MAX_PENALTY_DB else "FAIL"
            failed |= penalty > MAX_PENALTY_DB
        print(f"  {label:22s}{value:7.2f} dB{penalty:+9.2f} dB   {sat_text}   {verdict}".rstrip())

    print(f"\nrun time {time.time() - start:.0f} s on {args.jobs} processes")
    print("sweep " + ("FAILED" if failed else "passed")
          + f" (limit {MAX_PENALTY_DB} dB at BER {TARGET_BER:g}, package widths)")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
