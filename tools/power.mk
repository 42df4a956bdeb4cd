# POWER (outside CI)
# Static timing's report_power on the synthesized netlist, with activity from
# VCDs of the standard job's RTL simulation. The whole job is dumped at the
# top's ports and nets. Two windows, one in each pass, are dumped in full and
# their register bits renamed to the netlist's register pins.
POWER_BUILD := $(BUILD)/power
POWER_NETLIST ?= $(BUILD)/synth/shr_attn/shr_attn.v
POWER_SEED := 19
POWER_WINDOW_CYCLES := 2000
POWER_WINDOWS := pass1:30000 pass2:85000
POWER_RUN_INPUTS := $(RTL_F) $(wildcard rtl/*/*.sv dv/tb/*.sv dv/tb/*.svh dv/checkers/*.sv)

# power_sim: VCD, extra plusargs
define power_sim
	@mkdir -p $(POWER_BUILD)
	$(SIM) $(SIM_FLAGS) $(TB_SOURCES) --top tb_shr_attn --seed $(POWER_SEED) +TEST=standard \
	  +SEED=$(POWER_SEED) +VCD=$(1) $(2) > $(basename $(1)).log 2>&1 \
	  || { rm -f $(1); tail -20 $(basename $(1)).log; exit 1; }
	@grep -q "^standard: [0-9]* passed, 0 failed$$" $(basename $(1)).log \
	  || { rm -f $(1); echo "standard job failed: $(basename $(1)).log"; exit 1; }
endef

.PHONY: power

$(BUILD)/synth/shr_attn/shr_attn.v: $(BUILD)/synth/shr_attn/summary.txt ;

$(POWER_BUILD)/job.vcd: $(POWER_RUN_INPUTS)
	$(call power_sim,$@,+VCD_DEPTH=1)

$(foreach window,$(POWER_WINDOWS),$(eval \
$(POWER_BUILD)/$(word 1,$(subst :, ,$(window))).vcd: $(POWER_RUN_INPUTS) ; \
	$$(call power_sim,$$@,+VCD_DEPTH=0 +VCD_START=$(word 2,$(subst :, ,$(window))) +VCD_CYCLES=$(POWER_WINDOW_CYCLES))))

$(POWER_BUILD)/%_netlist.vcd: $(POWER_BUILD)/%.vcd $(POWER_NETLIST) tools/power_vcd.py
	python3 tools/power_vcd.py --netlist $(POWER_NETLIST) --top shr_attn --scope tb_shr_attn/dut \
	  --vcd $< --out $@ > $(POWER_BUILD)/$*_map.log 2>&1 || { cat $(POWER_BUILD)/$*_map.log; exit 1; }
	@cat $(POWER_BUILD)/$*_map.log

# One static timing run a VCD, so make -j runs them side by side. Each takes
# about 40 minutes and 5 GB on the whole design.
POWER_RUNS := job $(foreach window,$(POWER_WINDOWS),$(word 1,$(subst :, ,$(window))))
power_vcd_job := $(POWER_BUILD)/job.vcd
$(foreach window,$(POWER_WINDOWS),$(eval power_vcd_$(word 1,$(subst :, ,$(window))) := \
  $(POWER_BUILD)/$(word 1,$(subst :, ,$(window)))_netlist.vcd))

.SECONDEXPANSION:
$(POWER_BUILD)/power_%.rpt: $(POWER_NETLIST) tools/power.tcl $$(power_vcd_$$*)
	POWER_LIBS="$(SYNTH_LIBS)" POWER_NETLIST=$(POWER_NETLIST) POWER_TOP=shr_attn \
	  POWER_SDC=$(SYNTH_SDC) POWER_SCOPE=tb_shr_attn/dut POWER_VCDS="$* $(power_vcd_$*)" \
	  POWER_UNITS="$(SYNTH_GROUPS)" \
	  sta -no_splash -threads $(SYNTH_THREADS) -exit tools/power.tcl > $@.log 2>&1 \
	  || { rm -f $@; tail -30 $@.log; exit 1; }
	@grep -q "^Total " $@.log || { echo "no power total in $@.log"; exit 1; }
	@grep -v "^Warning 1212" $@.log > $@

power: $(addprefix $(POWER_BUILD)/power_,$(addsuffix .rpt,$(POWER_RUNS)))
	@cat $^
