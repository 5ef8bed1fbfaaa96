#!/usr/bin/env python3
"""Run cocotb test modules on Poppy or Verilator and judge their results file.

Poppy runs in two modes. The default, compiled, builds the design with
``poppy verilate`` behind cocotb's Verilator harness, which at 128 lanes runs
about twenty times faster than the event-driven mode with a VPI plug-in. The
event-driven mode stays available as event.
"""

import argparse
import ast
import configparser
import fcntl
import hashlib
import json
import os
import shlex
import shutil
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ET
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
DEFAULT_SEED = 1
DEFAULT_TIMEOUT = 1800


def read_filelist(path, sources, includes, defines, seen=None):
    # paths are relative to the repository root, else to the list's own folder
    path = Path(path)
    if not path.is_absolute():
        path = REPO / path
    seen = seen if seen is not None else set()
    if path in seen:
        return
    seen.add(path)

    def resolve(name):
        name = os.path.expandvars(name)
        candidate = Path(name)
        if candidate.is_absolute():
            return candidate
        for base in (REPO, path.parent):
            if (base / candidate).exists():
                return (base / candidate).resolve()
        return (REPO / candidate).resolve()

    words = []
    for line in path.read_text().splitlines():
        line = line.split("//")[0].split("#")[0].strip()
        words.extend(shlex.split(line))
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F"):
            read_filelist(resolve(words[index + 1]), sources, includes, defines, seen)
            index += 2
            continue
        if word.startswith("+incdir+"):
            includes.extend(str(resolve(d)) for d in word[8:].split("+") if d)
        elif word.startswith("-I"):
            includes.append(str(resolve(word[2:])))
        elif word.startswith("+define+"):
            for item in word[8:].split("+"):
                if item:
                    name, _, value = item.partition("=")
                    defines.setdefault(name, value if value else "1")
        elif word.startswith("-D"):
            name, _, value = word[2:].partition("=")
            defines.setdefault(name, value if value else "1")
        elif word.startswith("-") or word.startswith("+"):
            raise SystemExit(f"{path}: option {word} is not understood in a file list")
        else:
            source = str(resolve(word))
            if source not in sources:
                sources.append(source)
        index += 1


def expected_tests(module_file):
    # names of the functions decorated with cocotb.test, parametrized or not
    tree = ast.parse(Path(module_file).read_text())
    names = []
    for node in ast.walk(tree):
        if not isinstance(node, (ast.AsyncFunctionDef, ast.FunctionDef)):
            continue
        for decorator in node.decorator_list:
            target = decorator.func if isinstance(decorator, ast.Call) else decorator
            label = ast.unparse(target)
            if label in ("cocotb.test", "test"):
                names.append(node.name)
    return names


def judge(results_xml, module, expected, returncode, log):
    failures = []
    if returncode != 0:
        failures.append(f"simulator exited with {returncode}")
    if not results_xml.exists():
        failures.append(f"no results file {results_xml}")
        return 0, max(1, len(expected)), failures
    cases = ET.parse(results_xml).getroot().iter("testcase")
    passed = failed = 0
    seen = []
    for case in cases:
        name = case.get("name")
        seen.append(name)
        if case.find("failure") is not None or case.find("error") is not None:
            failed += 1
            failures.append(f"{module}.{name} failed")
        elif case.find("skipped") is not None:
            failed += 1
            failures.append(f"{module}.{name} was skipped")
        else:
            passed += 1
    for name in expected:
        if not any(s == name or s.startswith(name + "/") for s in seen):
            failed += 1
            failures.append(f"{module}.{name} did not run")
    if not seen and not expected:
        failed += 1
        failures.append(f"{module}: no tests found")
    if returncode != 0 and failed == 0:
        failed += 1
    return passed, failed, failures


