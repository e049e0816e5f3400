# Tool bindings for the Makefile

# Simulation wrapper used by the regression runner
SIM_WRAPPER := tools/sim.sh

# Elaboration check: latches, loops, undriven and multiply driven nets
ELAB_CMD := gatesyn lint --top smb_top --rules chip --no-latches -f rtl/smb_top.f

# Tools whose presence the CI script checks
TOOL_BINARIES := poppy gatesyn

# Synthesis of the whole design and of each unit alone, slow corner
SYNTH_CMD := tools/synth.sh

# Layout of one unit: synthesis with its steps kept, the router under the stock
# flow, and the equivalence check of the routed netlist
PNR_SYNTH_CMD := tools/pnr_synth.sh
PNR_ROUTER    := $(shell command -v laypnr)
EQUIV_CMD     := tools/equiv.sh

# Give the virtual port clock the arrival of the clock tree from each step on
PNR_ROUTER_VARS := POST_FLOORPLAN_TCL=$(abspath tools/align_port_clock.tcl)

# Simulation of the synthesized whole design with the kit's cell models
GLS_CMD := tools/gls.sh
