# =============================================================================
# model.mk : model checking of the update protocol and the pipelines
# =============================================================================

MODEL_SRC    := model
MODEL_OUT    := build/model
RUMUR        ?= rumur
MODEL_CC     ?= gcc
MODEL_CFLAGS := -O2 -mcx16
MODEL_LIMIT  := 300

# -----------------------------------------------------------------------------
# Runs that must pass: name, source, constant overrides
# -----------------------------------------------------------------------------

MODEL_RUNS := protocol_default protocol_levels protocol_chunks protocol_ahead protocol_passed \
              protocol_two_long pipeline pipeline_reuse \
              lpm6_branch lpm6_parent lpm6_above lpm6_sibling

# Protocol runs pick three keys of the catalogue in update_protocol.m. The step
# runs take offers and write the delta buffer at once, which the commit runs check.
STEP_RUN := OFFER_STAGE=false TRANSFER_STAGE=false
PROTOCOL_DEFAULT := KEY_A=0 KEY_B=1 KEY_C=3 LONG_STEPS=false
PROTOCOL_LEVELS  := KEY_A=1 KEY_B=2 KEY_C=3 LONG_STEPS=false
PROTOCOL_CHUNKS  := KEY_A=1 KEY_B=3 KEY_C=4 $(STEP_RUN)
PROTOCOL_AHEAD   := KEY_A=1 KEY_B=4 KEY_C=5 $(STEP_RUN)
PROTOCOL_PASSED  := KEY_A=1 KEY_B=4 KEY_C=5 WALK_DOWN=true $(STEP_RUN)
PROTOCOL_TWO     := KEY_A=1 KEY_B=4 KEY_C=6 $(STEP_RUN)

model_protocol_default_SRC  := update_protocol
model_protocol_default_SET  := $(PROTOCOL_DEFAULT)
model_protocol_levels_SRC   := update_protocol
model_protocol_levels_SET   := $(PROTOCOL_LEVELS)
model_protocol_chunks_SRC   := update_protocol
model_protocol_chunks_SET   := $(PROTOCOL_CHUNKS)
model_protocol_ahead_SRC    := update_protocol
model_protocol_ahead_SET    := $(PROTOCOL_AHEAD)
model_protocol_passed_SRC   := update_protocol
model_protocol_passed_SET   := $(PROTOCOL_PASSED)
model_protocol_two_long_SRC := update_protocol
model_protocol_two_long_SET := $(PROTOCOL_TWO)
model_pipeline_SRC          := pipeline
model_pipeline_SET          :=
model_pipeline_reuse_SRC    := pipeline
model_pipeline_reuse_SET    := RECLAIM_DELAY=1 CHECK_FREE=false

# IPv6 commit shapes, three keys of the catalogue in lpm6_shapes.m a run
model_lpm6_branch_SRC       := lpm6_shapes
model_lpm6_branch_SET       := KEY_A=0 KEY_B=1 KEY_C=2
model_lpm6_parent_SRC       := lpm6_shapes
model_lpm6_parent_SET       := KEY_A=1 KEY_B=3 KEY_C=0
model_lpm6_above_SRC        := lpm6_shapes
model_lpm6_above_SET        := KEY_A=1 KEY_B=4 KEY_C=2
model_lpm6_sibling_SRC      := lpm6_shapes
model_lpm6_sibling_SET      := KEY_A=1 KEY_B=5 KEY_C=4

# -----------------------------------------------------------------------------
# Runs with one rule removed, each must report its counterexample
# -----------------------------------------------------------------------------

MODEL_FAULTS := no_lock no_withdraw early_search frozen_fb no_default_fb \
                split_step stale_group second_long early_step open_round no_retire_round \
                early_commit early_free early_retire short_reclaim \
                lpm6_late_cover lpm6_early_commit lpm6_early_retire lpm6_short_reclaim

