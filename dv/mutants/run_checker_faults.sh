#!/usr/bin/env bash
# Apply each deliberate checker fault to a copy of the design and require its assertion to fire
#   run_checker_faults.sh [ID...]
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
list=dv/mutants/checker_faults.tsv
out=build/checker_faults
sim=${SIM_WRAPPER:-tools/sim.sh}
mkdir -p "$out"

caught=0
missed=0
while IFS=$'\t' read -r id file test assertion old new; do
  case "$id" in T*) ;; *) continue ;; esac
  if [ $# -gt 0 ] && ! printf ' %s ' "$@" | grep -q " $id "; then
    continue
  fi
  work=$out/$id
  rm -rf "$work"
  mkdir -p "$work"
  cp -r rtl dv tools "$work/"

  # Replace the one line that matches, ignoring spacing
  if ! dv/mutants/apply_fault.py --replace line -- "$work/$file" "$old" "$new"; then
    echo "$id: FAILED, the line is not found exactly once in $file"
    missed=$((missed + 1))
    continue
  fi

  # Run the test from its line of the test list
  spec=$(grep -E "^$test[[:space:]]" dv/tests.list | head -n 1)
  if [ -z "$spec" ]; then
    echo "$id: FAILED, test $test is not in the test list"
    missed=$((missed + 1))
    continue
  fi
  read -r _ top seed rest <<<"$spec"
  echo "$id: running $test"
  # shellcheck disable=SC2086
  (cd "$work" && timeout "${FAULT_TIMEOUT:-900}" "$sim" "$root/$work/sim.log" "$top" "$seed" $rest)

  # The assertion itself must stop the run, not another check
  if grep -qE "Scope: .*\.$assertion\$" "$work/sim.log"; then
    echo "$id: caught by $assertion in $test"
    caught=$((caught + 1))
  else
    fired=$(grep -oE "Scope: [^ ]+" "$work/sim.log" | head -n 1 | sed 's/.*\.//')
    echo "$id: FAILED, $assertion did not fire in $test, first failure: ${fired:-none}"
    missed=$((missed + 1))
  fi
done <"$list"

echo "checker faults: $caught caught, $missed missed"
[ "$missed" -eq 0 ] && [ "$caught" -gt 0 ]
