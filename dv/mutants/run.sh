#!/usr/bin/env bash
# Run the mutant table: each deliberate fault is applied to a copy of the design
#   run.sh [UNIT...]    only rows of these units (default: the units in units.list)
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
table=dv/mutants/mutants.tsv
out=build/mutants
sim=${SIM_WRAPPER:-tools/sim.sh}
mkdir -p "$out"

if [ $# -gt 0 ]; then
  units=" $* "
else
  units=" $(grep -vE '^\s*(#|$)' dv/mutants/units.list | tr '\n' ' ') "
fi

killed=0
survived=0
unbuilt=0
while IFS=$'\t' read -r id file line kind old new test; do
  [ "$id" = "id" ] && continue
  unit=$(basename "$file" .v | sed -E 's/^smb_//; s/_.*//')
  case "$units" in *" $unit "*) ;; *) continue ;; esac

  # Apply the fault to a copy
  work="$out/$id"
  rm -rf "$work"
  mkdir -p "$work"
  cp -r rtl dv tools "$work/"
  current=$(sed -n "${line}p" "$file" | sed -E 's/^[[:space:]]+//')
  if [ "$current" != "$old" ]; then
    echo "$id: line $file:$line no longer holds the drawn text"
    unbuilt=$((unbuilt + 1))
    continue
  fi
  python3 - "$work/$file" "$line" "$old" "$new" <<'PY'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
lines[number - 1] = indent + new
open(path, "w").write("\n".join(lines))
PY

  # Run the test that should catch it
  spec=$(grep -E "^$test[[:space:]]" dv/tests.list | head -n 1)
  if [ -z "$spec" ]; then
    echo "$id: test $test is not in the test list"
    survived=$((survived + 1))
    continue
  fi
  read -r _ top seed rest <<<"$spec"
  # shellcheck disable=SC2086
  (cd "$work" && timeout "${MUTANT_TIMEOUT:-900}" "$sim" "$root/$work/sim.log" "$top" "$seed" $rest)
  rc=$?
  log="$work/sim.log"
  if grep -qiE "syntax error|error: .*(undeclared|unknown|cannot)|elaboration" "$log"; then
    echo "$id ($unit, $kind): does not build"
    unbuilt=$((unbuilt + 1))
  elif [ $rc -eq 124 ]; then
    echo "$id ($unit, $kind): wall-clock time-out, not a kill"
    survived=$((survived + 1))
  elif [ $rc -ne 0 ] || ! grep -Eq '^[[:space:]]*[1-9][0-9]* passed, 0 failed' "$log"; then
    echo "$id ($unit, $kind): killed by $test"
    killed=$((killed + 1))
  else
    echo "$id ($unit, $kind): SURVIVED $test"
    survived=$((survived + 1))
  fi
done <"$table"

echo "mutants: $killed killed, $survived survived, $unbuilt not built"
[ "$survived" -eq 0 ]
