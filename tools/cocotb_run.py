#!/usr/bin/env python3
"""Run cocotb test modules on Poppy, replay them with every assertion on, and judge the results.

The default mode, compiled, builds the design with ``poppy verilate`` behind
cocotb's Verilator harness. The event-driven mode with a VPI plug-in stays
available as event. Coverage replays the recorded runs on Verilator.
"""

import argparse
import ast
import configparser
import fcntl
import functools
import hashlib
import json
import os
import re
import shlex
import shutil
import subprocess
import sys
import time
import xml.etree.ElementTree as ET
from concurrent.futures import ThreadPoolExecutor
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
    command += run["sources"] + [f"+{p}" for p in run["plusargs"]]
    env = cocotb_env(run, build_dir, results_xml)
    return run_logged(command, build_dir, env, log, run["timeout"])


def run_logged(command, cwd, env, log, timeout):
    with open(log, "w") as handle:
        handle.write(shlex.join(command) + "\n")
        handle.flush()
        return subprocess.run(command, cwd=cwd, env=env, stdout=handle, stderr=subprocess.STDOUT,
                              timeout=timeout).returncode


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
    command = ["poppy", "verilate", "-cc", "--exe", "-Mdir", str(model_dir), "--top-module",
               run["toplevel"], "--vpi", "--public-flat-rw", "--prefix", "Vtop", "-o", run["toplevel"],
               "-LDFLAGS", f"-Wl,-rpath,{libs} -L{libs} -lcocotbvpi_verilator"]
    command += ["--no-assert"] + BUILD_ARGS[1:] + ["--timescale", "1ns/1ps"]
    command += [f"-D{k}={v}" for k, v in run["defines"].items()]
    command += [f"-I{d}" for d in run["includes"]]
    command += [f"-G{k}={v}" for k, v in run["parameters"].items()]
    return command + [str(harness)] + run["sources"] + [str(Path(model_dir) / "record.sv")]


# Under cocotb's VPI the compiled mode builds a design that has a concurrent assertion in a
# slower form, so a compiled run is built without assertions and records the toplevel's
# ports at every rising edge of i_clk. A plain testbench, built in the fast form with every
# assertion on, then replays the inputs and stops at the first output that differs. For
# coverage, Verilator builds the testbench with line and branch coverage instead.
RECORD = """module replay_record #(
  parameter int IN_W  = 1,
  parameter int OUT_W = 1
) (
  input logic             i_clk,
  input logic [ IN_W-1:0] i_in,
  input logic [OUT_W-1:0] i_out
);
  int fd;

  initial fd = $fopen("record.txt", "w");
  always @(posedge i_clk) $fwrite(fd, "%h %h\\n", i_in, i_out);
  final $fclose(fd);
endmodule

bind TOP replay_record #(
  .IN_W ($bits({INS})),
  .OUT_W($bits({OUTS}))
) replay_record_i (
  .i_clk(i_clk),
  .i_in ({INS}),
  .i_out({OUTS})
);
"""

REPLAY = """module replay_tb;
  logic i_clk;
DECLARATIONS
  int fd;
  int cycle;

  assign {INS} = ins;
  assign {WANTS} = outs;

  TOP PARAMETERS dut (
PORTS
  );

  initial begin
    fd = $fopen("record.txt", "r");
    if (fd == 0) $fatal(1, "replay: record.txt cannot be read");
    i_clk = 1'b0;
    while ($fscanf(fd, "%h %h\\n", ins, outs) == 2) begin
      #1;
CHECKS
      i_clk = 1'b1;
      #1 i_clk = 1'b0;
      cycle++;
    end
    $display("replay: %0d cycles", cycle);
    $finish;
  end
endmodule
"""


def toplevel_ports(run):
    """(direction, name) of each port but i_clk, from the toplevel's one-port-a-line header."""
    header = re.compile(rf"^\s*module\s+{run['toplevel']}\b(.*?)^\s*\);", re.S | re.M)
    for source in run["sources"]:
        found = header.search(Path(source).read_text())
        if found:
            line = r"^\s*(input|output)\b.*?(\w+)\s*,?\s*(?://.*)?$"
            ports = re.findall(line, found.group(1), re.M)
            return [(direction, name) for direction, name in ports if name != "i_clk"]
    raise SystemExit(f"no source holds module {run['toplevel']}")


def record_source(run):
    ports = toplevel_ports(run)
    ins = ", ".join(name for direction, name in ports if direction == "input")
    outs = ", ".join(name for direction, name in ports if direction == "output")
    return RECORD.replace("TOP", run["toplevel"]).replace("INS", ins).replace("OUTS", outs)


