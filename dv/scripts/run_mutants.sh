#!/usr/bin/env bash
# Runs mutant rows, each on its own copy of the tree, against the test named in its row.
# Usage: run_mutants.sh [unit ...]   (no unit: every row; MUTANT_IDS="M39 M40" picks rows)
set -u
table=dv/mutants/table.tsv
out=build/mutants
jobs=${MUTANT_JOBS:-$(nproc)}
limit=${MUTANT_TIMEOUT:-2400}
mkdir -p "$out"
. dv/scripts/known_issues.sh
[ -f "$table" ] || { echo "FAIL mutants: no table"; exit 1; }

# Tests in order of their usual run time, longest first. A row whose test is
# not listed starts first, so that a new slow test is never left to the end.
slow_first="unit-rtx_buf unit-sess_exec unit-fast_path unit-tx_sched unit-sess_table test-top
  unit-host_dma unit-ram_map unit-rx_parse"

rank() {
  local position=0 name
  for name in $slow_first; do
    position=$((position + 1))
    [ "$name" = "$1" ] && { echo "$position"; return; }
  done
  echo 0
}

run_one() {
  local id=$1 unit=$2 test=$3
  local dir=$out/$id
  dv/scripts/wait_memory
  rm -rf "$dir"
  mkdir -p "$dir"
  tar --exclude=./build --exclude=./.git -cf - . | tar -xf - -C "$dir"
  if ! python3 dv/scripts/mutants.py apply "$id" "$dir" >"$dir.apply.log" 2>&1; then
    echo "GONE $id $unit: $(cat "$dir.apply.log")"
    return
  fi
  # Rows whose test is listed in MUTANT_COVERAGE_TESTS build as the CI's
  # instrumented test phases do, to reuse their objects
  local flags=
  [[ " ${MUTANT_COVERAGE_TESTS:-} " != *" $test "* ]] || flags=COVERAGE=1
  timeout "$limit" make --no-print-directory -C "$dir" $flags "$test" >"$dir.log" 2>&1
  local rc=$?
  local fails real
  fails=$(grep -E '^FAIL' "$dir.log")
  # A failure of a test listed in the known issues fails without the mutant
  # as well, so it is no kill
  fails=$(while IFS= read -r line; do
    name=${line#FAIL }
    name=${name%%:*}
    known_line "$name" "${line#*: }" >/dev/null || echo "$line"
  done <<<"$fails")
  real=$(grep -vE 'wall-clock time-out|: exit 124[,:]' <<<"$fails")
  # Some unit targets keep the Verilator output in their own build logs and
  # print only a FAIL line, so those logs are searched for the error as well
  if grep -qsE 'Exiting due to ([0-9]|too many)' "$dir.log" $(find "$dir/build" -name '*.log' 2>/dev/null); then
    echo "NOBUILD $id $unit: mutant does not build"
  elif [ "$rc" -eq 124 ]; then
    echo "TIMEOUT $id $unit: no result within ${limit} s, not a kill"
  elif [ -n "$real" ] || { [ "$rc" -ne 0 ] && [ -z "$fails" ]; }; then
    echo "KILLED $id $unit: $test"
  elif [ -n "$fails" ]; then
    echo "TIMEOUT $id $unit: a run of $test hit its wall-clock limit, not a kill"
  elif grep -qE "^$id:" dv/mutants/waivers.txt 2>/dev/null; then
    echo "WAIVED $id $unit: survives $test, waived in dv/mutants/waivers.txt"
  elif known_line "$id" "survives $test" >/dev/null; then
    echo "KNOWN $id $unit: survives $test, listed as a known issue"
  else
    echo "SURVIVED $id $unit: $test passes with the mutant"
  fi
  rm -rf "$dir"
}
export -f run_one
export out limit

# One failing test kills a row, so the top-level list stops at its first
# failure that no known issue excuses
export TOP_STOP_AFTER_FAIL=1

units=" $* "
ids=" ${MUTANT_IDS:-} "
grep -v '^#' "$table" | tail -n +2 | while IFS=$'\t' read -r id unit file line kind old new test; do
  [ -z "${MUTANT_IDS:-}" ] || [[ $ids == *" $id "* ]] || continue
  if [ $# -eq 0 ] || [[ $units == *" $unit "* ]]; then
    printf '%s\t%s\t%s\t%s\n' "$(rank "$test")" "$id" "$unit" "$test"
  fi
done | sort -s -n -k1,1 | cut -f2- \
  | xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$1" "$2"' | sort | tee "$out/results.txt"

killed=$(grep -c '^KILLED' "$out/results.txt" || true)
known=$(grep -c '^KNOWN' "$out/results.txt" || true)
waived=$(grep -c '^WAIVED' "$out/results.txt" || true)
survived=$(grep -c '^SURVIVED' "$out/results.txt" || true)
timeouts=$(grep -c '^TIMEOUT' "$out/results.txt" || true)
nobuild=$(grep -c '^NOBUILD' "$out/results.txt" || true)
gone=$(grep -c '^GONE' "$out/results.txt" || true)
echo "mutants: $killed killed, $survived survived, $waived waived, $known known survivors, $timeouts timed out, $nobuild not built, $gone gone"
[ "$survived" -eq 0 ] && [ "$timeouts" -eq 0 ]
