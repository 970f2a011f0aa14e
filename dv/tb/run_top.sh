#!/bin/bash
# Usage: dv/tb/run_top.sh CASE [SEED]
set -u
if [ $# -lt 1 ] || [ $# -gt 2 ]; then
  echo "usage: $0 CASE [SEED]" >&2
  exit 2
fi
name=$1
seed=${2:-}
cd "$(dirname "$0")/../.."

cases=build/top/cases
mkdir -p "$cases"

# Case folder from the generator
rm -rf "${cases:?}/$name"
if ! PYTHONPATH=dv/model python3 -m gsic_model.cases "$name" --out "$cases/$name" > "$cases/$name.gen.log" 2>&1; then
  tail -20 "$cases/$name.gen.log"
  echo "FAIL $name: case generator failed"
  exit 1
fi

# The case's build line names its gsic_top size, 64x16 without one. Each
# size has its own testbench build, shared by every case of that size.
size=$(awk '$1 == "build" {print $2}' "$cases/$name/setup.txt")
size=${size:-64x16}
if ! [[ $size =~ ^([0-9]+)x([0-9]+)$ ]]; then
  echo "FAIL $name: setup.txt has build '$size', expected NUM_ANTxMAX_LAYERS"
  exit 1
fi
num_ant=${BASH_REMATCH[1]}
max_layers=${BASH_REMATCH[2]}
build=build/top
[ "$size" = 64x16 ] || build=build/top_$size
binary=$build/obj/Vgsic_tb_top
mkdir -p "$build"

# Rebuilt when a listed source is newer. The lock keeps parallel runs from
# building over each other.
exec 9> "$build/build.lock"
flock 9
sources=$(grep -v '^[-+]' dv/tb/top.f; echo dv/tb/top.f; find rtl -type f)
stale=1
if [ -x "$binary" ]; then
  stale=$(find $sources -newer "$binary" 2>&1 | head -1)
fi
if [ -n "$stale" ]; then
  echo "building $binary"
  if ! verilator --binary --timing --assert -j 2 -Irtl --x-assign unique --x-initial unique \
      -Wno-fatal -Wno-lint -Wno-style -f dv/tb/top.f --top-module gsic_tb_top \
      -GNUM_ANT="$num_ant" -GMAX_LAYERS="$max_layers" \
      -Mdir "$build/obj" > "$build/build.log" 2>&1; then
    tail -30 "$build/build.log"
    echo "FAIL $name: testbench build failed, see $build/build.log"
    exit 1
  fi
fi
flock -u 9

# Run from a random initial state drawn from the case's seed or the one given
log=$cases/$name${seed:+.seed$seed}.log
seed=${seed:-$(awk '$1 == "seed" {print $2}' "$cases/$name/setup.txt")}
args=("+case=$cases/$name" +verilator+rand+reset+2 "+seed=$seed" "+verilator+seed+$seed")
"$binary" "${args[@]}" > "$log" 2>&1
status=$?
grep -E "^(PASS|FAIL)|^  seed|completion slot|scoreboard" "$log"
if [ $status -ne 0 ] || ! grep -q "^PASS $name\$" "$log"; then
  grep -q "^FAIL" "$log" || { tail -20 "$log"; echo "FAIL $name: simulator exited with status $status"; }
  echo "log: $log"
  exit 1
fi
exit 0
