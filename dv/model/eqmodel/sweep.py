"""SNR penalty of the fixed-point equalizer against the floating-point one."""

import argparse
import dataclasses
import math
import multiprocessing
import sys
import time

import numpy as np

from ncmodel import floatbps
from ncmodel.config import LEVELS, fmt_code

from . import channel, fixed, floateq, regs

LANES = 128
TARGET_BER = 1e-2
MAX_PENALTY_DB = 0.3
WIN_N = 5
FORMAT_CODES = {"qpsk": regs.FMT_QPSK, "qam16": regs.FMT_QAM16, "qam64": regs.FMT_QAM64,
                "qam256": regs.FMT_QAM256}
# grid step per format, so that every format fills the 9-bit range alike
FORMAT_GRID = {"qpsk": 96, "qam16": 48, "qam64": 24, "qam256": 12}

SWEEP_FMT = "qam16"
SWEEP_SNR = np.arange(15.0, 21.01, 1.0)
SWEEP_DGD = 0.5
SWEEP_DVTS = 1e-4
CMA_BEATS = 1500
SETTLE_BEATS = 500


def defaults():
    from .targets import DEFAULTS
    return dict(DEFAULTS)


def radius_squared(fmt, grid):
    levels = LEVELS[fmt_code(fmt)]
    odd = 2 * np.arange(levels) + 1
    p = (odd[:, None] ** 2 + odd[None, :] ** 2).astype(float).reshape(-1)
    return int(round(np.mean(p**2) / np.mean(p) * grid * grid))


def bank_for(fmt, mode="cma", **changes):
    grid = FORMAT_GRID[fmt]
    fields = defaults()
    fields.update(fmt=FORMAT_CODES[fmt], grid=grid, r2=radius_squared(fmt, grid),
                  mode={"cma": regs.MODE_CMA, "rde": regs.MODE_RDE, "dd": regs.MODE_DD}[mode])
    fields.update(changes)
    return regs.Bank(**fields)


def settings_for(bank):
    """Floating-point settings that mirror a bank."""
    names = [f.name for f in dataclasses.fields(floateq.Settings)]
    values = {name: getattr(bank, name) for name in names if name not in ("mode", "fmt")}
    fmt = [name for name, code in FORMAT_CODES.items() if code == bank.fmt][0]
    return floateq.Settings(mode=floateq.MODES[bank.mode], fmt=fmt, **values)


# equalizer runs

def program(twin, bank):
    """Write a bank over APB and commit it, in idle cycles."""
    if twin.cycle_count == 0:
        twin.cycle(False)
    for _ in range(twin.config.commit_hold):
        twin.cycle(False)
    for reg, word in bank.to_words().items():
        twin.cycle(False, apb=fixed.Apb(True, reg, word))
    _, error = twin.cycle(False, apb=fixed.Apb(True, regs.COMMIT, 1))
    if error:
        raise RuntimeError("commit refused")


def run_twin(stream, phases, config=None, chunk=2000):
    """Fixed-point run of a stream in phases of (bank, beats); returns (2, beats, lanes)."""
    lanes = stream.x_i.shape[1] // 2
    twin = fixed.EqTwin(lanes, config)
    out = np.zeros((2, stream.x_i.shape[0], lanes), dtype=complex)
    start = 0
    for bank, beats in phases:
        program(twin, bank)
        for first in range(start, start + beats, chunk):
            last = min(first + chunk, start + beats)
            parts = [a[first:last] for a in (stream.x_i, stream.x_q, stream.y_i, stream.y_q)]
            x_i, x_q, y_i, y_q = twin.run(np.ones(last - first, dtype=bool), *parts)
            out[0, first:last] = x_i + 1j * x_q
            out[1, first:last] = y_i + 1j * y_q
        start += beats
    return out, twin


def run_float(stream, phases):
    lanes = stream.x_i.shape[1] // 2
    model = floateq.FloatEq(lanes)
    x = stream.x_i + 1j * stream.x_q
    y = stream.y_i + 1j * stream.y_q
    pieces = []
    start = 0
    for bank, beats in phases:
        pieces.append(model.run(x[start:start + beats], y[start:start + beats],
                                settings=settings_for(bank)))
        start += beats
    return np.concatenate(pieces, axis=1), model


# measurement

