# Samburu-NVMe layout settings for ASAP7

# Lay out the whole design or one unit, such as SMB_UNIT=smb_h2d
SMB_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
SMB_UNIT ?= smb_top

export PLATFORM    = asap7
export DESIGN_NAME = $(SMB_UNIT)
export DESIGN_NICKNAME = samburu_$(SMB_UNIT)

# Sources and constraints
export VERILOG_FILES = $(addprefix $(SMB_HOME)/,$(filter %.v,$(file < $(SMB_HOME)/rtl/smb_top.f)))
export VERILOG_INCLUDE_DIRS = $(SMB_HOME)/rtl
export VERILOG_DEFINES = -D SMB_ASAP7_MACROS
export SDC_FILE = $(SMB_HOME)/syn/smb_top.sdc

# Sign off on the clock's own uncertainty, without the margin kept for synthesis
export SMB_SYNTH_MARGIN = 0

# Register-file macros behind the RAM wrapper
SMB_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(SMB_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(SMB_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Time at the slow corner, check hold at the fast one. The macro libraries have a
# single corner, so both lists end with them.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Repair hold to a margin before routing, because the routed wires of the fast
# corner took up to 6 ps from paths that had just met. smb_h2d gets 40 ps, because
# routing took up to 24 ps from its register paths into the tuple memory's macros, and
# smb_ctag too, because routing took up to 32 ps from the join's per-tag flag paths.
SMB_WIDE_HOLD_UNITS = smb_h2d smb_ctag
export HOLD_SLACK_MARGIN = $(if $(filter $(SMB_UNIT),$(SMB_WIDE_HOLD_UNITS)),40,20)

# Floorplan. The units past 40,000 cells carry several 512-bit paths and get a
# larger core. smb_hif has 5,564 pins since it carries the buffer-DRAM write data of
# two clients, which need 534 um of die edge at the default pin spacing of two tracks.
SMB_LARGE_UNITS = smb_qctx smb_dptr smb_h2d smb_ctag smb_d2h smb_err
SMB_PIN_BOUND_UNITS = smb_hif
export CORE_UTILIZATION = $(if $(filter $(SMB_UNIT),$(SMB_LARGE_UNITS)),30,$(if $(filter $(SMB_UNIT),$(SMB_PIN_BOUND_UNITS)),7,40))
export PLACE_DENSITY = 0.60
# Give each macro 5 um beside its pin face, where a 128x64 register file has a
# signal pin on every third M4 track, so the wires that leave a face have room
# before the next macro. At 2 um the macro columns of smb_d2h stood 2.7 um apart.
export MACRO_PLACE_HALO = 5 2


# Time the reset from clock tree synthesis on, once placement has buffered it
export PRE_CTS_TCL = $(SMB_HOME)/syn/time_reset.tcl
export POST_CTS_TCL = $(SMB_HOME)/syn/repair_hold.tcl

# Enter the macros' pins from outside their faces
export PRE_GLOBAL_ROUTE_TCL = $(SMB_HOME)/syn/macro_pin_keepout.tcl

# Report both corners, the worst paths and the unrouted nets for the table
export POST_FINAL_REPORT_TCL = $(SMB_HOME)/syn/final_checks.tcl
