#!/usr/bin/env python3
"""usage: pnr_report.py PNR_DIR UNIT..."""

import json
import math
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
CORNERS = ("WC", "BC")
WORST_SETUP = re.compile(
    r"^finish report_worst_slack\n-+\n(worst slack max (\S+))$", re.MULTILINE
)
DRC_ITEM = re.compile(r"^violation type: (\S.*)$")
DRC_LAYER = re.compile(r"^\s+bbox = .* on Layer (\S+)$")
DRC_DETAIL = re.compile(r"^\s+(srcs|congestion information|comment):")
PORT_LATENCY = re.compile(
    r"^set_clock_latency -source (\S+) \[get_clocks \{?io_clk\}?\]$", re.MULTILINE
)
PROJECT_SDC = Path(__file__).with_name("nc_top.sdc")
CLOCK_PERIOD = re.compile(r"^set clock_period (\S+)$", re.MULTILINE)
CREATE_CLOCK = re.compile(r"^create_clock -name (\S+) -period (\S+)(.*)$", re.MULTILINE)
GET_PORTS = re.compile(r"\[get_ports (?:\{([^}]*)\}|(\S+?))\]")
PORT_DELAY = re.compile(r"^set_(input|output)_delay (.*)$", re.MULTILINE)
EXCEPTION = re.compile(
    r"^(set_(false_path|multicycle_path|max_delay|min_delay|disable_timing|case_analysis"
    r"|clock_groups))\b",
    re.MULTILINE,
)
PORT_WORD = re.compile(r"^\s*(input|output|inout)\b")
PORT_DECLARATION = re.compile(
    r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?([^\s,;]+)\s*;\s*$"
)


class ReportError(Exception):
    pass


def read(path):
    try:
        return path.read_text()
    except OSError as error:
        raise ReportError(f"cannot read {path}: {error.strerror}") from None


def lines(path):
    try:
        with open(path) as text:
            yield from text
    except OSError as error:
        raise ReportError(f"cannot read {path}: {error.strerror}") from None


def metrics(path):
    try:
        return json.loads(read(path))
    except ValueError as error:
        raise ReportError(f"{path}: not JSON ({error})") from None


def number(data, key, path):
    value = data.get(key)
    if isinstance(value, bool) or not isinstance(value, (int, float)):
        raise ReportError(f"{path}: no number for {key}")
    if not math.isfinite(value):
        raise ReportError(f"{path}: no number for {key}")
    return value


def unit_row(pnr_dir, unit):
    top = Path(pnr_dir) / unit
    logs = top / "logs" / PLATFORM / unit / "base"
    reports = top / "reports" / PLATFORM / unit / "base"
    netlist = top / "results" / PLATFORM / unit / "base" / "6_final.v"
    if not netlist.is_file():
        raise ReportError(f"no routed netlist {netlist}")

    # finish metrics
    path = logs / "6_report.json"
    finish = metrics(path)
    row = {
        "cells": number(finish, "finish__design__instance__count__stdcell", path)
        + number(finish, "finish__design__instance__count__macros", path),
        "area": number(finish, "finish__design__instance__area", path),
        "util": 100 * number(finish, "finish__design__instance__utilization", path),
        "unrouted": number(finish, "finish__route__net__unrouted", path),
    }
    for corner in CORNERS:
        for check in ("setup", "hold"):
            key = f"finish__timing__{check}__ws__corner:{corner}"
            row[f"{corner} {check}"] = number(finish, key, path)

    # corners against the flow's own worst slack
    report = reports / "6_finish.rpt"
    match = WORST_SETUP.search(read(report))
    if not match:
        raise ReportError(f"{report}: no worst setup slack line")
    try:
        worst = {"setup": float(match.group(2))}
    except ValueError:
        raise ReportError(f"{report}: cannot parse '{match.group(1)}'") from None
    worst["hold"] = number(finish, "finish__timing__hold__ws", path)
    for check, value in worst.items():
        corner_worst = min(row[f"{corner} {check}"] for corner in CORNERS)
        if abs(corner_worst - value) > 0.01:
            raise ReportError(
                f"{path}: worst {check} slack of the corners {corner_worst} "
                f"differs from the flow's {value}"
            )

    # router violations
    path = logs / "5_2_route.json"
    route = metrics(path)
    row["drc"] = number(route, "detailedroute__route__drc_errors", path)
    row["antennas"] = number(route, "detailedroute__antenna__violating__nets", path)
    drc_report = reports / "5_route_drc.rpt"
    if bool(read(drc_report).strip()) != (row["drc"] > 0):
        raise ReportError(f"{drc_report}: disagrees with {row['drc']} violations in {path}")

    # border figure against the unit's own tree
    path = logs / "6_report.json"
    sdc = top / "results" / PLATFORM / unit / "base" / "6_final.sdc"
    match = PORT_LATENCY.search(read(sdc))
    if not match:
        raise ReportError(f"{sdc}: no source latency of io_clk")
    try:
        row["border clock"] = float(match.group(1))
    except ValueError:
        raise ReportError(f"{sdc}: cannot parse '{match.group(0)}'") from None
    for corner in CORNERS:
        for bound in ("min", "max"):
            key = f"finish__clock__insertion__{bound}__corner:{corner}"
            row[f"{corner} tree {bound}"] = number(finish, key, path)
    for name, key in (
        ("hold buffers", "finish__timing__hold_buffers"),
        ("at inputs", "finish__timing__hold_buffers__input_ports"),
        ("at outputs", "finish__timing__hold_buffers__output_ports"),
    ):
        row[name] = number(finish, key, path)

    # design rule check of the final layout
    count = number(finish, "finish__drc__final__count", path)
    row["final drc"] = final_drc(reports / "6_final_drc.rpt", count)

    # slack of timed paths under the project's constraints
    results = top / "results" / PLATFORM / unit / "base"
    period = check_constraints(results, unit)
    for name in [f"{corner} {check}" for corner in CORNERS for check in ("setup", "hold")]:
        if abs(row[name]) >= period:
            raise ReportError(f"{path}: no path timed for {name} (slack {row[name]})")

    # parasitics of every net with two or more pins
    connected = number(finish, "finish__route__net__connected", path)
    annotated = spef_nets(results / "6_final.spef")
    if annotated != connected:
        raise ReportError(
            f"{results / '6_final.spef'}: {annotated} nets of two or more pins, "
            f"the layout has {connected}"
        )
    return row


