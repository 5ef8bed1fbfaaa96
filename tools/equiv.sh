#!/usr/bin/env bash
# usage: equiv.sh UNIT LANES NETLIST STAGES OUTDIR SOURCE_WORDS... (see README.rst)
set -uo pipefail

unit=$1
lanes=$2
netlist=$3
stages=$4
out=$5
shift 5

start=$(date +%s)
cells=-
wall=${EQUIV_WALL:-1800}

# one line: unit, cells, result, seconds
row() {
  echo "$unit $cells $1 $(($(date +%s) - start))"
}

if [ ! -s "$netlist" ]; then
  echo "$unit: no netlist at $netlist" >&2
  row missing-netlist
  exit 1
fi
if [ ! -s "$stages/hints.lec" ]; then
  echo "$unit: no synthesis stages in $stages" >&2
  row missing-stages
  exit 1
fi

# The checker refuses inputs in its working folder and paths through links,
# so it runs in the real output folder with copies of its inputs one below.
rm -rf "$out"
mkdir -p "$out/in"
out=$(cd "$out" && pwd -P)

# Fill, tap and decap cells without pins are deleted from the copy, because
# the checker refuses a cell that it would drop. One with pins stays and is
# refused.
awk -v physical="${EQUIV_PHYSICAL_CELLS:-}" '
  BEGIN { split(physical, names, " "); for (i in names) skip[names[i]] = 1 }
  ($1 in skip) && $0 ~ /^[ \t]*[^ \t]+[ \t]+[^ \t]+[ \t]*\([ \t]*\)[ \t]*;[ \t]*$/ { next }
  { print }' "$netlist" >"$out/in/net.v"
cp -r "$stages" "$out/in/stages"

# cell instances of the copy
cells=$(awk '
  $1 ~ /^(module|endmodule|input|output|inout|wire|reg|assign|supply0|supply1)$/ { next }
  NF >= 2 && $1 ~ /^[A-Za-z_][A-Za-z0-9_]*$/ && $2 ~ /^[\\A-Za-z_]/ && $0 ~ /\(/ { n++ }
  END { print n + 0 }' "$out/in/net.v")

# Reference from the RTL, macros as cells of their Liberty. A hardened unit
# is a cell of its timing model on both sides, so it is compared at its pins
# as the macros are.
libs="$EQUIV_LIBS ${EQUIV_MACRO_LIBS:-}"
lib_args=()
for lib in $libs; do
  lib_args+=(--lib "$lib")
done
if ! gatesyn ref --top "$unit" "${lib_args[@]}" -D NC_LANES="$lanes" -D NC_ASAP7_MACROS \
  --findings "$out/in/findings.txt" -o "$out/in/ref.v" "$@" >"$out/ref.log" 2>&1; then
  grep -E '^ERROR' "$out/ref.log" | head -20 >&2
  row no-reference
  exit 1
fi

# An x of the RTL (a read past the end of an array, say) may take any value,
# as in simulation. Without such findings the netlist must match every value.
golden_x=free
if awk '$1 ~ /^(x|undriven|full_case|parallel_case)$/ { found = 1 } END { exit !found }' \
  "$out/in/findings.txt"; then
  golden_x=dont_care
  echo "$unit: the RTL leaves x in $out/in/findings.txt, which the proof takes as free values" >&2
fi

quoted_list() {
  local word list=
  for word in "$@"; do
    list+="${list:+, }'$word'"
  done
  echo "[$list]"
}

cat >"$out/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: $(quoted_list $libs)
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['${EQUIV_CLOCK:-i_clk}']
no_guess: true
hints: ['in/stages']
report_json: report.json
log_file: eq.log
trace_vcd: difference.vcd
threads: ${EQUIV_THREADS:-2}
budget_wall_s: $wall
EOF

# The checker refuses a reset that nothing reads, so a unit without one in
# its logic (nc_metric_cell) is compared from any power-up.
reset=${EQUIV_RESET:-i_rst_n}
if awk -v name="$reset" '
  $1 == "module" { header = 1 }
  header { if (index($0, ");")) header = 0; next }
  $1 == "input" || $1 == "wire" { next }
  $0 ~ "(^|[^A-Za-z0-9_$])" name "([^A-Za-z0-9_$]|$)" { found = 1 }
  END { exit !found }' "$out/in/ref.v"; then
  cat >>"$out/job.yaml" <<EOF
reset: {$reset: 0}
reset_cycles: 1
unset_registers: chosen_after_reset
EOF
fi
if [ -n "${EQUIV_MEM_GB:-}" ]; then
  echo "budget_rss_gb: $EQUIV_MEM_GB" >>"$out/job.yaml"
fi

# The outer limit catches a hang past the checker's own budget.
status=0
(cd "$out" && timeout $((wall + 120)) eqcheck --config job.yaml) >"$out/eqcheck.log" 2>&1 || status=$?
verdict=$(grep -F 'Verdict:' "$out/eqcheck.log" | tail -1 | sed 's/.*Verdict: //')
case $status in
  0) result=pass ;;
  1) result=fail ;;
  2) result=undecided ;;
  3 | 4) result=refused ;;
  124) result=timeout ;;
  *) result=error ;;
esac

# a pass must have compared every output of the reference
if [ "$result" = pass ]; then
  compared=$(python3 -c 'import json, sys
report = json.load(open(sys.argv[1]))
print(report["comparison"]["compare_points_compared"], report["designs"][0]["compare_points"]["top_outputs"])' \
    "$out/report.json" 2>/dev/null) || compared=
  read -r points outputs <<<"$compared"
  if [ -z "${points:-}" ] || [ "$points" -eq 0 ] || [ "$points" -lt "$outputs" ]; then
    verdict="only ${points:-no} of ${outputs:-the} outputs compared"
    result=error
  fi
fi

if [ "$result" != pass ]; then
  echo "$unit: ${verdict:-exit $status, no verdict} (see $out/eqcheck.log)" >&2
  row "$result"
  exit 1
fi
row pass
