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
                 smb_pi smb_cq smb_be smb_err smb_hif

LINT_VERILATOR := verilator --lint-only -Wall -Irtl -f $(RTL_LIST) --top-module $(TOP)
LINT_SLANG     := slang -f $(RTL_LIST) --top $(TOP) -Weverything --error-limit 50
RTL_SOURCES    := $(wildcard rtl/*.v)

.PHONY: all lint elab test coverage soak formal mutants model synth clean

all: lint elab test

# Lint the shipped build
lint:
	@echo "lint: Verilator"
	$(LINT_VERILATOR)
	@echo "lint: slang"
	$(LINT_SLANG)
	@echo "lint: formatting of $(words $(RTL_SOURCES)) RTL files"
	@status=0; for file in $(RTL_SOURCES); do \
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
	  dv/verilator/unreachable_bins.list

# Random top-level tests on fresh seeds, outside CI
SOAK_RUNS ?= 200
soak:
	SIM_WRAPPER=$(SIM_WRAPPER) dv/soak.sh $(TEST_LIST) $(SOAK_RUNS) $(SOAK_SEED)

# Proofs of the staging rollback, the drain and the tag pool, and their assertions in simulation
formal:
	$(MAKE) -j2 -f dv/formal/Makefile SIM_WRAPPER=$(SIM_WRAPPER)

# Deliberate faults applied to copies of the design
mutants:
	SIM_WRAPPER=$(SIM_WRAPPER) dv/mutants/run.sh

# Protocol models, outside CI
model:
	$(MAKE) -C dv/model

# Synthesize the whole design and each unit alone at the slow corner
synth:
	$(SYNTH_CMD) -o $(SYNTH_DIR) -f $(RTL_LIST) -s syn/$(TOP).sdc -t $(TOP) \
	  $(addprefix -D ,$(SYNTH_DEFINES)) $(SYNTH_UNITS)

clean:
	rm -rf build
