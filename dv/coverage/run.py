#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the RTL from replays of the recorded cocotb runs."""

import argparse
import configparser
import csv
import re
import shlex
import subprocess
import sys
import time
from collections import defaultdict
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent
REPO = HERE.parent.parent
RUNNER = REPO / "tools" / "cocotb_run.py"
# Each block is measured on its own files, exclusions and cover points. Its cover points are
# those of its section of the test plan, and Neath-CPR's are those ahead of every such section.
# The compensator has no section yet, so it is measured on lines and branches alone.
BLOCKS = {
    "nc": {"filelist": "nc_top.f", "exclusions": "exclusions.csv", "files": "", "plan": "",
           "cover_source": "nc_cover.sv", "cover_toplevel": "nc_top", "waivers": "cover_waivers.csv"},
    "eq": {"filelist": "nc_eq_top.f", "exclusions": "eq_exclusions.csv", "files": "rtl/nc_eq_",
           "cover_source": "nc_eq_cover.sv", "cover_toplevel": "nc_eq_top",
           "waivers": "eq_cover_waivers.csv", "plan": "2x2 MIMO equalizer"},
    "cd": {"filelist": "nc_cd_top.f", "exclusions": "cd_exclusions.csv", "files": "rtl/nc_cd_",
           "cover_source": None, "cover_toplevel": "nc_cd_top", "waivers": None, "plan": None},
}
TEST_PLAN = REPO / "doc" / "testplan.rst"
GOAL = 90.0
LANES_DEFINE = "NC_LANES=8"


def collect_runs(folders):
    """Sections recorded at the build's lane count, and full-size ones whose test has none there."""
    runs = []
    for folder in folders:
        ini = Path(folder) / "runs.ini"
        parser = configparser.ConfigParser(interpolation=None)
        if not parser.read(ini):
            runs.append((folder, None, f"{ini} is missing"))
            continue
        sections = [(name, parser[name], LANES_DEFINE in shlex.split(parser[name].get("defines", "")))
                    for name in parser.sections()]
        small = {section.get("module", name) for name, section, at_lanes in sections if at_lanes}
        for name, section, at_lanes in sections:
            module = section.get("module", name)
            lanes = [item for item in shlex.split(section.get("env", "")) if "_LANES=" in item]
            if section.get("sim") == "event" or section.get("random_init"):
                print(f"SKIP {Path(folder).name}/{name}: event-driven, so nothing is recorded")
            elif at_lanes:
                runs.append((folder, name, dict(section)))
            elif module in small or lanes:
                why = f"its test also runs at {LANES_DEFINE}" if module in small else f"it sets {lanes[0]}"
                print(f"SKIP {Path(folder).name}/{name}: full size, {why}")
            else:
                runs.append((folder, name, dict(section, record="yes")))

    # Runs of one toplevel are built with the sources of them all, so that the bound
    # checkers of a few runs cost no build of their own.
    shared = defaultdict(dict)
    for folder, name, section in runs:
        for source in shlex.split(section.get("sources", "")) if name else []:
            path = REPO / source if (REPO / source).exists() else Path(folder) / source
            shared[section["toplevel"]][str(path)] = True
    if COVER_SOURCE:
        shared[COVER_TOPLEVEL][str(COVER_SOURCE)] = True
    for section in (job[2] for job in runs if job[1]):
        section["extra"] = [f"--source={source}" for source in shared[section["toplevel"]]]
    return runs


def run_one(job, build, args, build_jobs):
    """Replay one recorded run in the coverage build, with the cover points and checkers bound."""
    folder, name, section = job
    label = f"{Path(folder).name}/{name}"
    if name is None:
        return label, False, section, 0.0, None
    work = build / "runs" / Path(folder).name
    (work / name / "coverage.dat").unlink(missing_ok=True)
    runner = [sys.executable, str(RUNNER), "--ini", str(Path(folder) / "runs.ini"), "--only", name]
    records, commands = Path(args.records, Path(folder).name).resolve(), []
    if "record" in section:
        runner += ["-D", LANES_DEFINE]
        records = build / "records" / Path(folder).name
        commands.append(runner + ["--build", str(records), "--models", f"{args.records}/models"])
    commands.append(runner + ["--coverage", "--records", str(records), "--build", str(work),
                              "--build-jobs", str(build_jobs)] + section["extra"])
    start = time.monotonic()
    try:
        for command in commands:
            process = subprocess.run(command, cwd=REPO, capture_output=True, text=True,
                                     timeout=args.timeout)
            if process.returncode:
                break
        output = process.stdout + process.stderr
        passed = process.returncode == 0
    except subprocess.TimeoutExpired:
        output, passed = f"timed out after {args.timeout} s", False
    elapsed = time.monotonic() - start
    data = work / name / "coverage.dat"
    details = [line.strip() for line in output.splitlines() if line.startswith("  ") and not passed]
    note = "; ".join(details) or (output.strip().splitlines() or [""])[-1]
    return label, passed, note, elapsed, data if data.exists() else None


