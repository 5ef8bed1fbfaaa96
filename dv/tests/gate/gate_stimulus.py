#!/usr/bin/env python3
"""Stimulus of the gate-level run of nc_top, read line by line by tb_gate.sv."""

import argparse
import logging
import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path[:0] = [str(HERE.parent / "top"), str(HERE.parents[1] / "model")]

from commit_model import Staging  # noqa: E402
from nc_regs import RegisterMap  # noqa: E402
from nc_top_env import (  # noqa: E402
    COMMIT_LEAD,
    LATENCY_BY_LANES,
    POLS,
    SYM_W,
    Polarization,
    TopEnv,
    channel,
    config_for,
    hold_beats,
    pack_lanes,
    valid_pattern,
)

from ncmodel import config as nc_config  # noqa: E402

LANES = 8
RESET_CYCLES = 3
WATCH_CYCLES = 40
STREAM_BEATS = 192
SNR_DB = 17.0
DVTS = 5e-4
P_VALID = 0.75
MAX_GAP = 6
PMAP_K = 1e-5
PMAP_WIN_N = 15
VALID_SEED = 41
STREAM_SEEDS = {"x": 51, "y": 52}
IDLE_AFTER_DRAIN = 16

# reset values of the register map
THR_RESET = {0: 181, 1: 293}
RADIUS_RESET = {0: 112, 1: 250, 2: 335}
PWL_SLOPE_RESET = 10107
SCALAR_RESET = {
    "ID": 0x4E435052,
    "VERSION": 0x00010000,
    "CTRL": 0,
    "COMMIT": 0,
    "COMMIT_TARGET": 0,
    "STATUS": 0,
    "ERRORS": 0,
    "BEAT_COUNT_X": 0,
    "BEAT_COUNT_Y": 0,
    "SLIP_COUNT_X": 0,
    "SLIP_COUNT_Y": 0,
    "REFUSE_COUNT": 0,
    "MISMATCH_COUNT": 0,
    "FREQ_X": 0,
    "FREQ_Y": 0,
    "CFG": 0x08040501,
    "SLICER": 0x00000060,
    "FOT": 0x00001101,
}

# registers read after the drain, whose values the checker takes from the model
END_READS = (
    "STATUS",
    "ERRORS",
    "BEAT_COUNT_X",
    "BEAT_COUNT_Y",
    "SLIP_COUNT_X",
    "SLIP_COUNT_Y",
    "REFUSE_COUNT",
    "MISMATCH_COUNT",
    "FREQ_X",
    "FREQ_Y",
)


class OfflineEnv(TopEnv):
    """The top-level harness without a simulator: register words, commit rules and scoreboard."""

    def __init__(self, lanes):
        self.log = logging.getLogger("gate")
        self.log.addHandler(logging.NullHandler())
        self.lanes = lanes
        self.latency = LATENCY_BY_LANES[lanes]
        self.hold = hold_beats(lanes)
        self.regs = RegisterMap()
        self.cycle = 0
        self.errors = []
        self.pols = {name: Polarization(name) for name in POLS}
        self.reset_edges = 0
        self.release_edge = None
        self.staging = nc_config.Config.default()
        self.started = 0.0
        for pol in POLS:
            self.pols[pol].restart(nc_config.Config.default())


def array_reset(name, index):
    if name == "THR":
        return THR_RESET.get(index, 1023)
    if name == "RADIUS":
        return RADIUS_RESET.get(index, 0)
    if name == "PWL_BP":
        return index << 17
    if name == "PWL_SLOPE":
        return PWL_SLOPE_RESET
    if name == "PWL_ICPT":
        return (PWL_SLOPE_RESET * index + 4) >> 3
    return None


def register_map(regs):
    """(label, offset, reset value) of every register in the C header, in address order."""
    registers = []
    for macro, (params, _) in regs.macros.items():
        if not macro.startswith("NC_") or not macro.endswith("_OFFSET"):
            continue
        name = macro[3 : -len("_OFFSET")]
        if params is None:
            registers.append((name, regs.offset(name), SCALAR_RESET.get(name)))
            continue
        count_name = "PWL_COUNT" if name.startswith("PWL_") else f"{name}_COUNT"
        for index in range(regs.value(f"NC_{count_name}")):
            registers.append((f"{name}[{index}]", regs.offset(name, index), array_reset(name, index)))
    return sorted(registers, key=lambda register: register[1])


