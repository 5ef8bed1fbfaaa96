#!/usr/bin/env python3
"""Check the output file of tb_eq_gate.sv against its stimulus run through the bit-exact twin."""

import argparse
import re
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from eq_gate_stimulus import LANES, pack_lanes, unpack_lanes  # noqa: E402

from eqmodel import regs  # noqa: E402
from eqmodel.fixed import Apb, EqTwin  # noqa: E402

HEX = re.compile(r"[0-9a-f]+")
BITS = re.compile(r"[01]+")
MAX_FAILURES = 40


def read_stimulus(path, lanes):
    """Reset cycles and the inputs of every cycle after reset."""
    reset = None
    cycles = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words or words[0].startswith("#") or words[0] == "end":
            continue
        if words[0] == "reset" and len(words) == 2 and reset is None:
            reset = int(words[1])
        elif words[0] == "c" and len(words) == 12:
            valid = words[1] == "1"
            samples = [unpack_lanes(int(word, 16), 2 * lanes) for word in words[2:6]]
            psel, penable, pwrite = (word == "1" for word in words[6:9])
            apb = None
            if psel and penable:
                apb = Apb(pwrite, int(words[9], 16), int(words[10], 16), int(words[11], 16))
            cycles.append((valid, samples, apb, psel and not penable))
        else:
            raise ValueError(f"{path}:{number}: unparsed stimulus line: {line}")
    if reset is None:
        raise ValueError(f"{path}: no reset line")
    return reset, cycles


def read_output(path, failures):
    """Start controls, per-cycle lines from the first clock edge on, and the end cycle."""
    start, lines, end = None, [], None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if words and words[0] == "start" and len(words) == 2:
            start = words[1]
        elif words and words[0] == "o" and len(words) == 9:
            lines.append((int(words[1]), words[2], words[3], *words[4:]))
        elif words and words[0] == "end" and len(words) == 2:
            end = int(words[1])
        else:
            failures.append(f"{path.name}:{number}: unparsed line: {line}")
    return start, lines, end


def known(text):
    return HEX.fullmatch(text) is not None


