# POWER (outside CI)
# Static timing's report_power on the synthesized netlist, with activity from
# windows of the standard job's RTL simulation. Each window dumps every signal,
# arrays included, and its register bits are renamed to the netlist's register
# pins.
POWER_BUILD := $(BUILD)/power
POWER_NETLIST ?= $(BUILD)/synth/shr_attn/shr_attn.v
POWER_SEED := 19
POWER_RUN_INPUTS := $(RTL_F) $(wildcard rtl/*/*.sv dv/tb/*.sv dv/tb/*.svh dv/checkers/*.sv)

# Windows: name, then plusargs with commas for blanks. By the measured lengths
# of the job and its passes, pass 1 covers at least cycles 1,900 to 66,300 and
# pass 2 at least 68,200 to 100,500. The idle window starts 16 cycles after the
# completion interrupt, when every unit clock has stopped, and ends before the
# testbench reads the registers again.
POWER_WINDOWS := \
  pass1:+VCD_START=30000,+VCD_CYCLES=1000 \
  pass2:+VCD_START=85000,+VCD_CYCLES=1000 \
  idle:+VCD_AFTER_IRQ,+VCD_START=16,+VCD_CYCLES=32
POWER_NAMES := $(foreach window,$(POWER_WINDOWS),$(firstword $(subst :, ,$(window))))
power_plusargs = $(subst $(comma), ,$(word 2,$(subst :, ,$(filter $(1):%,$(POWER_WINDOWS)))))
comma := ,

# The idle window fails if any unit clock moves in it.
power_map_idle := --still unit_clk

.PHONY: power
.PRECIOUS: $(POWER_BUILD)/%.vcd $(POWER_BUILD)/%_netlist.vcd

$(BUILD)/synth/shr_attn/shr_attn.v: $(BUILD)/synth/shr_attn/summary.txt ;

$(addprefix $(POWER_BUILD)/,$(addsuffix .vcd,$(POWER_NAMES))): $(POWER_BUILD)/%.vcd: $(POWER_RUN_INPUTS)
	@mkdir -p $(POWER_BUILD)
	$(SIM) $(SIM_FLAGS) $(TB_SOURCES) --top tb_shr_attn --seed $(POWER_SEED) +TEST=standard \
	  +SEED=$(POWER_SEED) +VCD=$@ +VCD_DEPTH=0 +vcd_arrays $(call power_plusargs,$*) > $(POWER_BUILD)/$*.log 2>&1 \
	  || { rm -f $@; tail -20 $(POWER_BUILD)/$*.log; exit 1; }
	@grep -q "^standard: [0-9]* passed, 0 failed$$" $(POWER_BUILD)/$*.log \
	  || { rm -f $@; echo "standard job failed: $(POWER_BUILD)/$*.log"; exit 1; }

$(POWER_BUILD)/%_netlist.vcd: $(POWER_BUILD)/%.vcd $(POWER_NETLIST) tools/power_vcd.py
	python3 tools/power_vcd.py --netlist $(POWER_NETLIST) --top shr_attn --scope tb_shr_attn/dut \
	  --vcd $< --out $@ $(power_map_$*) > $(POWER_BUILD)/$*_map.log 2>&1 || { cat $(POWER_BUILD)/$*_map.log; exit 1; }
	@cat $(POWER_BUILD)/$*_map.log

# One static timing run reads the netlist once and reports every window, then
# weights them by the cycles that the job log of the first window measured.
$(POWER_BUILD)/power.rpt: $(POWER_NETLIST) tools/power.tcl \
  $(foreach name,$(POWER_NAMES),$(POWER_BUILD)/$(name)_netlist.vcd)
	POWER_LIBS="$(SYNTH_LIBS)" POWER_NETLIST=$(POWER_NETLIST) POWER_TOP=shr_attn \
	  POWER_SDC=$(SYNTH_SDC) POWER_SCOPE=tb_shr_attn/dut POWER_UNITS="$(SYNTH_GROUPS)" \
	  POWER_VCDS="$(foreach name,$(POWER_NAMES),$(name) $(POWER_BUILD)/$(name)_netlist.vcd)" \
	  POWER_JOB_LOG=$(POWER_BUILD)/$(firstword $(POWER_NAMES)).log \
	  sta -no_splash -threads $(SYNTH_THREADS) -exit tools/power.tcl > $@.log 2>&1 \
	  || { rm -f $@; tail -30 $@.log; exit 1; }
	@grep -q "^power job total " $@.log || { echo "no job average in $@.log"; exit 1; }
	@grep -v "^Warning 1212" $@.log > $@

power: $(POWER_BUILD)/power.rpt
	@grep "^power " $<