def match(out, stream, beats, delays=range(-4, 5)):
    """Sent polarization, symbol delay and complex gain of each output.

    Output symbol m is compared with sent symbol m - delay turned by the true
    carrier phase, and the pair with the highest SNR is kept. Returns a list
    of (snr_db, pol, delay, gain).
    """
    lanes = out.shape[2]
    beats = np.asarray(beats)
    index = (beats[:, None] * lanes + np.arange(lanes)[None, :]).reshape(-1)
    sym = stream.sym.reshape(2, -1)
    phase = stream.phase.reshape(-1)
    power = np.mean(np.abs(sym) ** 2)
    result = []
    for pol_out in range(2):
        y = out[pol_out].reshape(-1)[index]
        best = None
        for pol in range(2):
            for delay in delays:
                sent = index - delay
                keep = (sent >= 0) & (sent < sym.shape[1])
                ref = sym[pol, sent[keep]] * np.exp(1j * phase[index[keep]])
                gain = np.vdot(ref, y[keep]) / np.vdot(ref, ref)
                mse = np.mean(np.abs(y[keep] - gain * ref) ** 2)
                snr = 10.0 * math.log10(abs(gain) ** 2 * power / max(mse, 1e-30))
                if best is None or snr > best[0]:
                    best = (snr, pol, delay, gain)
        result.append(best)
    return result


def bit_errors(dec, ref):
    diff = np.bitwise_xor(dec, ref)
    return int(sum(((diff >> bit) & 1).sum() for bit in range(8)))


def ber(out, stream, fmt, first_beat, grid=None):
    """BER after the floating-point BPS and differential decoding, both outputs.

    The first symbol of each output is left out, because its decoder has no
    previous quadrant. Outputs that land on the same sent polarization count
    every bit of the second one as wrong.
    """
    grid = FORMAT_GRID[fmt] if grid is None else grid
    lanes = out.shape[2]
    beats = out.shape[1]
    bits = 2 + 2 * int(math.log2(LEVELS[fmt_code(fmt)]))
    mapping = match(out, stream, range(first_beat, min(first_beat + 50, beats)))
    dec_sent = stream.dec.reshape(2, -1)
    errors = 0
    total = 0
    seen = set()
    for pol_out, (_, pol, delay, _) in enumerate(mapping):
        y = out[pol_out, first_beat:].reshape(-1)
        result = floatbps.run(y.real, y.imag, fmt, grid, WIN_N)
        index = first_beat * lanes + np.arange(y.size)
        sent = index - delay
        keep = (sent >= 0) & (sent < dec_sent.shape[1])
        keep[0] = False
        count = int(keep.sum()) * bits
        if pol in seen:
            errors += count
        else:
            errors += bit_errors(result["dec"][keep], dec_sent[pol, sent[keep]])
        seen.add(pol)
        total += count
    return errors / total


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


# word lengths

def variants():
    """(label, config changes, bank changes): package widths, each alone, all together.

    A shorter word keeps its range and drops low bits, so the shifts that
    feed it move with it and the loop gain stays the same.
    """
    base = defaults()
    cfg = fixed.EqConfig()

    def taps(drop):
        return {"tap_w": cfg.tap_w - drop, "tap_frac": cfg.tap_frac - drop}, {}

    def acc(drop):
        return {"acc_w": cfg.acc_w - drop}, {
            "mu_cma": base["mu_cma"] + drop, "mu_rde": base["mu_rde"] + drop,
            "mu_dd": base["mu_dd"] + drop}

    def err(drop):
        return {"err_w": cfg.err_w - drop}, {
            "errsh_cma": base["errsh_cma"] + drop, "errsh_rde": base["errsh_rde"] + drop,
            "errsh_dd": base["errsh_dd"] + drop, "mu_cma": base["mu_cma"] - drop,
            "mu_rde": base["mu_rde"] - drop, "mu_dd": base["mu_dd"] - drop}

    def dd_frac(drop):
        return {"dd_frac": cfg.dd_frac - drop}, {"mu_dd": base["mu_dd"] - drop}

    def metric(drop):
        return {"metric_w": cfg.metric_w - drop, "metric_shift": cfg.metric_shift + drop}, {}

    steps = (("tap", taps, (1, 2)), ("acc", acc, (2, 4)), ("err", err, (2, 4)),
             ("dd frac", dd_frac, (2, 3)), ("metric", metric, (2, 4)))
    result = [("package widths", {}, {})]
    for name, make, drops in steps:
        for drop in drops:
            config, bank = make(drop)
            width = next(iter(config.values()))
            result.append((f"{name} {width}", config, bank))
    together_config = {}
    together_bank = {}
    for name, make, drops in steps:
        config, bank = make(drops[0])
        together_config.update(config)
        for key, value in bank.items():
            together_bank[key] = together_bank.get(key, base[key]) + value - base[key]
    result.append(("all together", together_config, together_bank))
    return result