def check(stimulus, output, lanes):
    failures = []
    notes = []
    reset, cycles = read_stimulus(stimulus, lanes)
    start, lines, end = read_output(output, failures)

    # started from x, released after the reset cycles
    if start is None or BITS.fullmatch(start[0]):
        failures.append(f"o_valid is {start and start[0]} before the first edge, so the run did not start from X")
    released = [index for index, line in enumerate(lines) if line[1] == "1"]
    if not released or released[0] != reset:
        failures.append(f"reset released in cycle {released[0] if released else None}, stimulus holds it {reset}")
        return failures, notes
    after = lines[reset:]
    if end is None or len(after) != len(cycles) + 1:
        failures.append(f"{len(after)} cycles logged after reset, {len(cycles) + 1} in the stimulus")
        return failures, notes

    twin = EqTwin(lanes)
    unknown = 0
    reads = []
    beats_in = 0
    beats_out = 0
    for cycle, ((valid, samples, apb, setup), line) in enumerate(zip(cycles, after)):
        _, _, controls, prdata, *symbols = line
        if valid:
            beats_in += 1
        response = twin.cycle(valid, *(samples if valid else (None,) * 4), apb=apb)
        if not BITS.fullmatch(controls):
            unknown += 1
            failures.append(f"cycle {cycle}: o_valid, o_pready, o_pslverr are {controls} after reset")
            continue
        out_valid, pready, pslverr = (bit == "1" for bit in controls)

        # ready is low only in the first cycle after reset, and errors only answer an access
        if pready != (cycle > 0):
            failures.append(f"cycle {cycle}: o_pready {int(pready)}")
        if pslverr and apb is None:
            failures.append(f"cycle {cycle}: o_pslverr high outside an access")
        if apb is not None:
            want_data, want_error = response
            if pslverr != bool(want_error):
                failures.append(f"cycle {cycle}: access to {apb.addr:#05x} PSLVERR {int(pslverr)}, twin {int(want_error)}")
            if not apb.write:
                if not known(prdata):
                    failures.append(f"cycle {cycle}: read of {apb.addr:#05x} returned {prdata}")
                    reads.append((cycle, apb.addr, None))
                else:
                    value = int(prdata, 16)
                    reads.append((cycle, apb.addr, value))
                    if value != want_data & 0xFFFFFFFF:
                        failures.append(f"cycle {cycle}: read of {apb.addr:#05x} returned {value:#010x}, "
                                        f"twin {want_data & 0xFFFFFFFF:#010x}")

        # output beat
        expected = [entry for entry in twin.outputs if entry[0] == cycle]
        if out_valid != bool(expected):
            failures.append(f"cycle {cycle}: o_valid {int(out_valid)}, twin {'has' if expected else 'has no'} beat")
            continue
        if not out_valid:
            continue
        beats_out += 1
        for name, seen, want in zip(("o_x_sym_i", "o_x_sym_q", "o_y_sym_i", "o_y_sym_q"), symbols, expected[0][1:]):
            if not known(seen):
                failures.append(f"cycle {cycle}: {name} is {seen} while o_valid is high")
            elif int(seen, 16) != pack_lanes(want):
                got = unpack_lanes(int(seen, 16), lanes)
                lane = int(np.flatnonzero(got != np.asarray(want))[0])
                failures.append(f"cycle {cycle}: {name} lane {lane} is {got[lane]}, twin {int(want[lane])}")

    # reset values, read back to back from the first cycle after reset
    mapped = [addr for addr in range(0, 0x1000, 4) if regs.is_mapped(addr)]
    first = reads[: len(mapped)]
    if [addr for _, addr, _ in first] != mapped or first[0][0] != 1:
        failures.append("the reads after reset do not cover every register from the first cycle after reset")
    else:
        for (cycle, addr, value), previous in zip(first, [None] + first[:-1]):
            if previous is not None and cycle != previous[0] + 2:
                failures.append(f"read of {addr:#05x} in cycle {cycle}, not back to back")
            if value != regs.RESET_VALUES.get(addr, 0):
                failures.append(f"read of {addr:#05x} after reset gave {value}, reset value "
                                f"{regs.RESET_VALUES.get(addr, 0):#010x}")

    # the captured taps have moved away from the centre spike
    snapshot = [value for _, addr, value in reads[len(mapped):]
                if regs.TAP_SNAP <= addr < regs.TAP_SNAP + 4 * regs.TAP_COMPONENTS]
    moved = sum(1 for value in snapshot if value not in (0, 1 << 22))
    if len(snapshot) != regs.TAP_COMPONENTS or not moved:
        failures.append(f"{len(snapshot)} snapshot words read, {moved} away from the centre spike")
    if len(twin.outputs) != beats_in:
        failures.append(f"{beats_in} beats in, the twin gave {len(twin.outputs)} out by the end")

    notes.append(f"control outputs known in all {len(cycles) - unknown} of {len(cycles)} cycles after reset")
    notes.append(f"{len(first)} registers read back to back from cycle 1, each at its reset value")
    notes.append(f"{beats_out} of {beats_in} beats out bit-exact to the twin, CMA then DD by one commit")
    notes.append(f"{len(snapshot)} captured tap components equal to the twin's, {moved} away from the centre spike")
    notes.append(f"{len(reads)} reads in all, every one equal to the twin's")
    return failures, notes


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lanes", type=int, default=LANES)
    parser.add_argument("--stimulus", required=True)
    parser.add_argument("--output", required=True)
    args = parser.parse_args()
    stimulus, output = Path(args.stimulus), Path(args.output)
    for path in (stimulus, output):
        if not path.is_file():
            print(f"FAIL: {path} is missing")
            return 1
    failures, notes = check(stimulus, output, args.lanes)
    for line in failures[:MAX_FAILURES]:
        print(f"FAIL: {line}")
    if len(failures) > MAX_FAILURES:
        print(f"FAIL: {len(failures) - MAX_FAILURES} more")
    if failures:
        print(f"eq gate check: {len(failures)} failures")
        return 1
    for line in notes:
        print(f"measured: {line}")
    print("eq gate check: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
