# ============================================================================
# Makefile
# Lint, test, elaboration and coverage flow
# ============================================================================

.DEFAULT_GOAL := all

include tools/tools.mk

PYTHON    ?= python3
JOBS      ?= $(shell nproc 2>/dev/null || echo 2)
BUILD_DIR := build
RTL_LIST  := rtl/kay_inr.f
RTL_TOP   := kay_inr
LINT_WAIVERS := rtl/kay_lint.vlt

ifeq ($(filter -j%,$(MAKEFLAGS)),)
MAKEFLAGS += -j$(JOBS)
endif

# ----------------------------------------------------------------------------
# Parameter builds
# ----------------------------------------------------------------------------
# default and reduced are shipped. Each other build moves one parameter to a
# range end, from default for the low end and from reduced for the high end.

REDUCED_PARAMS := PORTS=2 LANES=32 SLOTS=8 MAX_MEMBERS=8

PARAMS_default   :=
PARAMS_reduced   := $(REDUCED_PARAMS)
PARAMS_ports2    := PORTS=2
PARAMS_lanes32   := LANES=32
PARAMS_slots8    := SLOTS=8
PARAMS_members8  := MAX_MEMBERS=8
PARAMS_ports8    := PORTS=8 LANES=32 SLOTS=8 MAX_MEMBERS=8
PARAMS_lanes128  := PORTS=2 LANES=128 SLOTS=8 MAX_MEMBERS=8
PARAMS_slots64   := PORTS=2 LANES=32 SLOTS=64 MAX_MEMBERS=8
PARAMS_members64 := PORTS=2 LANES=32 SLOTS=8 MAX_MEMBERS=64

LINT_BUILDS := default reduced ports2 lanes32 slots8 members8 ports8 lanes128 slots64 members64
ELAB_BUILDS := default reduced

.PHONY: all lint test test-long elab coverage format clean FORCE
all: lint test elab

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------

LINT_LOGS := $(foreach build,$(LINT_BUILDS),$(BUILD_DIR)/lint/$(build).verilator.log $(BUILD_DIR)/lint/$(build).slang.log)

# Verilator runs its optimizer under --lint-only as well. The DFG passes are
# turned off, because they give no warning and take about a fifth of the run.
LINT_VERILATOR := verilator --lint-only -Wall -fno-dfg

lint: $(LINT_LOGS)
	@echo "lint passed on $(words $(LINT_BUILDS)) builds"

$(BUILD_DIR)/lint/%.verilator.log: FORCE | rtl-list
	@mkdir -p $(@D)
	@if $(LINT_VERILATOR) --top-module $(RTL_TOP) $(LINT_WAIVERS) -f $(RTL_LIST) \
	    $(addprefix -G,$(PARAMS_$*)) > $@ 2>&1; then \
	  echo "lint  verilator  $*  passed"; \
	else \
	  cat $@; echo "lint  verilator  $*  FAILED ($@)"; exit 1; \
	fi

$(BUILD_DIR)/lint/%.slang.log: FORCE | rtl-list
	@mkdir -p $(@D)
	@if slang --top $(RTL_TOP) -Werror -f $(RTL_LIST) \
	    $(foreach param,$(PARAMS_$*),-G $(param)) > $@ 2>&1; then \
	  echo "lint  slang      $*  passed"; \
	else \
	  cat $@; echo "lint  slang      $*  FAILED ($@)"; exit 1; \
	fi

# ----------------------------------------------------------------------------
# Elaboration
# ----------------------------------------------------------------------------
# Synthesis reads the whole design and refuses latches, loops, undriven and
# multiply driven nets.

ELAB_LOGS := $(foreach build,$(ELAB_BUILDS),$(BUILD_DIR)/elab/$(build).log)

elab: $(ELAB_LOGS)
	@echo "elab passed on $(words $(ELAB_BUILDS)) builds"

$(BUILD_DIR)/elab/%.log: FORCE | rtl-list
	@mkdir -p $(@D)
	@if $(call SYN_READ_CHECK,$(RTL_TOP),$(RTL_LIST),$(PARAMS_$*)) > $@ 2>&1; then \
	  echo "elab  synthesis  $*  passed"; \
	else \
	  cat $@; echo "elab  synthesis  $*  FAILED ($@)"; exit 1; \
	fi

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
# Tests start after the other checks when these are asked for in the same
# run, so that the runner's count is the last line. A test that the mutant
# baselines of the same run passed with exactly the same inputs is taken from
# there and not run again.

MUTANT_RECORDS := $(BUILD_DIR)/mutants/baseline/records

test: | $(filter lint elab formal mutants,$(MAKECMDGOALS))
	@$(PYTHON) scripts/run_tests.py -j $(JOBS) $(if $(filter mutants,$(MAKECMDGOALS)),--reuse $(MUTANT_RECORDS)) \
	  $(if $(TESTS),--tests '$(TESTS)')

# The target runs take several minutes each at the default build, so they
# sit outside make test.
test-long:
	@$(PYTHON) scripts/run_tests.py -j $(JOBS) --from dv/tb/long.lst $(if $(TESTS),--tests '$(TESTS)')

# Coverage models are compiled one at a time with COVERAGE_BUILD_JOBS
# compiler processes of up to about 2.2 GB each, while the tests of the models
# already built run JOBS at a time. The run starts after the tests when both
# are asked for, to keep the two within the memory of the machine.
COVERAGE_BUILD_JOBS ?= 2

coverage: | $(filter lint elab formal mutants test,$(MAKECMDGOALS))
	@$(PYTHON) scripts/run_tests.py --coverage -j $(JOBS) --build-jobs $(COVERAGE_BUILD_JOBS) $(if $(TESTS),--tests '$(TESTS)')

# ----------------------------------------------------------------------------
# Helpers
# ----------------------------------------------------------------------------

.PHONY: rtl-list
rtl-list:
	@test -f $(RTL_LIST) || { echo "$(RTL_LIST) is missing"; exit 1; }

format:
	verible-verilog-format --inplace $(wildcard rtl/*.v)

clean:
	rm -rf $(BUILD_DIR) obj_dir

print-%:
	@$(info $($*))true

FORCE:

# ----------------------------------------------------------------------------
# Optional fragments
# ----------------------------------------------------------------------------

-include dv/murphi/model.mk
-include dv/formal/formal.mk
-include dv/mutants/mutants.mk
-include syn/syn.mk
-include tools/flow.mk
