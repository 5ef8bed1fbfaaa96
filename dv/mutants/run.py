#!/usr/bin/env python3
"""Apply each row of mutants.csv to a copy of the RTL and run its test against it.

Only a failed test or a failed assertion kills a mutant. A build error, a crash
without results or the wall-clock limit does not.
"""

import argparse
import configparser
import csv
import io
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ET
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent
REPO = HERE.parent.parent
BLOCKS = {
    "nc": {"prefix": "", "filelist": "nc_top.f"},
    "eq": {"prefix": "eq_", "filelist": "nc_eq_top.f"},
    "cd": {"prefix": "cd_", "filelist": "nc_cd_top.f"},
}
RUNNER = REPO / "tools" / "cocotb_run.py"
LANES_DEFINE = "NC_LANES=8"
MAX_WAIVERS = 2
EQY_JOBS = 4
EQY_TIMEOUT = 600
FAILED_TEST = re.compile(r"cocotb\.regression\s+(?:\w+\.)?(\w+) failed\b")

# process groups of the runs in flight, ended with this script
RUNNING = set()


def stop_runs(number, frame):
    for group in list(RUNNING):
        try:
            os.killpg(group, signal.SIGTERM)
        except ProcessLookupError:
            pass
    os._exit(128 + number)


def read_csv(path):
    if not path.exists():
        return []
    body = [line for line in path.read_text().splitlines() if not line.startswith("#")]
    return list(csv.DictReader(io.StringIO("\n".join(body) + "\n")))


def test_run(spec):
    """Settings of a test given as <folder>:<module>, taken from the folder's runs.ini
    section of that module at 8 lanes, or the folder's usual settings at 8 lanes."""
    folder, module = spec.split(":")
    test_dir = REPO / "dv" / "tests" / folder
    parser = configparser.ConfigParser(interpolation=None)
    parser.read(test_dir / "runs.ini")
    chosen = None
    for name in parser.sections():
        section = parser[name]
        if section.get("module", name) != module:
            continue
        if chosen is None or LANES_DEFINE in section.get("defines", ""):
            chosen = section
    if chosen is None:
        if not (test_dir / f"{module}.py").exists():
            raise SystemExit(f"test {spec}: {test_dir / module}.py does not exist")
        others = [parser[n] for n in parser.sections()]
        if not others:
            raise SystemExit(f"test {spec}: no runs.ini in {test_dir}")
        chosen = dict(others[0])
        chosen.pop("random_init", None)
        chosen.pop("seed", None)
    defines = [d for d in shlex.split(chosen.get("defines", "")) if not d.startswith("NC_LANES=")]
    return {
        "module": module,
        "test_dir": test_dir,
        "toplevel": chosen["toplevel"],
        "filelists": shlex.split(chosen.get("filelists", "")),
        "sources": shlex.split(chosen.get("sources", "")),
        "defines": defines + [LANES_DEFINE],
        "parameters": shlex.split(chosen.get("parameters", "")),
        "plusargs": shlex.split(chosen.get("plusargs", "")),
        "env": shlex.split(chosen.get("env", "")),
        "seed": chosen.get("seed", "1"),
        "random_init": chosen.get("random_init", ""),
        "sim": chosen.get("sim", ""),
    }


def copy_filelist(source, rtl_copy, out):
    """Rewrite a file list so that every rtl/ entry names the copy."""
    lines = []
    for line in (REPO / source).read_text().splitlines():
        word = line.split("//")[0].strip()
        if word.startswith("rtl/"):
            lines.append(str(rtl_copy / word[len("rtl/"):]))
        elif word and not word.startswith(("-", "+")):
            lines.append(str((REPO / word).resolve()))
        else:
            lines.append(line)
    out.write_text("\n".join(lines) + "\n")


def apply(row, rtl_copy):
    """Write the fault into the copy. Returns a note, or None when the line is gone."""
    path = rtl_copy / Path(row["file"]).name
    if not path.exists():
        return None
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    # a line realigned by the formatter is the same line
    old = " ".join(row["old"].split())
    if not (number <= len(lines) and " ".join(lines[number - 1].split()) == old):
        matches = [i + 1 for i, line in enumerate(lines) if " ".join(line.split()) == old]
        if len(matches) != 1:
            return None
        number = matches[0]
    line = lines[number - 1]
    indent = line[: len(line) - len(line.lstrip())]
    lines[number - 1] = indent + row["new"].strip() + "\n"
    path.write_text("".join(lines))
    return f"line {number}"