def cocotb_env(run, build_dir, results_xml):
    import cocotb_tools.config
    import find_libpython

    env = dict(os.environ)
    python_path = [str(run["test_dir"]), str(REPO / "dv" / "model"), str(REPO / "dv" / "tests")]
    if env.get("PYTHONPATH"):
        python_path.append(env["PYTHONPATH"])
    env.update(
        {
            "PYTHONPATH": os.pathsep.join(python_path),
            "PYGPI_PYTHON_BIN": sys.executable,
            "GPI_USERS": ";".join(
                [find_libpython.find_libpython(), cocotb_tools.config.pygpi_entry_point()]
            ),
            "COCOTB_TEST_MODULES": run["module"],
            "COCOTB_TOPLEVEL": run["toplevel"],
            "TOPLEVEL_LANG": "verilog",
            "COCOTB_RANDOM_SEED": str(run["seed"]),
            "COCOTB_RESULTS_FILE": str(results_xml),
            "COCOTB_ANSI_OUTPUT": "0",
        }
    )
    env.update(run["env"])
    return env


def run_poppy(run, build_dir, results_xml, log):
    import cocotb_tools.config

    command = ["poppy", "sim", "--top", run["toplevel"], "--timescale", "1ns/1ps"]
    command += ["-vpi", str(cocotb_tools.config.lib_name_path("vpi", "icarus"))]
    command += ["--seed", str(run["seed"])]
    command += [f"+incdir+{d}" for d in run["includes"]]
    command += [f"+define+{k}={v}" for k, v in run["defines"].items()]
    command += [f"-G{k}={v}" for k, v in run["parameters"].items()]
    if run["random_init"]:
        command += [f"--two-state=random:{run['seed']}", "--two-state-module", run["random_init"]]
    command += run["sources"]
    command += [f"+{p}" for p in run["plusargs"]]
    with open(log, "w") as handle:
        handle.write(shlex.join(command) + "\n")
        handle.flush()
        process = subprocess.run(
            command,
            cwd=build_dir,
            env=cocotb_env(run, build_dir, results_xml),
            stdout=handle,
            stderr=subprocess.STDOUT,
            timeout=run["timeout"],
        )
    return process.returncode


# Verilator's hot C++ at -O1, which compiles in less time than its default -Os and runs
# as fast. -O0 compiles faster still but runs three times slower.
VERILATOR_OPT_FAST = "-O1"

BUILD_ARGS = ["--assert", "--timing", "-Wno-fatal", "-Wno-lint", "-Wno-style",
              "--x-assign", "unique", "--x-initial", "unique"]


def model_command(run, model_dir):
    # the same command as cocotb's own Verilator runner, with the build folder left to the caller
    import cocotb_tools.config

    libs = cocotb_tools.config.libs_dir
    harness = cocotb_tools.config.share_dir / "lib" / "verilator" / "verilator.cpp"
    tool = ["verilator"] if run["sim"] == "verilator" else ["poppy", "verilate"]
    command = tool + ["-cc", "--exe", "-Mdir", str(model_dir), "--top-module", run["toplevel"],
                      "--vpi", "--public-flat-rw", "--prefix", "Vtop", "-o", run["toplevel"],
                      "-LDFLAGS", f"-Wl,-rpath,{libs} -L{libs} -lcocotbvpi_verilator"]
    command += BUILD_ARGS
    if run["coverage"]:
        command += ["--coverage-line", "--coverage-user"]
    command += ["--timescale", "1ns/1ps"]
    command += [f"-D{k}={v}" for k, v in run["defines"].items()]
    command += [f"-I{d}" for d in run["includes"]]
    command += [f"-G{k}={v}" for k, v in run["parameters"].items()]
    return command + [str(harness)] + run["sources"]


TOOL_VERSIONS = {}


def tool_version(sim):
    if sim not in TOOL_VERSIONS:
        tool = "verilator" if sim == "verilator" else "poppy"
        try:
            process = subprocess.run([tool, "--version"], capture_output=True, text=True)
            TOOL_VERSIONS[sim] = process.stdout.strip()
        except FileNotFoundError:
            TOOL_VERSIONS[sim] = f"no {tool}"
    return TOOL_VERSIONS[sim]


