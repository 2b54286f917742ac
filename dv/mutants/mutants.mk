# ============================================================================
# mutants.mk
# Mutant runs of the drawn RTL faults
# ============================================================================

MUTANT_JOBS ?= $(JOBS)

.PHONY: mutants
mutants:
	@$(PYTHON) scripts/mutants.py run -j $(MUTANT_JOBS) $(if $(MUTANTS),--ids '$(MUTANTS)')
