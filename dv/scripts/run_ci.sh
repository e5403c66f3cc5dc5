#!/usr/bin/env bash
# make ci: lint, elab, unit tests, mutants and the top-level tests side by side, with the time of each phase
set -uo pipefail
log=build/ci
mkdir -p "$log"
rm -f "$log/phases.tsv"
start=$(date +%s)

# Runs one phase and records its wall-clock time
phase() {
  local name=$1 begin rc=0
  shift
  begin=$(date +%s)
  "$@" || rc=$?
  printf '%s\t%s\n' "$name" $(($(date +%s) - begin)) >>"$log/phases.tsv"
  return $rc
}

# Every phase starts at once, the top-level testbench build at a higher
# priority than the rest. The top-level mutant row sits late in the mutant
# order, so it normally finds the testbench objects in the compiler cache.
phase lint nice -n 10 make --no-print-directory lint >"$log/lint.log" 2>&1 &
lint=$!
phase elab nice -n 10 make --no-print-directory elab >"$log/elab.log" 2>&1 &
elab=$!
phase "unit tests" nice -n 10 make --no-print-directory test-unit >"$log/unit.log" 2>&1 &
unit=$!
phase mutants nice -n 10 make --no-print-directory mutants-ci >"$log/mutants.log" 2>&1 &
mutants=$!

status=0
phase "top-level build" make --no-print-directory top-build || status=1
phase "top-level tests" env TEST_LOGS=build/logs/top bash dv/scripts/run_tests.sh test-top \
  >"$log/top.log" 2>&1 || status=1

for job in lint elab unit mutants; do
  wait "${!job}" || status=1
done
for job in lint elab unit top mutants; do
  echo "== $job"
  cat "$log/$job.log"
done

passed=$(cat build/logs/unit/results.txt build/logs/top/results.txt 2>/dev/null | grep -c '^PASS')
failed=$(cat build/logs/unit/results.txt build/logs/top/results.txt 2>/dev/null | grep -c '^FAIL')
printf '%s\t%s\n' total $(($(date +%s) - start)) >>"$log/phases.tsv"

echo "== wall-clock time of each phase"
for name in lint elab mutants "unit tests" "top-level build" "top-level tests" total; do
  awk -F'\t' -v name="$name" '$1 == name { printf "%-16s %5d s\n", name, $2; found = 1 }
    END { if (!found) printf "%-16s not run\n", name }' "$log/phases.tsv"
done
echo "tests: $passed passed, $failed failed"
exit $status
