# Known-issue lookup shared by the test scripts (sourced, not run)

known_issues=${KNOWN_ISSUES:-dv/tests/known_issues.txt}
export known_issues

# Prints the known-issue line of a result name and fails when there is none.
# A line names the result itself or, without its _seed<N> suffix, every seed.
known_line() {
  local name=$1 base
  base=$(sed -E 's/_seed[0-9]+$//' <<<"$name")
  [ -f "$known_issues" ] || return 1
  grep -m1 -E "^${name}([: ]|$)" "$known_issues" || grep -m1 -E "^${base}([: ]|$)" "$known_issues"
}
export -f known_line
