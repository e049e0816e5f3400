#!/usr/bin/env bash
# Run the mutant table: each deliberate fault is applied to a copy of the design
#   run.sh [UNIT...]    only rows of these units (default: the units in units.list)
#   MUTANT_IDS="M26 M28" run.sh    only these rows
# A mutant is killed when its test fails by a check, an assertion or the cycle watchdog.
# A build error or a wall-clock time-out is not a kill.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
table=dv/mutants/mutants.tsv
waived=dv/mutants/waivers.tsv
open=dv/mutants/open.tsv
equivalent=dv/mutants/equivalent.tsv
out=build/mutants
export SIM_WRAPPER=${SIM_WRAPPER:-tools/sim.sh}
mkdir -p "$out"
rm -f "$out/equiv.log"

if [ $# -gt 0 ]; then
  units=" $* "
else
  units=" $(grep -vE '^\s*(#|$)' dv/mutants/units.list | tr '\n' ' ') "
fi
export root out

# Compile each copy afresh
unset SIM_CACHE

# Wait for a run and stop it at the first error of the top-level testbench, whose
# checks only print and count their errors and run on to the end of the test. The
# testbench never takes back a printed error, so the test fails either way.
#   stop_at_first_error PID LOG MARK    returns the exit status of the run
stop_at_first_error() {
  local pid=$1 log=$2 mark=$3
  rm -f "$mark"
  while kill -0 "$pid" 2>/dev/null; do
    if grep -qE '^\[cycle [0-9]+\] ERROR ' "$log" 2>/dev/null; then
      grep -m 1 -E '^\[cycle [0-9]+\] ERROR ' "$log" >"$mark"
      kill "$pid" 2>/dev/null
      break
    fi
    sleep 1
  done
  wait "$pid"
}

run_one() {
  local id=$1 file=$2 line=$3 kind=$4 old=$5 new=$6 test=$7
  local unit work current spec top seed rest rc log
  unit=$(basename "$file" .v | sed -E 's/^smb_//; s/_.*//')
  work="$out/$id"
  rm -rf "$work"
  mkdir -p "$work"
  cp -r rtl dv tools "$work/"

  # Apply the fault to the copy
  current=$(sed -n "${line}p" "$file" | sed -E 's/^[[:space:]]+//')
  if [ "$current" != "$old" ]; then
    echo "$id ($unit): line gone" >"$work/result"
    return
  fi
  python3 - "$work/$file" "$line" "$new" <<'PY'
import sys
path, number, new = sys.argv[1], int(sys.argv[2]), sys.argv[3]
lines = open(path).read().split("\n")
old = lines[number - 1]
lines[number - 1] = old[: len(old) - len(old.lstrip())] + new
open(path, "w").write("\n".join(lines))
PY

  # Run the test that should catch it
  spec=$(grep -E "^$test[[:space:]]" dv/tests.list | head -n 1)
  if [ -z "$spec" ]; then
    echo "$id ($unit): test $test is not in the test list" >"$work/result"
    return
  fi
  read -r _ top seed rest <<<"$spec"
  log="$root/$work/sim.log"
  # shellcheck disable=SC2086
  (cd "$work" && exec timeout "${MUTANT_TIMEOUT:-900}" "$SIM_WRAPPER" "$log" "$top" "$seed" $rest) &
  stop_at_first_error "$!" "$log" "$work/stopped"
  rc=$?
  if grep -qE "^[^ ]+:[0-9]+: error:" "$log" && ! grep -q "starts" "$log"; then
    echo "$id ($unit, $kind): does not build" >"$work/result"
  elif [ $rc -eq 124 ]; then
    echo "$id ($unit, $kind): SURVIVED $test (wall-clock time-out)" >"$work/result"
  elif [ -f "$work/stopped" ]; then
    echo "$id ($unit, $kind): killed by $test (stopped at its first error)" >"$work/result"
  elif [ $rc -ne 0 ] || ! grep -Eq '^[[:space:]]*[1-9][0-9]* passed, 0 failed' "$log"; then
    echo "$id ($unit, $kind): killed by $test" >"$work/result"
  else
    echo "$id ($unit, $kind): SURVIVED $test" >"$work/result"
  fi
}
export -f run_one stop_at_first_error

# Select the rows of the chosen units
rows=()
while IFS=$'\t' read -r id file line kind old new test; do
  case "$id" in M*) ;; *) continue ;; esac
  unit=$(basename "$file" .v | sed -E 's/^smb_//; s/_.*//')
  if [ -n "${MUTANT_IDS:-}" ]; then
    case " $MUTANT_IDS " in *" $id "*) rows+=("$id") ;; esac
    continue
  fi
  case "$units" in *" $unit "*) rows+=("$id") ;; esac
