#!/usr/bin/env bash
# Synthesis of one unit for the layout
#   pnr_synth.sh UNIT OUT_DIR LIST.f SDC THREADS [DEFINE]...
set -u
if [ $# -lt 5 ]; then
  echo "usage: tools/pnr_synth.sh UNIT OUT_DIR LIST.f SDC THREADS [DEFINE]..." >&2
  exit 2
fi
unit=$1
out=$2
list=$3
sdc=$4
threads=$5
shift 5
if ! command -v gatesyn >/dev/null 2>&1; then
  echo "pnr: gatesyn is not installed" >&2
  exit 1
fi

# Keep the synthesis steps beside the netlist, as hints for the equivalence check
defines=()
for name in "$@"; do
  defines+=("define=$name")
done
mkdir -p "$out"
rm -f "$out/summary.txt" "$out/$unit.v"
echo "pnr: $unit: synthesis on $threads threads"
if ! gatesyn "$(dirname "$0")/synth.tcl" top="$unit" list="$list" sdc="$sdc" out="$out" \
  threads="$threads" stages="$out/stages" "${defines[@]}" >"$out/synth.log" 2>&1; then
  echo "pnr: $unit: synthesis failed, see $out/synth.log" >&2
  exit 1
fi
grep '^synth:' "$out/synth.log" | tail -1
