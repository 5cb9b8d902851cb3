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
TIMES     := $(BUILD)/times.txt
export TMPDIR := /tmp

# ----------------------------------------------------------------------------
# Tasks as <sby file>.<task>
# ----------------------------------------------------------------------------
RESEQ   := gsf_reseq.warm_order gsf_reseq.warm_arrival gsf_reseq.cross_order \
           gsf_reseq.cross_arrival gsf_reseq.arrival gsf_reseq.order \
           gsf_reseq.expiry gsf_reseq.clear \
           gsf_reseq.reach_lost gsf_reseq.reach_behind gsf_reseq.reach_wrap \
           gsf_reseq.reach_warm_lost gsf_reseq.reach_warm_behind gsf_reseq.reach_warm_wrap \
           gsf_reseq.reach_cross \
           gsf_reseq.reach_free gsf_reseq.reach_ecc
CREDIT  := gsf_credit_tbl.balance_sign gsf_credit_tbl.send_balance gsf_credit_tbl.send_none \
           gsf_credit_tbl.more gsf_credit_tbl.bal_set gsf_credit_tbl.answered \
           gsf_credit_tbl.reach_bal gsf_credit_tbl.reach_send gsf_credit_tbl.reach_empty \
           gsf_credit_tbl.reach_return gsf_credit_tbl.reach_grant gsf_credit_tbl.reach_freeze
EGRESS  := gsf_egr_sched.init_space gsf_egr_sched.init_counts gsf_egr_sched.init_turns \
           gsf_egr_sched.init_start gsf_egr_sched.reserved_fit \
           gsf_egr_sched.unreserved_fit gsf_egr_sched.unreserved_whole \
           gsf_egr_sched.no_floor gsf_egr_sched.ghost gsf_egr_sched.flows \
           gsf_egr_sched.reach_wait gsf_egr_sched.reach_grant gsf_egr_sched.reach_lost \
           gsf_egr_sched.reach_large gsf_egr_sched.reach_return gsf_egr_sched.reach_resync \
           gsf_egr_sched.reach_refresh gsf_egr_sched.reach_regrant gsf_esched_pick.pdr \
           gsf_esched_pick.reach_skip
REFINE  := gsf_ram_refine.timer gsf_ram_refine.flow gsf_ram_refine.window \
           gsf_ram_refine.ready gsf_ram_refine.end gsf_ram_refine.code
VOQ     := gsf_voq_mgr.bmc gsf_voq_mgr.bmc_load16 gsf_voq_mgr.bmc_load12 \
           gsf_voq_mgr.reach_deq gsf_voq_mgr.reach_flush gsf_voq_mgr.reach_release \
           gsf_voq_mgr.reach_push gsf_voq_mgr.reach_load12_empty \
           gsf_voq_mgr.reach_load16_empty gsf_voq_mgr.reach_load16_refill \
           gsf_voq_mgr.reach_load16_flush_return gsf_voq_mgr.reach_load16_retake \
           gsf_voq_mgr.reach_load16_deq_remove

# Longest runs first, so that make -j starts them early
PROOFS  := $(RESEQ) $(VOQ) $(EGRESS) $(CREDIT) $(REFINE)

# Harnesses run in Verilator with their concurrent assertions
SIMS    := gsf_reseq_fv gsf_credit_tbl_fv gsf_egr_sched_fv gsf_voq_mgr_fv

.PHONY: all proofs sims $(PROOFS) $(SIMS)

all: proofs sims

proofs: $(PROOFS)

sims: $(SIMS)

# ----------------------------------------------------------------------------
# Proofs: a task that fails, errors, runs out of time or misses its goal
# fails the target
# ----------------------------------------------------------------------------
$(PROOFS):
	@mkdir -p $(BUILD)
	@start=$$(date +%s); \
	$(SBY) -d $(BUILD)/$(subst .,_,$@) $(basename $@).sby $(subst .,,$(suffix $@)) \
	  > $(BUILD)/$(subst .,_,$@).log 2>&1; \
	status=$$?; \
	result=$$(cut -d' ' -f1 $(BUILD)/$(subst .,_,$@)/status 2>/dev/null); \
	step=$$(sed -n 's/.*asserted in frame \([0-9]*\).*/\1/p' $(BUILD)/$(subst .,_,$@).log | head -n 1); \
	case "$@:$$status" in *.reach_*:0) result="goal reached at step $$step";; esac; \
	line="formal: $@ $${result:-ERROR} in $$(( $$(date +%s) - start )) s"; \
	echo "$$line"; echo "$$line" >> $(TIMES); \
	if [ $$status -ne 0 ]; then tail -n 20 $(BUILD)/$(subst .,_,$@).log; fi; \
	exit $$status

# ----------------------------------------------------------------------------
# Verilator runs of the harnesses
# ----------------------------------------------------------------------------
$(SIMS):
	@mkdir -p $(BUILD)/sim
	@start=$$(date +%s); \
	cd $(ROOT) && $(VERILATOR) -f formal/$@.f --top-module $@_tb \
	  --Mdir build/formal/sim/$@ -o sim > build/formal/sim/$@.build.log 2>&1 && \
	build/formal/sim/$@/sim $(SIM_RUN) > build/formal/sim/$@.log 2>&1; \
	grep "^TEST" build/formal/sim/$@.log; \
	line="formal: $@ simulation in $$(( $$(date +%s) - start )) s"; \
	echo "$$line"; echo "$$line" >> build/formal/times.txt; \
	grep -q "^TEST PASS $@" build/formal/sim/$@.log

# ----------------------------------------------------------------------------
# Resequencer harness after the prelude of the warm tasks
# ----------------------------------------------------------------------------
# Same parameters as the warm tasks, from reset, so that the prelude and the
# traffic after the window clear also run with every concurrent assertion
gsf_reseq_fv: gsf_reseq_fv_warm

.PHONY: gsf_reseq_fv_warm

gsf_reseq_fv_warm:
	@mkdir -p $(BUILD)/sim
	@start=$$(date +%s); \
	cd $(ROOT) && $(VERILATOR) -f formal/gsf_reseq_fv.f --top-module gsf_reseq_fv_tb \
	  -GLINKS=1 -GNEAR=1 -GTRAFFIC=1 -GCLEAR=1 -GPRELUDE=138 \
	  --Mdir build/formal/sim/$@ -o sim > build/formal/sim/$@.build.log 2>&1 && \
	build/formal/sim/$@/sim $(SIM_RUN) > build/formal/sim/$@.log 2>&1; \
	grep "^TEST" build/formal/sim/$@.log; \
	line="formal: $@ simulation in $$(( $$(date +%s) - start )) s"; \
	echo "$$line"; echo "$$line" >> build/formal/times.txt; \
	grep -q "^TEST PASS gsf_reseq_fv" build/formal/sim/$@.log