def model_key(run):
    """Name and hash of a compiled model: the build commands, the tool and every input file."""
    digest = hashlib.sha256()
    digest.update(json.dumps(model_command(run, "MODEL")).encode())
    digest.update(tool_version(run["sim"]).encode())
    if run["sim"] == "verilator":
        digest.update(VERILATOR_OPT_FAST.encode())
    inputs = list(run["sources"])
    for folder in run["includes"]:
        inputs += sorted(str(f) for f in Path(folder).rglob("*") if f.is_file())
    for name in inputs:
        digest.update(name.encode())
        digest.update(Path(name).read_bytes() if Path(name).exists() else b"missing")
    return f"{run['toplevel']}-{digest.hexdigest()[:16]}"


def build_model(run, models, jobs, timeout):
    """Build the model of a run once, or reuse the one in the models folder.

    Other processes may share the folder (coverage starts one runner per run),
    so a build holds a lock on its model's name. Returns (folder, note, seconds, built).
    """
    key = run["model"]
    models.mkdir(parents=True, exist_ok=True)
    model_dir = models / key
    executable = model_dir / run["toplevel"]
    stamp = model_dir / "model.key"
    start = time.monotonic()
    with open(models / f"{key}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if stamp.exists() and stamp.read_text() == key and executable.exists():
            return model_dir, "", time.monotonic() - start, False
        shutil.rmtree(model_dir, ignore_errors=True)
        model_dir.mkdir(parents=True)
        log = model_dir / "build.log"

        # make of a make -j recipe would otherwise join its job server
        env = {k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
        make = ["make", "-j", str(jobs), "-C", str(model_dir), "-f", "Vtop.mk", "VM_TRACE=0"]
        if run["sim"] == "verilator":
            make.append(f"OPT_FAST={VERILATOR_OPT_FAST}")
        with open(log, "w") as handle:
            for command in (model_command(run, model_dir), make):
                handle.write(shlex.join(command) + "\n")
                handle.flush()
                try:
                    process = subprocess.run(command, cwd=model_dir, env=env, stdout=handle,
                                             stderr=subprocess.STDOUT, timeout=timeout)
                except subprocess.TimeoutExpired:
                    return model_dir, f"build timed out after {timeout:.0f} s, see {log}", (
                        time.monotonic() - start), True
                except FileNotFoundError as error:
                    return model_dir, f"build failed: {error}", time.monotonic() - start, True
                if process.returncode != 0:
                    return model_dir, f"build failed, see {log}", time.monotonic() - start, True
        if not executable.exists():
            return model_dir, f"build wrote no {executable.name}, see {log}", (
                time.monotonic() - start), True
        stamp.write_text(key)
    return model_dir, "", time.monotonic() - start, True


def run_model(run, model_dir, build_dir, results_xml, log):
    plusargs = [f"+{p}" for p in run["plusargs"]]
    plusargs += [f"+verilator+seed+{run['seed']}"]
    plusargs += ["+verilator+rand+reset+2" if run["random_init"] else "+verilator+rand+reset+0"]
    env = cocotb_env(run, build_dir, results_xml)
    env.setdefault("COCOTB_TRUST_INERTIAL_WRITES", "1")
    command = [str(model_dir / run["toplevel"])] + plusargs
    with open(log, "w") as handle:
        handle.write(shlex.join(command) + "\n")
        handle.flush()
        process = subprocess.run(
            command,
            cwd=build_dir,
            env=env,
            stdout=handle,
            stderr=subprocess.STDOUT,
            timeout=run["timeout"],
        )
    return process.returncode


def execute(run, build_dir, model=None):
    build_dir = Path(build_dir).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    results_xml = build_dir / "results.xml"
    if results_xml.exists():
        results_xml.unlink()
    log = build_dir / "sim.log"
    module_file = Path(run["test_dir"]) / (run["module"] + ".py")
    if not module_file.exists():
        return 0, 1, [f"{module_file} does not exist"], 0.0
    missing = [s for s in run["sources"] if not Path(s).exists()]
    if missing:
        return 0, 1, [f"missing source {s}" for s in missing], 0.0
    if run["sim"] != "event":
        (build_dir / "coverage.dat").unlink(missing_ok=True)
        model_dir, note, _, _ = model or (None, "no model was built", 0.0, False)
        if note:
            log.write_text(note + "\n")
            return 0, max(1, len(expected_tests(module_file))), [note], 0.0

    start = time.monotonic()
    try:
        if run["sim"] == "event":
            returncode = run_poppy(run, build_dir, results_xml, log)
        else:
            returncode = run_model(run, model_dir, build_dir, results_xml, log)
    except subprocess.TimeoutExpired:
        return 0, 1, [f"{run['name']} timed out after {run['timeout']} s"], time.monotonic() - start
    except FileNotFoundError as error:
        return 0, 1, [f"{run['name']}: {error}"], time.monotonic() - start
    elapsed = time.monotonic() - start
    passed, failed, failures = judge(
        results_xml, run["module"], expected_tests(module_file), returncode, log
    )
    return passed, failed, failures, elapsed


def make_run(name, test_dir, options):
    sources, includes, defines = [], [], {}
    for item in options.get("defines", []):
        key, _, value = item.partition("=")
        defines[key] = value if value else "1"
    for filelist in options.get("filelists", []):
        read_filelist(filelist, sources, includes, defines)
    for source in options.get("sources", []):
        path = Path(source)
        if not path.is_absolute():
            path = (REPO / path) if (REPO / path).exists() else (Path(test_dir) / path)
        if str(path.resolve()) not in sources:
            sources.append(str(path.resolve()))
    includes += [str((REPO / d).resolve()) for d in options.get("includes", [])]
    parameters = {}
    for item in options.get("parameters", []):
        key, _, value = item.partition("=")
        parameters[key] = value
    env = {}
    for item in options.get("env", []):
        key, _, value = item.partition("=")
        env[key] = value
    return {
        "name": name,
        "module": options["module"],
        "toplevel": options["toplevel"],
        "test_dir": Path(test_dir).resolve(),
        "sources": sources,
        "includes": includes,
        "defines": defines,
        "parameters": parameters,
        "plusargs": options.get("plusargs", []),
        "env": env,
        "seed": int(options.get("seed", DEFAULT_SEED)),
        "timeout": float(options.get("timeout", DEFAULT_TIMEOUT)),
        "random_init": options.get("random_init") or "",
        "coverage": bool(options.get("coverage", False)),
        "sim": options.get("sim", "compiled"),
    }


def runs_from_ini(ini, args):
    parser = configparser.ConfigParser(interpolation=None)
    if not parser.read(ini):
        raise SystemExit(f"cannot read {ini}")
    runs = []
    for section in parser.sections():
        if args.only and section not in args.only:
            continue
        entry = parser[section]

        def words(key):
            return shlex.split(entry.get(key, ""))

        options = {
            "module": entry.get("module", section),
            "toplevel": entry["toplevel"],
            "filelists": words("filelists"),
            "sources": words("sources"),
            "includes": words("includes"),
            "defines": words("defines") + args.define,
            "parameters": words("parameters"),
            "plusargs": words("plusargs"),
            "env": words("env"),
            "seed": args.seed if args.seed is not None else entry.get("seed", DEFAULT_SEED),
            "timeout": entry.get("timeout", DEFAULT_TIMEOUT),
            "random_init": entry.get("random_init", ""),
            "coverage": args.coverage,
            "sim": entry.get("sim", args.sim) if args.sim == "compiled" else args.sim,
        }
        runs.append(make_run(section, Path(ini).parent, options))
    return runs


def run_pytest(folder, build_dir):
    # model tests count one each, from pytest's own junit file
    build_dir = Path(build_dir).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    report = build_dir / "pytest.xml"
    report.unlink(missing_ok=True)
    env = dict(os.environ)
    env["PYTHONPATH"] = os.pathsep.join(
        [str(REPO / "dv" / "model")] + ([env["PYTHONPATH"]] if env.get("PYTHONPATH") else [])
    )
    start = time.monotonic()
    with open(build_dir / "pytest.log", "w") as handle:
        process = subprocess.run(
            [sys.executable, "-m", "pytest", "-p", "no:cacheprovider", "-q",
             f"--junitxml={report}", str(folder)],
            cwd=REPO, env=env, stdout=handle, stderr=subprocess.STDOUT,
        )
    elapsed = time.monotonic() - start
    failures = []
    passed = failed = 0
    if report.exists():
        for case in ET.parse(report).getroot().iter("testcase"):
            name = f"{case.get('classname')}.{case.get('name')}"
            if case.find("failure") is not None or case.find("error") is not None:
                failed += 1
                failures.append(f"{name} failed")
            elif case.find("skipped") is not None:
                failed += 1
                failures.append(f"{name} was skipped")
            else:
                passed += 1
    if process.returncode not in (0,) and failed == 0:
        failed += 1
        failures.append(f"pytest exited with {process.returncode}")
    if passed + failed == 0:
        failed += 1
        failures.append(f"no model tests found in {folder}")
    return passed, failed, failures, elapsed


def report(name, sim, result, log):
    passed, failed, failures, elapsed = result
    state = "PASS" if failed == 0 else "FAIL"
    lines = [f"{state} {name} ({sim}, {passed} passed, {failed} failed, {elapsed:.1f} s)"]
    lines += [f"  {line}" for line in failures]
    if failed and log is not None:
        lines.append(f"  log: {log}")
    print("\n".join(lines), flush=True)


def schedule(tasks, workers):
    """Run (function, argument, index of the task it waits for) on a few threads.

    A free thread takes the first task in the list whose predecessor has ended,
    so that the list order decides and no thread waits while another task could run.
    """
    condition = threading.Condition()
    started = [False] * len(tasks)
    ended = [False] * len(tasks)
    results = [None] * len(tasks)

    def take():
        for index, (_, _, after) in enumerate(tasks):
            if not started[index] and (after is None or ended[after]):
                started[index] = True
                return index
        return None

    def worker():
        while True:
            with condition:
                index = take()
                while index is None:
                    if all(started):
                        return
                    condition.wait()
                    index = take()
            function, argument, _ = tasks[index]
            try:
                results[index] = function(argument)
            except Exception as error:  # a crash counts as a failure, never as nothing
                print(f"FAIL internal error: {error!r}", flush=True)
                results[index] = (0, 1, [repr(error)], 0.0)
            finally:
                with condition:
                    ended[index] = True
                    condition.notify_all()

    threads = [threading.Thread(target=worker) for _ in range(max(1, workers))]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    return results


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--ini", help="runs.ini of a test folder: run every section")
    parser.add_argument("--only", action="append", default=[], help="with --ini, this section only")
    parser.add_argument("--suite", nargs="*", default=[], help="test folders, each with a runs.ini")
    parser.add_argument("--pytest", help="folder of the model's pytest tests, run with --suite")
    parser.add_argument("--jobs", type=int, default=1, help="runs at once")
    parser.add_argument("--module", help="test module, without .py")
    parser.add_argument("--toplevel", help="HDL toplevel")
    parser.add_argument("--test-dir", default=".", help="folder of the test module")
    parser.add_argument("-f", dest="filelists", action="append", default=[])
    parser.add_argument("--source", dest="sources", action="append", default=[])
    parser.add_argument("-I", dest="includes", action="append", default=[])
    parser.add_argument("-D", dest="define", action="append", default=[])
    parser.add_argument("-G", dest="parameters", action="append", default=[])
    parser.add_argument("--plusarg", dest="plusargs", action="append", default=[])
    parser.add_argument("--seed", type=int)
    parser.add_argument("--timeout", type=float, default=DEFAULT_TIMEOUT)
    parser.add_argument(
        "--random-init", default="", metavar="MODULE", help="registers of MODULE start random"
    )
    parser.add_argument("--sim", choices=("compiled", "event", "verilator"), default="compiled")
    parser.add_argument("--coverage", action="store_true", help="Verilator line and branch coverage")
    parser.add_argument("--build", required=True, help="build folder")
    parser.add_argument("--models", default=os.environ.get("SIM_MODELS"),
                        help="folder of the compiled models (default $SIM_MODELS, else BUILD/models)")
    parser.add_argument("--build-jobs", type=int, default=len(os.sched_getaffinity(0)),
                        help="compile jobs of one model build (default: the usable cores)")
    args = parser.parse_args()
    if args.coverage and args.sim != "verilator":
        parser.error("--coverage needs --sim verilator")

    # (name, run or None, build folder, failure note)
    jobs = []
    if args.suite or args.pytest:
        for folder in args.suite:
            folder = Path(folder)
            label = folder.name if folder.parent.name == "unit" else str(folder.name)
            ini = folder / "runs.ini"
            if not ini.exists():
                jobs.append((label, None, Path(args.build) / label, f"{ini} is missing"))
                continue
            for run in runs_from_ini(ini, args):
                jobs.append((f"{label}/{run['name']}", run, Path(args.build) / label / run["name"], ""))
    elif args.ini:
        for run in runs_from_ini(args.ini, args):
            jobs.append((run["name"], run, Path(args.build) / run["name"], ""))
    else:
        if not args.module or not args.toplevel:
            parser.error("give --suite, --ini, or --module and --toplevel")
        options = {
            "module": args.module,
            "toplevel": args.toplevel,
            "filelists": args.filelists,
            "sources": args.sources,
            "includes": args.includes,
            "defines": args.define,
            "parameters": args.parameters,
            "plusargs": args.plusargs,
            "seed": args.seed if args.seed is not None else DEFAULT_SEED,
            "timeout": args.timeout,
            "random_init": args.random_init,
            "coverage": args.coverage,
            "sim": args.sim,
        }
        jobs.append((args.module, make_run(args.module, args.test_dir, options), Path(args.build), ""))
    if not jobs and not args.pytest:
        print("no runs")
        print("0 passed, 1 failed")
        return 1

    models = Path(args.models or Path(args.build) / "models").resolve()
    built = {}

    def build(run):
        result = build_model(run, models, args.build_jobs, DEFAULT_TIMEOUT)
        model_dir, note, seconds, fresh = result
        built[model_dir.name] = result
        words = " ".join(f"{k}={v}" for k, v in run["defines"].items())
        action = "built" if fresh else "reused"
        state = f"FAIL {note}" if note else f"{action} in {seconds:.1f} s"
        print(f"model {run['toplevel']} ({run['sim']}{', ' + words if words else ''}): {state}",
              flush=True)
        return None

    def work(job):
        name, run, build_dir, note = job
        if run is None:
            result = (0, 1, [note], 0.0)
            report(name, args.sim, result, None)
            return result
        result = execute(run, build_dir, built.get(run.get("model")))
        report(name, run["sim"], result, Path(build_dir).resolve() / "sim.log")
        return result

    def pytest():
        result = run_pytest(args.pytest, Path(args.build) / "model")
        report("model", "pytest", result, Path(args.build).resolve() / "model" / "pytest.log")
        return result

    # every model first, in the order of first use, then the runs in the listed order
    tasks, builds = [], {}
    for job in jobs:
        run = job[1]
        if run is None or run["sim"] == "event":
            continue
        run["model"] = model_key(run)
        if run["model"] not in builds:
            builds[run["model"]] = len(tasks)
            tasks.append((build, run, None))
    if args.pytest:
        tasks.append((lambda _: pytest(), None, None))
    for job in jobs:
        run = job[1]
        after = builds.get(run.get("model")) if run is not None else None
        tasks.append((work, job, after))
    results = [r for r in schedule(tasks, args.jobs) if r is not None]
    total_passed = sum(r[0] for r in results)
    total_failed = sum(r[1] for r in results)
    print(f"{total_passed} passed, {total_failed} failed")
    return 1 if total_failed else 0


if __name__ == "__main__":
    sys.exit(main())
