#!/usr/bin/env bash
# Prove mutants equivalent to the design
#   run.sh [ID...]    default: every mutant in equivalent.tsv
#   EQUIV_TIMEOUT=SECONDS run.sh    limit of each proof (600 by default); a time-out is not a proof
# Each mutant is applied to a copy of rtl/ exactly as the mutant runner does and compared
# with the design by ID.eqy (eqy), ID.ys (yosys equivalence passes on the one module) or
# ID.sby (a miter proved at the reduced sizes of the formal runs, from a common zero start).
set -u
root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"
table=dv/mutants/mutants.tsv
out=${EQUIV_OUT:-build/equiv}
limit=${EQUIV_TIMEOUT:-600}

if [ $# -gt 0 ]; then
  ids=("$@")
else
  mapfile -t ids < <(grep -E '^M[0-9]+' dv/mutants/equivalent.tsv | cut -f1)
fi

export root table out limit

prove_one() {
  local id=$1 row file line old new work status start=$SECONDS
  row=$(grep -P "^$id\t" "$table")
  IFS=$'\t' read -r _ file line _ old new _ <<<"$row"
  work="$out/$id"
  echo "$id: $file:$line"

  # Copy the design twice and apply the fault to the gate copy
  rm -rf "$work"
  mkdir -p "$work/gold" "$work/gate"
  cp -r rtl "$work/gold/"
  cp -r rtl "$work/gate/"
  current=$(sed -n "${line}p" "$file" | sed -E 's/^[[:space:]]+//')
  if [ "$current" != "$old" ]; then
    echo "$id: line gone" >"$work/result"
    return
  fi
  python3 - "$work/gate/$file" "$line" "$new" <<'PY'
import sys
path, number, new = sys.argv[1], int(sys.argv[2]), sys.argv[3]
lines = open(path).read().split("\n")
old = lines[number - 1]
lines[number - 1] = old[: len(old) - len(old.lstrip())] + new
open(path, "w").write("\n".join(lines))
PY

  # Run the proof: eqy, a yosys equivalence script, or a miter proved by sby
  cp dv/mutants/equiv/*.v dv/mutants/equiv/*.sv "$work/" 2>/dev/null
  if [ -f "dv/mutants/equiv/$id.eqy" ]; then
    cp "dv/mutants/equiv/$id.eqy" "$work/"
    (cd "$work" && timeout "$limit" eqy -f "$id.eqy" >proof.log 2>&1)
  elif [ -f "dv/mutants/equiv/$id.ys" ]; then
    cp "dv/mutants/equiv/$id.ys" "$work/"
    (cd "$work" && timeout "$limit" yosys -q -l proof.log "$id.ys" >/dev/null 2>&1)
  else
    dv/formal/small_defs.sh "$work/gold/rtl/smb_defs.vh" "$work/gold/small/smb_defs.vh" >/dev/null
    dv/formal/small_defs.sh "$work/gate/rtl/smb_defs.vh" "$work/gate/small/smb_defs.vh" >/dev/null
    cp "dv/mutants/equiv/$id.sby" "$work/"
    (cd "$work" && timeout "$limit" sby -f "$id.sby" >proof.log 2>&1)
  fi
  status=$?
  if [ $status -eq 0 ]; then
    echo "$id: equivalent" >"$work/result"
  else
    echo "$id: NOT PROVED (see $work/proof.log)" >"$work/result"
  fi
  echo "$id: proof ended in $((SECONDS - start)) s"
}
export -f prove_one

# Run the proofs side by side, then list their results in order
for id in "${ids[@]}"; do
  rm -f "$out/$id/result"
done
printf '%s\n' "${ids[@]}" | xargs -P "${JOBS:-$(nproc)}" -I{} bash -c 'prove_one "$1"' _ {}
failed=0
for id in "${ids[@]}"; do
  result=$(cat "$out/$id/result" 2>/dev/null || echo "$id: NOT PROVED (no result)")
  echo "$result"
  [ "$result" = "$id: equivalent" ] || failed=$((failed + 1))
done

echo "equivalence: $((${#ids[@]} - failed)) proved, $failed not proved"
[ "$failed" -eq 0 ]
