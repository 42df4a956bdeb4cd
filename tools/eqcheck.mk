# EQUIVALENCE
# Each unit's netlist against its RTL. Both sides take the SRAM macros from
# their Liberty files, which give pins and no function, so the macros are
# compared at their pins. The port-only Verilog files would do the same, but
# then the synthesis stages, which name the Liberty cells, cannot be read as
# hints. The checker reads no symbolic link and no input in its own folder, so
# each unit runs in a real folder of its own with the inputs in sub-folders.
# The quantizer's units run as kvq_<unit>, with its file list and macro, and
# the sampler's as topp_<unit>, with its own file lists and macros.
EQ := eqcheck
EQ_DIR := $(BUILD)/eqcheck
EQ_UNITS := frontend topk walker axi softmax output mul_array
KVQ_EQ_UNITS := $(addprefix kvq_,frontend reader buffer quant writer)
TOPP_EQ_UNITS := $(addprefix topp_,frontend reader buffer lanes hist select)
EQ_THREADS ?= 4
EQ_WALL_S ?= 3600
EQ_RSS_GB ?= 6
EQ_SYNTH_INPUTS := $(SYNTH_TOOL_INPUTS) tools/eqcheck_synth.tcl

# Routed netlists of the layout flow, one folder a unit.
EQ_ROUTED_DIR ?= $(BUILD)/pnr
EQ_ROUTED_NETLIST = $(firstword $(wildcard $(EQ_ROUTED_DIR)/$(1)/results/asap7/*/base/6_final.v))

# A unit laid out at a reduced size is proved in a folder of its own,
# pnr_<unit>, with the top parameters of its layout on both sides.
eq_unit = $(patsubst pnr_%,%,$(1))
eq_parameters = $(if $(filter pnr_%,$(1)),$(PNR_PARAMETERS_$(call eq_unit,$(1))))
eq_parameter_file = $(if $(filter pnr_%,$(1)),$(BUILD)/synth/$(1)/parameters.txt)
eq_routed_folder = $(if $(PNR_PARAMETERS_$(1)),pnr_$(1),$(1))

# Libraries of a unit, of a reduced build or of a block's top (attn, kvq or
# topp).
eq_libs = $(if $(filter kvq kvq_%,$(call eq_unit,$(1))),$(KVQ_SYNTH_LIBS),$(if $(filter topp topp_%,$(call eq_unit,$(1))),$(TOPP_SYNTH_LIBS),$(SYNTH_LIBS)))
eq_macro_libs = $(foreach lib,$(call eq_libs,$(1)),$(if $(or $(findstring /fakeram7_,$(lib)),$(findstring /fakeregfile_,$(lib))),$(lib)))

# Fill, tap and decap cells have no logic; the layout adds them.
EQ_PHYSICAL_CELLS := FILLER* TAPCELL* DECAP*

# eq_job: unit, netlist path and stages folder inside the unit folder, extra
# lines, and the file of black-box ports that both sides read, if any
define eq_job
	@printf '%s\n' \
	  "input_paths:" \
	  "  - $(if $(5),['ref/ref.v'$(comma) '$(5)'],'ref/ref.v')" \
	  "  - $(if $(5),['$(2)'$(comma) '$(5)'],'$(2)')" \
	  "verilog_design1_top: 'shr_$(call eq_unit,$(1))'" \
	  "verilog_design2_top: 'shr_$(call eq_unit,$(1))'" \
	  "liberty_files: [$(subst $(eval) ,$(comma) ,$(foreach lib,$(call eq_libs,$(1)),'$(abspath $(lib))'))]" \
	  "mode: replace" \
	  "golden_x: free" \
	  "coarse_cells: true" \
	  "clock: ['clk']" \
	  "hints: ['$(3)']" \
	  "threads: $(EQ_THREADS)" \
	  "budget_wall_s: $(EQ_WALL_S)" \
	  "budget_rss_gb: $(EQ_RSS_GB)" \
	  $(4)
endef
comma := ,

# eq_run: unit folder, job name, and the netlist's folder where it is not the
# job name. Only exit 0 with a passing report is a proof: 1 is a difference, 2
# an open proof and 3 to 5 a refused input or a tool that could not run.
define eq_run
	@rm -f $(1)/$(2).pass $(1)/$(2).json $(1)/$(2).eq.log $(1)/$(2).summary
	cd $(1) && { $(EQ) --config $(2).yaml > $(2).out 2>&1; echo $$? > $(2).rc; }
	@grep -h "Verdict:" $(1)/$(2).out || echo "no verdict in $(1)/$(2).out"
	@test "$$(cat $(1)/$(2).rc)" = 0 || { tail -20 $(1)/$(2).out; echo "equivalence not proved: $(1) $(2), exit $$(cat $(1)/$(2).rc)"; exit 1; }
	@python3 -c "$$EQ_SUMMARY" $(1)/$(2).json $(notdir $(1)) $(2) $(1)/$(or $(3),$(2))/netlist.v > $(1)/$(2).summary || exit 1
	@cat $(1)/$(2).summary
	@touch $(1)/$(2).pass
endef

# One line a proof: unit, netlist, its cells, wall time, peak memory, outputs
# and macro pins compared, registers of the RTL and of the netlist.
define EQ_SUMMARY_SCRIPT
import json, re, sys
report = json.load(open(sys.argv[1]))
if report.get("end") != "pass" or report.get("verdict") != "EQUIVALENT":
    sys.exit("report does not say pass: " + sys.argv[1])
cell = re.compile(r"^\s*(\w+_ASAP7_75t_[RLS]|fakeram7_\w+|fakeregfile_\w+)\s")
cells = sum(1 for line in open(sys.argv[4]) if cell.match(line))
used = report["resources"]
counted = report["counted"]
print("%s %s cells %d wall_s %.0f rss_mb %d outputs %d macro_pins %d registers %d/%d" % (
    sys.argv[2], sys.argv[3], cells, used["wall_s"], used["peak_rss_mb"],
    counted["outputs_compared"], counted["box_pins_compared"], *counted["stores"]))
endef
export EQ_SUMMARY := $(EQ_SUMMARY_SCRIPT)

.PHONY: eqcheck eqcheck-routed eqcheck-top eqcheck-summary
.PHONY: eqcheck-kvq eqcheck-routed-kvq eqcheck-topp eqcheck-routed-topp
.PRECIOUS: $(EQ_DIR)/%/synth.pass $(EQ_DIR)/%/ref/ref.v $(EQ_DIR)/%/synth/netlist.v

eqcheck: $(addprefix eqcheck-unit-,$(EQ_UNITS))
eqcheck-routed: $(addprefix eqcheck-routed-unit-,$(EQ_UNITS))
eqcheck-kvq: $(addprefix eqcheck-unit-,$(KVQ_EQ_UNITS))
eqcheck-routed-kvq: $(addprefix eqcheck-routed-unit-,$(KVQ_EQ_UNITS))
eqcheck-topp: $(addprefix eqcheck-unit-,$(TOPP_EQ_UNITS))
eqcheck-routed-topp: $(addprefix eqcheck-routed-unit-,$(TOPP_EQ_UNITS))

eqcheck-unit-%: $(EQ_DIR)/%/synth.pass
	@:

eqcheck-summary:
	@cat $(wildcard $(EQ_DIR)/*/*.summary) /dev/null

# Reference: the unit's RTL as word-level cells, the macros as library cells.
.SECONDEXPANSION:
$(EQ_DIR)/%/ref/ref.v: $(EQ_SYNTH_INPUTS) $$(call unit_sources,$$(call eq_unit,$$*)) $$(call eq_parameter_file,$$*)
	@mkdir -p $(@D)
	$(SYNTH) ref --top shr_$(call eq_unit,$*) $(addprefix -G ,$(call eq_parameters,$*)) \
	  $(addprefix --lib ,$(call eq_macro_libs,$*)) --findings $(@D)/findings.txt -o $@ \
	  $(addprefix -f ,$(call unit_files,$(call eq_unit,$*))) > $(@D)/ref.log 2>&1 \
	  || { tail -20 $(@D)/ref.log; exit 1; }
	@awk '$$1 !~ /^(wire|memory|module|file|box)$$/' $(@D)/findings.txt

# Netlist with its stages, built with the settings of the unit netlist that
# goes to layout, so that the two are the same.
$(EQ_DIR)/%/synth/netlist.v: $(EQ_SYNTH_INPUTS) $$(call unit_sources,$$(call eq_unit,$$*)) $$(call eq_parameter_file,$$*)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(SYNTH) --run-record $(@D)/run.json tools/eqcheck_synth.tcl top=shr_$(call eq_unit,$*) \
	  files="$(call unit_files,$(call eq_unit,$*))" sdc=$(SYNTH_SDC) \
	  libs="$(call eq_libs,$*)" dont_use="$(SYNTH_DONT_USE)" figures="$(SYNTH_FIGURES)" \
	  parameters="$(call eq_parameters,$*)" threads=$(EQ_THREADS) unit_ports=1 \
	  out=$(@D) stages=$(@D)/stages > $(@D)/synth.log 2>&1 \
	  || { tail -30 $(@D)/synth.log; exit 1; }
	@mv $(@D)/shr_$(call eq_unit,$*).v $@

$(EQ_DIR)/%/synth.pass: $(EQ_DIR)/%/ref/ref.v $(EQ_DIR)/%/synth/netlist.v tools/eqcheck.mk
	$(call eq_job,$*,synth/netlist.v,synth/stages,"report_json: 'synth.json'" "log_file: 'synth.eq.log'") > $(EQ_DIR)/$*/synth.yaml
	$(call eq_run,$(EQ_DIR)/$*,synth)

# The routed netlist is copied in, because the checker refuses links and
# paths outside its folder. The stages of the unit's own synthesis guide the
# search; nothing in them is taken as proved.
eqcheck-routed-unit-%: $(EQ_DIR)/$$(call eq_routed_folder,$$*)/ref/ref.v $(EQ_DIR)/$$(call eq_routed_folder,$$*)/synth/netlist.v
	@test -n "$(call EQ_ROUTED_NETLIST,$*)" || { echo "no routed netlist of $* under $(EQ_ROUTED_DIR)"; exit 1; }
	@mkdir -p $(EQ_DIR)/$(call eq_routed_folder,$*)/routed
	cp $(call EQ_ROUTED_NETLIST,$*) $(EQ_DIR)/$(call eq_routed_folder,$*)/routed/netlist.v
	$(call eq_job,$(call eq_routed_folder,$*),routed/netlist.v,synth/stages,"report_json: 'routed.json'" "log_file: 'routed.eq.log'" "ignored_cells: [$(subst $(eval) ,$(comma) ,$(foreach cell,$(EQ_PHYSICAL_CELLS),'$(cell)'))]") > $(EQ_DIR)/$(call eq_routed_folder,$*)/routed.yaml
	$(call eq_run,$(EQ_DIR)/$(call eq_routed_folder,$*),routed)

# TOP LEVEL
# The top's own logic (reset synchronizer, unit clock gates, wiring) against
# its RTL, with the units as black boxes on both sides, so that their pins are
# those of the RTL. The gated clocks put the synchronizer and the enable flops
# on clock paths, and the control rule then wants a register of the reference
# paired with each, which free registers do not give and the reference's cell
# names do not allow. The rule is off for these jobs alone, so the checker
# does not look for pulses on the unit clocks.
.PHONY: eqcheck-top eqcheck-top-kvq eqcheck-top-topp
eqcheck-top: $(EQ_DIR)/top/top.pass
	@:
eqcheck-top-kvq: $(EQ_DIR)/top_kvq/top.pass
	@:
eqcheck-top-topp: $(EQ_DIR)/top_topp/top.pass
	@:

# eq_top_rules: block (attn, kvq or topp), folder, file list, unit boxes, RTL inputs
define eq_top_rules
$(2)/ref/ref.v: $(EQ_SYNTH_INPUTS) $(5)
	@mkdir -p $$(@D)
	$(SYNTH) ref --top shr_$(1) $(addprefix --blackbox ,$(4)) --boxes-by-parameters --findings $$(@D)/findings.txt \
	  -o $$@ -f $(3) > $$(@D)/ref.log 2>&1 || { tail -20 $$(@D)/ref.log; exit 1; }
	@awk '$$$$1 !~ /^(wire|memory|module|file|box)$$$$/' $$(@D)/findings.txt

$(2)/synth/netlist.v: $(EQ_SYNTH_INPUTS) $(5)
	@rm -rf $$(@D) && mkdir -p $$(@D)
	$(SYNTH) --run-record $$(@D)/run.json tools/eqcheck_synth.tcl top=shr_$(1) files=$(3) \
	  sdc=$(SYNTH_SDC) libs="$(call eq_libs,$(1))" dont_use="$(SYNTH_DONT_USE)" figures="$(SYNTH_FIGURES)" \
	  boxes="$(4)" threads=$(EQ_THREADS) unit_ports=0 out=$$(@D) stages=$$(@D)/stages \
	  > $$(@D)/synth.log 2>&1 || { tail -30 $$(@D)/synth.log; exit 1; }
	@mv $$(@D)/shr_$(1).v $$@

$(2)/top.pass: $(2)/ref/ref.v $(2)/synth/netlist.v tools/eqcheck.mk
	$$(call eq_job,$(1),synth/netlist.v,synth/stages,"report_json: 'top.json'" "log_file: 'top.eq.log'" "control_rule: off",ref/ref.v.boxes) > $(2)/top.yaml
	$$(call eq_run,$(2),top,synth)
endef
$(eval $(call eq_top_rules,attn,$(EQ_DIR)/top,$(RTL_F),$(addprefix shr_,$(EQ_UNITS)),$(SYNTH_INPUTS)))
$(eval $(call eq_top_rules,kvq,$(EQ_DIR)/top_kvq,$(KVQ_F),$(addprefix shr_,$(KVQ_EQ_UNITS)),$(KVQ_SYNTH_INPUTS)))
$(eval $(call eq_top_rules,topp,$(EQ_DIR)/top_topp,$(TOPP_F),$(addprefix shr_,$(TOPP_EQ_UNITS)),$(TOPP_SYNTH_INPUTS)))
