#!/usr/bin/env bash
# usage: gate_sim.sh STIMULUS OUTPUT SOURCE_WORDS... (see README.rst)
set -euo pipefail

stimulus=$1
output=$2
shift 2
out=$(dirname "$output")
mkdir -p "$out"
log=$out/sim.log

# cell models are library files, read without their specify blocks
cell_args=()
for cell in ${GATE_CELLS:-}; do
  if [ ! -f "$cell" ]; then
    echo "gate_sim: no cell model $cell"
    exit 1
  fi
  cell_args+=(-v "$cell")
done
if [ ${#cell_args[@]} -gt 0 ]; then
  cell_args=(-nospecify "${cell_args[@]}")
fi
define_args=()
for define in ${GATE_DEFINES:-}; do
  define_args+=(-D "$define")
done

rm -f "$output"
command=(poppy sim --top "${GATE_TOP:-tb_gate}" --timescale 1ns/1ps --seed 1
  --threads "${GATE_THREADS:-1}" --build-threads "${GATE_THREADS:-1}"
  "${define_args[@]}" "${cell_args[@]}" "$@" "+stimulus=$stimulus" "+log=$output" "+max_cycles=${GATE_MAX_CYCLES:-20000}")
echo "${command[*]}" >"$log"

# The run is stopped when its memory passes GATE_MEM_GB, because a large
# netlist can take the machine's memory before it reaches its first cycle. The
# simulator forks a child that shares its pages, so the proportional set sizes
# of the process tree are summed rather than the resident sizes.
tree_memory() {
  local total child
  total=$(ps -o pss= -p "$1" 2>/dev/null | tr -d ' ')
  total=${total:-0}
  for child in $(pgrep -P "$1"); do
    total=$((total + $(tree_memory "$child")))
  done
  echo "$total"
}

start=$(date +%s)
/usr/bin/time -v -o "$out/time.txt" timeout "${GATE_TIMEOUT:-7200}" "${command[@]}" >>"$log" 2>&1 &
runner=$!
limit_kb=$((${GATE_MEM_GB:-0} * 1024 * 1024))
stopped=""
tree_peak_kb=0
while kill -0 "$runner" 2>/dev/null; do
  sleep 1
  memory=$(tree_memory "$runner")
  [ "$memory" -gt "$tree_peak_kb" ] && tree_peak_kb=$memory
  if [ "$limit_kb" -gt 0 ] && [ -z "$stopped" ] && [ "$memory" -gt "$limit_kb" ]; then
    stopped=memory
    pkill -TERM -P "$runner" || true
  fi
done
status=0
wait "$runner" || status=$?
seconds=$(( $(date +%s) - start ))

peak_kb=$(sed -nE 's/.*Maximum resident set size \(kbytes\): ([0-9]+).*/\1/p' "$out/time.txt" 2>/dev/null || true)
peak=$(awk -v kb="${peak_kb:-0}" 'BEGIN {printf "%.2f", kb / 1048576}')
tree_peak=$(awk -v kb="$tree_peak_kb" 'BEGIN {if (kb > 0) printf "%.2f GB", kb / 1048576; else printf "not sampled"}')
if [ -n "$stopped" ]; then
  echo "gate_sim: stopped above ${GATE_MEM_GB} GB after $seconds s (log $log)"
  exit 1
fi
if [ "$status" -eq 124 ]; then
  echo "gate_sim: timed out after ${GATE_TIMEOUT:-7200} s (log $log)"
  exit 1
fi
errors=$(grep -ciE '(^ *|: )(error|fatal)' "$log" || true)
echo "gate_sim: exit $status, $seconds s, peak $peak GB resident in one process," \
  "$tree_peak proportional in all, $errors error lines (log $log)"
if [ "$status" -ne 0 ] || [ "$errors" -ne 0 ]; then
  { grep -iE '(^ *|: )(error|fatal)' "$log" || tail -5 "$log"; } | head -20
  exit 1
fi
