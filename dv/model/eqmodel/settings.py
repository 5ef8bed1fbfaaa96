"""Sweep of the settings per format with a 200 MHz offset, on the fixed-point twin."""

import argparse
import multiprocessing
import sys
import time

import numpy as np

from . import fixed, formats, regs, sweep, targets

FORMATS = ("qpsk", "qam16", "qam64", "qam256")
# dB from the SNR of a BER of 1e-2
SCREEN_SNR = (-0.5, 2.5)
CONFIRM_SNR = (-0.5, 1.0, 2.5)
SCREEN_SEEDS = (910,)
CONFIRM_SEEDS = (930, 950)
# a challenger must lower the share of wrong DD decisions by this fraction
MARGIN = 0.03


def reset_row(fmt):
    bank = regs.Bank()
    grid = sweep.FORMAT_GRID[fmt]
    row = {name: getattr(bank, name) for name in formats.FIELDS if name != "fhold_dd"}
    row.update(grid=grid, r2=sweep.radius_squared(fmt, grid), fhold_dd=0)
    return row


def changed(row, **values):
    new = dict(row)
    new.update(values)
    return new


def steps_cma(fmt, row):
    return [changed(row, mu_cma=mu, mu_rde=mu) for mu in (4, 6, 8, 10)]


def steps_dd(fmt, row):
    return [changed(row, mu_dd=mu) for mu in (6, 8, 10, 12)]


def averaging(fmt, row):
    return [changed(row, favg=favg, fhold_dd=hold) for favg in (6, 8, 10, 12, 14) for hold in (0, 1)]


def window(fmt, row):
    return [changed(row, car_n=n) for n in (1, 3, 5, 7)]


def grid_step(fmt, row):
    base = sweep.FORMAT_GRID[fmt]
    rows = []
    for grid in sorted({round(base * scale) for scale in (0.85, 1.0, 1.15)}):
        rows.append(changed(row, grid=grid, r2=sweep.radius_squared(fmt, grid)))
    return rows


def radius(fmt, row):
    godard = sweep.radius_squared(fmt, row["grid"])
    return [changed(row, r2=round(godard * scale)) for scale in (0.9, 1.0, 1.1)]


def error_scale(fmt, row):
    """Error shifts traded against the step sizes, so that the loop gains stay."""
    rows = []
    for shift in (-1, 0, 1):
        cma, dd = row["errsh_cma"] + shift, row["errsh_dd"] + shift
        if min(row["mu_cma"] - shift, row["mu_dd"] - shift, cma) < 0:
            continue
        rows.append(changed(row, errsh_cma=cma, errsh_rde=cma, mu_cma=row["mu_cma"] - shift,
                            mu_rde=row["mu_rde"] - shift, errsh_dd=max(dd, 0),
                            mu_dd=row["mu_dd"] - (max(dd, 0) - row["errsh_dd"])))
    return rows


STAGES = (("MU_CMA", steps_cma), ("MU_DD", steps_dd), ("FAVG, FHOLD in DD", averaging),
          ("CAR_N", window), ("G", grid_step), ("R2", radius), ("ERRSH", error_scale))

# one step each way in the confirmation
FINE = (("mu_cma", ("mu_rde",)), ("mu_dd", ()), ("favg", ()), ("car_n", ()))


def run_task(task):
    fmt, key, snr, seed = task
    row = dict(key)
    cma, dd = formats.banks(fmt, row)
    held, worst, wrong, genie, error, total, _ = targets.offset_run(fmt, snr, seed, cma, dd)
    return task, (held, worst, wrong, genie, error)


def freeze(row):
    return tuple((name, row[name]) for name in formats.FIELDS)


class Runner:
    def __init__(self, pool):
        self.pool = pool
        self.done = {}

    def measure(self, wanted):
        todo = sorted({task for task in wanted if task not in self.done})
        for task, result in self.pool.imap_unordered(run_task, todo, chunksize=1):
            self.done[task] = result
        return {task: self.done[task] for task in wanted}


def points(fmt, rises, seeds):
    base = targets.snr_for_ber(fmt)
    return [(round(base + rise, 1), seed + FORMATS.index(fmt)) for rise in rises for seed in seeds]


def score(runner, fmt, row, where):
    results = [runner.done[(fmt, freeze(row), snr, seed)] for snr, seed in where]
    held = sum(result[0] for result in results)
    return held, float(np.mean([result[2] for result in results])), results


def better(challenger, incumbent):
    if challenger[0] != incumbent[0]:
        return challenger[0] > incumbent[0]
    return challenger[1] < incumbent[1] * (1.0 - MARGIN)


def label(row, reference):
    names = [name for name in formats.FIELDS if row[name] != reference[name]]
    return ", ".join(f"{name.upper()} {row[name]}" for name in names) or "as before"


