# ============================================================================
# model.mk
# Murphi model checking of the chunk, bank and tree protocols
# ============================================================================

MODEL_BUILD ?= build/murphi
MODEL_LIMIT ?= 300
MODEL_RUN   := MODEL_BUILD=$(MODEL_BUILD) MODEL_LIMIT=$(MODEL_LIMIT) sh dv/murphi/run_model.sh

PIPELINE_MISS := final row misses a contribution

.PHONY: model model-protocol model-pipeline model-tree

model: model-pipeline model-protocol model-tree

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