def run_point(task):
    snr, symbols, seed, labels = task
    measured = -(-symbols // LANES)
    beats = CMA_BEATS + SETTLE_BEATS + measured
    stream = channel.make_stream(SWEEP_FMT, beats, LANES, esn0_db=snr, dgd=SWEEP_DGD,
                                 dvts=SWEEP_DVTS, seed=seed)
    first = CMA_BEATS + SETTLE_BEATS
    counts = {}
    table = {label: (config, bank) for label, config, bank in variants()}
    for label in labels:
        if label == "float":
            phases = [(bank_for(SWEEP_FMT), CMA_BEATS),
                      (bank_for(SWEEP_FMT, "dd"), SETTLE_BEATS + measured)]
            out, _ = run_float(stream, phases)
        else:
            config, bank = table[label]
            phases = [(bank_for(SWEEP_FMT, **bank), CMA_BEATS),
                      (bank_for(SWEEP_FMT, "dd", **bank), SETTLE_BEATS + measured)]
            out, _ = run_twin(stream, phases, fixed.EqConfig(**config))
        counts[label] = ber(out, stream, SWEEP_FMT, first)
    return snr, counts


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--symbols", type=int, default=200000,
                        help="symbols per polarization and point")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seed", type=int, default=31)
    parser.add_argument("--only-package", action="store_true",
                        help="package widths only, no word-length sweep")
    args = parser.parse_args(argv)

    labels = ["float"] + [label for label, _, _ in variants()]
    if args.only_package:
        labels = labels[:2]
    tasks = [(float(snr), args.symbols, args.seed * 100 + point, labels)
             for point, snr in enumerate(SWEEP_SNR)]

    start = time.time()
    with multiprocessing.Pool(args.jobs) as pool:
        done = dict(pool.map(run_point, tasks, chunksize=1))
    snrs = sorted(done)
    curves = {label: [done[snr][label] for snr in snrs] for label in labels}
    crossing = {label: snr_at(snrs, curves[label]) for label in labels}

    print(f"{SWEEP_FMT}, DGD {SWEEP_DGD} symbol, dvTs {SWEEP_DVTS:g}, random rotation, "
          f"CMA {CMA_BEATS} beats from the centre spike, then DD, "
          f"{args.symbols} symbols per polarization and point")
    print("BER after the floating-point BPS and differential decoding, against Es/N0 (dB)")
    print(f"{'':18s}" + "".join(f"{snr:>9.1f}" for snr in snrs))
    for label in labels:
        print(f"{label:18s}" + "".join(f"{value:>9.2e}" for value in curves[label]))

    print(f"\nEs/N0 at BER {TARGET_BER:g} and penalty against the floating-point equalizer")
    failed = False
    reference = crossing["float"]
    if reference is None:
        print("  float             not reached in the grid   FAIL")
        failed = True
    for label in labels:
        value = crossing[label]
        if label == "float":
            if value is not None:
                print(f"  {label:16s}{value:6.2f} dB")
            continue
        if value is None or reference is None:
            text = "not reached in the grid"
            verdict = "FAIL" if label == "package widths" else ""
            failed |= label == "package widths"
        else:
            penalty = value - reference
            text = f"{value:6.2f} dB   penalty {penalty:+.2f} dB"
            verdict = ""
            if label == "package widths":
                verdict = "PASS" if penalty <= MAX_PENALTY_DB else "FAIL"
                failed |= penalty > MAX_PENALTY_DB
        print(f"  {label:16s}{text}   {verdict}".rstrip())

    print(f"\nrun time {time.time() - start:.0f} s on {args.jobs} processes")
    print("sweep " + ("FAILED" if failed else "passed")
          + f" (limit {MAX_PENALTY_DB} dB at BER {TARGET_BER:g}, package widths)")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
