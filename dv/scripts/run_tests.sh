#!/usr/bin/env bash
# Runs make targets in parallel, collects their PASS/FAIL lines and prints the totals
set -u
logs=${TEST_LOGS:-build/logs}
rm -rf "$logs"
mkdir -p "$logs"
. dv/scripts/known_issues.sh
jobs=${TEST_JOBS:-$(nproc)}

run_target() {
  local target=$1 log=$logs/$1.log rc=0
  dv/scripts/wait_memory
  make --no-print-directory "$target" >"$log" 2>&1 || rc=$?
  echo "$rc" >"$logs/$target.rc"
}
export -f run_target
export logs
printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'run_target {}'

status=0
: >"$logs/results.txt"
for target in "$@"; do
  log=$logs/$target.log
  rc=$(cat "$logs/$target.rc" 2>/dev/null || echo 1)
  # A failure excused by a known issue reports KNOWN and does not count
  while read -r line; do
    name=${line#* }
    name=${name%%:*}
    if [[ $line == FAIL* ]] && known_line "$name" "${line#*: }" >/dev/null; then
      line="KNOWN ${line#FAIL }"
    fi
    echo "$line" | tee -a "$logs/results.txt"
  done < <(grep -E '^(PASS|FAIL|KNOWN)' "$log")
  if [ "$rc" -ne 0 ]; then
    echo "FAIL $target: make exited with $rc (log $log)" | tee -a "$logs/results.txt"
    tail -n 20 "$log"
  elif ! grep -qE '^(PASS|KNOWN)' "$log"; then
    echo "FAIL $target: no test reported a result" | tee -a "$logs/results.txt"
  fi
done
passed=$(grep -cE '^PASS' "$logs/results.txt" || true)
failed=$(grep -cE '^FAIL' "$logs/results.txt" || true)
known_stale "$logs/results.txt"
[ "$failed" -eq 0 ] || status=1
echo "$passed passed, $failed failed"
exit $status