def replay_source(run, model_dir):
    header = (model_dir / "Vtop.h").read_text()
    widths = dict(re.findall(r"VL_(?:IN|OUT)\w*\(&(\w+),(\d+),", header))
    ports = toplevel_ports(run)
    ins = [name for direction, name in ports if direction == "input"]
    outs = [name for direction, name in ports if direction == "output"]
    bits = lambda names: sum(int(widths[name]) + 1 for name in names)
    declarations = [f"  logic [{widths[name]}:0] {name};" for _, name in ports]
    declarations += [f"  logic [{widths[name]}:0] want_{name};" for name in outs]
    declarations += [f"  logic [{bits(ins) - 1}:0] ins;", f"  logic [{bits(outs) - 1}:0] outs;"]
    parameters = ", ".join(f".{k}({v})" for k, v in run["parameters"].items())
    checks = [f"      if ({name} !== want_{name})\n        $fatal(1, \"replay: {name} is %h, recorded "
              f"%h, cycle %0d\", {name}, want_{name}, cycle);" for name in outs]
    text = REPLAY.replace("DECLARATIONS", "\n".join(declarations)).replace("TOP", run["toplevel"])
    text = text.replace("PARAMETERS", f"#({parameters})" if parameters else "")
    text = text.replace("PORTS", ",\n".join(f"    .{name}({name})" for name in ["i_clk"] + ins + outs))
    text = text.replace("CHECKS", "\n".join(checks)).replace("INS", ", ".join(ins))
    return text.replace("WANTS", ", ".join(f"want_{name}" for name in outs))


def replay_command(run, model_dir):
    tool = ["poppy", "verilate"]
    if run["coverage"]:
        tool = ["verilator", "--coverage-line", "--coverage-user"]
        shutil.copy(run["record"] / "replay_tb.sv", model_dir)
    else:
        (model_dir / "replay_tb.sv").write_text(replay_source(run, model_dir))
    command = tool + ["-cc", "--exe", "--main", "-Mdir", str(model_dir / "replay"),
                      "--top-module", "replay_tb", "--prefix", "Vtop", "-o", "replay_tb"]
    command += BUILD_ARGS + ["--timescale", "1ns/1ps"]
    command += [f"-D{k}={v}" for k, v in run["defines"].items()]
    command += [f"-I{d}" for d in run["includes"]]
    return command + run["sources"] + [str(model_dir / "replay_tb.sv")]


@functools.lru_cache(maxsize=None)
def tool_version(tool):
    try:
        return subprocess.run([tool, "--version"], capture_output=True, text=True).stdout.strip()
    except FileNotFoundError:
        return f"no {tool}"


def model_key(run):
    """Name and hash of a compiled model: the build commands, the tool and every input file."""
    digest = hashlib.sha256()
    digest.update(json.dumps(model_command(run, "MODEL")).encode())
    digest.update(tool_version("poppy").encode())
    digest.update(record_source(run).encode() + Path(__file__).read_bytes())
    if run["coverage"]:
        digest.update((tool_version("verilator") + VERILATOR_OPT_FAST).encode())
    inputs = list(run["sources"])
    for folder in run["includes"]:
        inputs += sorted(str(f) for f in Path(folder).rglob("*") if f.is_file())
    for name in inputs:
        digest.update(name.encode())
        digest.update(Path(name).read_bytes() if Path(name).exists() else b"missing")
    return f"{run['toplevel']}-{digest.hexdigest()[:16]}"


def record_key(run):
    """Hash of the model that make test builds, the run's settings and the tests' own files."""
    digest = hashlib.sha256(model_key(dict(run, coverage=False)).encode())
    digest.update(json.dumps([run[k] for k in ("module", "seed", "plusargs", "env")]).encode())
    for folder in (run["test_dir"], REPO / "dv" / "model", REPO / "dv" / "tests", REPO / "sw"):
        for name in sorted(f for f in folder.rglob("*") if "__pycache__" not in f.parts):
            digest.update(str(name).encode() + (name.read_bytes() if name.is_file() else b""))
    return digest.hexdigest()


