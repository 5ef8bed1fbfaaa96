#!/usr/bin/env python3
"""Draw one-line RTL faults and append them to mutants.csv, never rewriting a row."""

import argparse
import csv
import io
import re
import subprocess
import sys
import tempfile
from pathlib import Path

HERE = Path(__file__).resolve().parent
REPO = HERE.parent.parent
SOURCE = HERE / "random_source.bin"
TOTAL = 30
FIELDS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]

# fastest test that runs each file's lines, as <folder under dv/tests>:<test module>,
# always run at 8 lanes
TESTS = {
    "nc_window": "unit/window:test_window",
    "nc_window_sum": "unit/window:test_window",
    "nc_argmin": "unit/window:test_window",
    "nc_unwrap": "unit/unwrap:test_unwrap",
    "nc_unwrap_prefix": "unit/unwrap:test_unwrap",
    "nc_unwrap_sum": "unit/unwrap:test_unwrap",
    "nc_metric": "unit/metric:test_metric",
    "nc_metric_lane": "unit/metric:test_metric",
    "nc_metric_cell": "unit/metric:test_metric",
    "nc_fot": "top:test_top_offset",
    "nc_apb_regs": "top:test_registers",
    "nc_commit": "top:test_commit_small",
    "nc_csr": "top:test_commit_small",
}
DEFAULT_TEST = "top:test_top_stream"

# the equalizer has a table of its own, drawn from its own files
EQ_TESTS = {
    "nc_eq_fir": "eq_top:test_eq_stream",
    "nc_eq_fir_lane": "eq_top:test_eq_stream",
    "nc_eq_freq": "unit/eq_err:test_eq_err",
    "nc_eq_search": "unit/eq_err:test_eq_err",
    "nc_eq_err": "unit/eq_err:test_eq_err",
    "nc_eq_grad": "eq_top:test_eq_modes",
    "nc_eq_taps": "eq_top:test_eq_taps",
    "nc_eq_csr": "eq_top:test_eq_registers",
}
EQ_DEFAULT_TEST = "eq_top:test_eq_stream"
EQ_UNITS = {}

# the compensator's table, from its own files
CD_TESTS = {
    "nc_cd_frame": "cd_top:test_cd_gaps",
    "nc_cd_csr": "cd_top:test_cd_registers",
}
CD_DEFAULT_TEST = "cd_top:test_cd_corner"
CD_UNITS = {"nc_cd_fft_stage": "nc_cd_fft"}

BLOCKS = {
    "nc": {"table": HERE / "mutants.csv", "files": re.compile(r"rtl/nc_(?!eq_|cd_)[^/]+\.sv"),
           "tests": TESTS, "default_test": DEFAULT_TEST, "units": None, "prefix": "m"},
    "eq": {"table": HERE / "eq_mutants.csv", "files": re.compile(r"rtl/nc_eq_[^/]+\.sv"),
           "tests": EQ_TESTS, "default_test": EQ_DEFAULT_TEST, "units": EQ_UNITS, "prefix": "e"},
    "cd": {"table": HERE / "cd_mutants.csv", "files": re.compile(r"rtl/nc_cd_[^/]+\.sv"),
           "tests": CD_TESTS, "default_test": CD_DEFAULT_TEST, "units": CD_UNITS, "prefix": "c"},
}

# unit that owns each file
UNITS = {
    "nc_cordic": "nc_polar",
    "nc_window_sum": "nc_window",
    "nc_argmin": "nc_window",
    "nc_unwrap_prefix": "nc_unwrap",
    "nc_unwrap_sum": "nc_unwrap",
    "nc_metric_lane": "nc_metric",
    "nc_metric_cell": "nc_metric",
    "nc_metric_settings": "nc_metric",
    "nc_rotator": "nc_out",
    "nc_slicer": "nc_out",
    "nc_diff_decoder": "nc_out",
    "nc_sym_fifo": "nc_out",
    "nc_ram_1r1w": "nc_out",
    "nc_apb_regs": "nc_csr",
    "nc_commit": "nc_csr",
}

