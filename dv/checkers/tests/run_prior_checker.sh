#!/bin/bash
# Usage: dv/checkers/tests/run_prior_checker.sh
# Builds tb_prior_checker once and runs every trace: the legal ones must
# pass, and each broken one must stop on its own rule.
set -u
cd "$(dirname "$0")/../../.."
build=build/prior_checker
mkdir -p "$build"

if ! verilator --binary --timing --assert -j "${JOBS:-2}" -Irtl -Wno-fatal -Wno-lint -Wno-style \
    dv/tb/gsic_tb_pkg.sv dv/checkers/gsic_prior_checker.sv dv/checkers/tests/tb_prior_checker.sv \
    --top-module tb_prior_checker -Mdir "$build/obj" > "$build/build.log" 2>&1; then
  tail -20 "$build/build.log"
  echo "FAIL tb_prior_checker: build"
  exit 1
fi

# Trace and the rule its first failure must name, PASS for none
traces="legal:PASS
legal_cut:PASS
legal_late:PASS
y_early:y after its priors
y_order:y reads in job order
prior_4k:prior burst cut
prior_twice:prior beats once each
prior_skip:prior bursts in address order
prior_last_missing:prior burst cut
soft_no_reads:prior stream complete
prior_outside:prior burst inside the stream
prior_past_cut:prior stop at the cut
prior_arid:read IDs
sic_outside:job areas"

passed=0
failed=0
while IFS=: read -r trace rule; do
  log=$build/$trace.log
  "$build/obj/Vtb_prior_checker" +trace="$trace" > "$log" 2>&1
  first=$(grep -m1 -E '^(PASS|FAIL) ' "$log")
  if [ "$rule" = PASS ]; then
    [[ $first == "PASS $trace:"* ]] && result=PASS || result=FAIL
  else
    [[ $first == "FAIL $trace: $rule:"* ]] && result=PASS || result=FAIL
  fi
  echo "$result $trace: ${first:-no verdict, see $log}"
  if [ $result = PASS ]; then passed=$((passed + 1)); else failed=$((failed + 1)); fi
done <<< "$traces"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
