# LAYOUT
# Each unit runs the stock OpenROAD flow with laypnr in place of openroad and
# the unit netlist of synthesis, from one config and the design's SDC.
PNR_EXE ?= $(shell command -v laypnr)
PNR_CORES ?= 4
PNR_UNITS ?= frontend topk walker axi softmax output mul_array
PNR_CONFIG := syn/pnr/config.mk
PNR_INPUTS := $(PNR_CONFIG) syn/pnr/reset_tree.tcl syn/pnr/unit_report.tcl syn/shr_attn.sdc tools/pnr.mk

.PHONY: pnr pnr-report $(addprefix pnr-,$(PNR_UNITS))
.PRECIOUS: $(BUILD)/pnr/%/flow.done

pnr: $(addprefix $(BUILD)/pnr/,$(addsuffix /flow.done,$(PNR_UNITS)))
	python3 syn/pnr/pnr_report.py --build $(BUILD)/pnr $(PNR_UNITS)

pnr-report:
	python3 syn/pnr/pnr_report.py --build $(BUILD)/pnr $(PNR_UNITS)

$(addprefix pnr-,$(PNR_UNITS)): pnr-%: $(BUILD)/pnr/%/flow.done
	python3 syn/pnr/pnr_report.py --build $(BUILD)/pnr $*

# The unit netlist is the one of synth-units, built here with PNR_CORES threads.
$(BUILD)/pnr/%/flow.done: SYNTH_THREADS = $(PNR_CORES)
$(BUILD)/pnr/%/flow.done: $(BUILD)/synth/unit_%/summary.txt $(PNR_INPUTS)
	@command -v laypnr >/dev/null || { echo "missing tool: the router (laypnr)" >&2; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set" >&2; exit 1; }
	rm -rf $(BUILD)/pnr/$*
	mkdir -p $(BUILD)/pnr/$*
	$(MAKE) -f $(FLOW_HOME)/Makefile finish \
	  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
	  WORK_HOME=$(abspath $(BUILD)/pnr/$*) \
	  FLOW_VARIANT=base \
	  PNR_UNIT=$* \
	  SYNTH_NETLIST_FILES=$(abspath $(BUILD)/synth/unit_$*/shr_$*.v) \
	  OPENROAD_EXE=$(PNR_EXE) \
	  NUM_CORES=$(PNR_CORES) \
	  > $(BUILD)/pnr/$*/flow.log 2>&1 \
	  || { tail -30 $(BUILD)/pnr/$*/flow.log; exit 1; }
	touch $@
