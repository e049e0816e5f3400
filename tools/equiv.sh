#!/usr/bin/env bash
# Equivalence of a routed netlist and its RTL
#   equiv.sh UNIT NETLIST.v STAGES_DIR OUT_DIR LIST.f WALL_SECONDS [DEFINE]...
# Writes OUT_DIR/result.txt: one line, "proved", "not equivalent" or "no answer".
set -u
if [ $# -lt 6 ]; then
  echo "usage: tools/equiv.sh UNIT NETLIST.v STAGES_DIR OUT_DIR LIST.f WALL_SECONDS [DEFINE]..." >&2
  exit 2
fi
unit=$1
netlist=$2
stages=$3
out=$4
list=$5
wall=$6
shift 6
defines=()
for name in "$@"; do
  defines+=(-D "$name")
done
for tool in gatesyn eqcheck; do
  if ! command -v $tool >/dev/null 2>&1; then
    echo "equiv: $tool is not installed" >&2
    mkdir -p "$out"
    echo "no answer ($tool is not installed)" >"$out/result.txt"
    exit 1
  fi
done
if [ ! -s "$netlist" ]; then
  echo "equiv: $unit: no netlist at $netlist" >&2
  mkdir -p "$out"
  echo "no answer (no routed netlist)" >"$out/result.txt"
  exit 1
fi

platform=${FLOW_HOME:?set FLOW_HOME}/platforms/asap7
lib_dir=$platform/lib/NLDM
libs=()
for name in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs+=("$lib_dir/asap7sc7p5t_$name")
done
macros=(fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64)
for macro in "${macros[@]}"; do
  libs+=("$lib_dir/$macro.lib")
done

# Stage the inputs one folder below the real folder the check runs in
rm -rf "$out"
mkdir -p "$out/in"
out=$(cd "$out" && pwd -P)
cp "$netlist" "$out/in/net.v"
cp -r "$stages" "$out/in/stages"
rtl_list=$(cd "$(dirname "$list")" && pwd -P)/$(basename "$list")
list_dir=$(dirname "$rtl_list")/..

# Write the reference, with the macros as boxes compared at their pins
lib_words=()
for lib in "${libs[@]}"; do
  lib_words+=(--lib "$lib")
done
box_words=()
for macro in "${macros[@]}"; do
  box_words+=(--blackbox "$macro")
done
echo "equiv: $unit: writing the reference"
if ! (cd "$list_dir" && gatesyn ref --top "$unit" "${lib_words[@]}" "${box_words[@]}" "${defines[@]}" \
  --findings "$out/findings.txt" -o "$out/in/ref.v" -f "$rtl_list") >"$out/ref.log" 2>&1; then
  echo "equiv: $unit: the reference could not be written, see $out/ref.log" >&2
  echo "no answer (no reference)" >"$out/result.txt"
  exit 1
fi
golden_x=free
if grep -Eq '^(x|undriven|full_case|parallel_case)\b' "$out/findings.txt" 2>/dev/null; then
  golden_x=dont_care
fi

# Write the job
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$unit'"
  echo "verilog_design2_top: '$unit'"
  printf "liberty_files: ["
  first=1
  for lib in "${libs[@]}"; do
    [ $first -eq 1 ] || printf ", "
    printf "'%s'" "$lib"
    first=0
  done
  echo "]"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  echo "hints: ['in/stages']"
  echo "budget_wall_s: $wall"
  echo "report_json: report.json"
  echo "log_file: eqcheck.log"
} >"$out/job.yaml"

# Run the check; only exit 0 is a proof
echo "equiv: $unit: checking, at most $wall s"
(cd "$out" && eqcheck --config job.yaml) >"$out/run.log" 2>&1
status=$?
case $status in
  0) result="proved" ;;
  1) result="not equivalent" ;;
  2) result="no answer (exit 2)" ;;
  *) result="no answer (exit $status)" ;;
esac
echo "$result" >"$out/result.txt"
echo "equiv: $unit: $result"
[ $status -eq 0 ]
