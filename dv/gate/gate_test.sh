#!/bin/bash
# Usage: dv/gate/gate_test.sh CASE [SEED]
# One top-level case on the synthesized netlist, with the port checkers and
# the scoreboard of the RTL testbench and a build folder of its own.
set -u
if [ $# -lt 1 ] || [ $# -gt 2 ]; then
  echo "usage: $0 CASE [SEED]" >&2
  exit 2
fi
name=$1
seed=${2:-}
cd "$(dirname "$0")/../.."

build=build/gate
netlist=$build/64x16/gsic_top_netlist.v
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

# Rebuild when the netlist or a listed source is newer than the binary
sources=$(grep -v '^[-+]' dv/gate/gate_top.f; echo dv/gate/gate_top.f)
stale=1
if [ -x "$binary" ]; then
  stale=$(find $sources -newer "$binary" 2>&1 | head -1)
fi
if [ -n "$stale" ]; then
  echo "building $binary"
  start=$(date +%s)
  if ! verilator --binary --timing --assert -j 2 -Irtl --x-assign unique --x-initial unique \
      -Wno-fatal -Wno-lint -Wno-style -f dv/gate/gate_top.f --top-module gsic_tb_top \
      -Mdir "$build/obj" > "$build/build.log" 2>&1; then
    tail -30 "$build/build.log"
    echo "FAIL gate-test $name: testbench build failed, see $build/build.log"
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
