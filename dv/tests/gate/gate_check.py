#!/usr/bin/env python3
"""Check the output file of tb_gate.sv against its stimulus and the bit-exact model."""

import argparse
import re
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from gate_stimulus import LANES, POLS, SYM_W, OfflineEnv  # noqa: E402

from commit_model import CommitModel  # noqa: E402
from nc_top_env import ANGLE_W, DEC_W, ApbRequest, unpack_lanes  # noqa: E402

HEX = re.compile(r"[0-9a-f]+")
BITS = re.compile(r"[01]+")
CONTROL_FIELDS = (("o_x_valid", 1), ("o_y_valid", 1), ("o_pready", 1), ("o_pslverr", 1), ("o_x_epoch", 8), ("o_y_epoch", 8))

# o_pslverr follows the idle APB inputs before the first edge, so only these must start unknown
START_UNKNOWN = ("o_x_valid", "o_y_valid", "o_pready", "o_x_epoch", "o_y_epoch")


def known_hex(text, label, failures):
    if not HEX.fullmatch(text):
        failures.append(f"{label}: {text} is not known")
        return None
    return int(text, 16)


def read_stimulus(path):
    """Reads, writes and the beats of each polarization, in stimulus order."""
    reads, writes = [], []
    beats = {pol: [] for pol in POLS}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words or words[0].startswith("#"):
            continue
        if words[0] == "read" and len(words) == 4:
            expected = None if words[2] == "model" else int(words[2], 16)
            reads.append((int(words[1], 16), expected, words[3]))
        elif words[0] == "write" and len(words) == 3:
            writes.append((int(words[1], 16), int(words[2], 16)))
        elif words[0] == "beat" and len(words) == 7:
            for pol, (valid, sym_i, sym_q) in zip(POLS, (words[1:4], words[4:7])):
                if valid == "1":
                    beats[pol].append((int(sym_i, 16), int(sym_q, 16)))
        elif words[0] not in ("reset", "idle", "wait_out", "end"):
            raise ValueError(f"{path}:{number}: unparsed stimulus line: {line}")
    return reads, writes, beats


def read_output(path, lanes, failures):
    """Records of the output file by kind, in file order."""
    records = {"start": [], "release": [], "in": [], "out": [], "read": [], "write": [], "end": []}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        label = f"{path.name}:{number}"
        try:
            kind = words[0]
            if kind == "start" and len(words) == 2:
                records[kind].append(words[1])
            elif kind == "release" and len(words) == 2:
                records[kind].append(int(words[1]))
            elif kind == "in" and len(words) == 5 and words[2] in POLS:
                sym_i = known_hex(words[3], label, failures)
                sym_q = known_hex(words[4], label, failures)
                if sym_i is not None and sym_q is not None:
                    records[kind].append((int(words[1]), words[2], sym_i, sym_q))
            elif kind == "out" and len(words) == 8 and words[2] in POLS:
                values = [known_hex(word, f"{label} o_{words[2]}", failures) for word in words[3:]]
                if None in values:
                    continue
                epoch, sym_i, sym_q, dec, phase = values
                beat = {
                    "epoch": epoch,
                    "sym_i": unpack_lanes(sym_i, lanes, SYM_W, True),
                    "sym_q": unpack_lanes(sym_q, lanes, SYM_W, True),
                    "dec": unpack_lanes(dec, lanes, DEC_W),
                    "phase": unpack_lanes(phase, lanes, ANGLE_W),
                }
                records[kind].append((int(words[1]), words[2], beat))
            elif kind == "read" and len(words) == 6:
                records[kind].append((int(words[1]), int(words[2]), int(words[3], 16), words[4], words[5]))
            elif kind == "write" and len(words) == 6:
                records[kind].append((int(words[1]), int(words[2]), int(words[3], 16), int(words[4], 16), words[5]))
            elif kind == "end" and len(words) == 4:
                records[kind].append(tuple(int(word) for word in words[1:]))
            else:
                raise ValueError(kind)
        except (ValueError, IndexError):
            failures.append(f"{label}: unparsed line: {line}")
    return records


