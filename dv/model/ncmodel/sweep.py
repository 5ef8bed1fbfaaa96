"""SNR penalty of the fixed-point twin against the floating-point BPS."""

import argparse
import json
import math
import multiprocessing
import os
import sys
import time

import numpy as np

from . import channel, fixed, floatbps
from .config import CAND_SPAN, CORDIC_GAIN, LEVELS, METRIC_W, Config, fmt_code

LANES = 128
WIN_N = 5
TARGET_BER = 1e-2
MAX_PENALTY_DB = 0.3

# format, half-spacing d, dvTs, SNR grid (Es/N0, dB), required
CASES = (
    ("qam16", 48, 5e-4, np.arange(14.5, 18.01, 0.5), True),
    ("qam64", 24, 1.5e-4, np.arange(20.5, 24.01, 0.5), True),
    ("qam256", 12, 3.9e-5, np.arange(27.0, 33.01, 1.0), False),
)
SPANS_256 = (1, 2, 3)

# metric word lengths, product values first, then one step either side
WIDTHS = {
    "root_idx_w": fixed.ROOT_IDX_W,
    "root_frac": fixed.ROOT_FRAC,
    "a_frac": fixed.A_FRAC,
    "dt_drop": fixed.DT_DROP,
    "metric_w": METRIC_W,
    "sum_drop": 0,
}
WIDTH_STEPS = {
    "root_idx_w": (-1, 1),
    "root_frac": (-1, 1),
    "a_frac": (-1, 1),
    "dt_drop": (-1, 1),
    "metric_w": (-2, -1),
    "sum_drop": (1, 2),
}


def bit_errors(dec, ref):
    diff = np.bitwise_xor(dec, ref)
    return int(sum(((diff >> bit) & 1).sum() for bit in range(8)))


def pmap_k(fmt, d, snr_db, dvts):
    """k = sigma_p^2/sigma_n^2 in input units, sigma_n^2 per real dimension."""
    return 2.0 * math.pi * dvts / channel.noise_variance(fmt, d, snr_db)


def variants(fmt, required):
    """Fixed-point runs at every point: (label, metric, span, fields, widths)."""
    runs = []
    for metric in ("euclid", "pmap"):
        if required:
            runs.append((f"fixed {metric}", metric, CAND_SPAN, {}, None))
            runs.append((f"fixed {metric} tracker off", metric, CAND_SPAN, {"fot_en": 0}, None))
        else:
            for span in SPANS_256:
                runs.append((f"fixed {metric} span {span}", metric, span, {}, None))
            span = SPANS_256[-1]
            runs.append((f"fixed {metric} span {span} tracker off", metric, span, {"fot_en": 0}, None))
    return runs


def width_cost(widths):
    """Bits of root, dtheta, a, the metric and the window sum."""
    root = fixed.root_table(widths["root_idx_w"], widths["root_frac"])[-1]
    return {
        "root": int(root).bit_length(),
        "dtheta": (512 >> widths["dt_drop"]).bit_length(),
        "a": (widths["metric_w"] + 1) // 2 + widths["a_frac"] + 1,
        "metric": widths["metric_w"],
        "sum": widths["metric_w"] + 5 - widths["sum_drop"],
    }


def fixed_run(stream, fmt, d, k, metric, span, fields, widths=None):
    widths = dict(WIDTHS if widths is None else widths)
    k_metric = k / CORDIC_GAIN**2 if metric == "pmap" else 0.0
    cfg = Config.for_format(fmt, d, metric, k_metric, win_n=WIN_N, **fields)
    cfg.metric_shift += METRIC_W - widths["metric_w"]
    sum_drop = widths.pop("sum_drop")
    return fixed.run_pol(
        stream.sym_i, stream.sym_q, cfg, LANES, cand_span=span, keep_metric=False,
        sum_drop=sum_drop, **widths,
    )


