"""SNR targets of the CD compensator on the two models."""

import argparse
import multiprocessing
import sys
import time

import numpy as np

from . import sweep
from .sweep import FLOAT, NONE, PACKAGE

TARGET_DISPERSION = (2400.0, -2400.0)
MAX_TWIN_PENALTY_DB = 0.3
MAX_FLOAT_PENALTY_DB = 0.2
RANGE_PENALTY_DB = 1.0
TWIN_ROW = "twin against floating point"
FLOAT_ROW = "floating point against no dispersion"
RANGE_DISPERSION = np.arange(2600.0, 4201.0, 100.0)


def penalty(table, label, reference_table, reference):
    value = table[label][1]
    base = reference_table[reference][1]
    if value is None or base is None:
        return None
    return value - base


def verdict(value, limit):
    if value is None:
        return "not measured   FAIL", False
    passed = value <= limit
    return f"{value:+.2f} dB   {'PASS' if passed else 'FAIL'}", passed


def largest_within(points, limit):
    """Bounds (low, high) of the dispersion where the penalty crosses the limit.

    low and high are equal where the crossing is interpolated between two
    measured points. low is None if the first point misses the limit, and
    high is None if no point does.
    """
    previous = None
    for dispersion, value in points:
        if value is None or value > limit:
            if previous is None:
                return None, dispersion
            if value is None:
                return previous[0], dispersion
            frac = (limit - previous[1]) / (value - previous[1])
            crossing = previous[0] + frac * (dispersion - previous[0])
            return crossing, crossing
        previous = (dispersion, value)
    return previous[0], None


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--symbols", type=int, default=200000,
                        help="symbols per polarization and point")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seed", type=int, default=53)
    args = parser.parse_args(argv)
    start = time.time()

    # runs
    twin_labels = [(FLOAT, None), (PACKAGE, {})]
    runs = []
    for fmt in ("qam16", "qam64"):
        for index, dispersion in enumerate(TARGET_DISPERSION):
            labels = twin_labels + ([(NONE, None)] if index == 0 else [])
            runs.append((fmt, dispersion, labels))
    runs += [("qam16", float(dispersion), [(FLOAT, None)]) for dispersion in RANGE_DISPERSION]
    tasks = []
    grids = {}
    for fmt, dispersion, labels in runs:
        seed = args.seed * 100 + (0 if fmt == "qam16" else 50)
        more, grids[(fmt, dispersion)] = sweep.point_tasks(fmt, dispersion, labels, args.symbols,
                                                           seed)
        tasks += more
    # the long twin points first
    tasks.sort(key=lambda task: -len(task[5]))
    with multiprocessing.Pool(args.jobs) as pool:
        done = dict(pool.map(sweep.run_point, tasks, chunksize=1))
    tables = {(fmt, dispersion): sweep.collect(done, fmt, dispersion, grids[(fmt, dispersion)],
                                               labels)
              for fmt, dispersion, labels in runs}

    print(f"input rms {sweep.LEVEL:.0f} counts, roll-off {sweep.ROLLOFF}, {args.symbols} symbols "
          f"per polarization and point, BER {sweep.TARGET_BER:g} after the matched filter")
    ok = True
    for fmt in ("qam16", "qam64"):
        reference = tables[(fmt, TARGET_DISPERSION[0])]
        print()
        for dispersion in TARGET_DISPERSION:
            sweep.print_curves(f"{fmt}, {dispersion:+.0f} ps/nm, BER against Es/N0 (dB)",
                               grids[(fmt, dispersion)], tables[(fmt, dispersion)])
        print(f"\n{fmt}: Es/N0 at BER {sweep.TARGET_BER:g}")
        base = reference[NONE][1]
        base_text = f"{base:.2f} dB" if base is not None else "not reached in the grid"
        print(f"  {'no dispersion, no compensator':44s}{base_text}")
        for dispersion in TARGET_DISPERSION:
            table = tables[(fmt, dispersion)]
            for label, name in ((FLOAT, "floating point"), (PACKAGE, "fixed-point twin")):
                value = table[label][1]
                text = f"{value:.2f} dB" if value is not None else "not reached in the grid"
                print(f"  {dispersion:+6.0f} ps/nm, {name:32s}{text}")

        print(f"{fmt}: penalties")
        for dispersion in TARGET_DISPERSION:
            table = tables[(fmt, dispersion)]
            twin = penalty(table, PACKAGE, table, FLOAT)
            floating = penalty(table, FLOAT, reference, NONE)
            if fmt == "qam16":
                text, passed = verdict(twin, MAX_TWIN_PENALTY_DB)
                ok &= passed
                print(f"  {dispersion:+6.0f} ps/nm, {TWIN_ROW:38s}{text}"
                      f"   (limit {MAX_TWIN_PENALTY_DB} dB)")
                text, passed = verdict(floating, MAX_FLOAT_PENALTY_DB)
                ok &= passed
                print(f"  {dispersion:+6.0f} ps/nm, {FLOAT_ROW:38s}{text}"
                      f"   (limit {MAX_FLOAT_PENALTY_DB} dB)")
            else:
                for name, value in ((TWIN_ROW, twin), (FLOAT_ROW, floating)):
                    text = f"{value:+.2f} dB" if value is not None else "not measured"
                    print(f"  {dispersion:+6.0f} ps/nm, {name:38s}{text}   (printed)")

    # range of the floating-point compensator
    reference = tables[("qam16", TARGET_DISPERSION[0])]
    points = [(abs(TARGET_DISPERSION[0]), penalty(reference, FLOAT, reference, NONE))]
    points += [(float(d), penalty(tables[("qam16", float(d))], FLOAT, reference, NONE))
               for d in RANGE_DISPERSION]
    print("\nqam16, floating-point compensator against no dispersion, by dispersion")
    for dispersion, value in points:
        text = f"{value:+.2f} dB" if value is not None else "not reached in the grid"
        print(f"  {dispersion:6.0f} ps/nm   {text}")
    low, high = largest_within(points, RANGE_PENALTY_DB)
    title = f"largest dispersion within {RANGE_PENALTY_DB} dB:"
    if points[0][1] is None:
        print(f"{title} not measured   FAIL")
        ok = False
    elif low is None:
        print(f"{title} below {high:.0f} ps/nm")
    elif high is None:
        print(f"{title} above {low:.0f} ps/nm")
    elif low == high:
        print(f"{title} {low:.0f} ps/nm")
    else:
        print(f"{title} between {low:.0f} and {high:.0f} ps/nm")

    print(f"\nrun time {time.time() - start:.0f} s on {args.jobs} processes")
    print("targets " + ("passed" if ok else "FAILED"))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