def build_model(run, models, jobs, timeout):
    """Build the model of a run once, or reuse the one in the models folder.

    Other processes may share the folder (coverage starts one runner per run),
    so a build holds a lock on its model's name. Returns (folder, note, seconds, built).
    """
    key = run["model"]
    models.mkdir(parents=True, exist_ok=True)
    model_dir = models / key
    executable = model_dir / ("replay/replay_tb" if run["coverage"] else run["toplevel"])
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
        replay_make = make[:4] + [str(model_dir / "replay")] + make[5:]
        replay_make += [f"OPT_FAST={VERILATOR_OPT_FAST}"] if run["coverage"] else []
        (model_dir / "record.sv").write_text(record_source(run))
        # coverage builds the replay alone, from the testbench of the recording
        steps = [lambda: model_command(run, model_dir), lambda: make,
                 lambda: replay_command(run, model_dir), lambda: replay_make][2 * run["coverage"]:]
        with open(log, "w") as handle:
            for step in steps:
                try:
                    command = step()
                    handle.write(shlex.join(command) + "\n")
                    handle.flush()
                    process = subprocess.run(command, cwd=model_dir, env=env, stdout=handle,
                                             stderr=subprocess.STDOUT, timeout=timeout)
                except (subprocess.TimeoutExpired, FileNotFoundError) as error:
                    return model_dir, f"build failed: {error}", time.monotonic() - start, True
                if process.returncode != 0:
                    return model_dir, f"build failed, see {log}", time.monotonic() - start, True
        if not executable.exists():
            return model_dir, f"build wrote no {executable.name}, see {log}", (
                time.monotonic() - start), True
        stamp.write_text(key)
    return model_dir, "", time.monotonic() - start, True


def model_plusargs(run):
    reset = "+verilator+rand+reset+2" if run["random_init"] else "+verilator+rand+reset+0"
    return [f"+{p}" for p in run["plusargs"]] + [f"+verilator+seed+{run['seed']}", reset]


def replay(run, model_dir, build_dir):
    record = run["record"] / "record.txt"
    cycles = len(record.read_text().splitlines()) if record.exists() else 0
    if not cycles:
        return [f"{run['name']}: no cycles were recorded for the replay"]
    log = build_dir / "replay.log"
    command = [str(model_dir / "replay" / "replay_tb")] + model_plusargs(run)
    command += [f"+verilator+coverage+file+{build_dir / 'coverage.dat'}"] if run["coverage"] else []
    returncode = run_logged(command, run["record"], None, log, run["timeout"])
    if returncode != 0 or f"replay: {cycles} cycles" not in log.read_text():
        return [f"replay of {cycles} cycles: simulator exited with {returncode}, see {log}"]
    return []


def run_model(run, model_dir, build_dir, results_xml, log):
    env = cocotb_env(run, build_dir, results_xml)
    env.setdefault("COCOTB_TRUST_INERTIAL_WRITES", "1")
    command = [str(model_dir / run["toplevel"])] + model_plusargs(run)
    return run_logged(command, build_dir, env, log, run["timeout"])


def execute(run, build_dir, model=None):
    build_dir = Path(build_dir).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    results_xml = build_dir / "results.xml"
    results_xml.unlink(missing_ok=True)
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
    if run["coverage"]:
        notes = replay(run, model_dir, build_dir)
        return int(not notes), len(notes), notes, time.monotonic() - start
    (build_dir / "record.key").unlink(missing_ok=True)
    try:
        if run["sim"] == "event":
            returncode = run_poppy(run, build_dir, results_xml, log)
        else:
            returncode = run_model(run, model_dir, build_dir, results_xml, log)
    except subprocess.TimeoutExpired:
        return 0, 1, [f"{run['name']} timed out after {run['timeout']} s"], time.monotonic() - start
    except FileNotFoundError as error:
        return 0, 1, [f"{run['name']}: {error}"], time.monotonic() - start
    passed, failed, failures = judge(
        results_xml, run["module"], expected_tests(module_file), returncode, log
    )
    if run["sim"] == "compiled":
        notes = replay(run, model_dir, build_dir)
        failed, failures = failed + len(notes), failures + notes
        # a passing run keeps its recording for coverage, under its key
        if not failed:
            shutil.copy(model_dir / "replay_tb.sv", build_dir)
            (build_dir / "record.key").write_text(run["record_key"])
    return passed, failed, failures, time.monotonic() - start


def make_run(name, test_dir, options):
    sources, includes = [], []
    defines = {key: value or "1" for key, _, value in
               (item.partition("=") for item in options.get("defines", []))}
    for filelist in options.get("filelists", []):
        read_filelist(filelist, sources, includes, defines)
    for source in options.get("sources", []):
        path = Path(source)
        if not path.is_absolute():
            path = (REPO / path) if (REPO / path).exists() else (Path(test_dir) / path)
        if str(path.resolve()) not in sources:
            sources.append(str(path.resolve()))
    includes += [str((REPO / d).resolve()) for d in options.get("includes", [])]
    parameters = dict(item.partition("=")[::2] for item in options.get("parameters", []))
    env = dict(item.partition("=")[::2] for item in options.get("env", []))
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
    env["PYTHONPATH"] = os.pathsep.join(filter(None, [str(REPO / "dv" / "model"), env.get("PYTHONPATH")]))
    start = time.monotonic()
    with open(build_dir / "pytest.log", "w") as handle:
        process = subprocess.run(
            [sys.executable, "-m", "pytest", "-p", "no:cacheprovider", "-q",
             f"--junitxml={report}", str(folder)],
            cwd=REPO, env=env, stdout=handle, stderr=subprocess.STDOUT,
        )
    return (*judge(report, "model", [], process.returncode, None), time.monotonic() - start)


