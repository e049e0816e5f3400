# Samburu-NVMe build and verification

include tools/tools.mk

TOP        := smb_top
RTL_LIST   := rtl/smb_top.f
TEST_LIST  := dv/tests.list
KNOWN_LIST := dv/known_issues.list

LINT_VERILATOR := verilator --lint-only -Wall -Irtl -f $(RTL_LIST) --top-module $(TOP)
LINT_SLANG     := slang -f $(RTL_LIST) --top $(TOP) -Weverything --error-limit 50

.PHONY: all lint elab test mutants model clean

all: lint elab test

# Lint the shipped build
lint:
	@echo "lint: Verilator"
	$(LINT_VERILATOR)
	@echo "lint: slang"
	$(LINT_SLANG)

# Refuse latches, loops, undriven and multiply driven nets
elab:
	@echo "elab: $(TOP)"
	$(ELAB_CMD)

# Unit and top-level regression
test:
	SIM_WRAPPER=$(SIM_WRAPPER) dv/run_tests.sh $(TEST_LIST) $(KNOWN_LIST)

# Deliberate faults applied to copies of the design
mutants:
	SIM_WRAPPER=$(SIM_WRAPPER) dv/mutants/run.sh

# Protocol models, outside CI
model:
	$(MAKE) -C dv/model

clean:
	rm -rf build