def check_constraints(results, unit):
    """Clock, port delays and exceptions of the final timing; returns the period."""
    project = read(PROJECT_SDC)
    layout_sdc = results / "1_2_yosys.sdc"
    if read(layout_sdc) != project:
        raise ReportError(f"{layout_sdc}: the layout was made under another {PROJECT_SDC.name}")
    match = CLOCK_PERIOD.search(project)
    if not match:
        raise ReportError(f"{PROJECT_SDC}: no clock period")
    period = figure(match.group(1), PROJECT_SDC)

    path = results / "6_final.sdc"
    sdc = read(path).replace("\\\n", " ")
    clocks = {}
    clock_ports = set()
    for name, value, rest in CREATE_CLOCK.findall(sdc):
        clocks[name] = figure(value, path)
        clock_ports.update(port_names(rest))
    if clocks.get("core_clk") != period or clocks.get("io_clk") != period:
        raise ReportError(f"{path}: clocks {clocks}, not both at {period}")
    exception = EXCEPTION.search(sdc)
    if exception:
        raise ReportError(f"{path}: {exception.group(1)} in the final constraints")

    # both bounds, both edges, on a clock, for every port
    given = {}
    for direction, text in PORT_DELAY.findall(sdc):
        words = text.split()
        if "-clock" not in words:
            raise ReportError(f"{path}: a port delay on no clock")
        bounds = [bound for bound in ("min", "max") if f"-{bound}" in words] or ["min", "max"]
        edges = [edge for edge in ("rise", "fall") if f"-{edge}" in words] or ["rise", "fall"]
        for port in port_names(text):
            given.setdefault((direction, port), set()).update(
                (bound, edge) for bound in bounds for edge in edges
            )
    missing = []
    for direction, port in netlist_ports(results / "6_final.v", unit):
        if port in clock_ports:
            continue
        for side in ("input", "output") if direction == "inout" else (direction,):
            if len(given.get((side, port), ())) < 4:
                missing.append(f"{port} ({side})")
    if missing:
        raise ReportError(
            f"{path}: no min or no max delay on {', '.join(missing[:3])}"
            + (f" and {len(missing) - 3} more" if len(missing) > 3 else "")
        )
    return period


def figure(text, path):
    try:
        return float(text)
    except ValueError:
        raise ReportError(f"{path}: cannot parse '{text}'") from None


def port_names(text):
    names = []
    for braced, bare in GET_PORTS.findall(text):
        names += (braced or bare).split()
    return names


