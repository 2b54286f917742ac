# ============================================================================
# formal.mk
# SymbiYosys proofs, one job per unit and size
# ============================================================================

SBY        ?= sby
FORMAL_DIR := $(BUILD_DIR)/formal

# ----------------------------------------------------------------------------
# Jobs
# ----------------------------------------------------------------------------
# unit.task, where dv/formal/unit.sby holds the task. Longest first, by
# processor time on one core, so that the long jobs start first.

FORMAL_JOBS := \
  kay_acc_bank.lanes1 \
  kay_work_marks.release_live \
  kay_completion_tree.slots2 \
  kay_completion.reach \
  kay_work_marks.serve_live \
  kay_stats.counts \
  kay_chunk_tracker.slots4 \
  kay_completion.tree \
  kay_chunk_tracker.slots2 \
  kay_chunk_tracker.reach \
  kay_completion.slots8 \
  kay_replicator.owner \
  kay_completion_link.holdoff \
  kay_acc_bank.reach \
  kay_completion.slots4 \
  kay_completion.slots2 \
  kay_work_port.live \
  kay_stats.drops \
  kay_work_port.level \
  kay_work_port.induct \
  kay_fifo.d5 \
  kay_fifo.d4 \
  kay_work_marks.release \
  kay_work_marks.serve \
  kay_work_port.level_reach \
  kay_replicator.owner_reach \
  kay_completion_link.reach \
  kay_rr_arb.n8 \
  kay_fifo.d3 \
  kay_fifo.d2 \
  kay_rr_arb.n4 \
  kay_rr_arb.n2 \
  kay_rr_arb.n3 \
  kay_fifo.d1

FORMAL_STATUS := $(foreach job,$(FORMAL_JOBS),$(FORMAL_DIR)/$(job).status)

.PHONY: formal
formal: $(FORMAL_STATUS)
	@echo "formal passed on $(words $(FORMAL_JOBS)) proofs"

# ----------------------------------------------------------------------------
# One proof
# ----------------------------------------------------------------------------
# Only a PASS counts. A failure, an error, a time-out and an unknown result
# all stop the target.

$(FORMAL_DIR)/%.status: FORCE
	@mkdir -p $(FORMAL_DIR)
	@rm -f $@
	@unit=$(basename $*); task=$(subst .,,$(suffix $*)); log=$(FORMAL_DIR)/$*.log; \
	start=$$(date +%s); \
	$(SBY) -f -d $(FORMAL_DIR)/$* dv/formal/$$unit.sby $$task > $$log 2>&1; \
	result=$$?; seconds=$$(( $$(date +%s) - start )); \
	if [ $$result -eq 0 ] && grep -q "DONE (PASS" $$log; then \
	  echo "formal  $*  passed in $$seconds s"; \
	  echo "PASS $$seconds" > $@; \
	else \
	  grep -E "Assert failed|summary|DONE|ERROR" $$log | tail -n 12; \
	  echo "formal  $*  FAILED after $$seconds s ($$log)"; \
	  exit 1; \
	fi
