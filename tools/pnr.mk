# LAYOUT
# Each unit runs the stock OpenROAD flow with laypnr in place of openroad and
# the unit netlist of synthesis, from one config and the design's SDC.
PNR_EXE ?= $(shell command -v laypnr)
PNR_CORES ?= 4
PNR_UNITS ?= frontend topk walker axi softmax output mul_array
PNR_CONFIG := syn/pnr/config.mk
PNR_INPUTS := $(PNR_CONFIG) syn/pnr/reset_tree.tcl syn/pnr/unit_report.tcl syn/shr_attn.sdc tools/pnr.mk

.PHONY: pnr pnr-report $(addprefix pnr-,$(PNR_UNITS)) FORCE
.PRECIOUS: $(BUILD)/pnr/%/flow.done $(BUILD)/synth/pnr_%/summary.txt

pnr: $(addprefix $(BUILD)/pnr/,$(addsuffix /flow.done,$(PNR_UNITS)))
	python3 syn/pnr/pnr_report.py --build $(BUILD)/pnr $(PNR_UNITS)

pnr-report:
	python3 syn/pnr/pnr_report.py --build $(BUILD)/pnr $(PNR_UNITS)

$(addprefix pnr-,$(PNR_UNITS)): pnr-%: $(BUILD)/pnr/%/flow.done
	python3 syn/pnr/pnr_report.py --build $(BUILD)/pnr $*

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

$(BUILD)/synth/pnr_%/summary.txt: $(SYNTH_TOOL_INPUTS) $$(call synth_sources,$$*) $(BUILD)/synth/pnr_%/parameters.txt
	$(call synth_run,shr_$*,rtl/common/common.f rtl/$*/$*.f,$(BUILD)/synth/pnr_$*,1,,$(PNR_PARAMETERS_$*))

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