def report(name, sim, result, log):
    passed, failed, failures, elapsed = result
    state = "PASS" if failed == 0 else "FAIL"
    lines = [f"{state} {name} ({sim}, {passed} passed, {failed} failed, {elapsed:.1f} s)"]
    lines += [f"  {line}" for line in failures]
    if failed and log is not None:
        lines.append(f"  log: {log}")
    print("\n".join(lines), flush=True)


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
    parser.add_argument("--sim", choices=("compiled", "event"), default="compiled")
    parser.add_argument("--coverage", action="store_true", help="replay --records with coverage")
    parser.add_argument("--records", help="with --coverage, the build folder of the recorded runs")
    parser.add_argument("--build", required=True, help="build folder")
    parser.add_argument("--models", default=os.environ.get("SIM_MODELS"),
                        help="folder of the compiled models (default $SIM_MODELS, else BUILD/models)")
    parser.add_argument("--build-jobs", type=int, default=len(os.sched_getaffinity(0)),
                        help="compile jobs of one model build (default: the usable cores)")
    args = parser.parse_args()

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
        options = {key: getattr(args, key) for key in ("module", "toplevel", "filelists", "sources",
                   "includes", "parameters", "plusargs", "timeout", "random_init", "coverage", "sim")}
        options.update(defines=args.define, seed=DEFAULT_SEED if args.seed is None else args.seed)
        jobs.append((args.module, make_run(args.module, args.test_dir, options), Path(args.build), ""))
    if not jobs and not args.pytest:
        print("no runs")
        print("0 passed, 1 failed")
        return 1

    models = Path(args.models or Path(args.build) / "models").resolve()

    def build(run):
        result = build_model(run, models, args.build_jobs, DEFAULT_TIMEOUT)
        model_dir, note, seconds, fresh = result
        words = " ".join(f"{k}={v}" for k, v in run["defines"].items())
        action = "built" if fresh else "reused"
        state = f"FAIL {note}" if note else f"{action} in {seconds:.1f} s"
        print(f"model {run['toplevel']} ({run['sim']}{', ' + words if words else ''}): {state}",
              flush=True)
        return result

    def work(job):
        name, run, build_dir, note = job
        try:
            if run is None:
                result = (0, 1, [note], 0.0)
            else:
                model = builds[run["model"]].result() if "model" in run else None
                result = execute(run, build_dir, model)
        except Exception as error:  # a crash counts as a failure, never as nothing
            result = (0, 1, [f"internal error: {error!r}"], 0.0)
        report(name, run["sim"] if run else args.sim, result, Path(build_dir).resolve() / "sim.log")
        return result

    def pytest():
        result = run_pytest(args.pytest, Path(args.build) / "model")
        report("model", "pytest", result, Path(args.build).resolve() / "model" / "pytest.log")
        return result

    # Every model is taken before any run, in the order of first use, so that a run that waits
    # for its model never holds back a build. The runs then start in the listed order.
    builds = {}
    extra = [str(Path(s).resolve()) for s in args.sources] if args.coverage else []
    records = Path(args.coverage and args.records or args.build).resolve()
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for index, (name, run, build_dir, _) in enumerate(jobs):
            if run is None or (run["sim"] == "event" and not args.coverage):
                continue
            run["record"], run["record_key"] = records / build_dir.relative_to(args.build), record_key(run)
            stamp = run["record"] / "record.key"
            if args.coverage and not (stamp.exists() and stamp.read_text() == run["record_key"]):
                state = "is older than its sources or tests" if stamp.exists() else "is missing"
                jobs[index] = (name, None, build_dir, f"the passing recording {run['record']} {state}")
                continue
            run["sources"] += [s for s in extra if s not in run["sources"]]
            run["model"] = model_key(run)
            if run["model"] not in builds:
                builds[run["model"]] = pool.submit(build, run)
        tasks = [pool.submit(pytest)] if args.pytest else []
        tasks += [pool.submit(work, job) for job in jobs]
        results = [task.result() for task in tasks]
    total_passed = sum(r[0] for r in results)
    total_failed = sum(r[1] for r in results)
    print(f"{total_passed} passed, {total_failed} failed")
    return 1 if total_failed else 0


if __name__ == "__main__":
    sys.exit(main())