def show(fmt, row, value, where, text):
    held, wrong, results = value
    shares = " ".join(f"{100 * r[2]:5.1f}" for r in results)
    genie = " ".join(f"{100 * r[3]:5.1f}" for r in results)
    error = np.mean([r[4] for r in results])
    print(f"    {text:44s} held {held}/{len(where)}  wrong {shares} %  mean {100 * wrong:5.1f} %  "
          f"true phase {genie} %  phase err {error:4.2f} deg")


def screen(runner, rows):
    for stage, make in STAGES:
        print(f"\nscreen: {stage}")
        candidates = {fmt: make(fmt, rows[fmt]) for fmt in FORMATS}
        wanted = [(fmt, freeze(row), snr, seed) for fmt in FORMATS for row in candidates[fmt]
                  for snr, seed in points(fmt, SCREEN_SNR, SCREEN_SEEDS)]
        runner.measure(wanted)
        for fmt in FORMATS:
            where = points(fmt, SCREEN_SNR, SCREEN_SEEDS)
            print(f"  {fmt}")
            best = rows[fmt]
            best_value = score(runner, fmt, best, where)
            for row in candidates[fmt]:
                value = score(runner, fmt, row, where)
                show(fmt, row, value, where, label(row, rows[fmt]))
                if better(value, best_value):
                    best, best_value = row, value
            rows[fmt] = best
            print(f"    kept: {label(best, reset_row(fmt))}")
    return rows


def neighbours(row):
    result = [row]
    for name, tied in FINE:
        for step in (-1, 1):
            value = row[name] + step
            if value < 0 or (name == "car_n" and value > 7):
                continue
            result.append(changed(row, **{name: value}, **{other: value for other in tied}))
    return result


def confirm(runner, rows):
    print("\nconfirmation: the screened row and one step each way in MU_CMA, MU_DD, FAVG and CAR_N")
    candidates = {fmt: neighbours(rows[fmt]) for fmt in FORMATS}
    wanted = [(fmt, freeze(row), snr, seed) for fmt in FORMATS for row in candidates[fmt]
              for snr, seed in points(fmt, CONFIRM_SNR, CONFIRM_SEEDS)]
    runner.measure(wanted)
    chosen = {}
    for fmt in FORMATS:
        where = points(fmt, CONFIRM_SNR, CONFIRM_SEEDS)
        print(f"  {fmt}, Es/N0 " + ", ".join(f"{snr:.1f}" for snr in sorted({s for s, _ in where}))
              + " dB, seeds " + ", ".join(str(seed) for seed in sorted({s for _, s in where})))
        best = rows[fmt]
        best_value = score(runner, fmt, best, where)
        for row in candidates[fmt]:
            value = score(runner, fmt, row, where)
            show(fmt, row, value, where, label(row, rows[fmt]))
            if better(value, best_value):
                best, best_value = row, value
        chosen[fmt] = best
    return chosen


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--confirm-only", action="store_true",
                        help="skip the screen and confirm around the rows of the table")
    args = parser.parse_args(argv)
    start = time.time()

    print(f"settings per format, {targets.OFFSET_HZ / 1e6:.0f} MHz offset, dvTs {targets.DVTS:g}, "
          f"CMA {targets.CMA_BEATS} beats then DD {targets.DD_BEATS} beats, "
          f"D_ADAPT {fixed.EqConfig().d_adapt}")
    print("  each line: settings changed, DD held, share of wrong DD decisions per run, their mean, "
          "the share of a slicer given the true phase, the rms phase error of the carrier search")
    print(f"  screen at {', '.join(f'{r:+.1f}' for r in SCREEN_SNR)} dB and confirmation at "
          f"{', '.join(f'{r:+.1f}' for r in CONFIRM_SNR)} dB from the SNR of a BER of 1e-2")
    print(f"  a change is kept if it holds DD in more runs, or lowers the mean share by more than "
          f"{100 * MARGIN:.0f}%")

    with multiprocessing.Pool(args.jobs) as pool:
        runner = Runner(pool)
        if args.confirm_only:
            rows = {fmt: dict(formats.SETTINGS[fmt]) for fmt in FORMATS}
        else:
            rows = screen(runner, {fmt: reset_row(fmt) for fmt in FORMATS})
        chosen = confirm(runner, rows)

    print("\nchosen rows")
    print(f"  {'format':7s} " + " ".join(f"{name.upper():>9s}" for name in formats.FIELDS))
    ok = True
    for fmt in FORMATS:
        row = chosen[fmt]
        same = row == formats.SETTINGS[fmt]
        ok &= same
        print(f"  {fmt:7s} " + " ".join(f"{row[name]:9d}" for name in formats.FIELDS)
              + ("   table agrees" if same else "   table differs"))
    print(f"\nrun time {time.time() - start:.0f} s on {args.jobs} processes, "
          f"{len(runner.done)} runs")
    print("settings " + ("agree with the table" if ok else "DIFFER from the table"))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
