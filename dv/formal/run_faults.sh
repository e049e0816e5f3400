#!/usr/bin/env bash
# Apply each one-line fault to a copy of the RTL and check that its proof fails
#   run_faults.sh [FAULT_NUMBER...]
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
out=$root/build/formal/faults
limit=${FAULT_TIMEOUT:-150}
sim=$root/${SIM_WRAPPER:-tools/sim.sh}
mkdir -p "$out"
export TMPDIR=/tmp

mapfile -t rows < <(grep -vE '^\s*(#|$)' "$root/dv/formal/faults.list")
pass=0
fail=0
for index in "${!rows[@]}"; do
  number=$((index + 1))
  if [ $# -gt 0 ] && ! printf ' %s ' "$@" | grep -q " $number "; then
    continue
  fi
  IFS='|' read -r harness file old new property <<<"${rows[$index]//\\|/$'\x01'}"
  old=${old//$'\x01'/|}
  new=${new//$'\x01'/|}
  work=$out/$number
  rm -rf "$work"
  mkdir -p "$work/rtl" "$work/dv/formal" "$work/build/formal"
  cp "$root"/rtl/*.v "$root"/rtl/*.vh "$work/rtl/"
  cp "$root"/dv/formal/*.sv "$root"/dv/formal/*.svh "$root"/dv/formal/*.sby "$root"/dv/formal/*.f "$root"/dv/formal/small_defs.sh \
    "$work/dv/formal/"
  "$root/dv/formal/small_defs.sh" "$work/rtl/smb_defs.vh" "$work/build/formal/small/smb_defs.vh" >/dev/null

  # Replace the matched text of exactly one line, ignoring spacing
  if ! "$root/dv/mutants/apply_fault.py" --replace text -- "$work/rtl/$file" "$old" "$new"; then
    echo "fault $number ($harness, $property): FAILED, line not found once in $file"
    fail=$((fail + 1))
    continue
  fi

  # Check the metadata bound with both entry sizes
  task=bmc
  if [ "$property" = p_meta_room ]; then
    task=bmc16
  fi

  # Pool properties proved without a bound are left out of its bounded proof
  if [ "$harness" = pool ]; then
    case "$property" in
      p_exclusive | p_ready_bound) task=bmc_small ;;
      *) task=prove_small ;;
    esac
  fi
  start=$SECONDS
  (cd "$work/dv/formal" && timeout "$limit" sby -f "$harness.sby" "$task" -d ../../build/formal/run >"$work/sby.log" 2>&1)
  failed=$(grep -oE "(failed assertion|Assert failed in [a-z_]+:) [^ ]*" "$work/sby.log" | sed 's/.* //; s/.*\.//; s/\\//' | sort -u | tr '\n' ' ')

  # Another property may fail first, so look further for this one
  if [[ " $failed" != *" $property "* ]]; then
    sed -i -E 's/smtbmc (yices|bitwuzla)$/smtbmc --keep-going \1/' "$work/dv/formal/$harness.sby"
    (cd "$work/dv/formal" && timeout "$limit" sby -f "$harness.sby" "$task" -d ../../build/formal/run >"$work/sby.log" 2>&1)
    failed=$(grep -oE "(failed assertion|Assert failed in [a-z_]+:) [^ ]*" "$work/sby.log" | sed 's/.* //; s/.*\.//; s/\\//' | sort -u | tr '\n' ' ')
  fi
  # The random bench with the concurrent assertions, for information
  if (cd "$work" && "$sim" "$work/sim.log" "tb_$harness" 1 "dv/formal/$harness.f"); then
    simulated="not caught by the simulator"
  else
    simulated="caught by the simulator"
  fi

  if [[ " $failed" == *" $property "* ]]; then
    echo "fault $number ($harness, $property): caught in $((SECONDS - start)) s, failed: $failed, $simulated"
    pass=$((pass + 1))
  else
    echo "fault $number ($harness, $property): FAILED, proof ended with '${failed:-no counterexample}'"
    fail=$((fail + 1))
  fi
done
echo "$pass caught, $fail missed"
[ "$fail" -eq 0 ]
