#!/usr/bin/env bash
# usage: synth.sh UNIT LANES OUTDIR SOURCE_WORDS... (see README.rst)
set -euo pipefail

unit=$1
lanes=$2
out=$3
shift 3
mkdir -p "$out"

# models of hardened units come last, after the kit's macros
lib_args=()
for lib in $SYNTH_LIBS ${SYNTH_MACRO_LIBS:-}; do
  lib_args+=(--lib "$lib")
done
keep_args=()
for module in ${SYNTH_KEEP:-}; do
  keep_args+=(--keep "$module")
done
for module in ${SYNTH_BLACKBOX:-}; do
  keep_args+=(--blackbox "$module")
done
stage_args=()
if [ -n "${SYNTH_STAGES:-}" ]; then
  stage_args=(--stages "$SYNTH_STAGES")
fi

# flags before the sources, so that a file list cannot override them
status=0
gatesyn --top "$unit" "${lib_args[@]}" --sdc "$SYNTH_SDC" \
  --same-polarity --reset i_rst_n --threads "${SYNTH_THREADS:-2}" --effort "${SYNTH_EFFORT:-2}" \
  "${keep_args[@]}" "${stage_args[@]}" \
  -D NC_LANES="$lanes" -D NC_ASAP7_MACROS \
  -o "$out/$unit.v" --stat "$out/$unit.stat.txt" \
  "$@" >"$out/$unit.log" 2>&1 || status=$?
if [ "$status" -ne 0 ]; then
  grep -E '^ERROR' "$out/$unit.log" | head -20 >&2 || true
  echo "$unit $lanes failed (exit $status, see $out/$unit.log)"
  exit 1
fi

# result note: cells, registers, the slack by the layout estimate and its path
result=$(grep -F '[FLOW-040]' "$out/$unit.log" | tail -1)
cells=$(sed -nE 's/.*\] ([0-9]+) cells.*/\1/p' <<<"$result")
registers=$(sed -nE 's/.* ([0-9]+) of them registers.*/\1/p' <<<"$result")
slack=$(sed -nE 's/.*met with (-?[0-9]+) ps to spare.*/\1/p' <<<"$result")
if [ -z "$slack" ]; then
  missed=$(sed -nE 's/.*(missed|short) by ([0-9]+) ps.*/\2/p' <<<"$result")
  [ -n "$missed" ] && slack=-$missed
fi
path=$(grep -F '[FLOW-046]' "$out/$unit.log" | tail -1)
path_from=$(sed -nE 's/.*runs from ([^ ]+) to .*/\1/p' <<<"$path")
path_to=$(sed -nE 's/.*runs from [^ ]+ to ([^ ;,]+).*/\1/p' <<<"$path")
borders=none
if [ -n "${SYNTH_KEEP:-}" ]; then
  borders=timed
  grep -qF 'across borders of modules is not known' <<<"$result" && borders=unknown
fi
# with kept modules the last section counts the whole design again
macro_names="^(fake(regfile|ram)"
for module in ${SYNTH_BLACKBOX:-}; do
  macro_names+="|$module\$"
done
macros=$(awk -v names="$macro_names)" '/^=== design hierarchy ===/ {n = 0} $NF ~ names {n += $1} END {print n + 0}' \
  "$out/$unit.stat.txt")
if [ -z "$cells" ] || [ -z "$slack" ]; then
  echo "$unit $lanes failed (no result note in $out/$unit.log: $result)"
  exit 1
fi
echo "$unit $lanes $cells ${registers:-?} $macros $slack $borders ${path_from:-?} ${path_to:-?}"
