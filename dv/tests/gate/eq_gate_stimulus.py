#!/usr/bin/env python3
"""Stimulus of the gate-level run of nc_eq_top, one line per cycle, read by tb_eq_gate.sv."""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from eqmodel import channel, regs  # noqa: E402

LANES = 8
SYM_W = 9
RESET_CYCLES = 3
STREAM_BEATS = 320
DD_AFTER_BEATS = 200
CAPTURE_AFTER_COMMIT = 60
QUIET_CYCLES = 60
P_VALID = 0.75
MAX_GAP = 6
VALID_SEED = 91
STREAM_SEED = 92

# registers read at the end, once the traffic has stopped
END_READS = (
    regs.STATUS,
    regs.ERRORS,
    regs.BEAT_COUNT,
    regs.SAT_COUNT_X,
    regs.SAT_COUNT_Y,
    regs.ACC_SAT_COUNT,
    regs.COMMIT_COUNT,
    regs.REFUSE_COUNT,
    regs.EPM_X,
    regs.EPM_Y,
    regs.FREQ_X,
    regs.FREQ_Y,
)


def pack_lanes(values, width=SYM_W):
    word = 0
    for index, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (index * width)
    return word


def unpack_lanes(word, count, width=SYM_W):
    values = []
    for index in range(count):
        value = (word >> (index * width)) & ((1 << width) - 1)
        values.append(value - (1 << width) if value >> (width - 1) else value)
    return np.array(values, dtype=np.int64)


def readable_registers():
    """Every mapped address in address order."""
    return [addr for addr in range(0, 0x1000, 4) if regs.is_mapped(addr)]


def valid_pattern(n_beats, rng):
    flags = []
    for _ in range(n_beats):
        gap = 0
        while rng.random() > P_VALID and gap < MAX_GAP:
            gap += 1
        flags.extend([False] * gap)
        flags.append(True)
    return flags


class Schedule:
    """Inputs of every cycle after reset, with an APB master that runs one transfer at a time."""

    def __init__(self, lanes):
        self.samples = 2 * lanes
        self.beats = []
        self.transfers = []

    def transfer(self, write, addr, data=0, not_before=0):
        self.transfers.append((not_before, write, addr, data))

    def cycles(self, beat_start):
        """(valid, samples, apb) per cycle, apb as (psel, penable, pwrite, paddr, pwdata, pstrb)."""
        pending = list(self.transfers)
        rows = []
        cycle = 0
        active = None
        while pending or active is not None or cycle < beat_start + len(self.beats):
            index = cycle - beat_start
            beat = self.beats[index] if 0 <= index < len(self.beats) else (False, None)
            if active is not None:
                apb = (1, 1, int(active[1]), active[2], active[3], 0xF if active[1] else 0)
                active = None
            elif pending and pending[0][0] <= cycle:
                active = pending.pop(0)
                apb = (1, 0, int(active[1]), active[2], active[3], 0xF if active[1] else 0)
            else:
                apb = (0, 0, 0, 0, 0, 0)
            rows.append((beat[0], beat[1], apb))
            cycle += 1
        return rows


def stimulus(lanes):
    schedule = Schedule(lanes)
    rng = np.random.default_rng(VALID_SEED)

    # every register back to back from the first cycle after reset
    reset_reads = readable_registers()
    for addr in reset_reads:
        schedule.transfer(False, addr)
    beat_start = 2 * len(reset_reads) + 2

    # 16-QAM with gaps and random samples in the gaps
    source = channel.make_stream("qam16", STREAM_BEATS, lanes, esn0_db=22.0, level=44.0, dgd=0.5, dvts=1e-4,
                                 freq=200e6, seed=STREAM_SEED)
    parts = [np.asarray(part, dtype=np.int64).reshape(-1, 2 * lanes)
             for part in (source.x_i, source.x_q, source.y_i, source.y_q)]
    beat = 0
    commit_cycle = None
    for flag in valid_pattern(STREAM_BEATS, rng):
        if flag:
            words = tuple(pack_lanes(part[beat]) for part in parts)
            schedule.beats.append((True, words))
            beat += 1
            if beat == DD_AFTER_BEATS:
                commit_cycle = beat_start + len(schedule.beats)
        else:
            noise = rng.integers(-256, 256, (4, 2 * lanes))
            schedule.beats.append((False, tuple(pack_lanes(row) for row in noise)))
    stream_end = beat_start + len(schedule.beats)

    # CMA to DD under traffic, then a capture read back while beats still enter
    dd_words = regs.Bank().with_(mode=regs.MODE_DD).to_words()
    for addr, word in dd_words.items():
        if word != regs.Bank().to_words()[addr]:
            schedule.transfer(True, addr, word, not_before=commit_cycle)
    schedule.transfer(True, regs.COMMIT, 1, not_before=commit_cycle)
    schedule.transfer(True, regs.TAP_CMD, regs.CMD_CAPTURE, not_before=commit_cycle + CAPTURE_AFTER_COMMIT)
    for index in range(regs.TAP_COMPONENTS):
        schedule.transfer(False, regs.TAP_SNAP + 4 * index)

    # counters and status once every update of the last beat has landed
    for position, addr in enumerate(END_READS):
        schedule.transfer(False, addr, not_before=stream_end + QUIET_CYCLES if position == 0 else 0)

    lines = [f"# nc_eq_top at {lanes} lanes", f"reset {RESET_CYCLES}"]
    digits = (2 * lanes * SYM_W + 3) // 4
    for valid, words, apb in schedule.cycles(beat_start):
        words = words or (0, 0, 0, 0)
        samples = " ".join(f"{word:0{digits}x}" for word in words)
        psel, penable, pwrite, paddr, pwdata, pstrb = apb
        lines.append(f"c {int(valid)} {samples} {psel} {penable} {pwrite} {paddr:03x} {pwdata:08x} {pstrb:x}")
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
    cycles = sum(1 for line in lines if line.startswith("c "))
    beats = sum(1 for line in lines if line.startswith("c 1"))
    print(f"stimulus: {out}, {cycles} cycles after reset, {beats} beats, {args.lanes} lanes")
    return 0


if __name__ == "__main__":
    sys.exit(main())
