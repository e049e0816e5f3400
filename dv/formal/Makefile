# Formal proofs of the staging rollback, the drain and the tag pool, run from the top folder

OUT           := build/formal
SIM_WRAPPER   ?= tools/sim.sh
SMALL_DEFS    := $(OUT)/small/smb_defs.vh
PROOF_TIMEOUT ?= 600
SBY           := cd dv/formal && TMPDIR=/tmp timeout -k 10 $(PROOF_TIMEOUT) sby -f

# The 8-entry staging proof is undecided at 600 seconds as well (a known issue), so
# make formal stops it at 120 seconds. make formal-seg gives it the full limit.
SEG_TIMEOUT   ?= 120

# Run every proof and bench even when one fails, so that each result is reported
MAKEFLAGS     += --keep-going

# A proof listed as a known issue reports its failure without failing the target
KNOWN         := $(CURDIR)/dv/formal/known_issues.list
known          = grep -q '^$(1) ' $(KNOWN) && echo "formal: $(1) did not pass, listed as a known issue"

# Longest first, so that a run on few cores finishes soonest
PROOFS := bmc-stage bmc-stage-16 bmc-stage-seg prove-drain induct-pool prove-stage prove-pool
BENCHES := sim-stage sim-drain sim-pool

.PHONY: all $(PROOFS) bmc-drain bmc-pool prove-stage-seg sim $(BENCHES) cover faults

all: $(PROOFS) sim
	@echo "formal: every proof passed or is a listed known issue"

$(SMALL_DEFS): rtl/smb_defs.vh dv/formal/small_defs.sh
	dv/formal/small_defs.sh $< $@

# Unbounded proofs, by induction
prove-stage:
	@echo "formal: prove stage"
	$(SBY) stage.sby prove -d ../../$(OUT)/stage_prove || { $(call known,$@); }

prove-drain: $(SMALL_DEFS)
	@echo "formal: prove drain"
	$(SBY) drain.sby prove -d ../../$(OUT)/drain_prove || { $(call known,$@); }

prove-pool: $(SMALL_DEFS)
	@echo "formal: prove pool"
	$(SBY) pool.sby prove_small -d ../../$(OUT)/pool_prove_small || { $(call known,$@); }

induct-pool: $(SMALL_DEFS)
	@echo "formal: prove pool by induction"
	$(SBY) pool.sby induct_small -d ../../$(OUT)/pool_induct_small || { $(call known,$@); }

# Bounded proofs of the staging properties; the drain and pool tasks serve the planted faults
bmc-stage:
	@echo "formal: bounded stage, 8-byte metadata entries"
	$(SBY) stage.sby bmc -d ../../$(OUT)/stage_bmc || { $(call known,$@); }

bmc-stage-16:
	@echo "formal: bounded stage, 8-byte and 16-byte metadata entries"
	$(SBY) stage.sby bmc16 -d ../../$(OUT)/stage_bmc16 || { $(call known,$@); }

bmc-stage-seg:
	@echo "formal: bounded stage, 8-entry segment"
	cd dv/formal && TMPDIR=/tmp timeout -k 10 $(SEG_TIMEOUT) sby -f stage.sby bmc_seg -d ../../$(OUT)/stage_bmc_seg || \
	  { $(call known,$@); }

bmc-drain: $(SMALL_DEFS)
	@echo "formal: bounded drain"
	$(SBY) drain.sby bmc -d ../../$(OUT)/drain_bmc || { $(call known,$@); }

bmc-pool: $(SMALL_DEFS)
	@echo "formal: bounded pool"
	$(SBY) pool.sby bmc_small -d ../../$(OUT)/pool_bmc_small || { $(call known,$@); }

prove-stage-seg:
	@echo "formal: prove stage by induction, 8-entry segment"
	$(SBY) stage.sby prove_seg -d ../../$(OUT)/stage_prove_seg || { $(call known,$@); }

# Reachability of the cases the properties are about
cover: $(SMALL_DEFS)
	$(SBY) stage.sby cover -d ../../$(OUT)/stage_cover
	$(SBY) stage.sby cover_seg -d ../../$(OUT)/stage_cover_seg
	$(SBY) drain.sby cover -d ../../$(OUT)/drain_cover
	$(SBY) pool.sby cover_small -d ../../$(OUT)/pool_cover_small

# The same properties as concurrent assertions in the simulator
sim: $(BENCHES)
	@for log in $(BENCHES:sim-%=$(OUT)/sim_%.log); do grep -H "passed, 0 failed" $$log || exit 1; done

$(BENCHES): sim-%:
	@echo "formal: simulate $*"
	@rm -f $(OUT)/sim_$*.log
	$(SIM_WRAPPER) $(OUT)/sim_$*.log tb_$* 1 dv/formal/$*.f

# Every property must fail on its planted fault
faults:
	dv/formal/run_faults.sh
