# Tool bindings for the Makefile

# Simulation wrapper used by the regression runner
SIM_WRAPPER := tools/sim.sh

# Elaboration check: latches, loops, undriven and multiply driven nets
ELAB_CMD := gatesyn lint --top smb_top --rules chip --no-latches -f rtl/smb_top.f

# Tools whose presence the CI script checks
TOOL_BINARIES := poppy gatesyn

# Synthesis of the whole design and of each unit alone, slow corner
SYNTH_CMD := tools/synth.sh
