# ============================================================================
# Makefile
# Runs the rumur protocol and pipeline models
# ============================================================================

BUILD   := ../build/model
RUMUR   := rumur
CC      := gcc
CFLAGS  := -O2 -mcx16
THREADS := 8

# ----------------------------------------------------------------------------
# Credit model runs
# ----------------------------------------------------------------------------

# The credit model is checked in four runs cut from one source, because the
# whole model runs past five minutes: flush without faults, then one link
# failure, one source reset and one egress reset, each without flush. A run
# edits only the constants below.
CREDIT_RUNS := flush link source egress

NO_FAULT    := -e 's/^  FAULTS    : 1;/  FAULTS    : 0;/'
NO_FLUSH    := -e 's/^  FLUSHES   : 1;/  FLUSHES   : 0;/'
NO_LINK     := -e 's/^  LINKFAIL  : 1;/  LINKFAIL  : 0;/'
NO_SOURCE   := -e 's/^  SRCRESET  : 1;/  SRCRESET  : 0;/'
NO_EGRESS   := -e 's/^  EGRRESET  : 1;/  EGRRESET  : 0;/'

# The source and egress reset runs with two packets from source 0 run past
# five minutes, so there source 0 offers one packet like source 1.
ONE_PACKET  := -e 's/^  OFFER0    : 2;/  OFFER0    : 1;/'

# The egress reset run with its liveness check took just over five minutes
# with two entries per control channel, so there a channel holds one.
ONE_ENTRY   := -e 's/^  CHANNEL   : 2;/  CHANNEL   : 1;/'

# The liveness check of the link failure and source reset runs does not
# finish in five minutes, so those runs drop it and keep the invariants and
# stuck-state detection.
NO_LIVENESS := -e '/^liveness/,/;$$/d'

flush_CONST  := $(NO_FAULT)
link_CONST   := $(NO_FLUSH) $(NO_SOURCE) $(NO_EGRESS) $(NO_LIVENESS)
source_CONST := $(NO_FLUSH) $(NO_LINK) $(NO_EGRESS) $(NO_LIVENESS) \
                $(ONE_PACKET)
egress_CONST := $(NO_FLUSH) $(NO_LINK) $(NO_SOURCE) $(ONE_PACKET) $(ONE_ENTRY)

RUMUR_FLAGS := --threads $(THREADS) --deadlock-detection stuck \
               --counterexample-trace full

.PHONY: all credit pipe clean

# Runs and builds go one at a time even under make -j, so no two runs share
# the cores.
.NOTPARALLEL:

all: credit pipe

credit: $(foreach r,$(CREDIT_RUNS),$(BUILD)/credit_$(r).pass)

pipe: $(BUILD)/pipe.pass

$(BUILD):
	mkdir -p $@

# ----------------------------------------------------------------------------
# Build and run
# ----------------------------------------------------------------------------

# The verifier exits non-zero on any violated property, so the .pass file is
# written only by a clean run.
$(BUILD)/credit_%.m: gsf_credit.m | $(BUILD)
	sed $($*_CONST) $< > $@

$(BUILD)/pipe.m: gsf_credit_pipe.m | $(BUILD)
	cp $< $@

$(BUILD)/%.c: $(BUILD)/%.m
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

$(BUILD)/%.bin: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

$(BUILD)/%.pass: $(BUILD)/%.bin
	@echo "model $*"
	@start=$$(date +%s); \
	$< > $(BUILD)/$*.log 2>&1 || \
	  { tail -n 60 $(BUILD)/$*.log; echo "model $* FAILED"; exit 1; }; \
	end=$$(date +%s); \
	grep -A3 'State Space Explored' $(BUILD)/$*.log | grep states; \
	echo "model $* passed in $$((end - start)) s wall time"
	touch $@

clean:
	rm -rf $(BUILD)
