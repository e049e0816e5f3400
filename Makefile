# Samburu-NVMe build and verification

include tools/tools.mk

TOP        := smb_top
RTL_LIST   := rtl/smb_top.f
TEST_LIST  := dv/tests.list
KNOWN_LIST := dv/known_issues.list
COV_DIR    := build/verilator

SYNTH_DIR     := build/synth
SYNTH_DEFINES := SMB_ASAP7_MACROS
SYNTH_UNITS   := smb_regs smb_qctx smb_arb smb_fetch smb_ctag smb_dptr smb_h2d smb_d2h \
                 smb_pi smb_cq smb_be smb_err smb_hif smb_copy

LINT_VERILATOR  := verilator --lint-only -Wall -Irtl -f $(RTL_LIST) --top-module $(TOP)
LINT_SLANG      := slang -f $(RTL_LIST) --top $(TOP) -Weverything --error-limit 50
RTL_SOURCES     := $(wildcard rtl/*.v)
CHECKER_SOURCES := $(wildcard dv/checkers/*.sv)

PNR_DIR   := build/pnr
PNR_UNITS ?= smb_be smb_pi smb_arb smb_fetch smb_hif smb_regs smb_cq smb_d2h smb_err \
             smb_dptr smb_qctx smb_h2d smb_ctag smb_copy
PNR_CORES ?= 4

# Proofs run at once
JOBS ?= $(shell nproc)

.PHONY: all lint elab test coverage soak formal formal-seg mutants model synth pnr pnr-table gls clean

all: lint elab test

# Lint the shipped build
lint:
	@echo "lint: Verilator"
	$(LINT_VERILATOR)
	@echo "lint: slang"
	$(LINT_SLANG)
	@echo "lint: formatting of $(words $(RTL_SOURCES)) RTL files and $(words $(CHECKER_SOURCES)) checkers"
	@status=0; for file in $(RTL_SOURCES) $(CHECKER_SOURCES); do \
	  verible-verilog-format --verify $$file >/dev/null 2>&1 || { echo "lint: $$file is not formatted"; status=1; }; \
	done; exit $$status

# Refuse latches, loops, undriven and multiply driven nets
elab:
	@echo "elab: $(TOP)"
	$(ELAB_CMD)

# Unit and top-level regression
test:
	SIM_WRAPPER=$(SIM_WRAPPER) dv/run_tests.sh $(TEST_LIST) $(KNOWN_LIST)

# Line and branch coverage of the RTL from the unit and top-level tests
coverage:
	rm -rf $(COV_DIR)/cov
	dv/verilator/run.sh $(TEST_LIST) $(KNOWN_LIST)
	verilator_coverage --write $(COV_DIR)/coverage.dat $(COV_DIR)/cov/*.dat
	verilator_coverage --write-info $(COV_DIR)/coverage.info $(COV_DIR)/coverage.dat
	dv/verilator/report.sh $(COV_DIR)/coverage.info $(COV_DIR)/coverage.dat dv/verilator/exclusions.list 90 \
	  dv/verilator/unreachable_bins.list dv/verilator/unreached_covers.list

# Random top-level tests on fresh seeds, outside CI
SOAK_RUNS ?= 200
soak:
	SIM_WRAPPER=$(SIM_WRAPPER) dv/soak.sh $(TEST_LIST) $(SOAK_RUNS) $(SOAK_SEED)

# Proofs of the staging rollback, the drain and the tag pool, and their assertions in simulation
formal:
	$(MAKE) -j$(JOBS) -f dv/formal/Makefile SIM_WRAPPER=$(SIM_WRAPPER)

# The bounded 8-entry staging proof with its full limit, outside CI
formal-seg:
	$(MAKE) -f dv/formal/Makefile bmc-stage-seg SEG_TIMEOUT=600

# Deliberate faults applied to copies of the design
mutants:
	SIM_WRAPPER=$(SIM_WRAPPER) dv/mutants/run.sh
	SIM_WRAPPER=$(SIM_WRAPPER) dv/mutants/run_checker_faults.sh

# Protocol models, outside CI
model:
	$(MAKE) -C dv/model

# Synthesize the whole design and each unit alone at the slow corner
synth:
	$(SYNTH_CMD) -o $(SYNTH_DIR) -f $(RTL_LIST) -s syn/$(TOP).sdc -t $(TOP) \
	  $(addprefix -D ,$(SYNTH_DEFINES)) $(SYNTH_UNITS)

# Synthesize, place and route each unit alone, one at a time, and prove each routed
# netlist equal to its RTL
pnr:
	@mkdir -p $(PNR_DIR)
	@for unit in $(PNR_UNITS); do \
	  PNR_SYNTH_CMD=$(abspath $(PNR_SYNTH_CMD)) PNR_ROUTER=$(PNR_ROUTER) \
	  EQUIV_CMD=$(abspath $(EQUIV_CMD)) PNR_ROUTER_VARS="$(PNR_ROUTER_VARS)" NUM_CORES=$(PNR_CORES) \
	  syn/pnr.sh $$unit $(PNR_DIR)/$$unit || echo "pnr: $$unit failed"; \
	done
	syn/pnr_table.py $(PNR_DIR) $(PNR_UNITS)

# Table of the layouts already run
pnr-table:
	syn/pnr_table.py $(PNR_DIR) $(PNR_UNITS)

# The synthesized whole design runs prp1_rw and leaves reset with its controls known
gls:
	$(GLS_CMD) build/gls $(RTL_LIST) $(PNR_CORES)

clean:
	rm -rf build