def simulate(run, rtl_copy, work, timeout):
    """Run one test module with the cocotb runner of tools/ on the RTL in rtl_copy."""
    work.mkdir(parents=True, exist_ok=True)
    command = [sys.executable, str(RUNNER), "--module", run["module"], "--toplevel", run["toplevel"],
               "--test-dir", str(run["test_dir"]), "--build", str(work / "sim"),
               "--seed", str(run["seed"]), "--timeout", str(timeout)]
    for index, filelist in enumerate(run["filelists"]):
        copy = work / f"files{index}.f"
        copy_filelist(filelist, rtl_copy, copy)
        command += ["-f", str(copy)]
    # sources under rtl/ are taken from the copy, like the file lists
    for source in run["sources"]:
        if source.startswith("rtl/"):
            path = rtl_copy / source[len("rtl/"):]
        else:
            path = REPO / source if (REPO / source).exists() else run["test_dir"] / source
        command += ["--source", str(path.resolve())]
    command += [f"-D{d}" for d in run["defines"]]
    command += [f"-G{p}" for p in run["parameters"]]
    command += [f"--plusarg={p}" for p in run["plusargs"]]
    if run["random_init"]:
        command += ["--random-init", run["random_init"]]
    if run["sim"]:
        command += ["--sim", run["sim"]]
    env = dict(os.environ)
    for item in run["env"]:
        key, _, value = item.partition("=")
        env[key] = value
    # The run stops at the first failed test, because one is enough to kill a mutant.
    log = work / "sim" / "sim.log"
    runner_log = work / "runner.log"
    first_failure = None
    position = 0
    tail = b""
    start = time.monotonic()
    with open(runner_log, "w") as handle:
        process = subprocess.Popen(command, cwd=REPO, env=env, stdout=handle, stderr=subprocess.STDOUT,
                                   text=True, start_new_session=True)
        RUNNING.add(process.pid)
        while process.poll() is None:
            time.sleep(0.5)
            if first_failure is not None or not log.exists():
                continue
            with open(log, "rb") as sim_log:
                sim_log.seek(position)
                chunk = sim_log.read()
            position += len(chunk)
            match = FAILED_TEST.search((tail + chunk).decode(errors="replace"))
            tail = (tail + chunk)[-300:]
            if match:
                first_failure = match.group(1)
                os.killpg(process.pid, signal.SIGTERM)
        process.wait()
        RUNNING.discard(process.pid)
    elapsed = time.monotonic() - start
    if first_failure is not None:
        return ("killed", f"{first_failure} (stopped there)"), elapsed
    return judge(runner_log.read_text(errors="replace"), work / "sim"), elapsed


def judge(output, sim_dir):
    """killed, survived, timeout or error, with the failing tests or the reason."""
    if "timed out after" in output:
        return "timeout", "wall-clock limit"
    results = sim_dir / "results.xml"
    if not results.exists():
        return "error", "no results file (build error or crash), see sim.log"
    failed = []
    for case in ET.parse(results).getroot().iter("testcase"):
        if case.find("failure") is not None or case.find("error") is not None:
            failed.append(case.get("name"))
    if failed:
        return "killed", " ".join(failed)
    match = re.search(r"simulator exited with (\d+)", output)
    if match:
        log = (sim_dir / "sim.log").read_text(errors="replace") if (sim_dir / "sim.log").exists() else ""
        fired = re.findall(r"(?i)(?:assert\w*|error)[^\n]*", log)
        return "killed", f"simulator exit {match.group(1)}: " + (fired[0][:100] if fired else "")
    return "survived", ""


