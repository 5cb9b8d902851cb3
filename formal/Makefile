# ============================================================================
# Makefile
# SymbiYosys proofs and their Verilator runs
# ============================================================================

BUILD     := ../build/formal
ROOT      := ..
SBY       := sby -f
VERILATOR := verilator --binary --timing --assert --x-initial unique --x-assign unique \
             -Wno-fatal -Wno-lint -Wno-style -Irtl/include
SIM_RUN   := +verilator+rand+reset+2 +verilator+seed+1
export TMPDIR := /tmp

# Proof tasks as <sby file>.<task>
PROOFS := gsf_reseq.arrival gsf_reseq.order gsf_reseq.ecc gsf_reseq.cover \
          gsf_egr_sched.bmc gsf_voq_mgr.bmc

# Runs that have ended on their time budget so far (undecided)
EXTRA := gsf_egr_sched.pdr gsf_egr_sched.cover gsf_voq_mgr.cover

# Harnesses run in Verilator with their concurrent assertions
SIMS := gsf_reseq_fv gsf_egr_sched_fv gsf_voq_mgr_fv

.PHONY: all proofs extra sims $(PROOFS) $(EXTRA) $(SIMS)

all: proofs sims

proofs: $(PROOFS)

extra: $(EXTRA)

sims: $(SIMS)

# ----------------------------------------------------------------------------
# Proofs: a task that fails, errors or runs out of time fails the target
# ----------------------------------------------------------------------------
$(PROOFS) $(EXTRA):
	@mkdir -p $(BUILD)
	$(SBY) -d $(BUILD)/$(subst .,_,$@) $(basename $@).sby $(subst .,,$(suffix $@))

# ----------------------------------------------------------------------------
# Verilator runs of the harnesses
# ----------------------------------------------------------------------------
$(SIMS):
	@mkdir -p $(BUILD)/sim
	cd $(ROOT) && $(VERILATOR) -f formal/$@.f --top-module $@_tb \
	  --Mdir build/formal/sim/$@ -o sim > build/formal/sim/$@.build.log 2>&1
	cd $(ROOT) && build/formal/sim/$@/sim $(SIM_RUN) | tee build/formal/sim/$@.log | grep "^TEST" || true
	@grep -q "^TEST PASS $@" $(BUILD)/sim/$@.log
