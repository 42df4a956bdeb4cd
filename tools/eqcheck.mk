# EQUIVALENCE
# Each unit's netlist against its RTL. Both sides take the SRAM macros from
# their Liberty files, which give pins and no function, so the macros are
# compared at their pins. The port-only Verilog files would do the same, but
# then the synthesis stages, which name the Liberty cells, cannot be read as
# hints. The checker reads no symbolic link and no input in its own folder, so
# each unit runs in a real folder of its own with the inputs in sub-folders.
EQ := eqcheck
EQ_DIR := $(BUILD)/eqcheck
EQ_UNITS := frontend topk walker axi softmax output mul_array
EQ_THREADS ?= 4
EQ_WALL_S ?= 3600
EQ_RSS_GB ?= 6
EQ_MACRO_LIBS := $(filter %fakeram7_256x256.lib %fakeram7_128x64.lib,$(SYNTH_LIBS))
EQ_SYNTH_INPUTS := $(SYNTH_INPUTS) tools/eqcheck_synth.tcl

# Routed netlists of the layout flow, one folder a unit.
EQ_ROUTED_DIR ?= $(BUILD)/pnr
EQ_ROUTED_NETLIST = $(firstword $(wildcard $(EQ_ROUTED_DIR)/$(1)/results/asap7/*/base/6_final.v))

# Fill, tap and decap cells have no logic; the layout adds them.
EQ_PHYSICAL_CELLS := FILLER* TAPCELL* DECAP*

# eq_job: unit, netlist path and stages folder inside the unit folder, extra lines
define eq_job
	@printf '%s\n' \
	  "input_paths:" \
	  "  - 'ref/ref.v'" \
	  "  - '$(2)'" \
	  "verilog_design1_top: 'shr_$(1)'" \
	  "verilog_design2_top: 'shr_$(1)'" \
	  "liberty_files: [$(subst $(eval) ,$(comma) ,$(foreach lib,$(SYNTH_LIBS),'$(abspath $(lib))'))]" \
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

# eq_run: unit folder, job name. Only exit 0 with a passing report is a
# proof: 1 is a difference, 2 an open proof and 3 to 5 a refused input or a
# tool that could not run.
define eq_run
	@rm -f $(1)/$(2).pass $(1)/$(2).json $(1)/$(2).eq.log $(1)/$(2).summary
	cd $(1) && { $(EQ) --config $(2).yaml > $(2).out 2>&1; echo $$? > $(2).rc; }
	@grep -h "Verdict:" $(1)/$(2).out || echo "no verdict in $(1)/$(2).out"
	@test "$$(cat $(1)/$(2).rc)" = 0 || { tail -20 $(1)/$(2).out; echo "equivalence not proved: $(1) $(2), exit $$(cat $(1)/$(2).rc)"; exit 1; }
	@python3 -c "$$EQ_SUMMARY" $(1)/$(2).json $(notdir $(1)) $(2) $(1)/$(2)/netlist.v > $(1)/$(2).summary || exit 1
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
cell = re.compile(r"^\s*(\w+_ASAP7_75t_[RLS]|fakeram7_\w+)\s")
cells = sum(1 for line in open(sys.argv[4]) if cell.match(line))
used = report["resources"]
counted = report["counted"]
print("%s %s cells %d wall_s %.0f rss_mb %d outputs %d macro_pins %d registers %d/%d" % (
    sys.argv[2], sys.argv[3], cells, used["wall_s"], used["peak_rss_mb"],
    counted["outputs_compared"], counted["box_pins_compared"], *counted["stores"]))
endef
export EQ_SUMMARY := $(EQ_SUMMARY_SCRIPT)

.PHONY: eqcheck eqcheck-routed eqcheck-summary
.PRECIOUS: $(EQ_DIR)/%/synth.pass $(EQ_DIR)/%/ref/ref.v $(EQ_DIR)/%/synth/netlist.v

eqcheck: $(addprefix eqcheck-unit-,$(EQ_UNITS))
eqcheck-routed: $(addprefix eqcheck-routed-unit-,$(EQ_UNITS))

eqcheck-unit-%: $(EQ_DIR)/%/synth.pass
	@:

eqcheck-summary:
	@cat $(wildcard $(EQ_DIR)/*/*.summary) /dev/null

# Reference: the unit's RTL as word-level cells, the macros as library cells.
$(EQ_DIR)/%/ref/ref.v: $(EQ_SYNTH_INPUTS)
	@mkdir -p $(@D)
	$(SYNTH) ref --top shr_$* $(addprefix --lib ,$(EQ_MACRO_LIBS)) --findings $(@D)/findings.txt \
	  -o $@ -f rtl/common/common.f -f rtl/$*/$*.f > $(@D)/ref.log 2>&1 \
	  || { tail -20 $(@D)/ref.log; exit 1; }
	@awk '$$1 !~ /^(wire|memory|module|file|box)$$/' $(@D)/findings.txt

# Netlist with its stages, built as the unit is built for layout.
$(EQ_DIR)/%/synth/netlist.v: $(EQ_SYNTH_INPUTS)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(SYNTH) --run-record $(@D)/run.json tools/eqcheck_synth.tcl top=shr_$* \
	  files="rtl/common/common.f rtl/$*/$*.f" sdc=$(SYNTH_SDC) libs="$(SYNTH_LIBS)" \
	  dont_use="$(SYNTH_DONT_USE)" threads=$(EQ_THREADS) unit_ports=1 \
	  out=$(@D) stages=$(@D)/stages > $(@D)/synth.log 2>&1 \
	  || { tail -30 $(@D)/synth.log; exit 1; }
	@mv $(@D)/shr_$*.v $@

$(EQ_DIR)/%/synth.pass: $(EQ_DIR)/%/ref/ref.v $(EQ_DIR)/%/synth/netlist.v tools/eqcheck.mk
	$(call eq_job,$*,synth/netlist.v,synth/stages,"report_json: 'synth.json'" "log_file: 'synth.eq.log'") > $(EQ_DIR)/$*/synth.yaml
	$(call eq_run,$(EQ_DIR)/$*,synth)

# The routed netlist is copied in, because the checker refuses links and
# paths outside its folder. The stages of the unit's own synthesis guide the
# search; nothing in them is taken as proved.
eqcheck-routed-unit-%: $(EQ_DIR)/%/ref/ref.v $(EQ_DIR)/%/synth/netlist.v
	@test -n "$(call EQ_ROUTED_NETLIST,$*)" || { echo "no routed netlist of $* under $(EQ_ROUTED_DIR)"; exit 1; }
	@mkdir -p $(EQ_DIR)/$*/routed
	cp $(call EQ_ROUTED_NETLIST,$*) $(EQ_DIR)/$*/routed/netlist.v
	$(call eq_job,$*,routed/netlist.v,synth/stages,"report_json: 'routed.json'" "log_file: 'routed.eq.log'" "ignored_cells: [$(subst $(eval) ,$(comma) ,$(foreach cell,$(EQ_PHYSICAL_CELLS),'$(cell)'))]") > $(EQ_DIR)/$*/routed.yaml
	$(call eq_run,$(EQ_DIR)/$*,routed)