def control_fields(text):
    fields = {}
    position = 0
    for name, width in CONTROL_FIELDS:
        fields[name] = text[position : position + width]
        position += width
    return fields


def check_reset(records, reads, failures, notes):
    """Controls unknown before the first edge and known after reset, reset values read back to back."""
    if len(records["start"]) != 1 or len(records["release"]) != 1:
        failures.append("no start or release line, so the run did not reset once")
        return
    start = control_fields(records["start"][0])
    known = [name for name in START_UNKNOWN if BITS.fullmatch(start[name])]
    if known:
        failures.append(f"{known} known before the first clock edge, so the run did not start from X")
    release = records["release"][0]
    if len(records["end"]) != 1:
        failures.append("no end line, so the run did not finish")
        return
    end_cycle, watched, unknown = records["end"][0]
    if unknown:
        failures.append(f"control outputs unknown in {unknown} cycles after reset")
    if watched != end_cycle - release + 1:
        failures.append(f"control outputs watched in {watched} cycles, {end_cycle - release + 1} from release to end")

    reset_reads = [read for read in reads if read[1] is not None]
    seen = records["read"][: len(reset_reads)]
    if not reset_reads or len(seen) != len(reset_reads):
        failures.append(f"{len(seen)} reads after reset, {len(reset_reads)} in the stimulus")
        return
    if seen[0][0] != release or seen[0][1] != release + 1:
        failures.append(f"first read set up in cycle {seen[0][0]}, access in {seen[0][1]}, reset released in {release}")
    previous_access = None
    for (offset, value, label), (setup, access, address, error, data) in zip(reset_reads, seen):
        if address != offset:
            failures.append(f"read of {label}: address {address:#05x} in the output, {offset:#05x} in the stimulus")
            continue
        if previous_access is not None and setup != previous_access + 1:
            failures.append(f"read of {label} set up in cycle {setup}, the previous access ended in {previous_access}")
        previous_access = access
        if error != "0":
            failures.append(f"read of {label} ({offset:#05x}): PSLVERR {error}")
        if not BITS.fullmatch(data):
            failures.append(f"read of {label} ({offset:#05x}) after reset: {data}, reset value {value:#010x}")
        elif int(data, 2) != value:
            failures.append(f"read of {label} ({offset:#05x}) after reset: {int(data, 2):#010x}, reset value {value:#010x}")
    notes.append(
        f"{len(seen)} registers read back to back from cycle {release}, the first after reset, "
        f"control outputs known in all {watched} cycles after reset"
    )