def run_point(task):
    """BER of the floating-point BPS and of every fixed-point run at one point.

    runs holds (label, metric, span, fields, widths) entries, widths None for
    the product values.
    """
    fmt, d, dvts, snr_db, symbols, seed, runs = task
    n_beats = -(-symbols // LANES)
    stream = channel.make_stream(fmt, n_beats, LANES, d, snr_db, dvts, seed=seed)
    bits = 2 + 2 * int(math.log2(LEVELS[fmt_code(fmt)]))
    k = pmap_k(fmt, d, snr_db, dvts)
    counts = {}
    n_out = n_beats - 1
    reference = stream.dec[:n_out]
    total = reference.size * bits

    for metric in ("euclid", "pmap"):
        result = floatbps.run(
            stream.sym_i, stream.sym_q, fmt, d, WIN_N, metric, k if metric == "pmap" else 0.0
        )
        counts[f"float {metric}"] = bit_errors(result["dec"][:n_out], reference) / total

    for label, metric, span, fields, widths in runs:
        result = fixed_run(stream, fmt, d, k, metric, span, fields, widths)
        counts[label] = bit_errors(result["dec"][:n_out], reference) / total
    return fmt, snr_db, seed, counts


def snr_at(snrs, bers, target=TARGET_BER):
    """SNR where the BER curve crosses the target, log-linear between points."""
    logs = np.log10(np.maximum(np.asarray(bers), 1e-12))
    goal = math.log10(target)
    for i in range(len(snrs) - 1):
        if logs[i] >= goal >= logs[i + 1]:
            if logs[i] == logs[i + 1]:
                return float(snrs[i])
            frac = (logs[i] - goal) / (logs[i] - logs[i + 1])
            return float(snrs[i] + frac * (snrs[i + 1] - snrs[i]))
    return None


def width_variants(base):
    """The base widths, then each width moved by its steps with the others kept."""
    variants = [("product", dict(base))]
    for name, steps in WIDTH_STEPS.items():
        for step in steps:
            widths = dict(base)
            widths[name] += step
            if widths_valid(widths):
                variants.append((f"{name} {widths[name]}", widths))
    return variants


def widths_valid(widths):
    if widths["root_idx_w"] < 2 or widths["root_frac"] < 0 or widths["a_frac"] < 0:
        return False
    if widths["dt_drop"] < 0 or widths["sum_drop"] < 0 or widths["metric_w"] > METRIC_W:
        return False
    w = np.arange(1 << 14)
    try:
        for shift in range(8 - (METRIC_W - widths["metric_w"])):
            fixed.weight_root(
                w, shift, widths["root_idx_w"], widths["root_frac"], widths["a_frac"],
                widths["dt_drop"],
            )
    except ValueError:
        return False
    return True


def parse_widths(text):
    widths = dict(WIDTHS)
    for item in filter(None, text.split(",")):
        name, value = item.split("=")
        if name not in widths:
            raise SystemExit(f"unknown width {name}")
        widths[name] = int(value)
    return widths


def width_tasks(cases, base, symbols, seed):
    tasks = []
    for fmt, d, dvts, grid, _ in cases:
        index = [case[0] for case in CASES].index(fmt)
        for point, snr in enumerate(grid):
            for name, widths in width_variants(base):
                runs = [(f"{name} {metric}", metric, CAND_SPAN, {}, widths)
                        for metric in ("euclid", "pmap")]
                tasks.append((fmt, d, dvts, float(snr), symbols,
                              seed * 1000 + index * 100 + point, runs))
    return tasks


def crossings(results, fmt):
    merged = {}
    for f, snr, _, counts in results:
        if f == fmt:
            merged.setdefault(snr, {}).update(counts)
    snrs = sorted(merged)
    labels = list(merged[snrs[0]]) if snrs else []
    curves = {label: [merged[snr][label] for snr in snrs] for label in labels}
    return snrs, curves, {label: snr_at(snrs, curves[label]) for label in labels}


def print_widths(results, base, symbols):
    present = {result[0] for result in results}
    cases = [(fmt, dvts, needed) for fmt, _, dvts, _, needed in CASES if fmt in present]
    columns = [(fmt, metric, needed) for fmt, _, needed in cases for metric in ("euclid", "pmap")]
    crossing = {fmt: crossings(results, fmt)[2] for fmt, _, _ in cases}
    print(f"\nmetric word lengths, penalty against the floating-point model at BER {TARGET_BER:g}"
          f" (dB), N = {WIN_N}, B = 32, span {CAND_SPAN}, {symbols} symbols per point")
    print("  " + ", ".join(f"{fmt} at dvTs {dvts:g}" for fmt, dvts, _ in cases)
          + ", worst of the required formats")
    print("  product widths: " + ", ".join(f"{name} {value}" for name, value in base.items()))
    head = f"{'':16s}{'root':>5s}{'dth':>4s}{'a':>3s}{'met':>4s}{'sum':>4s}"
    print(head + "".join(f"{fmt + ' ' + metric:>14s}" for fmt, metric, _ in columns) + f"{'worst':>8s}")
    report = {}
    for name, widths in width_variants(base):
        cost = width_cost(widths)
        row = f"{name:16s}{cost['root']:5d}{cost['dtheta']:4d}{cost['a']:3d}{cost['metric']:4d}{cost['sum']:4d}"
        penalties = []
        for fmt, metric, _ in columns:
            value = crossing[fmt].get(f"{name} {metric}")
            reference = crossing[fmt].get(f"float {metric}")
            if value is None or reference is None:
                row += f"{'not reached':>14s}"
                penalties.append(math.inf)
            else:
                row += f"{value - reference:>+14.2f}"
                penalties.append(value - reference)
        worst = max(penalty for penalty, (_, _, needed) in zip(penalties, columns) if needed)
        row += f"{worst:>+8.2f}"
        report[name] = {"widths": widths, "cost": cost, "penalty": dict(
            (f"{fmt} {metric}", penalty) for (fmt, metric, _), penalty in zip(columns, penalties))}
        print(row)
    return report


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--symbols", type=int, default=200000)
    parser.add_argument("--width-symbols", type=int, default=50000,
                        help="symbols per point of the word-length sweep, 0 to skip it")
    parser.add_argument("--widths", default="",
                        help="base widths of every run, e.g. root_frac=3,dt_drop=1")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--seed", type=int, default=20)
    parser.add_argument("--only-required", action="store_true")
    parser.add_argument("--only-widths", action="store_true")
    parser.add_argument("--json", help="write the curves and penalties to this file")
    args = parser.parse_args(argv)
    base = parse_widths(args.widths)
    if not widths_valid(base):
        raise SystemExit("the base widths give a negative shift")

    tasks = []
    if args.width_symbols:
        cases = [case for case in CASES if case[4] or not args.only_required]
        tasks += [("widths", task) for task in width_tasks(cases, base, args.width_symbols, args.seed)]
    if not args.only_widths:
        for index, (fmt, d, dvts, grid, required) in enumerate(CASES):
            if args.only_required and not required:
                continue
            for point, snr in enumerate(grid):
                seed = args.seed * 1000 + index * 100 + point
                runs = [(label, metric, span, fields, base)
                        for label, metric, span, fields, _ in variants(fmt, required)]
                tasks.append(("penalty", (fmt, d, dvts, float(snr), args.symbols, seed, runs)))
    # longest first, so that the pool drains evenly
    tasks.sort(key=lambda entry: -entry[1][4] * len(entry[1][6]))

    start = time.time()
    if args.jobs > 1:
        with multiprocessing.Pool(args.jobs) as pool:
            done = pool.map(run_point, [task for _, task in tasks], chunksize=1)
    else:
        done = [run_point(task) for _, task in tasks]
    width_results = [r for (kind, _), r in zip(tasks, done) if kind == "widths"]
    results = [r for (kind, _), r in zip(tasks, done) if kind == "penalty"]

    report = {}
    if args.width_symbols:
        report["widths"] = print_widths(width_results, base, args.width_symbols)

    failed = False
    for fmt, d, dvts, grid, required in CASES:
        if not any(f == fmt for f, _, _, _ in results):
            continue
        snrs, curves, crossing = crossings(results, fmt)
        labels = list(curves)
        report[fmt] = {"d": d, "dvts": dvts, "snr": snrs, "ber": curves, "snr_at_target": crossing}

        print(f"\n{fmt}, d = {d}, dvTs = {dvts:g}, N = {WIN_N}, B = 32, {args.symbols} symbols per point")
        print("BER against Es/N0 (dB)")
        print(f"{'':36s}" + "".join(f"{snr:>9.1f}" for snr in snrs))
        for label in labels:
            print(f"{label:36s}" + "".join(f"{b:>9.2e}" for b in curves[label]))
        print(f"Es/N0 at BER {TARGET_BER:g} and penalty against the floating-point model")
        for label in labels:
            value = crossing[label]
            metric = "pmap" if "pmap" in label else "euclid"
            base = crossing[f"float {metric}"]
            text = "not reached in the grid" if value is None else f"{value:6.2f} dB"
            verdict = ""
            if label.startswith("fixed") and value is not None and base is not None:
                penalty = value - base
                text += f"   penalty {penalty:+.2f} dB"
                report[fmt].setdefault("penalty", {})[label] = penalty
                if required and label == f"fixed {metric}":
                    ok = penalty <= MAX_PENALTY_DB
                    verdict = "   PASS" if ok else "   FAIL"
                    failed |= not ok
            elif required and label == f"fixed {metric}":
                verdict = "   FAIL (not measured)"
                failed = True
            if required and label.startswith("float") and value is None:
                verdict = "   FAIL (not measured)"
                failed = True
            print(f"  {label:34s}{text}{verdict}")
        euclid = crossing.get("float euclid")
        pmap = crossing.get("float pmap")
        if euclid is not None and pmap is not None:
            print(f"  pMAP gain over Euclidean, floating point: {euclid - pmap:+.2f} dB")
        euclid = crossing.get("fixed euclid")
        pmap = crossing.get("fixed pmap")
        if euclid is not None and pmap is not None:
            print(f"  pMAP gain over Euclidean, fixed point:    {euclid - pmap:+.2f} dB")

    print(f"\nrun time {time.time() - start:.0f} s on {args.jobs} processes")
    print("sweep " + ("FAILED" if failed else "passed") + f" (limit {MAX_PENALTY_DB} dB at BER {TARGET_BER:g})")
    if args.json:
        with open(args.json, "w") as handle:
            json.dump(report, handle, indent=1)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
