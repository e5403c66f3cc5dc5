#!/usr/bin/env bash
# make ci: every check side by side, with the wall-clock time of each phase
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

# The formal phase needs its make target, and a missing target fails
formal() {
  local out rc=0 result
  if ! make --no-print-directory -n formal >/dev/null 2>&1; then
    echo "FAIL formal: no formal target in the Makefile"
    return 1
  fi
  # The proofs run at the priority of the top-level build and with a longer
  # limit, because behind the niced compiles of the other phases a proof that
  # takes a minute alone ran past 600 s
  out=$(FORMAL_TIMEOUT=1500 make --no-print-directory formal 2>&1) || rc=$?
  echo "$out"
  result=$(grep -E '^formal: [0-9]+ passed, [0-9]+ failed' <<<"$out" | tail -1)
  if [ -z "$result" ]; then
    echo "FAIL formal: no result line"
    return 1
  fi
  [[ $result == *" 0 failed"* ]] || rc=1
  return $rc
}

# The tests run once, on builds instrumented for coverage with assertions on,
# and the coverage report reads the data of that run. The unit mutants keep
# their own plain builds.
export COVERAGE=1
rm -rf build/coverage

# Every phase starts at once, the top-level testbench build at a higher
# priority than the rest. The unit targets and mutant rows start one at a time
# and only while memory is left, because together they can take more than the
# machine has. The top-level mutant row builds with the flags of the top-level
# build, so its compile reuses that build's objects through ccache. It waits
# for the lock held here until that build ends, and stops at its first failing
# test.
export JOB_GATE_LOCK=$PWD/$log/job_gate.lock
export TOP_BUILD_LOCK=$PWD/$log/top_build.lock
exec 9>"$TOP_BUILD_LOCK"
flock 9
phase lint nice -n 10 make --no-print-directory lint >"$log/lint.log" 2>&1 &
lint=$!
phase elab nice -n 10 make --no-print-directory elab >"$log/elab.log" 2>&1 &
elab=$!
phase formal formal >"$log/formal.log" 2>&1 &
formal=$!
phase "unit tests" nice -n 10 make --no-print-directory test-unit >"$log/unit.log" 2>&1 &
unit=$!
phase mutants nice -n 10 env -u COVERAGE MUTANT_COVERAGE_TESTS=test-top \
  make --no-print-directory mutants-ci >"$log/mutants.log" 2>&1 &
mutants=$!

status=0
phase "top-level build" env -u TOP_BUILD_LOCK make --no-print-directory top-build || status=1
flock -u 9
phase "top-level tests" env TEST_LOGS=build/logs/top bash dv/scripts/run_tests.sh test-top \
  >"$log/top.log" 2>&1 || status=1

wait "$unit" || status=1
phase coverage make --no-print-directory coverage-report >"$log/coverage.log" 2>&1 || status=1

for job in lint elab formal mutants; do
  wait "${!job}" || status=1
done
for job in lint elab unit top mutants formal coverage; do
  echo "== $job"
  cat "$log/$job.log"
done

passed=$(cat build/logs/unit/results.txt build/logs/top/results.txt 2>/dev/null | grep -c '^PASS')
failed=$(cat build/logs/unit/results.txt build/logs/top/results.txt 2>/dev/null | grep -c '^FAIL')
printf '%s\t%s\n' total $(($(date +%s) - start)) >>"$log/phases.tsv"

echo "== wall-clock time of each phase"
for name in lint elab formal mutants "unit tests" "top-level build" "top-level tests" coverage total; do
  awk -F'\t' -v name="$name" '$1 == name { printf "%-16s %5d s\n", name, $2; found = 1 }
    END { if (!found) printf "%-16s not run\n", name }' "$log/phases.tsv"
done
echo "tests: $passed passed, $failed failed"
exit $status
