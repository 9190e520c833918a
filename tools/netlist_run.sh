#!/usr/bin/env bash
# Usage: netlist_run.sh BUILD_DIR TOP NETLIST CELL_DIR SEED THREADS PASS_LINE SOURCES_AND_PLUSARGS...
# Runs a testbench on a synthesized netlist in poppy, from X, with the ASAP7 cell models of
# CELL_DIR and no timing. Passes only when poppy exits 0 after running the design and the log
# holds a line that starts with PASS_LINE.
set -u
dir=$1
top=$2
netlist=$3
cell_dir=$4
seed=$5
threads=$6
pass_line=$7
shift 7

mkdir -p "$dir"
rm -f "$dir/status" "$dir/usage" "$dir/sim.log"

if [ ! -s "$netlist" ]; then
  echo "[netlist] no netlist at $netlist (make netlist)"
  exit 1
fi
cells=("$cell_dir"/*RVT*.v "$cell_dir/empty.v")
for file in "${cells[@]}"; do
  if [ ! -f "$file" ]; then
    echo "[netlist] cell model $file not found"
    exit 1
  fi
done

# No -initreg and no --x-initial: every flop, latch and RAM bit starts unknown.
/usr/bin/time -f '%e %M' -o "$dir/usage" \
  poppy sim --cache "$dir/cache" --status "$dir/status" --status-ended --top "$top" --seed "$seed" \
  --timescale-override 1ps/1ps -nospecify --threads "$threads" \
  "${cells[@]}" "$netlist" "$@" > "$dir/sim.log" 2>&1
result=$?
grep -v 'warning: violation: unique case' "$dir/sim.log" | grep -E '^\[|poppy|FATAL|ERROR|Error|error' | tail -60

if [ -s "$dir/usage" ]; then
  read -r seconds kilobytes < <(tail -1 "$dir/usage")
  echo "[netlist] $top: ${seconds} s, peak memory $((kilobytes / 1024)) MB"
fi
if [ -s "$dir/status" ]; then
  echo "[netlist] status: $(tr '\n' ' ' < "$dir/status")"
fi
if ! grep -q '^ran' "$dir/status" 2> /dev/null; then
  echo "[netlist] $top did not run (exit $result)"
  exit 1
fi
if [ "$result" -ne 0 ]; then
  echo "[netlist] $top failed (exit $result)"
  exit 1
fi
if ! grep -q "^$pass_line" "$dir/sim.log"; then
  echo "[netlist] $top: no line '$pass_line' in the log"
  exit 1
fi
echo "[netlist] $top passed"
