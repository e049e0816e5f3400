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
unset SIM_CACHE
export root out sim

run_fault() {
  local id=$1 file=$2 test=$3 assertion=$4 old=$5 new=$6
  local work=$out/$id spec top seed rest fired
  rm -rf "$work"
  mkdir -p "$work"
  cp -r rtl dv tools "$work/"

  # Replace the one line that matches, ignoring spacing
  if ! dv/mutants/apply_fault.py --replace line -- "$work/$file" "$old" "$new"; then
    echo "$id: FAILED, the line is not found exactly once in $file" | tee "$work/result"
    return
  fi

  # Run the test from its line of the test list
  spec=$(grep -E "^$test[[:space:]]" dv/tests.list | head -n 1)
  if [ -z "$spec" ]; then
    echo "$id: FAILED, test $test is not in the test list" | tee "$work/result"
    return
  fi
  read -r _ top seed rest <<<"$spec"
  echo "$id: running $test"
  # shellcheck disable=SC2086
  (cd "$work" && timeout "${FAULT_TIMEOUT:-900}" "$sim" "$root/$work/sim.log" "$top" "$seed" $rest)

  # The assertion itself must stop the run, not another check
  if grep -qE "Scope: .*\.$assertion\$" "$work/sim.log"; then
    echo "$id: caught by $assertion in $test" | tee "$work/result"
  else
    fired=$(grep -oE "Scope: [^ ]+" "$work/sim.log" | head -n 1 | sed 's/.*\.//')
    echo "$id: FAILED, $assertion did not fire in $test, first failure: ${fired:-none}" | tee "$work/result"
  fi
}
export -f run_fault

# Select the rows
ids=()
while IFS=$'\t' read -r id _; do
  case "$id" in T*) ;; *) continue ;; esac
  if [ $# -gt 0 ] && ! printf ' %s ' "$@" | grep -q " $id "; then
    continue
  fi
  ids+=("$id")
done <"$list"

# Run the rows side by side
for id in "${ids[@]}"; do
  rm -f "$out/$id/result"
done
for id in "${ids[@]}"; do
  grep -P "^$id\t" "$list"
done | xargs -d '\n' -P "${JOBS:-$(nproc)}" -I{} bash -c 'IFS=$'"'"'\t'"'"' read -r a b c d e f <<<"$1"; run_fault "$a" "$b" "$c" "$d" "$e" "$f"' _ {}

# Count the results in the order of the list
caught=0
missed=0
for id in "${ids[@]}"; do
  if grep -q ': caught by ' "$out/$id/result" 2>/dev/null; then
    caught=$((caught + 1))
  else
    missed=$((missed + 1))
    [ -f "$out/$id/result" ] || echo "$id: FAILED, no result"
  fi
done

echo "checker faults: $caught caught, $missed missed"
[ "$missed" -eq 0 ] && [ "$caught" -gt 0 ]