def changed_config():
    return config_for("qam16", metric="pmap", k=PMAP_K, win_n=PMAP_WIN_N)


def hex_lanes(values, lanes):
    digits = (lanes * SYM_W + 3) // 4
    return f"{pack_lanes(values, SYM_W):0{digits}x}"


def beat_lines(streams, valids, beats, lanes):
    """One line per cycle of both polarizations, each taking its beats on its own valid pattern."""
    cycles = max(len(valids[pol]) for pol in POLS)
    taken = {pol: beats.start for pol in POLS}
    lines = []
    for cycle in range(cycles):
        fields = ["beat"]
        for pol in POLS:
            valid = cycle < len(valids[pol]) and bool(valids[pol][cycle])
            if valid:
                beat = taken[pol]
                taken[pol] += 1
                fields += ["1", hex_lanes(streams[pol].sym_i[beat], lanes), hex_lanes(streams[pol].sym_q[beat], lanes)]
            else:
                fields += ["0", hex_lanes(np.zeros(lanes), lanes), hex_lanes(np.zeros(lanes), lanes)]
        lines.append(" ".join(fields))
    for pol in POLS:
        if taken[pol] != beats.stop:
            raise RuntimeError(f"pol {pol}: {taken[pol] - beats.start} beats placed, {beats.stop - beats.start} due")
    return lines


def stimulus(lanes):
    """Lines of reset, read, write, beat, idle, wait_out and end, as tb_gate.sv reads them."""
    env = OfflineEnv(lanes)
    regs = env.regs
    registers = register_map(regs)
    unlisted = [label for label, _, value in registers if value is None]
    if unlisted:
        raise RuntimeError(f"no reset value for {unlisted}")

    # the staging reset values must be those of the model's reset bank
    staging = Staging(regs)
    for label, offset, value in registers:
        if staging.holds(offset) and staging.read(offset) != value:
            raise RuntimeError(f"{label}: reset value {value:#x}, model reset bank {staging.read(offset):#x}")

    lines = [f"reset {RESET_CYCLES}"]
    lines += [f"read {offset:03x} {value:08x} {label}" for label, offset, value in registers]
    lines.append(f"idle {WATCH_CYCLES}")

    rng = np.random.default_rng(VALID_SEED)
    half = STREAM_BEATS // 2
    streams = {
        pol: channel("qam16", 2 * half, lanes, snr_db=SNR_DB, dvts=DVTS, seed=STREAM_SEEDS[pol]) for pol in POLS
    }
    changed = changed_config()
    hold = env.hold
    wait_limit = 8 * half + 4 * env.latency

    # reset bank, then the changed bank from the next beat on
    for part in range(2):
        beats = slice(part * half, (part + 1) * half)
        valids = {pol: valid_pattern(half, rng, p_valid=P_VALID, max_gap=MAX_GAP) for pol in POLS}
        lines.append(f"# part {part}")
        lines += beat_lines(streams, valids, beats, lanes)
        if part == 0:
            current = env.staging_words(env.staging)
            for offset, word in env.staging_words(changed).items():
                if current[offset] != word:
                    lines.append(f"write {offset:03x} {word:08x}")
            lines.append(f"wait_out {half - hold} {half - hold} {wait_limit}")
            commit = regs.pack("COMMIT", go=1, immediate=1)
            lines.append(f"write {regs.offset('COMMIT'):03x} {commit:08x}")
            lines.append(f"idle {COMMIT_LEAD + 4}")
    lines.append(f"wait_out {2 * half - hold} {2 * half - hold} {wait_limit}")
    lines.append(f"idle {IDLE_AFTER_DRAIN}")
    lines += [f"read {regs.offset(name):03x} model {name}" for name in END_READS]
    lines.append("end")
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lanes", type=int, default=LANES)
    parser.add_argument("--out", required=True, help="stimulus file")
    args = parser.parse_args()
    lines = stimulus(args.lanes)
    out = Path(args.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text("\n".join(lines) + "\n")
    beats = sum(1 for line in lines if line.startswith("beat"))
    print(f"stimulus: {out}, {len(lines)} lines, {beats} beat cycles, {args.lanes} lanes")
    return 0


if __name__ == "__main__":
    sys.exit(main())