done <"$table"
if [ -n "${MUTANT_IDS:-}" ]; then
  echo "Running ${#rows[@]} mutants: $MUTANT_IDS"
else
  echo "Running ${#rows[@]} mutants of units:$units"
fi

# Clear old results and run the rows
for id in "${rows[@]}"; do
  rm -f "$out/$id/result"
done
for id in "${rows[@]}"; do
  grep -P "^$id\t" "$table"
done | xargs -d '\n' -P "${JOBS:-$(nproc)}" -I{} bash -c 'IFS=$'"'"'\t'"'"' read -r a b c d e f g <<<"$1"; run_one "$a" "$b" "$c" "$d" "$e" "$f" "$g"' _ {}

killed=0
survived=0
unbuilt=0
# Repeat the equivalence proof of every survivor listed as equivalent
listed=()
for id in "${rows[@]}"; do
  if ! grep -q killed "$out/$id/result" 2>/dev/null && grep -qP "^$id\t" "$equivalent" 2>/dev/null; then
    listed+=("$id")
  fi
done
if [ ${#listed[@]} -gt 0 ]; then
  echo "Proving ${#listed[@]} listed mutants equivalent: ${listed[*]}"
  EQUIV_OUT=$out/equiv dv/mutants/equiv/run.sh "${listed[@]}" | tee "$out/equiv.log"
fi

known=0
same=0
waived_count=0
for id in "${rows[@]}"; do
  result=$(cat "$out/$id/result" 2>/dev/null || echo "$id: no result")
  echo "$result"
  case "$result" in
    *killed*) killed=$((killed + 1)) ;;
    *"does not build"* | *"line gone"*) unbuilt=$((unbuilt + 1)) ;;
    *)
      if grep -qP "^$id\t" "$equivalent" 2>/dev/null && grep -qx "$id: equivalent" "$out/equiv.log"; then
        echo "  equivalent: $(grep -P "^$id\t" "$equivalent" | cut -f2)"
        same=$((same + 1))
      elif grep -qP "^$id\t" "$equivalent" 2>/dev/null; then
        echo "  equivalence not proved, see $out/equiv/$id/proof.log"
        survived=$((survived + 1))
      elif grep -qP "^$id\t" "$waived" 2>/dev/null; then
        echo "  waived: $(grep -P "^$id\t" "$waived" | cut -f2)"
        waived_count=$((waived_count + 1))
      elif grep -qP "^$id\t" "$open" 2>/dev/null; then
        echo "  known issue: $(grep -P "^$id\t" "$open" | cut -f2)"
        known=$((known + 1))
      else
        survived=$((survived + 1))
      fi
      ;;
  esac
done

echo "mutants: $killed killed, $same proved equivalent, $waived_count waived, $((survived + known)) survived ($known listed as known issues), $unbuilt not built"

# Allow two waivers at most
waivers=$(grep -cP '^M[0-9]+\t' "$waived" 2>/dev/null || true)
if [ "${waivers:-0}" -gt 2 ]; then
  echo "mutants: $waivers waivers, at most 2 are allowed" >&2
  exit 1
fi
[ "$survived" -eq 0 ] && [ "$unbuilt" -eq 0 ]