# parts of identifiers (split at underscores) that mark a line as control logic
CONTROL_WORDS = {
    "valid", "tag", "bank", "epoch", "first", "commit", "count", "cnt", "ptr", "addr",
    "state", "warm", "push", "pop", "leave", "keep", "open", "has", "seen", "en", "pending",
    "switched", "fixed", "lead", "hit", "use", "complete", "accept", "busy", "draining",
    "late", "inflight", "enter", "rst", "clear", "update", "beat", "fill", "full",
    "empty", "sel", "psel", "penable", "pwrite", "pready", "pslverr", "pstrb", "refuse",
}

DECLARATION = re.compile(
    r"^\s*(logic|localparam|parameter|typedef|input|output|wire|genvar|import|int|bit|"
    r"function|endfunction|module|endmodule|package|endpackage|property|endproperty|"
    r"\w+_t\s+\w|\w+_t\s*\[|nc_\w+\s+u_|nc_\w+\s+#|\)\s*u_|\.\w+\s*\()"
)

LVALUE = re.compile(r"^(\s*[A-Za-z_][\w.]*(?:\s*\[[^\]]*\])*(?:\.\w+(?:\s*\[[^\]]*\])*)*\s*)(<=|=)(?!=)")


def git(*args):
    return subprocess.run(["git", *args], cwd=REPO, check=True, capture_output=True,
                          text=True).stdout


def is_excluded_file(text):
    first = text.lstrip().splitlines()[0] if text.strip() else ""
    return "generated" in first or re.search(r"^\s*package\s", text, re.M) is not None



TOKEN = re.compile(
    r"\s+|\d+'[sS]?[bBoOdDhH][0-9a-fA-F_xXzZ]+|'[01xzXZ]|\d+|[A-Za-z_$][\w$]*'?|"
    r"<<<|>>>|===|!==|<<|>>|<=|>=|==|!=|&&|\|\||\+:|-:|\+\+|--|[-+*/%&|^~!?:;,.()\[\]{}<>=@#']"
)


def tokenize(text):
    tokens, pos = [], 0
    while pos < len(text):
        match = TOKEN.match(text, pos)
        if not match:
            tokens.append((pos, text[pos]))
            pos += 1
            continue
        if not match.group().isspace():
            tokens.append((pos, match.group()))
        pos = match.end()
    return tokens


def is_operand_end(token):
    return token[-1].isalnum() or token[-1] in ")]_'$" or token in ("'0", "'1")


def operand_extent(text, start):
    """End of the primary expression that starts at start (after spaces)."""
    pos = start
    while pos < len(text) and text[pos] == " ":
        pos += 1
    begin = pos
    match = re.compile(r"[A-Za-z_][\w]*'|\d+'").match(text, pos)
    if match and pos + len(match.group()) < len(text) and text[match.end()] == "(":
        pos = match.end()
    if pos < len(text) and text[pos] in "({":
        pos = match_close(text, pos)
        if pos is None:
            return None
    else:
        match = re.compile(r"\d+'[sS]?[bBoOdDhH][0-9a-fA-F_]+|'[01]|\d+|[A-Za-z_][\w]*").match(text, pos)
        if not match:
            return None
        pos = match.end()
    while True:
        if pos < len(text) and text[pos] == "[":
            pos = match_close(text, pos)
            if pos is None:
                return None
        elif pos < len(text) and text[pos] == "(":
            pos = match_close(text, pos)
            if pos is None:
                return None
        elif re.compile(r"\.[A-Za-z_]\w*").match(text, pos):
            pos = re.compile(r"\.[A-Za-z_]\w*").match(text, pos).end()
        else:
            break
    return begin, pos


def match_close(text, pos):
    pairs = {"(": ")", "[": "]", "{": "}"}
    stack = []
    for index in range(pos, len(text)):
        char = text[index]
        if char in pairs:
            stack.append(pairs[char])
        elif char in ")]}":
            if not stack or stack.pop() != char:
                return None
            if not stack:
                return index + 1
    return None


def bracket_depth(text, pos):
    depth = 0
    for char in text[:pos]:
        if char == "[":
            depth += 1
        elif char == "]":
            depth -= 1
    return depth




def mutable_region(line):
    """Start of the part of a line that a fault may change: the right-hand side of an
    assignment, or the whole line for conditions and continuations."""
    code = line.split("//")[0]
    match = LVALUE.match(code)
    if match and not re.match(r"^\s*(if|else|for|assign)\b", code):
        return match.end(), len(code.rstrip())
    match = re.match(r"^\s*assign\s+[^=]*?=(?!=)", code)
    if match:
        return match.end(), len(code.rstrip())
    return 0, len(code.rstrip())