def netlist_ports(path, unit):
    """Direction and bit name of every port of the unit's module."""
    ports = []
    inside = False
    for line_number, line in enumerate(lines(path), 1):
        if not inside:
            inside = line.startswith((f"module {unit} ", f"module {unit}("))
            continue
        if line.startswith("endmodule"):
            break
        if not PORT_WORD.match(line):
            continue
        match = PORT_DECLARATION.match(line)
        if not match:
            raise ReportError(f"{path}:{line_number}: cannot parse '{line.strip()}'")
        direction, high, low, name = match.groups()
        if high is None:
            ports.append((direction, name))
        else:
            step = 1 if int(high) >= int(low) else -1
            for bit in range(int(low), int(high) + step, step):
                ports.append((direction, f"{name}[{bit}]"))
    if not ports:
        raise ReportError(f"{path}: no ports of module {unit}")
    return ports


def spef_nets(path):
    """Nets of the extracted parasitics that reach two or more pins."""
    nets = 0
    pins = None
    for line in lines(path):
        if line.startswith("*D_NET"):
            nets += pins is not None and pins > 1
            pins = 0
        elif pins is not None and line.startswith(("*I ", "*P ")):
            pins += 1
    return nets + (pins is not None and pins > 1)


def final_drc(report, count):
    """Rule and layer of each item of the check, as many as the check counted."""
    items = []
    for line_number, line in enumerate(read(report).splitlines(), 1):
        if not line.strip():
            continue
        item = DRC_ITEM.match(line)
        layer = DRC_LAYER.match(line)
        if item:
            items.append([item.group(1), None])
        elif layer and items and items[-1][1] is None:
            items[-1][1] = layer.group(1)
        elif not (DRC_DETAIL.match(line) and items):
            raise ReportError(f"{report}:{line_number}: cannot parse '{line.strip()}'")
    if any(layer is None for _, layer in items):
        raise ReportError(f"{report}: an item without its layer")
    if len(items) != count:
        raise ReportError(f"{report}: {len(items)} items, the check counted {count}")
    return [f"{rule} {layer}" for rule, layer in items]


def misses(row):
    found = [name for name in row if name.endswith(("setup", "hold")) and row[name] < 0]
    found += [name for name in ("drc", "antennas", "unrouted") if row[name] > 0]
    if row["final drc"]:
        found.append("final drc")
    return found


def main(argv):
    if len(argv) < 3:
        print(__doc__, file=sys.stderr)
        return 2
    pnr_dir, units = argv[1], argv[2:]
    slacks = [f"{corner} {check}" for corner in CORNERS for check in ("setup", "hold")]
    header = ["unit", "cells", "area um2", "util %"] + [f"{s} ps" for s in slacks]
    header += ["drc", "final drc", "unrouted", "result"]
    line = "{:<16} " + " ".join(f"{{:>{max(len(name), 8)}}}" for name in header[1:])
    clock_header = ["unit", "border clock ps"]
    clock_header += [f"{corner} tree ps" for corner in CORNERS]
    clock_header += ["hold buffers", "at inputs", "at outputs"]
    clock_line = "{:<16} " + " ".join(f"{{:>{len(name)}}}" for name in clock_header[1:])
    print(line.format(*header))

    failed = 0
    rows = {}
    for unit in units:
        try:
            row = unit_row(pnr_dir, unit)
        except ReportError as error:
            print(f"{unit:<16} error: {error}")
            failed += 1
            continue
        rows[unit] = row
        missed = misses(row)
        failed += bool(missed)
        fields = [f"{row['cells']:.0f}", f"{row['area']:.1f}", f"{row['util']:.1f}"]
        fields += [f"{row[name]:.2f}" for name in slacks]
        fields += [f"{row['drc']:.0f}", f"{len(row['final drc'])}", f"{row['unrouted']:.0f}"]
        fields.append("missed " + ", ".join(missed) if missed else "met")
        print(line.format(unit, *fields))

    # border figure, own tree and the hold buffers that ports need
    print()
    print(clock_line.format(*clock_header))
    for unit, row in rows.items():
        fields = [f"{row['border clock']:.0f}"]
        fields += [
            f"{row[f'{corner} tree min']:.0f}-{row[f'{corner} tree max']:.0f}" for corner in CORNERS
        ]
        fields += [f"{row[name]:.0f}" for name in ("hold buffers", "at inputs", "at outputs")]
        print(clock_line.format(unit, *fields))

    # items of the final check by rule
    for unit, row in rows.items():
        for rule in sorted(set(row["final drc"])):
            print(f"{unit}: {row['final drc'].count(rule)} x {rule}")

    print(f"pnr: {len(units)} units, {failed} failed or missed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