def coverage_entries(path):
    """(fields, count) of each point of one Verilator coverage file."""
    for line in Path(path).read_text(errors="replace").splitlines():
        if line.startswith("C '"):
            key, count = line[3:].rsplit("' ", 1)
            yield dict(item.partition("\x02")[::2] for item in key.split("\x01")[1:]), int(count)


def read_points(path):
    """(file, line, column, type, kind, span) -> count from one Verilator coverage file."""
    points = {}
    for fields, count in coverage_entries(path):
        ident = (fields.get("f", ""), int(fields.get("l", 0)), fields.get("n", ""),
                 fields.get("t", ""), fields.get("o", ""), fields.get("S", ""))
        points[ident] = points.get(ident, 0) + count
    return points


def span_lines(span, line):
    lines = set()
    for part in filter(None, span.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines or {line}


def read_exclusions():
    """file -> list of (first, last, kind, reason), from exclusions.csv."""
    table = defaultdict(list)
    if not EXCLUSIONS.exists():
        return table
    rows = [r for r in EXCLUSIONS.read_text().splitlines() if r and not r.startswith("#")]
    for row in csv.DictReader(rows):
        if not row["reason"].strip():
            raise SystemExit(f"{EXCLUSIONS}: exclusion of {row['file']}:{row['lines']} has no reason")
        first, _, last = row["lines"].partition("-")
        table[row["file"]].append((int(first), int(last or first), row["kind"], row["reason"]))
    return table


ASSERTION_REASON = ("concurrent assertion, whose failure action Verilator counts as a line "
                    "that a passing run never reaches")


def assertion_lines(name):
    """Lines of property declarations and concurrent assertion statements in one file."""
    lines, inside = set(), False
    for number, text in enumerate((REPO / name).read_text().splitlines(), start=1):
        code = text.split("//")[0].strip()
        if re.match(r"(\w+\s*:\s*)?(property\b|assert\s+property|assume\s+property|cover\s+property)",
                    code):
            inside = True
        if inside:
            lines.add(number)
            if code.startswith("endproperty") or (
                    code.endswith(";") and not code.startswith("property")
                    and not re.match(r"(\w+\s*:\s*)?(assert|assume|cover)\s+property", code)):
                inside = False
            elif code.startswith("else") and code.endswith(";"):
                inside = False
    return lines


def has_logic(name):
    text = (REPO / name).read_text()
    return re.search(r"^\s*(always\w*|assign)\b", text, re.M) is not None


def excluded(rules, line, kind, comment=""):
    """A rule's kind is line, branch, branch:<if, else or case item> or all."""
    return any(first <= line <= last and rule_kind in (kind, "all", f"{kind}:{comment}")
               for first, last, rule_kind, _ in rules)


def module_files():
    files = []
    for word in FILELIST.read_text().split():
        path = REPO / word
        if not word.startswith(FILE_PREFIX):
            continue
        if path.suffix == ".sv" and re.search(r"^\s*module\s", path.read_text(), re.M):
            files.append(str(path.relative_to(REPO)))
    return files


def report(points, build):
    exclusions = read_exclusions()
    for name in module_files():
        for number in sorted(assertion_lines(name)):
            exclusions[name].append((number, number, "all", ASSERTION_REASON))
    rtl_files = set(module_files())
    lines_hit = defaultdict(lambda: defaultdict(bool))
    branches = defaultdict(dict)
    for (path, line, column, kind, comment, span), count in points.items():
        try:
            name = str(Path(path).resolve().relative_to(REPO))
        except ValueError:
            continue
        if name not in rtl_files:
            continue
        if kind == "line":
            for number in span_lines(span, line):
                if not excluded(exclusions.get(name, []), number, "line"):
                    lines_hit[name][number] |= count > 0
        elif kind == "branch":
            if not excluded(exclusions.get(name, []), line, "branch", comment):
                ident = (line, column, comment)
                branches[name][ident] = branches[name].get(ident, False) or count > 0

    failures = []
    rows = []
    for name in module_files():
        lines = lines_hit.get(name, {})
        branch = branches.get(name, {})
        if not lines and not branch:
            if has_logic(name):
                failures.append(f"{name}: no coverage points, the file was not instrumented")
                rows.append((name, 0, 0, 0, 0, "NOT INSTRUMENTED"))
            else:
                rows.append((name, 0, 100.0, 0, 100.0, "no logic"))
            continue
        line_pct = 100.0 * sum(lines.values()) / len(lines) if lines else 100.0
        branch_pct = 100.0 * sum(branch.values()) / len(branch) if branch else 100.0
        verdict = "ok" if line_pct >= GOAL and branch_pct >= GOAL else "MISS"
        if verdict != "ok":
            failures.append(f"{name}: line {line_pct:.1f}%, branch {branch_pct:.1f}%")
        rows.append((name, len(lines), line_pct, len(branch), branch_pct, verdict))

        missed = sorted(n for n, hit in lines.items() if not hit)
        missed_branches = sorted(f"{l}:{c}" for (l, _, c), hit in branch.items() if not hit)
        if missed or missed_branches:
            with open(build / "missed.txt", "a") as handle:
                handle.write(f"{name}\n  lines: {compress(missed)}\n  branches: {' '.join(missed_branches)}\n")

    with open(build / "summary.csv", "w", newline="") as handle:
        writer = csv.writer(handle)
        writer.writerow(["file", "lines", "line_pct", "branches", "branch_pct", "verdict"])
        for row in rows:
            writer.writerow([row[0], row[1], f"{row[2]:.1f}", row[3], f"{row[4]:.1f}", row[5]])

    print(f"\n{'file':<28} {'lines':>5} {'line %':>7} {'branches':>8} {'branch %':>8}  verdict")
    for name, count, line_pct, branch_count, branch_pct, verdict in rows:
        print(f"{name:<28} {count:5d} {line_pct:7.1f} {branch_count:8d} {branch_pct:8.1f}  {verdict}")
    total_lines = sum(len(v) for v in lines_hit.values())
    total_hit = sum(sum(v.values()) for v in lines_hit.values())
    total_branches = sum(len(v) for v in branches.values())
    total_branch_hit = sum(sum(v.values()) for v in branches.values())
    if total_lines and total_branches:
        print(f"{'all files':<28} {total_lines:5d} {100.0 * total_hit / total_lines:7.1f} "
              f"{total_branches:8d} {100.0 * total_branch_hit / total_branches:8.1f}")
    for name, rules in sorted(exclusions.items()):
        asserted = sorted(first for first, _, _, reason in rules if reason == ASSERTION_REASON)
        if asserted:
            print(f"excluded {name} lines {compress(asserted)}: {ASSERTION_REASON}")
        for first, last, kind, reason in rules:
            if reason != ASSERTION_REASON:
                print(f"excluded {name}:{first}-{last} ({kind}): {reason}")
    return failures


def read_cover_points(path):
    """Cover point name -> count, for the cover properties and covergroup bins of the bind file."""
    points = {}
    for fields, count in coverage_entries(path):
        if fields.get("t") not in ("user", "covergroup"):
            continue
        if Path(fields.get("f", "")).resolve() != COVER_SOURCE:
            continue
        name = fields["o"] if fields["t"] == "user" else fields["h"]
        points[name] = points.get(name, 0) + count
    return points


def plan_references():
    """Cover point references and test names of the test plan, in the order they appear."""
    text = TEST_PLAN.read_text()
    starts = [text.find(f"\n{block['plan']}\n") for block in BLOCKS.values() if block["plan"]]
    start = text.find(f"\n{PLAN_TITLE}\n") if PLAN_TITLE else 0
    text = text[start:min([s for s in starts if s > start] + [len(text)])] if start >= 0 else ""
    covers = list(dict.fromkeys(re.findall(r"``(c_\w+|cg_\w+(?:\.\w+)*)``", text)))
    tests = list(dict.fromkeys(re.findall(r"``(test_\w+\.test_\w+)``", text)))
    return covers, tests


def missing_tests(tests):
    """Plan entries module.function whose test function does not exist under dv/."""
    missing = []
    for test in tests:
        module, function = test.split(".")
        files = list((REPO / "dv").rglob(f"{module}.py"))
        pattern = re.compile(rf"^(async\s+)?def\s+{function}\s*\(", re.M)
        if not any(pattern.search(f.read_text()) for f in files):
            missing.append(test)
    return missing


def read_cover_waivers():
    """Waived cover point -> reason, from cover_waivers.csv."""
    waivers = {}
    if not COVER_WAIVERS.exists():
        return waivers
    rows = [r for r in COVER_WAIVERS.read_text().splitlines() if r and not r.startswith("#")]
    for row in csv.DictReader(rows):
        if not row["reason"] or not row["reason"].strip():
            raise SystemExit(f"{COVER_WAIVERS}: waiver of {row['point']} has no reason")
        waivers[row["point"].strip()] = row["reason"].strip()
    return waivers


def report_covers(points, build):
    """Every cover point of the plan with its count, failing on a missed, missing or unplanned point."""
    failures = []
    if not TEST_PLAN.exists():
        return [f"{TEST_PLAN.relative_to(REPO)} is missing, so no cover point can be checked"]
    references, tests = plan_references()
    waivers = read_cover_waivers()
    for test in missing_tests(tests):
        failures.append(f"test plan names {test}, which no test module defines")

    def belongs(point, reference):
        return point == reference or point.startswith(reference + ".")

    rows = []
    listed = set()
    for reference in references:
        matched = sorted(p for p in points if belongs(p, reference))
        if not matched:
            rows.append((reference, None, "MISSING"))
            failures.append(f"cover point {reference} of the test plan is not in the coverage data")
        for point in matched:
            if point in listed:
                continue
            listed.add(point)
            count = points[point]
            if count:
                verdict = "hit" + (" (waiver no longer needed)" if point in waivers else "")
            elif point in waivers:
                verdict = f"waived: {waivers[point]}"
            else:
                verdict = "MISSED"
                failures.append(f"cover point {point} was never hit")
            rows.append((point, count, verdict))
    for point in sorted(points):
        if not any(belongs(point, r) for r in references):
            rows.append((point, points[point], "NOT IN PLAN"))
            failures.append(f"cover point {point} is not in the test plan")
    for point in sorted(waivers):
        if point not in points:
            failures.append(f"waiver of {point}, which is not in the coverage data")

    width = max([len(r[0]) for r in rows] + [11])
    print(f"\n{'cover point':<{width}} {'count':>8}  verdict")
    for point, count, verdict in rows:
        print(f"{point:<{width}} {'-' if count is None else count:>8}  {verdict}")
    hit = sum(1 for _, _, verdict in rows if verdict.startswith("hit"))
    waived = sum(1 for _, _, verdict in rows if verdict.startswith("waived"))
    print(f"cover points: {hit} hit, {waived} waived, {len(rows) - hit - waived} failed of {len(rows)}")
    with open(build / "cover_points.csv", "w", newline="") as handle:
        writer = csv.writer(handle)
        writer.writerow(["point", "count", "verdict"])
        for point, count, verdict in rows:
            writer.writerow([point, "" if count is None else count, verdict])
    return failures


def compress(numbers):
    out, start = [], None
    for index, number in enumerate(numbers):
        if start is None:
            start = number
        if index + 1 == len(numbers) or numbers[index + 1] != number + 1:
            out.append(f"{start}" if start == number else f"{start}-{number}")
            start = None
    return " ".join(out)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("folders", nargs="+", help="test folders, each with a runs.ini")
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--records", default="build/test", help="build folder of make test's runs")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=float, default=1800)
    parser.add_argument("--report-only", action="store_true", help="merge and report existing runs")
    parser.add_argument("--block", choices=sorted(BLOCKS), default="nc", help="files to measure")
    args = parser.parse_args()
    block = BLOCKS[args.block]
    global FILELIST, EXCLUSIONS, FILE_PREFIX, COVER_SOURCE, COVER_TOPLEVEL, COVER_WAIVERS, PLAN_TITLE
    FILELIST, FILE_PREFIX = REPO / "rtl" / block["filelist"], block["files"]
    EXCLUSIONS, COVER_SOURCE, COVER_WAIVERS = (HERE / block[k] if block[k] else None
                                               for k in ("exclusions", "cover_source", "waivers"))
    COVER_TOPLEVEL, PLAN_TITLE = block["cover_toplevel"], block["plan"]

    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    (build / "missed.txt").unlink(missing_ok=True)
    failures = []
    start = time.monotonic()
    if args.report_only:
        data = sorted(build.glob("runs/*/*/coverage.dat"))
    else:
        jobs = collect_runs(args.folders)
        with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            # the first run of each toplevel's model starts first, so that the models build at once
            models = {job[2]["toplevel"]: job for job in reversed(jobs) if job[1] is not None}
            jobs = list(models.values()) + [job for job in jobs if job not in models.values()]
            build_jobs = max(1, args.jobs // max(1, min(args.jobs, len(models))))
            results = list(pool.map(lambda job: run_one(job, build, args, build_jobs), jobs))
        data = []
        for label, passed, note, elapsed, path in results:
            print(f"{'PASS' if passed else 'FAIL'} {label} ({elapsed:.0f} s) {note}")
            if not passed:
                failures.append(f"{label}: {note}")
            if path:
                data.append(path)
    if not data:
        print("coverage: no coverage files were written")
        return 1

    merged = build / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, data)], check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(build / "merged.info"), str(merged)],
                   check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(build / "annotated"), str(merged)],
                   check=True, capture_output=True)
    failures += report(read_points(merged), build)
    if COVER_SOURCE:
        failures += report_covers(read_cover_points(merged), build)
    else:
        print("cover points: none, this block has no section of the test plan")

    print(f"\ncoverage: {len(data)} runs merged in {time.monotonic() - start:.0f} s, goal {GOAL:.0f}%")
    for failure in failures:
        print(f"  {failure}")
    print(f"coverage: {'FAILED' if failures else 'passed'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
