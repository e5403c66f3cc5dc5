#!/usr/bin/env bash
# Runs the SymbiYosys proofs given as names of dv/formal/<name>.sby and prints one line each,
# with the proof's wall-clock time
set -u
export TMPDIR=/tmp
dir=dv/formal
mkdir -p "${FORMAL_BUILD:-build/formal}"
out=$(cd "${FORMAL_BUILD:-build/formal}" && pwd)
shown=${FORMAL_BUILD:-build/formal}
jobs=${FORMAL_JOBS:-2}
limit=${FORMAL_TIMEOUT:-600}
known=dv/tests/known_issues.txt
. dv/scripts/known_issues.sh

# One proof: a task that ends other than in PASS, or runs out of time, fails
run_proof() {
  local name=$1 log=$out/$1.log rc=0 begin
  rm -rf "$out/$name"
  begin=$(date +%s)
  (cd "$dir" && timeout "$limit" sby -f -d "$out/$name" "$name.sby") >"$log" 2>&1 || rc=$?
  echo "$rc" >"$out/$name.rc"
  echo $(($(date +%s) - begin)) >"$out/$name.time"
}
export -f run_proof
export out dir limit
printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'run_proof {}'

passed=0
failed=0
listed=0
for name in "$@"; do
  log=$out/$name.log
  rc=$(cat "$out/$name.rc" 2>/dev/null || echo 1)
  done_line=$(grep -E 'DONE \(' "$log" | tail -n 1)
  took=$(cat "$out/$name.time" 2>/dev/null || echo '?')
  if [ "$rc" -eq 0 ] && [[ $done_line == *"DONE (PASS, rc=0)"* ]]; then
    echo "PASS formal_$name ($took s)"
    passed=$((passed + 1))
    continue
  fi
  if [ "$rc" -eq 124 ]; then
    reason="timed out after $limit s"
  elif [ -n "$done_line" ]; then
    reason=$(sed -E 's/.*DONE \(([A-Z]+).*/\1/' <<<"$done_line" | tr 'A-Z' 'a-z')
    trace=$(grep -m1 -oE '[^ ]*trace[^ ]*\.vcd' "$log")
    [ -n "$trace" ] && reason="$reason, trace $trace"
  else
    reason="sby exited with $rc, no result"
  fi
  if KNOWN_ISSUES=$known known_line "formal_$name" "$reason" >/dev/null; then
    echo "KNOWN formal_$name: $reason (log $shown/$name.log)"
    listed=$((listed + 1))
  else
    echo "FAIL formal_$name: $reason after $took s (log $shown/$name.log)"
    failed=$((failed + 1))
  fi
done
echo "formal: $passed passed, $failed failed, $listed known"
[ "$failed" -eq 0 ]
