# ============================================================================
# mutants.mk
# Mutant runs of the drawn RTL faults
# ============================================================================

MUTANT_JOBS ?= $(JOBS)
EQY         ?= eqy

.PHONY: mutants
mutants:
	@EQY='$(EQY)' $(PYTHON) scripts/mutants.py run -j $(MUTANT_JOBS) $(if $(MUTANTS),--ids '$(MUTANTS)')
