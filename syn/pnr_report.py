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


class ReportError(Exception):
    pass


def read(path):
    try:
        return path.read_text()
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
    row["drc"] = number(metrics(path), "detailedroute__route__drc_errors", path)
    drc_report = reports / "5_route_drc.rpt"
    if bool(read(drc_report).strip()) != (row["drc"] > 0):
        raise ReportError(f"{drc_report}: disagrees with {row['drc']} violations in {path}")
    return row


def misses(row):
    found = [name for name in row if name.endswith(("setup", "hold")) and row[name] < 0]
    found += [name for name in ("drc", "unrouted") if row[name] > 0]
    return found


def main(argv):
    if len(argv) < 3:
        print(__doc__, file=sys.stderr)
        return 2
    pnr_dir, units = argv[1], argv[2:]
    slacks = [f"{corner} {check}" for corner in CORNERS for check in ("setup", "hold")]
    header = ["unit", "cells", "area um2", "util %"] + [f"{s} ps" for s in slacks]
    header += ["drc", "unrouted", "result"]
    line = "{:<16} " + " ".join(f"{{:>{max(len(name), 8)}}}" for name in header[1:])
    print(line.format(*header))

    failed = 0
    for unit in units:
        try:
            row = unit_row(pnr_dir, unit)
        except ReportError as error:
            print(f"{unit:<16} error: {error}")
            failed += 1
            continue
        missed = misses(row)
        failed += bool(missed)
        fields = [f"{row['cells']:.0f}", f"{row['area']:.1f}", f"{row['util']:.1f}"]
        fields += [f"{row[name]:.2f}" for name in slacks]
        fields += [f"{row['drc']:.0f}", f"{row['unrouted']:.0f}"]
        fields.append("missed " + ", ".join(missed) if missed else "met")
        print(line.format(unit, *fields))

    print(f"pnr: {len(units)} units, {failed} failed or missed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