def prove_equivalent(row, top, work, pristine, filelist):
    """Run eqy on the unchanged and the mutated copy of one module hierarchy."""
    eqy_dir = work / "eqy"
    eqy_dir.mkdir(parents=True, exist_ok=True)

    def sources(root):
        words = [w for w in (REPO / "rtl" / filelist).read_text().split() if w.endswith(".sv")]
        return " ".join(str(root / Path(w).name) for w in words)

    options = f"--ignore-assertions -D SYNTHESIS -D {LANES_DEFINE}"
    config = eqy_dir / f"{row['id']}.eqy"
    # One partition per unit. The register block splits into some 1,600 partitions
    # otherwise, and starting a solver for each took three times as long as one proof.
    config.write_text(
        f"[gold]\nread_slang {options} {sources(pristine)} --top {top}\n"
        f"prep -top {top}\nmemory_map\nopt_clean\n\n"
        f"[gate]\nread_slang {options} {sources(work / 'rtl')} --top {top}\n"
        f"prep -top {top}\nmemory_map\nopt_clean\n\n"
        "[partition *]\nmerge *\n\n"
        "[strategy sat]\nuse sat\ndepth 5\n"
    )
    start = time.monotonic()
    # a proof that runs out of time counts as not proved, and its solvers are ended with it
    process = subprocess.Popen(["eqy", "-j", str(EQY_JOBS), "-f", "-d", str(eqy_dir / "run"), config.name],
                               cwd=eqy_dir, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               start_new_session=True)
    RUNNING.add(process.pid)
    try:
        stdout, _ = process.communicate(timeout=EQY_TIMEOUT)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGTERM)
        stdout, _ = process.communicate()
        (eqy_dir / "eqy.log").write_text(stdout + f"\nstopped after {EQY_TIMEOUT} s\n")
        return False, time.monotonic() - start
    finally:
        RUNNING.discard(process.pid)
    (eqy_dir / "eqy.log").write_text(stdout)
    proved = process.returncode == 0 and "Successfully proved designs equivalent" in stdout
    return proved, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=float, default=600, help="wall-clock seconds per run")
    parser.add_argument("--only", nargs="*", default=[], help="mutant ids")
    parser.add_argument("--block", choices=sorted(BLOCKS), default="nc", help="table to run")
    args = parser.parse_args()
    block = BLOCKS[args.block]
    table = HERE / f"{block['prefix']}mutants.csv"
    waiver_file = HERE / f"{block['prefix']}waivers.csv"
    equivalent_file = HERE / f"{block['prefix']}equivalent.csv"
    for number in (signal.SIGINT, signal.SIGTERM):
        signal.signal(number, stop_runs)

    build = Path(args.build).resolve()
    if build.exists():
        shutil.rmtree(build)
    build.mkdir(parents=True)
    rows = [r for r in read_csv(table) if not args.only or r["id"] in args.only]
    if not rows:
        print("mutants: the table has no rows")
        return 1
    waivers = {w["id"]: w["reason"] for w in read_csv(waiver_file)}
    equivalent = {e["id"]: e["top"] for e in read_csv(equivalent_file)}
    if len(waivers) > MAX_WAIVERS:
        print(f"mutants: {len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
        return 1

    pristine = build / "rtl"
    shutil.copytree(REPO / "rtl", pristine)
    runs = {spec: test_run(spec) for spec in sorted({r["test"] for r in rows})}

    def baseline(spec):
        return simulate(runs[spec], pristine, build / "baseline" / spec.replace("/", "_").replace(":", "_"),
                        args.timeout)

    def mutant(row):
        work = build / row["id"]
        rtl_copy = work / "rtl"
        shutil.copytree(REPO / "rtl", rtl_copy)
        if apply(row, rtl_copy) is None:
            return ("gone", "line not found in the RTL"), 0.0
        (state, detail), seconds = simulate(runs[row["test"]], rtl_copy, work, args.timeout)
        if state == "survived" and row["id"] in equivalent:
            proved, extra = prove_equivalent(row, equivalent[row["id"]], work, pristine,
                                             block["filelist"])
            seconds += extra
            state, detail = ("equivalent", f"eqy on {equivalent[row['id']]}") if proved else (
                "survived", f"eqy did not prove {equivalent[row['id']]} equal, see {work}/eqy")
        return (state, detail), seconds

    # the slow top-level tests start first, unchanged RTL and mutants together
    def weight(spec):
        return 0 if spec.startswith("top:test_commit") else 1 if "top:" in spec else 2

    start = time.monotonic()
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        jobs = [("base", spec) for spec in runs] + [("mutant", row) for row in rows]
        jobs.sort(key=lambda job: weight(job[1] if job[0] == "base" else job[1]["test"]))
        futures = {id(job): pool.submit(baseline if job[0] == "base" else mutant, job[1])
                   for job in jobs}
        base = {spec: futures[id(job)].result() for job in jobs if job[0] == "base"
                for spec in [job[1]]}
        by_id = {job[1]["id"]: futures[id(job)].result() for job in jobs if job[0] == "mutant"}
        results = [by_id[row["id"]] for row in rows]
    elapsed = time.monotonic() - start

    failures = 0
    print(f"{'test':<30} {'unchanged RTL':<14} {'seconds':>7}")
    for spec, ((state, detail), seconds) in base.items():
        verdict = "pass" if state == "survived" else f"FAIL ({state})"
        print(f"{spec:<30} {verdict:<14} {seconds:7.1f}")
        if state != "survived":
            failures += 1
            print(f"  {detail}")

    report = build / "results.csv"
    with open(report, "w", newline="") as handle:
        writer = csv.writer(handle)
        writer.writerow(["id", "unit", "class", "operator", "test", "result", "detail", "seconds"])
        print(f"\n{'id':<4} {'unit':<10} {'class':<8} {'operator':<20} {'test':<26} {'result':<9} {'s':>6}")
        counts = {}
        for row, ((state, detail), seconds) in zip(rows, results):
            if state == "survived" and row["id"] in waivers:
                state = "waived"
            counts[state] = counts.get(state, 0) + 1
            writer.writerow([row["id"], row["unit"], row["class"], row["operator"], row["test"],
                             state, detail, f"{seconds:.1f}"])
            print(f"{row['id']:<4} {row['unit']:<10} {row['class']:<8} {row['operator']:<20} "
                  f"{row['test']:<26} {state:<9} {seconds:6.1f}")
            if state not in ("killed", "waived", "equivalent"):
                failures += 1
                print(f"  {row['file']}:{row['line']}: {row['new']}")
                if detail:
                    print(f"  {detail}")
    summary = ", ".join(f"{n} {s}" for s, n in sorted(counts.items()))
    print(f"\nmutants: {summary} of {len(rows)} in {elapsed:.0f} s (results in {report})")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
