#!/usr/bin/env bash
# Synthesis of the whole design and of each unit alone
set -u

usage="usage: tools/synth.sh -o DIR -f LIST.f -s FILE.sdc -t TOP [-D DEFINE]... [UNIT]..."
out=""
list=""
sdc=""
top=""
defines=()
while getopts "o:f:s:t:D:" flag; do
  case $flag in
    o) out=$OPTARG ;;
    f) list=$OPTARG ;;
    s) sdc=$OPTARG ;;
    t) top=$OPTARG ;;
    D) defines+=("define=$OPTARG") ;;
    *) echo "$usage" >&2; exit 2 ;;
  esac
done
shift $((OPTIND - 1))
units=("$@")
if [ -z "$out" ] || [ -z "$list" ] || [ -z "$sdc" ] || [ -z "$top" ]; then
  echo "$usage" >&2
  exit 2
fi
if ! command -v gatesyn >/dev/null 2>&1; then
  echo "synth: gatesyn is not installed" >&2
  exit 1
fi

script_dir=$(dirname "$0")
threads=$(nproc)
mkdir -p "$out"
start=$(date +%s)

# Run one synthesis into its own folder, keeping its log
run_one() {
  local name=$1
  local thread_count=$2
  shift 2
  mkdir -p "$out/$name"
  rm -f "$out/$name/summary.txt"
  if gatesyn "$script_dir/synth.tcl" top="$name" list="$list" sdc="$sdc" out="$out/$name" \
    threads="$thread_count" "${defines[@]}" "$@" >"$out/$name/synth.log" 2>&1; then
    echo "synth: $name finished, $(grep '^slack' "$out/$name/summary.txt")"
  else
    echo "synth: $name failed, see $out/$name/synth.log" >&2
  fi
}

# Start the whole design, then the units alone on the remaining cores
keep=()
for unit in "${units[@]}"; do
  keep+=("keep=$unit")
done
echo "synth: $top with ${#units[@]} units kept, $threads threads"
run_one "$top" "$threads" "${keep[@]}" &
top_job=$!

unit_jobs=$((threads > 2 ? threads - 1 : 1))
for unit in "${units[@]}"; do
  while [ "$(jobs -rp | wc -l)" -gt "$unit_jobs" ]; do
    sleep 1
  done
  echo "synth: $unit alone"
  run_one "$unit" 1 &
done
wait

# Check that every run left its summary
failed=()
done_runs=()
for name in "$top" "${units[@]}"; do
  if [ -s "$out/$name/summary.txt" ]; then
    done_runs+=("$name")
  else
    echo "synth: no result for $name" >&2
    failed+=("$name")
  fi
done
if [ ${#done_runs[@]} -eq 0 ]; then
  exit 1
fi

# Assemble the report
report=$out/report.txt
field() {
  awk -v key="$2" '$1 == key { print $2; exit }' "$out/$1/summary.txt"
}
worst_path() {
  awk -v kind="$2" '
    $1 == "path" && !found {
      from_reg = ($3 ~ /\//)
      to_reg = ($4 ~ /\//)
      if (kind == "any" || (from_reg && to_reg)) {
        print $2, $3, $4
        found = 1
      }
    }
    END {
      if (!found) {
        print "none among the worst paths"
      }
    }' "$out/$1/summary.txt"
}
{
  echo "Synthesis at the slow corner, one 400 MHz clock"
  echo
  printf "%-10s %9s %9s %7s %11s %10s\n" "Design" "Cells" "Flops" "Macros" "Area (um2)" "Slack (ps)"
  for name in "${done_runs[@]}"; do
    printf "%-10s %9s %9s %7s %11s %10s\n" "$name" "$(field "$name" cells)" \
      "$(field "$name" registers)" "$(field "$name" macros)" "$(field "$name" area)" \
      "$(field "$name" slack)"
  done
  for name in "${failed[@]}"; do
    printf "%-10s failed, see %s\n" "$name" "$out/$name/synth.log"
  done
  echo
  echo "The first row is the whole design with its units kept in place. The other rows"
  echo "are each unit synthesized alone under the same constraints, so a path from or"
  echo "to a unit port carries the full port delay. Slack is the synthesis estimate of"
  echo "the layout, with wires, clock tree and port buffers."
  echo
  if [ -s "$out/$top/summary.txt" ]; then
    echo "Macros in the whole design"
    echo
    awk '$3 ~ /^fakeregfile_/ { printf "%-20s %5d\n", $3, $1 }' "$out/$top/cells_flat.txt"
    echo
  fi
  echo "Worst path of each design (slack, from, to)"
  echo
  for name in "${done_runs[@]}"; do
    printf "%-10s %s\n" "$name" "$(worst_path "$name" any)"
  done
  echo
  echo "Worst path between registers (slack, from, to)"
  echo
  for name in "${done_runs[@]}"; do
    printf "%-10s %s\n" "$name" "$(worst_path "$name" reg)"
  done
  echo
  echo "Failing paths"
  echo
  for name in "${done_runs[@]}"; do
    awk -v name="$name" '$1 == "path" && $2 < 0 { printf "%-10s %s %s %s\n", name, $2, $3, $4 }' \
      "$out/$name/summary.txt"
  done >"$out/failing.txt"
  if [ -s "$out/failing.txt" ]; then
    cat "$out/failing.txt"
  else
    echo "none"
  fi
  echo
  echo "Run time $(($(date +%s) - start)) s on $threads cores"
} >"$report"

echo "synth: report in $report, $(($(date +%s) - start)) s in all"
cat "$report"
if [ ${#failed[@]} -ne 0 ]; then
  echo "synth: ${#failed[@]} runs failed: ${failed[*]}" >&2
  exit 1
fi
