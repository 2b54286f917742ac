# ============================================================================
# flow.mk
# Synthesis, layout, equivalence and netlist simulation targets
# ============================================================================

.PHONY: synth pnr pnr-synth pnr-layout pnr-eqcheck pnr-gate-test pnr-gate-reset

FLOW_HOME     ?= /opt/orfs/flow
FLOW_PLATFORM := $(FLOW_HOME)/platforms/asap7
FLOW_LIB_DIR  := $(FLOW_PLATFORM)/lib/NLDM
FLOW_THREADS  ?= $(JOBS)
FLOW_LAYPNR   ?= $(shell command -v laypnr)
FLOW_TEST     ?= top_param_reduced
FLOW_SEED     ?= 1

# ----------------------------------------------------------------------------
# Libraries
# ----------------------------------------------------------------------------
# Slow-corner cells come first, so that their picoseconds set the unit of a
# gatesyn run. The register files have one typical library.

FLOW_MACROS := fakeregfile_64x64 fakeregfile_32x46

FLOW_SLOW_LIBS := \
  $(FLOW_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(FLOW_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(FLOW_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(FLOW_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(FLOW_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
FLOW_MACRO_LIBS := $(foreach macro,$(FLOW_MACROS),$(FLOW_LIB_DIR)/$(macro).lib)
FLOW_LIBS       := $(FLOW_SLOW_LIBS) $(FLOW_MACRO_LIBS)

FLOW_LEFS := \
  $(FLOW_PLATFORM)/lef/asap7_tech_1x_201209.lef \
  $(FLOW_PLATFORM)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  $(foreach macro,$(FLOW_MACROS),$(FLOW_PLATFORM)/lef/$(macro).lef)

# The platform's own list of cells that layout refuses
FLOW_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Cell models for the netlist runs
FLOW_CELL_MODELS := $(wildcard $(FLOW_PLATFORM)/verilog/stdcell/*RVT*.v) \
                    $(FLOW_PLATFORM)/verilog/stdcell/empty.v
FLOW_MACRO_MODELS := $(foreach macro,$(FLOW_MACROS),dv/models/$(macro).v)

FLOW_RTL := $(wildcard rtl/*.v rtl/*.vh) $(RTL_LIST) syn/kay_inr.sdc tools/kay_syn.tcl

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
# $(call flow_synth,output folder,NAME=VALUE parameters,reference 0 or 1,
#        top,black boxes)

define flow_synth
	@rm -rf $(1) && mkdir -p $(1)
	@echo "synthesis  $(4)  $(if $(2),$(2),default build)  $(1)"
	@start=$$(date +%s); \
	SYN_TOP=$(4) SYN_BLACKBOX='$(5)' SYN_FILELIST=$(RTL_LIST) SYN_PARAMS='$(2)' \
	SYN_DEFINES=KAY_RAM_MACROS SYN_SDC=syn/kay_inr.sdc SYN_OUT=$(1) \
	SYN_LIBS='$(FLOW_LIBS)' SYN_LEFS='$(FLOW_LEFS)' SYN_DONT_USE='$(FLOW_DONT_USE)' \
	SYN_THREADS=$(FLOW_THREADS) SYN_REFERENCE=$(3) \
	gatesyn --run-record $(1)/run.json tools/kay_syn.tcl > $(1)/synth.log 2>&1; \
	status=$$?; echo $$(( $$(date +%s) - start )) > $(1)/seconds; \
	if [ $$status -ne 0 ]; then tail -20 $(1)/synth.log; echo "synthesis FAILED ($(1)/synth.log)"; exit 1; fi
endef

SYN_DIR := $(BUILD_DIR)/syn

# One run of the whole default build needs more memory than the 24 GB
# machines have. The repeated units are therefore synthesized alone, one run
# after another, and then the top level with them as black boxes. Each unit
# is counted as many times as the default build holds it; the ports differ
# only in constants that select their rotation phase.
SYN_UNITS      := kay_acc_bank:8 kay_bank_sched:1 kay_ingress:8 kay_egress:8
SYN_UNIT_NAMES := $(foreach unit,$(SYN_UNITS),$(firstword $(subst :, ,$(unit))))
SYN_UNIT_DONE  := $(foreach name,$(SYN_UNIT_NAMES),$(SYN_DIR)/$(name)/results.txt)
SYN_TOP_DONE   := $(SYN_DIR)/$(RTL_TOP)/results.txt
SYN_WHOLE_DIR  := $(SYN_DIR)/whole
SYN_WHOLE_DONE := $(SYN_WHOLE_DIR)/paths.txt

synth: $(SYN_DIR)/summary.txt
	@cat $<

# The summary fails the target on a unit or top run that misses the clock by
# its layout estimate or has no result, on a path between units with negative
# slack, and on a timing report that it cannot read whole. A failed summary is
# printed and removed, so that no summary.txt is left from an earlier run.
$(SYN_DIR)/summary.txt: $(SYN_TOP_DONE) $(SYN_UNIT_DONE) $(SYN_WHOLE_DONE) tools/flow_summary.py
	@$(PYTHON) tools/flow_summary.py synth $(SYN_DIR)/$(RTL_TOP) --build default \
	  $(foreach unit,$(SYN_UNITS),--unit $(SYN_DIR)/$(unit)) --whole $(SYN_WHOLE_DIR) > $@.new; \
	status=$$?; if [ $$status -ne 0 ]; then cat $@.new; rm -f $@.new $@; \
	  echo "synthesis FAILED ($(SYN_DIR))"; exit 1; fi; mv $@.new $@

$(SYN_TOP_DONE): $(FLOW_RTL)
	$(call flow_synth,$(SYN_DIR)/$(RTL_TOP),,0,$(RTL_TOP),$(SYN_UNIT_NAMES))

$(SYN_DIR)/%/results.txt: $(FLOW_RTL)
	$(call flow_synth,$(SYN_DIR)/$*,,0,$*,)

# One run at a time, to keep the peak memory of one
SYN_ORDER := $(SYN_UNIT_DONE) $(SYN_TOP_DONE)
$(foreach index,$(wordlist 2,$(words $(SYN_ORDER)),$(shell seq $(words $(SYN_ORDER)))),\
  $(eval $(word $(index),$(SYN_ORDER)): | $(word $(shell expr $(index) - 1),$(SYN_ORDER))))

# ----------------------------------------------------------------------------
# Timing of the whole default netlist
# ----------------------------------------------------------------------------
# The top netlist and one netlist of each unit are linked into the whole
# default build and timed as written at the slow corner, with the same
# constraints. Only paths that cross a port of a unit are reported, since
# each run above times the rest. It runs after the last synthesis and peaked at
# 3.5 GB.

SYN_NETLISTS   := $(foreach name,$(SYN_UNIT_NAMES),$(SYN_DIR)/$(name)/$(name).v) \
                  $(SYN_WHOLE_DIR)/$(RTL_TOP).v

$(SYN_WHOLE_DONE): $(SYN_TOP_DONE) $(SYN_UNIT_DONE) syn/kay_inr.sdc tools/kay_sta.tcl tools/flow_stitch.py
	@rm -rf $(@D) && mkdir -p $(@D)
	@echo "timing     $(RTL_TOP)  default build, whole netlist  $(@D)"
	@$(PYTHON) tools/flow_stitch.py --top $(SYN_DIR)/$(RTL_TOP)/$(RTL_TOP).v \
	  --units '$(SYN_UNIT_NAMES)' --out $(@D) || { echo "stitching FAILED"; exit 1; }
	@start=$$(date +%s); \
	STA_LIBS='$(FLOW_LIBS)' STA_NETLISTS='$(SYN_NETLISTS)' STA_TOP=$(RTL_TOP) \
	STA_SDC=syn/kay_inr.sdc STA_BOUNDARY=$(@D)/boundary.txt STA_INSTANCES=$(@D)/instances.txt STA_OUT=$(@D) \
	/usr/bin/time -f '%M' -o $(@D)/peak_kb gatesyn --run-record $(@D)/run.json tools/kay_sta.tcl \
	  > $(@D)/timing.log 2>&1; \
	status=$$?; echo $$(( $$(date +%s) - start )) > $(@D)/seconds; \
	if [ $$status -ne 0 ]; then rm -f $@; tail -20 $(@D)/timing.log; echo "timing FAILED ($(@D)/timing.log)"; exit 1; fi

# ----------------------------------------------------------------------------
# Layout of the reduced build
# ----------------------------------------------------------------------------

PNR_DIR      := $(BUILD_DIR)/pnr
PNR_SYN_DIR  := $(PNR_DIR)/syn
PNR_WORK     := $(abspath $(PNR_DIR)/orfs)
PNR_RESULTS  := $(PNR_WORK)/results/asap7/$(RTL_TOP)/base
PNR_REPORTS  := $(PNR_WORK)/reports/asap7/$(RTL_TOP)/base
PNR_LOGS     := $(PNR_WORK)/logs/asap7/$(RTL_TOP)/base
PNR_NETLIST  := $(PNR_SYN_DIR)/$(RTL_TOP).v
PNR_ROUTED   := $(PNR_RESULTS)/6_final.v

pnr: $(PNR_DIR)/summary.txt
	@cat $<

pnr-synth: $(PNR_NETLIST)
pnr-layout: $(PNR_ROUTED)
pnr-eqcheck: $(PNR_DIR)/eqcheck/exit_code
pnr-gate-test: $(PNR_DIR)/gate_test/exit_code
pnr-gate-reset: $(PNR_DIR)/gate_reset/exit_code

# The summary fails the target on negative setup or hold slack at either
# corner, on router DRC violations, on nets without wires, and on a report,
# count or result that is missing or failed.
$(PNR_DIR)/summary.txt: $(PNR_ROUTED) $(PNR_DIR)/eqcheck/exit_code \
                        $(PNR_DIR)/gate_test/exit_code $(PNR_DIR)/gate_reset/exit_code \
                        tools/flow_summary.py
	@$(PYTHON) tools/flow_summary.py pnr $(PNR_DIR) --build reduced \
	  --reports $(PNR_REPORTS) --logs $(PNR_LOGS) --results $(PNR_RESULTS) > $@.new; \
	status=$$?; if [ $$status -ne 0 ]; then cat $@.new; rm -f $@.new $@; \
	  echo "layout FAILED ($(PNR_DIR))"; exit 1; fi; mv $@.new $@

$(PNR_NETLIST): $(FLOW_RTL)
	$(call flow_synth,$(PNR_SYN_DIR),$(REDUCED_PARAMS),1,$(RTL_TOP),)

# The stock flow, with laypnr in place of openroad and the netlist above in
# place of its own synthesis. It is started as a plain make, with MAKEFLAGS
# cleared, so that none of this Makefile's settings reach it and a dry run
# of this Makefile does not start it.
$(PNR_ROUTED): $(PNR_NETLIST) syn/config.mk syn/kay_inr.sdc syn/report_corners.tcl
	@rm -rf $(PNR_WORK) && mkdir -p $(PNR_WORK)
	@echo "layout     $(PNR_WORK)"
	@start=$$(date +%s); \
	MAKEFLAGS= make --no-print-directory -C $(PNR_WORK) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(PNR_WORK) \
	  OPENROAD_EXE=$(FLOW_LAYPNR) NUM_CORES=$(FLOW_THREADS) \
	  SYNTH_NETLIST_FILES=$(abspath $(PNR_NETLIST)) \
	  finish > $(PNR_DIR)/layout.log 2>&1; \
	status=$$?; echo $$(( $$(date +%s) - start )) > $(PNR_DIR)/layout_seconds; \
	if [ $$status -ne 0 ]; then rm -f $@; tail -30 $(PNR_DIR)/layout.log; echo "layout FAILED ($(PNR_DIR)/layout.log)"; exit 1; fi

# ----------------------------------------------------------------------------
# Equivalence of the routed netlist
# ----------------------------------------------------------------------------
# eqcheck refuses inputs in its working folder and paths through links, so
# the inputs are copied one folder below it.

PNR_EQ_DIR := $(PNR_DIR)/eqcheck

$(PNR_EQ_DIR)/exit_code: $(PNR_ROUTED) tools/kay_eqcheck.yaml
	@rm -rf $(PNR_EQ_DIR) && mkdir -p $(PNR_EQ_DIR)/in
	@cp $(PNR_SYN_DIR)/reference.v $(PNR_SYN_DIR)/reference.v.boxes $(PNR_EQ_DIR)/in/
	@cp $(PNR_ROUTED) $(PNR_EQ_DIR)/in/routed.v
	@cp -r $(PNR_SYN_DIR)/stages $(PNR_EQ_DIR)/in/stages
	@sed -e "s|@TOP@|$(RTL_TOP)|g" \
	     -e "s|@LIBS@|$(foreach lib,$(FLOW_LIBS),'$(lib)',)|" \
	     -e "s|,]|]|" tools/kay_eqcheck.yaml > $(PNR_EQ_DIR)/job.yaml
	@echo "eqcheck    $(PNR_EQ_DIR)"
	@cd $(PNR_EQ_DIR) && start=$$(date +%s); \
	eqcheck --config job.yaml > eqcheck.log 2>&1; \
	status=$$?; echo $$status > exit_code; echo $$(( $$(date +%s) - start )) > seconds; \
	tail -3 eqcheck.log
	@test "$$(cat $@)" = 0 || { echo "eqcheck FAILED ($(PNR_EQ_DIR)/eqcheck.log)"; exit 1; }

# ----------------------------------------------------------------------------
# Netlist simulation
# ----------------------------------------------------------------------------
# The testbench sets the top's parameters, which a netlist lacks, so the
# simulated copy gets them back as declarations with the reduced values.

PNR_GATE_NETLIST := $(PNR_DIR)/gate_netlist.v
PNR_PARAM_DECL   := $(shell echo '$(REDUCED_PARAMS)' | \
                      sed -e 's/\([A-Z_]*\)=\([0-9]*\)/parameter \1 = \2/g' -e 's/ parameter/, parameter/g')

$(PNR_GATE_NETLIST): $(PNR_NETLIST)
	@sed -e '0,/^module $(RTL_TOP)(/s//module $(RTL_TOP) #($(PNR_PARAM_DECL)) (/' $< > $@

# One top-level test of dv/tb/top.list, run on the synthesized netlist with
# its own generator, seed and arguments. Checkers bind into RTL modules that a
# flat netlist no longer has, so the bench is read without them.
$(PNR_DIR)/gate_test/exit_code: $(PNR_GATE_NETLIST) $(FLOW_MACRO_MODELS) dv/tb/top.list
	@rm -rf $(@D) && mkdir -p $(@D)
	@{ echo '+define+KAY_NETLIST'; grep -v -e 'rtl/kay_inr.f' -e 'checkers.f' dv/tb/tb.f; } > $(@D)/tb_gate.f
	@echo "gate test  $(FLOW_TEST)  $(@D)"
	@line=$$(grep '^$(FLOW_TEST) *|' dv/tb/top.list); \
	test -n "$$line" || { echo "no test $(FLOW_TEST) in dv/tb/top.list"; exit 1; }; \
	field() { echo "$$line" | awk -F'|' -v n=$$1 '{print $$n}' | \
	  sed -e 's|\$$BUILD|$(@D)|g' -e 's/timeout=[0-9]*//' -e 's/^ *//' -e 's/ *$$//'; }; \
	generator=$$(field 5); \
	if [ "$$generator" != "-" ]; then $$generator > $(@D)/generator.log 2>&1 || \
	  { cat $(@D)/generator.log; echo "generator FAILED"; exit 1; }; fi; \
	start=$$(date +%s); \
	poppy sim -f $(@D)/tb_gate.f $(PNR_GATE_NETLIST) $(FLOW_MACRO_MODELS) \
	  $(addprefix -v ,$(FLOW_CELL_MODELS)) -nospecify --top tb --seed $$(field 4) \
	  $$(field 6) > $(@D)/sim.log 2>&1; echo $$? > $@; \
	echo $$(( $$(date +%s) - start )) > $(@D)/seconds; tail -3 $(@D)/sim.log
	@test "$$(cat $@)" = 0 && grep -q "TEST PASSED" $(@D)/sim.log || \
	  { echo "gate test FAILED ($(@D)/sim.log)"; exit 1; }

# Reset from unknown state, every control output known afterwards
$(PNR_DIR)/gate_reset/exit_code: $(PNR_NETLIST) $(FLOW_MACRO_MODELS) dv/unit/gate_reset/tb_gate_reset.sv
	@rm -rf $(@D) && mkdir -p $(@D)
	@echo "gate reset $(@D)"
	@poppy sim dv/unit/gate_reset/tb_gate_reset.sv $(PNR_NETLIST) $(FLOW_MACRO_MODELS) \
	  $(addprefix -v ,$(FLOW_CELL_MODELS)) -nospecify --top tb_gate_reset --seed $(FLOW_SEED) \
	  $(addprefix -G ,$(REDUCED_PARAMS)) > $(@D)/sim.log 2>&1; echo $$? > $@; tail -3 $(@D)/sim.log
	@test "$$(cat $@)" = 0 && grep -q "TEST PASSED" $(@D)/sim.log || \
	  { echo "gate reset FAILED ($(@D)/sim.log)"; exit 1; }
