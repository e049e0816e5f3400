#!/usr/bin/env bash
# Layout of one unit: synthesis, the stock flow, equivalence of the routed netlist
#   pnr.sh UNIT OUT_DIR
# The tool commands come from the environment: PNR_SYNTH_CMD, PNR_ROUTER and
# EQUIV_CMD (set by the Makefile), PNR_ROUTER_VARS (further flow variables of the
# router), FLOW_HOME, NUM_CORES and EQUIV_WALL.
set -u
if [ $# -ne 2 ]; then
  echo "usage: syn/pnr.sh UNIT OUT_DIR" >&2
  exit 2
fi
unit=$1
out=$2
for name in PNR_SYNTH_CMD PNR_ROUTER EQUIV_CMD FLOW_HOME; do
  if [ -z "${!name:-}" ]; then
    echo "pnr: $name is not set" >&2
    exit 2
  fi
done
cores=${NUM_CORES:-4}
wall=${EQUIV_WALL:-3600}
home=$(cd "$(dirname "$0")/.." && pwd -P)
rm -rf "$out"
mkdir -p "$out"
out=$(cd "$out" && pwd -P)
times=$out/times.txt
: >"$times"

# Note the wall time of a step
step_start=0
begin_step() {
  step_start=$(date +%s)
}
end_step() {
  echo "$1 $(($(date +%s) - step_start))" >>"$times"
}

# Synthesize the unit alone at the slow corner
begin_step
(cd "$home" && "$PNR_SYNTH_CMD" "$unit" "$out/synth" rtl/smb_top.f syn/smb_top.sdc "$cores" SMB_ASAP7_MACROS)
status=$?
end_step synthesis
if [ $status -ne 0 ] || [ ! -s "$out/synth/$unit.v" ]; then
  echo "pnr: $unit: no netlist, stopping" >&2
  exit 1
fi

# Place and route with the stock flow, from the synthesized netlist
echo "pnr: $unit: place and route on $cores cores, log in $out/flow.log"
begin_step
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$home/syn/config.mk" SMB_UNIT="$unit" \
  WORK_HOME="$out/flow" NUM_CORES="$cores" OPENROAD_EXE="$PNR_ROUTER" \
  SYNTH_NETLIST_FILES="$out/synth/$unit.v" ${PNR_ROUTER_VARS:-} >"$out/flow.log" 2>&1
status=$?
end_step layout
routed=$out/flow/results/asap7/samburu_$unit/base/6_final.v
if [ $status -ne 0 ] || [ ! -s "$routed" ]; then
  echo "pnr: $unit: the flow stopped, see $out/flow.log" >&2
  exit 1
fi
echo "pnr: $unit: routed"

# Prove the routed netlist equal to the RTL
begin_step
(cd "$home" && "$EQUIV_CMD" "$unit" "$routed" "$out/synth/stages" "$out/equiv" rtl/smb_top.f "$wall" SMB_ASAP7_MACROS)
status=$?
end_step equivalence
echo "pnr: $unit: done, $(awk '{ sum += $2 } END { print sum }' "$times") s"
exit $status