model_no_lock_SRC          := update_protocol
model_no_lock_SET          := $(PROTOCOL_DEFAULT) LOCK_TARGET=false
model_no_lock_EXPECT       := commit overwrites an entry that is no longer pending
model_no_withdraw_SRC      := update_protocol
model_no_withdraw_SET      := $(PROTOCOL_DEFAULT) WITHDRAW_OFFER=false
model_no_withdraw_EXPECT   := take of an entry that is locked or not pending
model_early_search_SRC     := update_protocol
model_early_search_SET     := $(PROTOCOL_DEFAULT) SEARCH_AFTER_WRITE=false
model_early_search_EXPECT  := at most one visible entry per key
model_frozen_fb_SRC        := update_protocol
model_frozen_fb_SET        := $(PROTOCOL_DEFAULT) REWRITE_FROZEN_FB=false
model_frozen_fb_EXPECT     := lookup equals longest committed match
model_no_default_fb_SRC    := update_protocol
model_no_default_fb_SET    := $(PROTOCOL_DEFAULT) FALLBACK_DEFAULT=false
model_no_default_fb_EXPECT := lookup equals longest committed match
model_split_step_SRC       := update_protocol
model_split_step_SET       := $(PROTOCOL_CHUNKS) STEP_ATOMIC=false
model_split_step_EXPECT    := lookup equals longest committed match
model_stale_group_SRC      := update_protocol
model_stale_group_SET      := $(PROTOCOL_AHEAD) REREAD_ON_RESUME=false
model_stale_group_EXPECT   := lookup equals longest committed match
model_second_long_SRC      := update_protocol
model_second_long_SET      := $(PROTOCOL_TWO) ONE_LONG_ENTRY=false
model_second_long_EXPECT   := every frozen entry has one merge context
model_early_step_SRC       := update_protocol
model_early_step_SET       := $(PROTOCOL_CHUNKS) SNAPSHOT_FIRST=false
model_early_step_EXPECT    := a short entry waits for at most one long step
model_open_round_SRC       := update_protocol
model_open_round_SET       := $(PROTOCOL_CHUNKS) SNAPSHOT_ROUND=false
model_open_round_EXPECT    := a held long entry steps after one round
model_no_retire_round_SRC  := update_protocol
model_no_retire_round_SET  := $(PROTOCOL_CHUNKS) ROUND_AFTER_RETIRE=false
model_no_retire_round_EXPECT := a short entry waits for at most one long step
model_early_commit_SRC     := pipeline
model_early_commit_SET     := COMMIT_AFTER_POP=false
model_early_commit_EXPECT  := chunk written while a lookup still reads it
model_early_free_SRC       := pipeline
model_early_free_SET       := FREE_AT_GRANT=false
model_early_free_EXPECT    := chunk freed while a lookup still reads it
model_early_retire_SRC     := pipeline
model_early_retire_SET     := RETIRE_AT_GRANT=false
model_early_retire_EXPECT  := trie result differs from the route committed at acceptance
model_short_reclaim_SRC    := pipeline
model_short_reclaim_SET    := RECLAIM_DELAY=1
model_short_reclaim_EXPECT := leaf block freed while a lookup still reads it
model_lpm6_late_cover_SRC        := lpm6_shapes
model_lpm6_late_cover_SET        := KEY_A=0 KEY_B=1 KEY_C=2 COVER_ON_COMMIT=false
model_lpm6_late_cover_EXPECT     := lookup equals longest committed match
model_lpm6_early_commit_SRC      := lpm6_shapes
model_lpm6_early_commit_SET      := KEY_A=0 KEY_B=1 KEY_C=2 BUILD_BEFORE_COMMIT=false
model_lpm6_early_commit_EXPECT   := lookup reads a free block
model_lpm6_early_retire_SRC      := lpm6_shapes
model_lpm6_early_retire_SET      := KEY_A=0 KEY_B=1 KEY_C=2 COVERS_BEFORE_RETIRE=false
model_lpm6_early_retire_EXPECT   := lookup equals longest committed match
model_lpm6_short_reclaim_SRC     := lpm6_shapes
model_lpm6_short_reclaim_SET     := KEY_A=0 KEY_B=1 KEY_C=2 RECLAIM_DELAY=0
model_lpm6_short_reclaim_EXPECT  := block freed while a lookup can reach it

# -----------------------------------------------------------------------------
# Generate, compile and run
# -----------------------------------------------------------------------------

.PRECIOUS: $(MODEL_OUT)/%.m $(MODEL_OUT)/%.c $(MODEL_OUT)/%.bin

# Rewrite "  NAME : value;" lines of the model for each override
model_sed = $(foreach s,$(1),-e 's/^\(  $(word 1,$(subst =, ,$(s))) *: \).*;/\1$(word 2,$(subst =, ,$(s)));/')

define model_source
$(MODEL_OUT)/$(1).m: $(MODEL_SRC)/$(model_$(1)_SRC).m $(MODEL_SRC)/model.mk | $(MODEL_OUT)
	sed -e '' $(call model_sed,$(model_$(1)_SET)) $$< > $$@
endef

$(foreach run,$(MODEL_RUNS) $(MODEL_FAULTS),$(eval $(call model_source,$(run))))

# Fault runs use one thread so that the same counterexample is found first
$(MODEL_OUT)/%.c: $(MODEL_OUT)/%.m
	$(RUMUR) --quiet --deadlock-detection stuck \
	  $(if $(filter $*,$(MODEL_FAULTS)),--threads 1) --output $@ $<

$(MODEL_OUT)/%.bin: $(MODEL_OUT)/%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

$(MODEL_OUT):
	mkdir -p $@

# A run passes only on a clean finish inside the time limit
$(MODEL_OUT)/%.pass: $(MODEL_OUT)/%.bin
	@rm -f $@
	@start=$$(date +%s); \
	timeout $(MODEL_LIMIT) ./$< > $(MODEL_OUT)/$*.log 2>&1; rc=$$?; \
	end=$$(date +%s); \
	states=$$(sed -n 's/^\s*\([0-9]*\) states, .*/\1/p' $(MODEL_OUT)/$*.log); \
	if [ $$rc -eq 124 ]; then \
	  echo "$* FAIL: over $(MODEL_LIMIT) s"; exit 1; \
	elif [ $$rc -ne 0 ] || ! grep -q 'No error found' $(MODEL_OUT)/$*.log; then \
	  echo "$* FAIL: see $(MODEL_OUT)/$*.log"; exit 1; \
	fi; \
	echo "$* pass: $$states states in $$((end - start)) s" | tee $@

# A fault run passes when the model reports the expected counterexample
$(MODEL_OUT)/%.caught: $(MODEL_OUT)/%.bin
	@rm -f $@
	@timeout $(MODEL_LIMIT) ./$< > $(MODEL_OUT)/$*.log 2>&1; rc=$$?; \
	if [ $$rc -eq 0 ] || [ $$rc -eq 124 ] || ! grep -qF '$(model_$*_EXPECT)' $(MODEL_OUT)/$*.log; then \
	  echo "$* FAIL: counterexample not found"; exit 1; \
	fi; \
	echo "$* caught: $(model_$*_EXPECT)" | tee $@

.PHONY: model model-clean

model: $(MODEL_RUNS:%=$(MODEL_OUT)/%.pass) $(MODEL_FAULTS:%=$(MODEL_OUT)/%.caught)
	@cat $^ > $(MODEL_OUT)/results.txt
	@echo "model: $(words $^) runs as expected"

model-clean:
	rm -rf $(MODEL_OUT)
