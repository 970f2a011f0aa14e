#!/bin/bash
# Usage: dv/checkers/tests/run.sh CHECKER
# Builds tb_CHECKER once with the checker and runs every trace of
# CHECKER.traces, each line a trace and the rule its first failure must
# name (PASS for a trace that must break none).
set -u
if [ $# -ne 1 ]; then
  echo "usage: $0 CHECKER" >&2
  exit 2
fi
name=$1
cd "$(dirname "$0")/../../.."
build=build/checker_tests/$name
mkdir -p "$build"

if ! verilator --binary --timing --assert -j "${JOBS:-2}" -Irtl -Wno-fatal -Wno-lint -Wno-style \
    dv/tb/gsic_tb_pkg.sv "dv/checkers/gsic_$name.sv" "dv/checkers/tests/tb_$name.sv" \
    --top-module "tb_$name" -Mdir "$build/obj" > "$build/build.log" 2>&1; then
  tail -20 "$build/build.log"
  echo "FAIL tb_$name: build"
  exit 1
fi

passed=0
failed=0
while IFS=: read -r trace rule; do
  log=$build/$trace.log
  "$build/obj/Vtb_$name" +trace="$trace" > "$log" 2>&1
  first=$(grep -m1 -E '^(PASS|FAIL) ' "$log")
  if [ "$rule" = PASS ]; then
    [[ $first == "PASS $trace:"* ]] && result=PASS || result=FAIL
  else
    [[ $first == "FAIL $trace: $rule:"* ]] && result=PASS || result=FAIL
  fi
  echo "$result $trace: ${first:-no verdict, see $log}"
  if [ $result = PASS ]; then passed=$((passed + 1)); else failed=$((failed + 1)); fi
done < "dv/checkers/tests/$name.traces"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
