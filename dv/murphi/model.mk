# ============================================================================
# model.mk
# Murphi model checking of the chunk, bank and tree protocols
# ============================================================================

MODEL_BUILD ?= build/murphi
MODEL_LIMIT ?= 300
MODEL_RUN   := MODEL_BUILD=$(MODEL_BUILD) MODEL_LIMIT=$(MODEL_LIMIT) sh dv/murphi/run_model.sh

PIPELINE_MISS := final row misses a contribution

.PHONY: model model-protocol model-pipeline model-tree model-links

model: model-pipeline model-protocol model-tree model-links

# ----------------------------------------------------------------------------
# Chunk protocol
# ----------------------------------------------------------------------------

# An abort that leaves its slot in the CAM must break liveness, so a
# weakened model is noticed.
model-protocol:
	$(MODEL_RUN) protocol_faults    kay_chunk_protocol pass
	$(MODEL_RUN) protocol_window    kay_chunk_protocol pass CHUNKS=3 TIMEOUTS=0 DUPLICATES=0
	$(MODEL_RUN) protocol_channels  kay_chunk_protocol pass WINDOW=1 UP_CHANNEL=2 DOWN_CHANNEL=2
	$(MODEL_RUN) protocol_abort_hit kay_chunk_protocol "violated" ABORT_UNHITS=false

# ----------------------------------------------------------------------------
# Bank pipeline
# ----------------------------------------------------------------------------

# Windows 0 and 1 and the late select with two history entries must each
# produce their counterexample.
model-pipeline:
	$(MODEL_RUN) pipeline_select_early  kay_acc_pipeline pass
	$(MODEL_RUN) pipeline_select_late   kay_acc_pipeline pass SELECT_LATE=true HISTORY=3
	$(MODEL_RUN) pipeline_no_bubbles    kay_acc_pipeline pass BUBBLES=false
	$(MODEL_RUN) pipeline_block_1       kay_acc_pipeline "$(PIPELINE_MISS)" BLOCK_WINDOW=1
	$(MODEL_RUN) pipeline_block_0       kay_acc_pipeline "$(PIPELINE_MISS)" BLOCK_WINDOW=0
	$(MODEL_RUN) pipeline_late_history2 kay_acc_pipeline "$(PIPELINE_MISS)" SELECT_LATE=true

# ----------------------------------------------------------------------------
# Tree protocol
# ----------------------------------------------------------------------------

TREE_QUIET := CAPACITY=1 LOSSES=0 ROOT_ABORTS=0 EARLY_TIMERS=false

# The old rule that acknowledges every result meeting no waiting slot, and
# the weakened epoch check and result retention, must each produce their
# counterexample.
model-tree:
	$(MODEL_RUN) tree_base      kay_tree_protocol pass ROOT_ABORTS=0
	$(MODEL_RUN) tree_abort     kay_tree_protocol pass LOSSES=1
	$(MODEL_RUN) tree_chunks    kay_tree_protocol pass CHUNKS=2 $(TREE_QUIET)
	$(MODEL_RUN) tree_quota2    kay_tree_protocol pass CHUNKS=2 QUOTA=2 SLOTS=3 $(TREE_QUIET)
	$(MODEL_RUN) tree_teardown  kay_tree_protocol pass TEARDOWN=true $(TREE_QUIET)
	$(MODEL_RUN) tree_orphan    kay_tree_protocol "violated" ORPHAN_DROP=false CAPACITY=1 EARLY_TIMERS=false
	$(MODEL_RUN) tree_stale     kay_tree_protocol "another epoch" TEARDOWN=true $(TREE_QUIET) EPOCH_CHECK=false
	$(MODEL_RUN) tree_no_retain kay_tree_protocol "violated" RETAIN=false CAPACITY=1 EARLY_TIMERS=false

# ----------------------------------------------------------------------------
# Tree protocol with two links per edge
# ----------------------------------------------------------------------------

LINKS_RUN   := MODEL_BUILD=$(MODEL_BUILD) MODEL_LIMIT=$(MODEL_LIMIT) MODEL_THREADS=1 sh dv/murphi/run_model.sh
LINKS_ABORT := no local abort or tree error

# Each fix of the second tree, taken away, must produce its counterexample,
# and so must LINK commands that move the generation past the parent's.
model-links:
	$(LINKS_RUN) links_fail        kay_tree_links pass
	$(LINKS_RUN) links_fail4       kay_tree_links pass FAILURES=4
	$(LINKS_RUN) links_capacity    kay_tree_links pass CAPACITY=2
	$(LINKS_RUN) links_chunks      kay_tree_links pass CHUNKS=2 FAILURES=1 EDGE0_ONLY=true
	$(LINKS_RUN) links_loss        kay_tree_links pass FAILURES=0 LOSSES=2 NO_ABORT=false
	$(LINKS_RUN) links_slow        kay_tree_links pass SLOW_MEMBERS=true NO_ABORT=false WRAP_CHECK=false
	$(LINKS_RUN) links_no_held     kay_tree_links "toggle without a lost packet" HELD=false
	$(LINKS_RUN) links_no_hold_off kay_tree_links "more than one generation old" HOLD_OFF=false CHUNKS=2 FAILURES=1
	$(LINKS_RUN) links_no_gen      kay_tree_links "older generation" GEN_CHECK=false SLOW_MEMBERS=true
	$(LINKS_RUN) links_reack_one   kay_tree_links "$(LINKS_ABORT)" REACK_BOTH=false
	$(LINKS_RUN) links_count_all   kay_tree_links "$(LINKS_ABORT)" COUNT_ALL=true
	$(LINKS_RUN) links_replay_one  kay_tree_links "$(LINKS_ABORT)" REPLAY_BOTH=false
	$(LINKS_RUN) links_slow_abort  kay_tree_links "$(LINKS_ABORT)" SLOW_MEMBERS=true
	$(LINKS_RUN) links_host_wrap   kay_tree_links "left the port bit behind" LINKS=2
