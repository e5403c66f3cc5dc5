# Known-issue lookup shared by the test scripts (sourced, not run)

known_issues=${KNOWN_ISSUES:-dv/tests/known_issues.txt}
export known_issues

# Lines that excuse a failure: "<result>: /<pattern>/ <reason>"
known_entries() {
  [ -f "$known_issues" ] && grep -E '^[A-Za-z0-9_]+: /' "$known_issues"
}
export -f known_entries

# known_line RESULT MESSAGE [LOG]
# Prints the line that excuses a failure and fails when none does. The line
# names the result or, without its _seed<N> suffix, every seed, and its
# pattern matches the failure message. Given the test's log, every error line
# of the log must match as well, and there must be as many as the message's
# error count, so an error the test did not print is never excused.
known_line() {
  local name=$1 message=$2 log=${3:-} base line rest pattern errors count
  base=$(sed -E 's/_seed[0-9]+$//' <<<"$name")
  while IFS= read -r line; do
    [ "${line%%:*}" = "$name" ] || [ "${line%%:*}" = "$base" ] || continue
    rest=${line#*: /}
    pattern=${rest%%/ *}
    grep -qE -- "$pattern" <<<"$message" || continue
    if [ -n "$log" ]; then
      errors=$(sed -nE 's/^\[[0-9]+\] ERROR //p' "$log")
      count=$(sed -nE 's/.*\(([0-9]+) errors\)$/\1/p' <<<"$message")
      [ -z "$count" ] || [ "$count" -eq "$(grep -c . <<<"$errors")" ] || continue
      [ -z "$errors" ] || ! grep -vqE -- "$pattern" <<<"$errors" || continue
    fi
    echo "$line"
    return 0
  done < <(known_entries)
  return 1
}
export -f known_line

# known_stale RESULTS
# A NOTICE for every pattern line whose result ran in RESULTS (lines of
# "PASS|FAIL|KNOWN <result>...") and was excused in none of them
known_stale() {
  local results=$1 line name ran
  while IFS= read -r line; do
    name=${line%%:*}
    ran=$(grep -E "^(PASS|FAIL|KNOWN) ${name}(_seed[0-9]+)?(:|$)" "$results")
    if [ -n "$ran" ] && ! grep -q '^KNOWN' <<<"$ran"; then
      echo "NOTICE known issue $name: its pattern excused no failure of this run"
    fi
  done < <(known_entries)
}
export -f known_stale