def faults(line, reset_values):
    """Every (operator, new line) that the fixed operator list gives for one line."""
    start, end = mutable_region(line)
    tokens = [(pos, tok) for pos, tok in tokenize(line[:end]) if pos >= start]
    found = []

    def replace(pos, old, new):
        return line[:pos] + new + line[pos + len(old):]

    for index, (pos, tok) in enumerate(tokens):
        before = tokens[index - 1][1] if index else None
        binary = before is not None and is_operand_end(before)
        if tok in ("==", "!="):
            found.append(("eq_ne", replace(pos, tok, "!=" if tok == "==" else "==")))
        elif tok in ("<", ">", "<=", ">="):
            swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[tok]
            found.append(("relational_boundary", replace(pos, tok, swap)))
        elif tok in ("&&", "||"):
            found.append(("and_or", replace(pos, tok, "||" if tok == "&&" else "&&")))
        elif tok in ("+", "-") and binary and bracket_depth(line, pos) == 0:
            found.append(("swap_add_sub", replace(pos, tok, "-" if tok == "+" else "+")))
            extent = operand_extent(line, pos + 1)
            if extent and extent[1] <= end:
                found.append(("drop_term", line[:pos].rstrip() + line[extent[1]:]))
        elif tok == "!" and index + 1 < len(tokens) and tokens[index + 1][1] != "=":
            found.append(("drop_negation", replace(pos, tok, "")))
        elif re.fullmatch(r"\d+", tok) and before not in ("'",) and not (
            index + 1 < len(tokens) and tokens[index + 1][1] in ("'",)
        ):
            found.append(("off_by_one_constant", replace(pos, tok, str(int(tok) + 1))))
        elif re.fullmatch(r"(\d+)'([dDbBhH])([0-9a-fA-F_]+)", tok):
            width, base, digits = re.fullmatch(r"(\d+)'([dDbBhH])([0-9a-fA-F_]+)", tok).groups()
            radix = {"d": 10, "b": 2, "h": 16}[base.lower()]
            value = (int(digits.replace("_", ""), radix) + 1) % (1 << int(width))
            found.append(("off_by_one_constant", replace(pos, tok, f"{width}'d{value}")))

    code = line.split("//")[0]
    match = re.match(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*)\(", code)
    if match:
        close = match_close(code, match.end() - 1)
        if close:
            condition = code[match.end():close - 1]
            found.append(("invert_condition",
                          code[:match.end()] + f"!({condition})" + code[close - 1:]
                          + line[len(code):]))

    match = LVALUE.match(code)
    if match and match.group(2) == "<=" and code.rstrip().endswith(";"):
        target = re.match(r"\s*([A-Za-z_]\w*)", code).group(1)
        value = reset_values.get(target, "'0")
        rhs = code[match.end():].strip().rstrip(";").strip()
        if rhs != value:
            found.append(("stuck_at_reset", code[:match.end()] + f" {value};" + line[len(code):]))
    return found




def check_lines(lines):
    """Numbers of the lines of assertions and elaboration checks that run over several lines."""
    found, start = set(), None
    for number, line in enumerate(lines, start=1):
        code = line.split("//")[0].strip()
        if start is None and re.match(r"(if\s*\(|(assert|assume|cover)\b)", code):
            start = number
        if start is not None and (code.endswith(";") or re.search(r"\bbegin\b", code)):
            statement = " ".join(lines[start - 1:number])
            if re.search(r"\b(assert|assume|cover)\b|begin\s*:\s*g_check", statement):
                found.update(range(start, number + 1))
            start = None
    return found


def mutable_lines(text):
    """Line numbers and texts of a file that are logic, with their fault lists."""
    lines = text.splitlines()
    reset_values = {}
    for match in re.finditer(r"^\s*([A-Za-z_]\w*)(?:\[[^\]]*\])*\s*<=\s*([^;]+);", text, re.M):
        value = match.group(2).strip()
        if value in ("'0", "'1", "TAG_IDLE") or re.fullmatch(r"\d+'[bdh]\w+", value):
            reset_values.setdefault(match.group(1), value)

    checks = check_lines(lines)
    skip_depth = 0
    in_header = False
    in_property = False
    result = []
    for number, line in enumerate(lines, start=1):
        code = line.split("//")[0].strip()
        if re.match(r"`if(n)?def\s+(SYNTHESIS|FORMAL)", code):
            skip_depth += 1
            continue
        if skip_depth:
            if code.startswith("`if"):
                skip_depth += 1
            elif code.startswith("`endif"):
                skip_depth -= 1
            continue
        if code.startswith("module") or code.startswith("package"):
            in_header = True
        if in_header:
            if code.endswith(");") or code == ");":
                in_header = False
            continue
        if code.startswith("property"):
            in_property = True
        if in_property:
            if code.startswith("endproperty"):
                in_property = False
            continue
        if not code or DECLARATION.match(code) or code.startswith(("for ", "for(", "`")):
            continue
        if re.search(r"assert|assume|cover|\$error|\$fatal|\$display", code):
            continue
        following = lines[number].strip() if number < len(lines) else ""
        if "_check" in code or (following.startswith("begin : g_") and "check" in following):
            continue
        if re.match(r"^\w+\s*:\s*$", code) or code.startswith(("a_", "p_")) or number in checks:
            continue
        options = faults(line, reset_values)
        if options:
            result.append((number, line, options))
    return result


def unit_of(stem, block):
    if block["units"] is None:
        return UNITS.get(stem, stem)
    # a sub-module file rtl/nc_eq_<unit>_<part>.sv belongs to nc_eq_<unit>
    return block["units"].get(stem, "_".join(stem.split("_")[:3]))


def classify(text):
    # loop indices such as [bank] or [beat+1] say nothing about the logic, so they are dropped
    code = re.sub(r"\[\s*[a-z]\w*\s*([-+]\s*\d+\s*)?\]", "", text.split("//")[0])
    words = re.findall(r"[A-Za-z_]\w*", code)
    parts = {part for word in words for part in word.split("_") if part}
    return "control" if parts & CONTROL_WORDS else "data"


def shuf(items, count, offset):
    """Pick count items with shuf, reading the random source from offset onwards."""
    if count <= 0 or not items:
        return []
    data = SOURCE.read_bytes()
    offset %= len(data)
    with tempfile.NamedTemporaryFile() as source, tempfile.NamedTemporaryFile("w") as listing:
        source.write(data[offset:] + data[:offset])
        source.flush()
        listing.write("".join(f"{item}\n" for item in items))
        listing.flush()
        out = subprocess.run(
            ["shuf", "-n", str(count), f"--random-source={source.name}", listing.name],
            check=True, capture_output=True, text=True,
        ).stdout
    return out.split()


def read_table(TABLE):
    rows, comments = [], []
    if not TABLE.exists():
        return rows, comments
    body = []
    for line in TABLE.read_text().splitlines():
        (comments if line.startswith("#") else body).append(line)
    reader = csv.DictReader(io.StringIO("\n".join(body) + "\n"))
    rows = list(reader)
    return rows, comments


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--append", action="store_true", help="add the draw to mutants.csv")
    parser.add_argument("--rev", default="HEAD", help="commit whose RTL is drawn from")
    parser.add_argument("--block", choices=sorted(BLOCKS), default="nc", help="table to draw for")
    args = parser.parse_args()
    block = BLOCKS[args.block]
    TABLE = block["table"]

    rows, comments = read_table(TABLE)
    # A line counts as drawn over when its text was in the file at a draw that covered the file.
    # Lines that a rewrite brings in have had no draw yet, so they are drawn like a new file.
    drawn = {}
    for line in comments:
        match = re.match(r"#\s*draw \d+ at (\w+),.*?files: (.*)$", line)
        if match:
            for path in match.group(2).split():
                text = git("show", f"{match.group(1)}:{path}")
                drawn.setdefault(path, set()).update(" ".join(code.split()) for code in text.splitlines())

    # lines that a split moved into another file keep their draw there
    for line in comments:
        match = re.match(r"#\s*lines of (\S+) moved to (\S+) at \w+", line)
        if match:
            drawn.setdefault(match.group(2), set()).update(drawn.get(match.group(1), ()))

    committed = [p for p in git("ls-tree", "-r", "--name-only", args.rev, "rtl/").split()
                 if block["files"].fullmatch(p)]
    committed_text = {p: git("show", f"{args.rev}:{p}") for p in committed}
    tree = sorted(str(p.relative_to(REPO)) for p in (REPO / "rtl").glob("*.sv")
                  if block["files"].fullmatch(str(p.relative_to(REPO))))
    tree_text = {p: committed_text.get(p) or (REPO / p).read_text() for p in tree}

    def eligible(path, text):
        if is_excluded_file(text):
            return []
        return [e for e in mutable_lines(text) if " ".join(e[1].split()) not in drawn.get(path, ())]

    undrawn = {p: eligible(p, t) for p, t in tree_text.items()}
    new_files = [p for p in committed if eligible(p, committed_text[p])]
    skipped = [p for p in committed if p not in drawn and is_excluded_file(committed_text[p])]
    if not new_files:
        print("draw: no committed RTL file is left to draw from")
        return 0

    new_lines = {p: eligible(p, committed_text[p]) for p in new_files}
    new_count = sum(len(v) for v in new_lines.values())
    undrawn_count = sum(len(v) for v in undrawn.values())
    left = TOTAL - len(rows)
    quota = left if new_count == undrawn_count else round(left * new_count / undrawn_count)

    drawn_control = sum(1 for r in rows if r["class"] == "control")
    drawn_data = len(rows) - drawn_control
    control_quota = min(quota, max(0, TOTAL // 2 - drawn_control))
    control_quota = min(control_quota, quota // 2 + (quota % 2 if drawn_control <= drawn_data else 0))
    data_quota = quota - control_quota

    pools = {"control": [], "data": []}
    for path, entries in new_lines.items():
        for number, text, _ in entries:
            pools[classify(text)].append(f"{path}:{number}")
    draw_number = 1 + sum(1 for c in comments if re.match(r"#\s*draw \d+ ", c))
    picked = {
        "control": shuf(pools["control"], control_quota, 0),
        "data": shuf(pools["data"], data_quota, 8192),
    }

    # ids of rows that left the table are named in its comments and are not given out again
    prefix = block["prefix"]
    used = [int(r["id"][1:]) for r in rows]
    used += [int(n) for c in comments for n in re.findall(rf"\b{prefix}(\d+)\b", c)]
    next_id = 1 + max(used, default=0)
    new_rows = []
    for kind in ("control", "data"):
        for item in picked[kind]:
            path, number = item.rsplit(":", 1)
            number = int(number)
            entry = next(e for e in new_lines[path] if e[0] == number)
            options = [f"{op}\t{new}" for op, new in entry[2]]
            index = shuf([str(i) for i in range(len(options))], 1, 16384 + 512 * next_id)[0]
            operator, new_text = options[int(index)].split("\t", 1)
            stem = Path(path).stem
            new_rows.append({
                "id": f"{prefix}{next_id:02d}",
                "unit": unit_of(stem, block),
                "file": path,
                "line": number,
                "class": kind,
                "operator": operator,
                "old": entry[1].strip(),
                "new": new_text.strip(),
                "test": block["tests"].get(stem, block["tests"].get(unit_of(stem, block),
                                                                    block["default_test"])),
            })
            next_id += 1

    rev = git("rev-parse", "--short", args.rev).strip()
    note = (f"# draw {draw_number} at {rev}, {len(new_rows)} rows of {quota} "
            f"({new_count} of {undrawn_count} undrawn mutable lines), files: {' '.join(new_files)}")
    print(note)
    if skipped:
        print(f"# not drawn (package or generated table): {' '.join(skipped)}")
    writer = csv.DictWriter(sys.stdout, fieldnames=FIELDS, lineterminator="\n")
    for row in new_rows:
        writer.writerow(row)

    if args.append:
        header = [
            "# Deliberate test bugs: each row is a one-line fault that make mutants applies to a",
            "# copy of the RTL to check that the named test catches it. None of them is a fix.",
            "# Rows are only added by draw.py. A row leaves only if it does not build or its",
            "# line is gone.",
        ]
        out = io.StringIO()
        if not TABLE.exists():
            out.write("\n".join(header) + "\n")
        else:
            out.write(TABLE.read_text())
        out.write(note + "\n")
        writer = csv.DictWriter(out, fieldnames=FIELDS, lineterminator="\n")
        if not rows:
            writer.writeheader()
        for row in new_rows:
            writer.writerow(row)
        TABLE.write_text(out.getvalue())
    return 0


if __name__ == "__main__":
    sys.exit(main())
