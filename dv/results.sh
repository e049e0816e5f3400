# Results of a regression, for the simulator and Verilator runners

# Say whether a bench log ends in a pass: "N passed, 0 failed" for some N > 0
log_passed() {
  grep -Eq '^[[:space:]]*[1-9][0-9]* passed, 0 failed[[:space:]]*$' "$1"
}

# Count the results of the named tests, each with NAME.result and NAME.log in DIR
#   report_results DIR KNOWN_ISSUES_LIST NAME...
# Print every failure and the totals, and fail on a failure that is not a known issue.
report_results() {
  local dir=$1
  local known=$2
  shift 2
  local name
  local pass=0
  local fail=0
  local unexpected=0
  for name in "$@"; do
    if grep -q '^PASS' "$dir/$name.result" 2>/dev/null; then
      pass=$((pass + 1))
      continue
    fi
    fail=$((fail + 1))
    if grep -qE "^$name( |$)" "$known" 2>/dev/null; then
      echo "known issue: $name (log $dir/$name.log)"
    else
      echo "FAILED: $name (log $dir/$name.log)"
      tail -n 20 "$dir/$name.log" 2>/dev/null | sed 's/^/    /'
      unexpected=$((unexpected + 1))
    fi
  done
  echo "$pass passed, $fail failed"
  [ "$unexpected" -eq 0 ]
}
