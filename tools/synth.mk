# SYNTHESIS
# Slow corner of ASAP7, RVT cells, with the two SRAM macros' own libraries last.
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS := \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/fakeram7_256x256.lib \
  $(ASAP7_LIB_DIR)/fakeram7_128x64.lib
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_THREADS ?= 4
# Figures of the layout estimate. Paths between registers are built for 85% of
# the period and the buffer trees of wide register nets stay in the netlist, so
# that the path report of the netlist can be the gate.
SYNTH_FIGURES ?= derate 0.15 pin_trees 4 hand_over 0
SYNTH_SDC := syn/shr_attn.sdc
SYNTH_TOOL_INPUTS := $(SYNTH_SDC) tools/synth.tcl tools/synth_inputs.tcl tools/synth.mk

# Sources of the shared cells and of the named folders of rtl/, so that a run
# waits only for the RTL that it reads.
synth_sources = $(wildcard rtl/common/*.f rtl/common/*.sv $(foreach folder,$(1),rtl/$(folder)/*.f rtl/$(folder)/*.sv))

# UNITS OF ALL BLOCKS
# A quantizer unit is named kvq_<unit>, after its module shr_kvq_<unit>. It
# reads the quantizer's file list and its macro library in place of the
# engine's. A sampler unit is named topp_<unit> and reads the shared cells,
# the sampler's package and its own file list, with the sampler's macros.
KVQ_SYNTH_LIBS := $(filter-out %/fakeram7_256x256.lib %/fakeram7_128x64.lib,$(SYNTH_LIBS)) \
  $(ASAP7_LIB_DIR)/fakeram7_64x256.lib
TOPP_SYNTH_LIBS := $(filter-out %/fakeram7_128x64.lib,$(SYNTH_LIBS)) \
  $(ASAP7_LIB_DIR)/fakeregfile_128x64.lib
unit_of_kvq = $(filter kvq_%,$(1))
unit_of_topp = $(filter topp_%,$(1))
topp_unit_files = rtl/common/common.f $(TOPP_PKG_F) rtl/topp/$(patsubst topp_%,%,$(1)).f
unit_files = $(if $(call unit_of_kvq,$(1)),$(KVQ_F),$(if $(call unit_of_topp,$(1)),$(call topp_unit_files,$(1)),rtl/common/common.f rtl/$(1)/$(1).f))
unit_libs = $(if $(call unit_of_kvq,$(1)),$(KVQ_SYNTH_LIBS),$(if $(call unit_of_topp,$(1)),$(TOPP_SYNTH_LIBS),$(SYNTH_LIBS)))
unit_sources = $(if $(call unit_of_topp,$(1)),$(call synth_sources,topp) $(TOPP_PKG_F),$(call synth_sources,$(if $(call unit_of_kvq,$(1)),kvq,$(1))))

# The sampler's package has no file list of its own, so a one-line list is
# written for the unit runs.
TOPP_PKG_F := $(BUILD)/synth/topp_pkg.f

$(TOPP_PKG_F): rtl/topp/shr_topp_pkg.sv
	@mkdir -p $(@D)
	echo $< > $@

SYNTH_UNITS := frontend walker axi mul_array topk softmax output
SYNTH_GROUPS := $(addprefix u_,$(SYNTH_UNITS))
SYNTH_CELLS := fp32_add fp32_mul lane_mul fifo
SYNTH_INPUTS := $(RTL_F) $(call synth_sources,top $(SYNTH_UNITS)) $(SYNTH_TOOL_INPUTS)

# synth_run: top, file lists, result folder, unit_ports, units kept whole,
# parameters of the top as name=value, libraries if not the engine's
define synth_run
	@mkdir -p $(3)
	@rm -f $(3)/run.json $(3)/summary.txt
	$(SYNTH) --run-record $(3)/run.json tools/synth.tcl top=$(1) files="$(2)" \
	  sdc=$(SYNTH_SDC) out=$(3) libs="$(or $(7),$(SYNTH_LIBS))" dont_use="$(SYNTH_DONT_USE)" \
	  threads=$(SYNTH_THREADS) figures="$(SYNTH_FIGURES)" unit_ports=$(4) groups="$(addprefix u_,$(5))" \
	  keep="$(addprefix shr_,$(5))" parameters="$(6)" > $(3)/synth.log 2>&1 \
	  || { tail -30 $(3)/synth.log; exit 1; }
endef

# synth_gate: result folder, groups that must have a line
# The gate is the worst slack of the path report, timed on the netlist as
# written, with the buffer trees that synthesis built into it. The estimate
# after layout is printed but not gated.
define synth_gate
	@awk -v groups="$(2)" ' \
	  function number(text) { return text ~ /^-?[0-9]+(\.[0-9]+)?$$/ } \
	  BEGIN { split(groups, wanted, " "); bad = 0 } \
	  { value[$$1] = $$2 } \
	  $$1 == "unit" { unit[$$2] = 1; if (!number($$10)) { print "no timed path ends in " $$2; bad = 1 } } \
	  END { \
	    n = split("design cells registers area worst_slack path_slack estimate_slack worst_start worst_end internal_slack", keys, " "); \
	    for (i = 1; i <= n; i++) if (!(keys[i] in value)) { print "missing line: " keys[i]; bad = 1 } \
	    for (g in wanted) if (!(wanted[g] in unit)) { print "missing unit: " wanted[g]; bad = 1 } \
	    if (!number(value["worst_slack"]) || value["worst_slack"] + 0 >= 1e29) { print "design not timed"; bad = 1 } \
	    else if (value["worst_slack"] + 0 < 0) { print "worst setup slack " value["worst_slack"] " ps"; bad = 1 } \
	    if (!number(value["path_slack"])) { print "no slack in the path report"; bad = 1 } \
	    else if (value["path_slack"] + 0 < 0) { print "worst slack of the path report " value["path_slack"] " ps"; bad = 1 } \
	    if (!number(value["estimate_slack"])) { print "no layout estimate"; bad = 1 } \
	    exit bad }' $(1)/summary.txt || { echo "synthesis gate failed: $(1)/summary.txt"; exit 1; }
	@cat $(1)/summary.txt
endef

.PHONY: synth synth-units synth-cells
.PRECIOUS: $(BUILD)/synth/unit_%/summary.txt $(BUILD)/synth/cell_%/summary.txt

synth: $(BUILD)/synth/shr_attn/summary.txt
	$(call synth_gate,$(BUILD)/synth/shr_attn,$(SYNTH_GROUPS))

$(BUILD)/synth/shr_attn/summary.txt: $(SYNTH_INPUTS)
	$(call synth_run,shr_attn,$(RTL_F),$(BUILD)/synth/shr_attn,0,$(SYNTH_UNITS))

# Each unit and common cell alone, timed as a unit between other units' flops.
synth-units: $(addprefix synth-unit-,$(SYNTH_UNITS))
synth-cells: $(addprefix synth-cell-,$(SYNTH_CELLS))

synth-unit-%: $(BUILD)/synth/unit_%/summary.txt
	$(call synth_gate,$(BUILD)/synth/unit_$*,)

synth-cell-%: $(BUILD)/synth/cell_%/summary.txt
	$(call synth_gate,$(BUILD)/synth/cell_$*,)

.SECONDEXPANSION:
$(BUILD)/synth/unit_%/summary.txt: $(SYNTH_TOOL_INPUTS) $$(call unit_sources,$$*)
	$(call synth_run,shr_$*,$(call unit_files,$*),$(BUILD)/synth/unit_$*,1,,,$(call unit_libs,$*))

$(BUILD)/synth/cell_%/summary.txt: $(SYNTH_TOOL_INPUTS) $(call synth_sources,)
	$(call synth_run,shr_$*,rtl/common/common.f,$(BUILD)/synth/cell_$*,1,)

# THE QUANTIZER
# Same script and constraints, with the quantizer's own macro library last.
KVQ_SYNTH_UNITS := frontend reader buffer quant writer
KVQ_SYNTH_OUT := $(BUILD)/synth/shr_kvq
KVQ_SYNTH_INPUTS := $(call synth_sources,kvq) $(SYNTH_TOOL_INPUTS)

.PHONY: synth-kvq
synth-kvq: $(KVQ_SYNTH_OUT)/summary.txt
	$(call synth_gate,$(KVQ_SYNTH_OUT),$(addprefix u_,$(KVQ_SYNTH_UNITS)))

$(KVQ_SYNTH_OUT)/summary.txt: $(KVQ_SYNTH_INPUTS)
	@mkdir -p $(KVQ_SYNTH_OUT)
	@rm -f $(KVQ_SYNTH_OUT)/run.json $(KVQ_SYNTH_OUT)/summary.txt
	$(SYNTH) --run-record $(KVQ_SYNTH_OUT)/run.json tools/synth.tcl top=shr_kvq files="$(KVQ_F)" \
	  sdc=$(SYNTH_SDC) out=$(KVQ_SYNTH_OUT) libs="$(KVQ_SYNTH_LIBS)" dont_use="$(SYNTH_DONT_USE)" \
	  threads=$(SYNTH_THREADS) figures="$(SYNTH_FIGURES)" unit_ports=0 \
	  groups="$(addprefix u_,$(KVQ_SYNTH_UNITS))" keep="$(addprefix shr_kvq_,$(KVQ_SYNTH_UNITS))" \
	  > $(KVQ_SYNTH_OUT)/synth.log 2>&1 || { tail -30 $(KVQ_SYNTH_OUT)/synth.log; exit 1; }

# Each quantizer unit alone, timed as a unit between other units' flops. These
# are the netlists that layout takes.
.PHONY: synth-kvq-units
synth-kvq-units: $(addprefix synth-kvq-unit-,$(KVQ_SYNTH_UNITS))

synth-kvq-unit-%: $(BUILD)/synth/unit_kvq_%/summary.txt
	$(call synth_gate,$(BUILD)/synth/unit_kvq_$*,)

# THE SAMPLER
# Same script and constraints, with the landing FIFO's and the histogram's
# macro libraries last (TOPP_SYNTH_LIBS above).
TOPP_SYNTH_UNITS := frontend reader buffer lanes hist select
TOPP_SYNTH_OUT := $(BUILD)/synth/shr_topp
TOPP_SYNTH_INPUTS := $(call synth_sources,topp) $(SYNTH_TOOL_INPUTS)

.PHONY: synth-topp
synth-topp: $(TOPP_SYNTH_OUT)/summary.txt
	$(call synth_gate,$(TOPP_SYNTH_OUT),$(addprefix u_,$(TOPP_SYNTH_UNITS)))

$(TOPP_SYNTH_OUT)/summary.txt: $(TOPP_SYNTH_INPUTS)
	@mkdir -p $(TOPP_SYNTH_OUT)
	@rm -f $(TOPP_SYNTH_OUT)/run.json $(TOPP_SYNTH_OUT)/summary.txt
	$(SYNTH) --run-record $(TOPP_SYNTH_OUT)/run.json tools/synth.tcl top=shr_topp files="$(TOPP_F)" \
	  sdc=$(SYNTH_SDC) out=$(TOPP_SYNTH_OUT) libs="$(TOPP_SYNTH_LIBS)" dont_use="$(SYNTH_DONT_USE)" \
	  threads=$(SYNTH_THREADS) figures="$(SYNTH_FIGURES)" unit_ports=0 \
	  groups="$(addprefix u_,$(TOPP_SYNTH_UNITS))" keep="$(addprefix shr_topp_,$(TOPP_SYNTH_UNITS))" \
	  > $(TOPP_SYNTH_OUT)/synth.log 2>&1 || { tail -30 $(TOPP_SYNTH_OUT)/synth.log; exit 1; }

# Each sampler unit alone, timed as a unit between other units' flops. These
# are the netlists that layout takes.
.PHONY: synth-topp-units
synth-topp-units: $(addprefix synth-topp-unit-,$(TOPP_SYNTH_UNITS))

synth-topp-unit-%: $(BUILD)/synth/unit_topp_%/summary.txt
	$(call synth_gate,$(BUILD)/synth/unit_topp_$*,)
