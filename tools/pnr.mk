# LAYOUT
# Each unit runs the stock OpenROAD flow with laypnr in place of openroad and
# the unit netlist of synthesis, from one config and the design's SDC. The
# quantizer's units run as kvq_<unit> and the sampler's as topp_<unit> beside
# the engine's.
PNR_EXE ?= $(shell command -v laypnr)
PNR_CORES ?= 4
PNR_UNITS ?= frontend topk walker axi softmax output mul_array
KVQ_PNR_UNITS ?= frontend reader buffer quant writer
KVQ_PNR_RUNS := $(addprefix kvq_,$(KVQ_PNR_UNITS))
TOPP_PNR_UNITS ?= lanes hist buffer select frontend reader
TOPP_PNR_RUNS := $(addprefix topp_,$(TOPP_PNR_UNITS))
PNR_CONFIG := syn/pnr/config.mk
PNR_INPUTS := $(PNR_CONFIG) syn/pnr/reset_tree.tcl syn/pnr/unit_report.tcl syn/pnr/topp_hist_macros.tcl \
  syn/shr_attn.sdc tools/pnr.mk
PNR_REPORT := python3 syn/pnr/pnr_report.py --build $(BUILD)/pnr

.PHONY: pnr pnr-report pnr-kvq pnr-report-kvq pnr-topp pnr-report-topp FORCE
.PHONY: $(addprefix pnr-,$(PNR_UNITS)) $(addprefix pnr-kvq-,$(KVQ_PNR_UNITS)) $(addprefix pnr-topp-,$(TOPP_PNR_UNITS))
.PRECIOUS: $(BUILD)/pnr/%/flow.done $(BUILD)/synth/pnr_%/summary.txt

pnr: $(addprefix $(BUILD)/pnr/,$(addsuffix /flow.done,$(PNR_UNITS)))
	$(PNR_REPORT) $(PNR_UNITS)

pnr-report:
	$(PNR_REPORT) $(PNR_UNITS)

$(addprefix pnr-,$(PNR_UNITS)): pnr-%: $(BUILD)/pnr/%/flow.done
	$(PNR_REPORT) $*

pnr-kvq: $(addprefix $(BUILD)/pnr/,$(addsuffix /flow.done,$(KVQ_PNR_RUNS)))
	$(PNR_REPORT) $(KVQ_PNR_RUNS)

pnr-report-kvq:
	$(PNR_REPORT) $(KVQ_PNR_RUNS)

$(addprefix pnr-kvq-,$(KVQ_PNR_UNITS)): pnr-kvq-%: $(BUILD)/pnr/kvq_%/flow.done
	$(PNR_REPORT) kvq_$*

pnr-topp: $(addprefix $(BUILD)/pnr/,$(addsuffix /flow.done,$(TOPP_PNR_RUNS)))
	$(PNR_REPORT) $(TOPP_PNR_RUNS)

pnr-report-topp:
	$(PNR_REPORT) $(TOPP_PNR_RUNS)

$(addprefix pnr-topp-,$(TOPP_PNR_UNITS)): pnr-topp-%: $(BUILD)/pnr/topp_%/flow.done
	$(PNR_REPORT) topp_$*

# REDUCED UNITS
# A unit too large for the flow on the build machine can be laid out at a
# reduced size, set by a parameter of its RTL, for example
# PNR_PARAMETERS_mul_array=BUILT_HEADS=2. It is then synthesized apart from
# synth-units, whose netlist stays full size. Every unit is laid out at full
# size by default.
pnr_synth_dir = $(BUILD)/synth/$(if $(PNR_PARAMETERS_$(1)),pnr_$(1),unit_$(1))

# The parameters are kept in a file that changes only with them, so a new
# value brings a new synthesis run.
$(BUILD)/synth/pnr_%/parameters.txt: FORCE
	@mkdir -p $(@D)
	@echo '$(PNR_PARAMETERS_$*)' | cmp -s - $@ || echo '$(PNR_PARAMETERS_$*)' > $@

$(BUILD)/synth/pnr_%/summary.txt: $(SYNTH_TOOL_INPUTS) $$(call unit_sources,$$*) $(BUILD)/synth/pnr_%/parameters.txt
	$(call synth_run,shr_$*,$(call unit_files,$*),$(BUILD)/synth/pnr_$*,1,,$(PNR_PARAMETERS_$*),$(call unit_libs,$*))

# A full-size unit takes the netlist of synth-units, built with the settings
# of make synth (libraries, cells not to use, SYNTH_FIGURES). The thread count
# does not change the netlist. The flow runs its steps one after another: under
# make -j its rules for the files that one step writes together race.
.SECONDEXPANSION:
$(BUILD)/pnr/%/flow.done: $$(call pnr_synth_dir,$$*)/summary.txt $(PNR_INPUTS)
	@command -v laypnr >/dev/null || { echo "missing tool: the router (laypnr)" >&2; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set" >&2; exit 1; }
	rm -rf $(BUILD)/pnr/$*
	mkdir -p $(BUILD)/pnr/$*
	$(MAKE) -j1 -f $(FLOW_HOME)/Makefile finish \
	  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
	  WORK_HOME=$(abspath $(BUILD)/pnr/$*) \
	  FLOW_VARIANT=base \
	  PNR_UNIT=$* \
	  SYNTH_NETLIST_FILES=$(abspath $(call pnr_synth_dir,$*)/shr_$*.v) \
	  OPENROAD_EXE=$(PNR_EXE) \
	  NUM_CORES=$(PNR_CORES) \
	  > $(BUILD)/pnr/$*/flow.log 2>&1 \
	  || { tail -30 $(BUILD)/pnr/$*/flow.log; exit 1; }
	touch $@
