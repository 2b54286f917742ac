# ============================================================================
# tools.mk
# Team tool commands for simulation and synthesis
# ============================================================================

# ----------------------------------------------------------------------------
# Simulator
# ----------------------------------------------------------------------------
# The test runner fills {filelist} {top} {seed} {random} {args} word by word.
# {random} becomes SIM_RANDOM_TEMPLATE with {module} and {seed}, or nothing.
# One thread a run, because make and the test runner already keep every core
# busy and the extra threads of a run cost processor time (README.rst, 6).

SIM_RUN             ?= poppy sim --threads 1
SIM_RUN_TEMPLATE    ?= $(SIM_RUN) -f {filelist} --top {top} --seed {seed} {random} {args}
SIM_RANDOM_TEMPLATE ?= --two-state=random:{seed} --two-state-module {module}

# Run-time warnings that fail a test (a regular expression). A read of a
# missing associative array entry returns a default value and goes on.
SIM_FAIL_WARNINGS   ?= warning: the associative array has no such entry

# Added to a mutant run, which ends at its first error
SIM_STOP_ON_ERROR   ?= --stop-after-errors 1

export SIM_RUN
export SIM_RUN_TEMPLATE
export SIM_RANDOM_TEMPLATE
export SIM_FAIL_WARNINGS
export SIM_STOP_ON_ERROR

# ----------------------------------------------------------------------------
# Synthesis read check
# ----------------------------------------------------------------------------
# $(call SYN_READ_CHECK,top,file list,NAME=VALUE words)

SYN_READ_RULES ?= --rules chip --no-latches
SYN_READ_CHECK  = gatesyn lint --top $(1) $(SYN_READ_RULES) -f $(2) $(foreach param,$(3),-G $(param))

# ----------------------------------------------------------------------------
# Versions
# ----------------------------------------------------------------------------

.PHONY: tool-versions
tool-versions:
	@poppy --version
	@gatesyn --version
	@laypnr --version
	@eqcheck --version
