# ============================================================================
# Makefile
# Lint, simulation, elaboration, models and synthesis
# ============================================================================

BUILDS      := small large
BUILD_DIR   := build
JOBS        ?= $(shell nproc)
TEST_FILTER ?=
COVERAGE    ?= 1
CI_PARTS    := test lint elab mutants coverage formal
export TMPDIR := /tmp

VERILATOR_LINT := verilator --lint-only -Wall -Irtl/include
VERIBLE_FILES  := $(wildcard rtl/*/*.v rtl/include/*.vh)

.PHONY: all ci $(CI_PARTS:%=ci-%) lint test coverage elab mutants planted model formal synth pnr gate clean

all: ci

# ----------------------------------------------------------------------------
# CI: every part at once, each one's output kept together
# ----------------------------------------------------------------------------
ci:
	@$(MAKE) --no-print-directory -j $(words $(CI_PARTS)) --output-sync=target $(CI_PARTS:%=ci-%)

# The tests and the proofs run under time limits, so the other parts run at
# nice 10 and take the cores that those two leave idle
$(CI_PARTS:%=ci-%): ci-%:
	@start=$$(date +%s); \
	$(if $(filter test formal,$*),,nice -n 10) $(MAKE) --no-print-directory $*; \
	status=$$?; \
	echo "ci: $* took $$(( $$(date +%s) - start )) s"; \
	exit $$status

# Coverage reads the data that the test run leaves behind
ci-coverage: ci-test

# ----------------------------------------------------------------------------
# Lint: Verilator and slang on each build, Verible on every RTL file
# ----------------------------------------------------------------------------
lint:
	@for build in $(BUILDS); do \
	  echo "lint: verilator gsf_top_$$build"; \
	  $(VERILATOR_LINT) -f rtl/gsf_$$build.f --top-module gsf_top_$$build || exit 1; \
	  echo "lint: slang gsf_top_$$build"; \
	  slang -q -Irtl/include -f rtl/gsf_$$build.f --top gsf_top_$$build || exit 1; \
	done
	@echo "lint: verible"
	@verible-verilog-lint --rules_config=syn/verible.rules $(VERIBLE_FILES)

# ----------------------------------------------------------------------------
# Simulation tests
# ----------------------------------------------------------------------------
test:
	python3 scripts/run_tests.py --jobs $(JOBS) $(if $(TEST_FILTER),--filter '$(TEST_FILTER)') \
	  $(if $(filter 1,$(COVERAGE)),--coverage)

# ----------------------------------------------------------------------------
# Line, branch and cover point coverage of the last make test
# ----------------------------------------------------------------------------
coverage:
	python3 scripts/coverage.py

# ----------------------------------------------------------------------------
# Elaboration checks in Yosys: latches, loops, undriven and multiple drivers
# ----------------------------------------------------------------------------
elab:
	@mkdir -p $(BUILD_DIR)/elab
	@for build in $(BUILDS); do \
	  echo "elab: gsf_top_$$build"; \
	  yosys -q -l $(BUILD_DIR)/elab/$$build.log -p " \
	    read_slang -Irtl/include -f rtl/gsf_$$build.f --top gsf_top_$$build; \
	    hierarchy -check -top gsf_top_$$build; \
	    proc; flatten; opt_clean; \
	    check -assert; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$sr t:\$$dlatchsr" || exit 1; \
	done

# ----------------------------------------------------------------------------
# Mutants: each row of the table applied to a copy and run against its test
# ----------------------------------------------------------------------------
mutants:
	python3 scripts/run_mutants.py --jobs $(JOBS)

# ----------------------------------------------------------------------------
# Deliberate test bugs against the slot accounting checker (outside CI)
# ----------------------------------------------------------------------------
planted:
	python3 scripts/run_planted.py --jobs $(JOBS)

# ----------------------------------------------------------------------------
# Protocol models (outside CI)
# ----------------------------------------------------------------------------
model:
	$(MAKE) -C model

# ----------------------------------------------------------------------------
# SymbiYosys proofs and their Verilator runs
# ----------------------------------------------------------------------------
formal:
	$(MAKE) --no-print-directory -C formal -j $(JOBS)

# ----------------------------------------------------------------------------
# Synthesis in the OpenROAD flow and placement-stage timing (outside CI)
# ----------------------------------------------------------------------------
BUILD      ?= small
FLOW_CORES ?= 3
SYNTH_DIR  := $(BUILD_DIR)/synth/$(BUILD)
FLOW       := $(MAKE) --no-print-directory -C $(FLOW_HOME) \
              DESIGN_CONFIG=$(CURDIR)/syn/config.mk NUM_CORES=$(FLOW_CORES)

synth:
	@test -n "$(filter $(BUILD),$(BUILDS))" || { echo "synth: BUILD must be one of $(BUILDS)"; exit 1; }
	$(FLOW) GSF_BUILD=$(BUILD) WORK_HOME=$(CURDIR)/$(SYNTH_DIR) synth
	$(FLOW) GSF_BUILD=$(BUILD) WORK_HOME=$(CURDIR)/$(SYNTH_DIR) place_repair_timing
	$(FLOW) GSF_BUILD=$(BUILD) WORK_HOME=$(CURDIR)/$(SYNTH_DIR) run \
	  RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=3_9_gsf_sta
	python3 syn/report.py $(SYNTH_DIR) $(BUILD)

# ----------------------------------------------------------------------------
# Layout unit by unit (outside CI)
# ----------------------------------------------------------------------------
PNR_DIR   := $(BUILD_DIR)/pnr
PNR_SMALL := replay_ram spray tx_sched link_tx link_rx seg credit_tbl reseq \
             egr_sched regs peer_ctl reasm voq_mgr ibuf_arb ebuf_arb
PNR_LARGE := tx_sched regs egr_sched peer_ctl
PNR_RUNS  ?= $(PNR_SMALL:%=small/%) $(PNR_LARGE:%=large/%)

# A unit that fails is recorded and the others still run
pnr:
	@status=0; \
	for run in $(PNR_RUNS); do \
	  unit="GSF_BUILD=$${run%/*} GSF_UNIT=$${run#*/} WORK_HOME=$(CURDIR)/$(PNR_DIR)/$$run"; \
	  $(FLOW) $$unit finish && \
	  $(FLOW) $$unit run RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=6_9_gsf_sta \
	    || status=1; \
	done; \
	python3 syn/pnr_report.py $(PNR_DIR) $(PNR_RUNS) || status=1; \
	exit $$status

# ----------------------------------------------------------------------------
# Gate-level runs of the small build's synthesized netlist (outside CI)
# ----------------------------------------------------------------------------
gate:
	python3 scripts/run_gate.py

clean:
	rm -rf $(BUILD_DIR)
