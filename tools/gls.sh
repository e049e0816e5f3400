#!/usr/bin/env bash
# Simulation of the synthesized smb_top netlist
#   gls.sh OUT_DIR LIST.f THREADS
# Synthesizes smb_top into OUT_DIR/synth unless its netlist is newer than the RTL,
# then runs the top-level test prp1_rw and the reset bench on it.
set -u
if [ $# -ne 3 ]; then
  echo "usage: tools/gls.sh OUT_DIR LIST.f THREADS" >&2
  exit 2
fi
out=$1
list=$2
threads=$3
for tool in gatesyn poppy; do
  if ! command -v $tool >/dev/null 2>&1; then
    echo "gls: $tool is not installed" >&2
    exit 1
  fi
done
cells=${FLOW_HOME:?set FLOW_HOME}/platforms/asap7/verilog/stdcell
netlist=$out/synth/smb_top.v
mkdir -p "$out"

# Synthesize the whole design when the RTL is newer than the netlist
stale=0
if [ ! -s "$netlist" ]; then
  stale=1
else
  for source in rtl/*.v rtl/*.vh; do
    if [ "$source" -nt "$netlist" ]; then
      stale=1
    fi
  done
fi
if [ $stale -eq 1 ]; then
  echo "gls: synthesizing smb_top on $threads threads"
  mkdir -p "$out/synth"
  rm -f "$netlist"
  start=$(date +%s)
  if ! gatesyn "$(dirname "$0")/synth.tcl" top=smb_top list="$list" sdc=syn/smb_top.sdc \
    out="$out/synth" threads="$threads" define=SMB_ASAP7_MACROS >"$out/synth/synth.log" 2>&1; then
    echo "gls: synthesis failed, see $out/synth/synth.log" >&2
    exit 1
  fi
  echo "gls: synthesized in $(($(date +%s) - start)) s, $(grep '^synth: smb_top: [0-9]' "$out/synth/synth.log")"
else
  echo "gls: using $netlist"
fi

# List the netlist, the kit's cell models and the macro models
{
  echo "+incdir+rtl"
  echo "$netlist"
  for model in "$cells"/asap7sc7p5t_*_RVT_TT_*.v "$cells"/empty.v; do
    echo "$model"
  done
  echo "-f dv/models/macros.f"
} >"$out/netlist.f"

# Run one simulation of the netlist, from unknown state, without cell delays
status=0
run_sim() {
  local name=$1
  local top=$2
  shift 2
  local start
  start=$(date +%s)
  echo "gls: $name"
  if poppy sim --error-exit 1 --stop-after-errors 1 --timescale 1ns/1ps -nospecify \
    -f "$out/netlist.f" "$@" --top "$top" --seed 1 >"$out/$name.log" 2>&1 \
    && grep -q "^1 passed, 0 failed" "$out/$name.log"; then
    echo "gls: $name passed in $(($(date +%s) - start)) s"
  else
    echo "gls: $name failed, see $out/$name.log" >&2
    status=1
  fi
}
run_sim prp1_rw tb_top -f dv/tb/tb.f +define+SMB_NETLIST +TEST=prp1_rw
run_sim reset_x tb_reset_x -f dv/gls/tb_reset_x.f
exit $status
