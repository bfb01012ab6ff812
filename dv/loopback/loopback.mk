# =============================================================================
# loopback.mk : one-processor coded stream replayed into two processors
# =============================================================================

# The encoder of an R = 1 build records its coded stream across a change of
# P, and an R = 2 decoder at W = 16 decodes it cycle for cycle. R is a build
# define, so the two sides are two runs, and each run names its own R
# whatever DMG_R is. The cut replay removes two empty slots before the change
# of P and expects that frame to be dropped and the next one to take the set.
LB_STREAM_M      ?= 32
LB_RECORD_SEED   ?= 94
LB_REPLAY_SEED   ?= 95
LB_CUT_SLOTS     := 2
LB_STREAM_RUNS   := lb-r1-record-m$(LB_STREAM_M) lb-r2-replay-m$(LB_STREAM_M) lb-r2-replay-cut-m$(LB_STREAM_M)

RUNS             += $(LB_STREAM_RUNS)
test-runs: $(addprefix $(TEST_DIR)/,$(addsuffix .result,$(LB_STREAM_RUNS)))

# The replays name R = 2 only where the list runs do not build at R = 2, so
# at the package default they share the build of the loopback list runs at
# the same M and wait for its lead.
LB_REPLAY_ROWS   := $(if $(filter-out 2,$(or $(DMG_R),2)),+define+DMG_R=2,$(R_DEFINE))
LB_REPLAY_LEAD   := $(if $(filter-out 2,$(or $(DMG_R),2)),,$(call build_lead,loopback-m$(LB_STREAM_M)))
$(if $(LB_REPLAY_LEAD),$(eval $(TEST_DIR)/lb-r2-replay-m$(LB_STREAM_M).result \
  $(TEST_DIR)/lb-r2-replay-cut-m$(LB_STREAM_M).result: | $(TEST_DIR)/$(LB_REPLAY_LEAD).result))

# Recording, a loopback run whose coded frames must also pass the H check
$(TEST_DIR)/lb-r1-record-m%.result:
	@mkdir -p $(@D); $(call job_timer,$(basename $@).time); log=$(TEST_DIR)/lb-r1-record-m$*.log; out=$(TEST_DIR)/lb-r1-record-m$*; rc=0; \
	rm -rf $$out; mkdir -p $$out; \
	timeout -k 30 $(TEST_TIMEOUT) $(call sim_run,$(TB_LIST_loopback),$(TB_TOP_loopback),$(LB_RECORD_SEED),+define+DMG_R=1 +define+DMG_M=$* +TEST=lb_record +OUT=$$out) \
	  > $$log 2>&1 || rc=$$?; \
	verdict=$$($(call sim_verdict,$$rc,$$log)); \
	if [ "$${verdict%% *}" = PASS ]; then \
	  dumps=$$(ls $$out/coded_*.txt 2>/dev/null || true); \
	  if [ ! -s $$out/stream.txt ]; then verdict="FAIL no coded stream written"; \
	  elif [ -z "$$dumps" ]; then verdict="FAIL no coded frame dumped for the H check"; \
	  elif ! $(PYTHON) dv/scripts/dmg_code.py $$dumps >> $$log 2>&1; then verdict="FAIL H check of the coded frames"; \
	  else verdict="$$verdict, $$(echo $$dumps | wc -w) coded dumps H-checked"; fi; \
	fi; \
	$(report)

# Replays, only of a stream whose recording passed
# $(call lb_replay,M,run name,plusargs)
define lb_replay
log=$(TEST_DIR)/$(2).log; out=$(TEST_DIR)/$(2); rc=0; \
stream=$(TEST_DIR)/lb-r1-record-m$(1)/stream.txt; \
rm -rf $$out; mkdir -p $$out; \
if ! grep -q '^PASS' $(TEST_DIR)/lb-r1-record-m$(1).result; then \
  verdict="FAIL the R = 1 recording did not pass, so there is no stream to replay"; \
else \
  timeout -k 30 $(TEST_TIMEOUT) $(call sim_run,$(TB_LIST_loopback),$(TB_TOP_loopback),$(LB_REPLAY_SEED),$(LB_REPLAY_ROWS) +define+DMG_M=$(1) +TEST=lb_replay +STREAM=$$stream +OUT=$$out $(3)) \
    > $$log 2>&1 || rc=$$?; \
  verdict=$$($(call sim_verdict,$$rc,$$log)); \
fi; \
$(report)
endef

$(TEST_DIR)/lb-r2-replay-m%.result: $(TEST_DIR)/lb-r1-record-m%.result
	@$(call job_timer,$(basename $@).time); $(call lb_replay,$*,lb-r2-replay-m$*,)

$(TEST_DIR)/lb-r2-replay-cut-m%.result: $(TEST_DIR)/lb-r1-record-m%.result
	@$(call job_timer,$(basename $@).time); $(call lb_replay,$*,lb-r2-replay-cut-m$*,+CUT_SLOTS=$(LB_CUT_SLOTS))
