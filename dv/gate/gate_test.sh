#!/bin/bash
# Usage: dv/gate/gate_test.sh SIZE CASE [SEED]
# One top-level case on the synthesized netlist of SIZE (64x16 or 16x4), with
# the port checkers and the scoreboard of the RTL testbench.
set -u
if [ $# -lt 2 ] || [ $# -gt 3 ]; then
  echo "usage: $0 SIZE CASE [SEED]" >&2
  exit 2
fi
size=$1
name=$2
seed=${3:-}
cd "$(dirname "$0")/../.."

num_ant=${size%x*}
max_layers=${size#*x}
if ! [[ $size =~ ^[0-9]+x[0-9]+$ ]]; then
  echo "FAIL gate-test $name: size '$size' is not ANTxLAYERS"
  exit 1
fi
build=build/gate/$size
netlist=$build/gsic_top_netlist.v
cases=$build/cases
binary=$build/obj/Vgsic_tb_top
if [ ! -s "$netlist" ]; then
  echo "FAIL gate-test $name: no netlist at $netlist (make gate-netlist)"
  exit 1
fi
command -v verilator > /dev/null || { echo "FAIL gate-test $name: verilator not found"; exit 1; }
mkdir -p "$cases"

# Case folder from the generator
rm -rf "${cases:?}/$name"
if ! PYTHONPATH=dv/model python3 -m gsic_model.cases "$name" --out "$cases/$name" > "$cases/$name.gen.log" 2>&1; then
  tail -20 "$cases/$name.gen.log"
  echo "FAIL gate-test $name: case generator failed"
  exit 1
fi

# A case without a build line is for the full-size testbench
case_size=$(awk '$1 == "build" {print $2}' "$cases/$name/setup.txt")
case_size=${case_size:-64x16}
if [ "$case_size" != "$size" ]; then
  echo "FAIL gate-test $name: the case is for the $case_size build, the netlist is $size"
  exit 1
fi

# Rebuild when the netlist or a listed source is newer than the binary
sources=$(grep -v '^[-+]' dv/gate/gate_top.f; echo dv/gate/gate_top.f "$netlist")
stale=1
if [ -x "$binary" ]; then
  stale=$(find $sources -newer "$binary" 2>&1 | head -1)
fi
if [ -n "$stale" ]; then
  echo "building $binary"
  start=$(date +%s)
  # The 16x4 netlist gives about 140 MB of C++. We compile it in eight groups
  # to keep each compiler run small, and at -O1 rather than -Os to save time.
  if ! verilator --binary --timing --assert -j 2 -Irtl --x-assign unique --x-initial unique \
      --output-groups 8 -MAKEFLAGS OPT_FAST=-O1 \
      -Wno-fatal -Wno-lint -Wno-style -GNUM_ANT="$num_ant" -GMAX_LAYERS="$max_layers" \
      "+define+GSIC_NETLIST_NUM_ANT=$num_ant" "+define+GSIC_NETLIST_MAX_LAYERS=$max_layers" \
      "$netlist" -f dv/gate/gate_top.f --top-module gsic_tb_top \
      -Mdir "$build/obj" > "$build/tb_build.log" 2>&1; then
    tail -30 "$build/tb_build.log"
    echo "FAIL gate-test $name: testbench build failed, see $build/tb_build.log"
    exit 1
  fi
  echo "built in $(( $(date +%s) - start )) s"
fi

# Random initial state from the case's seed or the one given
log=$cases/$name${seed:+.seed$seed}.log
seed=${seed:-$(awk '$1 == "seed" {print $2}' "$cases/$name/setup.txt")}
args=("+case=$cases/$name" +verilator+rand+reset+2 "+seed=$seed" "+verilator+seed+$seed")
start=$(date +%s)
"$binary" "${args[@]}" > "$log" 2>&1
status=$?
echo "ran in $(( $(date +%s) - start )) s"
grep -E "^(PASS|FAIL)|^  seed|completion slot|scoreboard" "$log"
if [ $status -ne 0 ] || ! grep -q "^PASS $name\$" "$log"; then
  grep -q "^FAIL" "$log" || { tail -20 "$log"; echo "FAIL gate-test $name: simulator exited with status $status"; }
  echo "log: $log"
  exit 1
fi
exit 0