def check_stream(records, reads, writes, beats, lanes, failures, notes):
    """Every output beat against the model under the commit rules, then the counters and STATUS."""
    for pol in POLS:
        driven = [(sym_i, sym_q) for _, name, sym_i, sym_q in records["in"] if name == pol]
        if driven != beats[pol]:
            failures.append(f"pol {pol}: {len(driven)} beats sampled after reset, the stimulus differs ({len(beats[pol])} beats)")

    env = OfflineEnv(lanes)
    release = records["release"][0] if records["release"] else 0
    # the harness numbers the edge that ends cycle c as c + 1
    env.reset_edges = release
    env.release_edge = release + 1
    env.cycle = (records["end"][0][0] if records["end"] else 0) + 1
    model = CommitModel(env)
    for cycle, pol, sym_i, sym_q in records["in"]:
        segment = env.pols[pol].segment
        segment.sym_i.append(unpack_lanes(sym_i, lanes, SYM_W, True))
        segment.sym_q.append(unpack_lanes(sym_q, lanes, SYM_W, True))
        segment.in_cycle.append(cycle + 1)
    for cycle, pol, beat in records["out"]:
        segment = env.pols[pol].segment
        segment.out.append(beat)
        segment.out_cycle.append(cycle + 1)

    if len(records["write"]) != len(writes):
        failures.append(f"{len(records['write'])} writes in the output, {len(writes)} in the stimulus")
    commit_offset = env.regs.offset("COMMIT")
    for (offset, data), (setup, access, address, written, error) in zip(writes, records["write"]):
        if (address, written) != (offset, data):
            failures.append(f"write {address:#05x} <- {written:#010x} in the output, {offset:#05x} <- {data:#010x} due")
            continue
        request = ApbRequest(True, offset, data, 0xF)
        request.slverr = int(error) if error in "01" else -1
        request.setup_edge = setup + 1
        request.cycles = access - setup
        if offset == commit_offset:
            model.request_commit(request, access + 1)
        else:
            if request.slverr != 0:
                failures.append(f"write {offset:#05x} <- {data:#010x}: PSLVERR {error}")
            model.record_write(request, access + 1)
    model.finish()

    try:
        stats = env.check()
    except AssertionError:
        stats = None
    failures.extend(env.errors)
    for pol in POLS:
        epochs = sorted({beat["epoch"] for beat in env.pols[pol].segment.out})
        if epochs != [0, 1]:
            failures.append(f"pol {pol}: output epochs {epochs}, expected 0 and 1")

    end_reads = [read for read in reads if read[1] is None]
    seen = records["read"][len(reads) - len(end_reads) :]
    if len(records["read"]) != len(reads):
        failures.append(f"{len(records['read'])} reads in the output, {len(reads)} in the stimulus")
        return
    for (offset, _, name), (setup, _, address, error, data) in zip(end_reads, seen):
        edge = setup + 1
        want = expected_register(env, model, name, edge)
        if want is None:
            failures.append(f"no model value for {name}, because no beat entered")
        elif address != offset or error != "0" or not BITS.fullmatch(data):
            failures.append(f"read of {name}: address {address:#05x}, PSLVERR {error}, data {data}")
        elif int(data, 2) != want:
            failures.append(f"{name} reads {int(data, 2):#010x}, expected {want:#010x}")
    if stats is not None:
        notes.append(
            f"{stats['beats_out']} of {stats['beats_in']} beats out bit-exact to the model at {lanes} lanes, "
            f"epochs 0 and 1 on both polarizations, {len(end_reads)} counters and STATUS as expected"
        )


def expected_register(env, model, name, edge):
    """Value of a register read whose setup cycle ends at this edge, from the commit rules and the model."""
    if name == "STATUS":
        return model.status_word(edge)
    if name == "ERRORS":
        return model.errors_word(edge)
    if name == "REFUSE_COUNT":
        return model.refuse_count(edge)
    if name == "MISMATCH_COUNT":
        return model.mismatch_count(edge)
    pol = name[-1].lower()
    state = env.pols[pol]
    if name.startswith("BEAT_COUNT"):
        return model.count_at(pol, edge - 1)
    expected = env.expected(pol, len(state.segments) - 1)
    if expected is None:
        return None
    n_out = len(state.segment.out)
    if name.startswith("SLIP_COUNT"):
        return int(np.asarray(expected["slip_count"])[:n_out].sum())
    if name.startswith("FREQ"):
        freq = int(np.asarray(expected["F"])[-1]) & 0xFFFFFF
        return (freq - (1 << 24) if freq >> 23 else freq) & 0xFFFFFFFF
    raise ValueError(f"no expected value for {name}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lanes", type=int, default=LANES)
    parser.add_argument("--stimulus", required=True)
    parser.add_argument("--output", required=True)
    args = parser.parse_args()
    failures = []
    notes = []
    stimulus, output = Path(args.stimulus), Path(args.output)
    for path in (stimulus, output):
        if not path.is_file():
            print(f"FAIL: {path} is missing")
            return 1
    reads, writes, beats = read_stimulus(stimulus)
    records = read_output(output, args.lanes, failures)
    check_reset(records, reads, failures, notes)
    check_stream(records, reads, writes, beats, args.lanes, failures, notes)
    for line in failures[:40]:
        print(f"FAIL: {line}")
    if len(failures) > 40:
        print(f"FAIL: {len(failures) - 40} more")
    if failures:
        print(f"gate check: {len(failures)} failures")
        return 1
    for line in notes:
        print(f"measured: {line}")
    print("gate check: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
