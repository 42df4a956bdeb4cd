# POWER (outside CI)
# Static timing's report_power on the synthesized netlist, with activity from
# windows of the standard job's RTL simulation. Each window dumps every signal,
# arrays included, and its register bits are renamed to the netlist's register
# pins. Every unit is reported alone, from its own module of the whole-design
# netlist, because one report on the whole netlist ran for over an hour.
POWER_BUILD := $(BUILD)/power
POWER_NETLIST ?= $(BUILD)/synth/shr_attn/shr_attn.v
POWER_SEED := 19
POWER_RUN_INPUTS := $(RTL_F) $(wildcard rtl/*/*.sv rtl/*/*.f dv/tb/*.sv dv/tb/*.svh dv/tb/*.f dv/common/*.sv dv/common/*.f \
  dv/common/*.svh dv/model/*.sv dv/model/*.svh dv/model/*.f dv/checkers/*.sv)
POWER_THREADS ?= 2

# Largest units first, so that a parallel make starts them first.
POWER_UNITS := mul_array output softmax axi walker topk frontend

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

# The idle window fails if the clock of a gated unit moves in it, and the
# report then takes that clock as stopped at 0. The front end runs on the free
# clock.
power_stopped = $(if $(and $(filter idle,$(1)),$(filter-out frontend,$(2))),1,0)
power_still = $(if $(filter 1,$(call power_stopped,$(1),$(2))),--still clk)

POWER_REPORTS := $(foreach unit,$(POWER_UNITS),$(foreach name,$(POWER_NAMES),$(POWER_BUILD)/$(unit)/$(name).rpt))

.PHONY: power
.PRECIOUS: $(POWER_BUILD)/%.vcd
.SECONDARY: $(POWER_REPORTS:.rpt=.vcd)

$(BUILD)/synth/shr_attn/shr_attn.v: $(BUILD)/synth/shr_attn/summary.txt ;

$(addprefix $(POWER_BUILD)/,$(addsuffix .vcd,$(POWER_NAMES))): $(POWER_BUILD)/%.vcd: $(POWER_RUN_INPUTS)
	@mkdir -p $(POWER_BUILD)
	$(SIM) $(SIM_FLAGS) $(TB_SOURCES) --top tb_shr_attn --seed $(POWER_SEED) +TEST=standard \
	  +SEED=$(POWER_SEED) +VCD=$@ +VCD_DEPTH=0 +vcd_arrays $(call power_plusargs,$*) > $(POWER_BUILD)/$*.log 2>&1 \
	  || { rm -f $@; tail -20 $(POWER_BUILD)/$*.log; exit 1; }
	@grep -q "^standard: [0-9]* passed, 0 failed$$" $(POWER_BUILD)/$*.log \
	  || { rm -f $@; echo "standard job failed: $(POWER_BUILD)/$*.log"; exit 1; }

# power_unit_rules: unit
# The unit's module is cut from the whole netlist, and its window VCD holds the
# unit's ports and register pins under the unit's own scope.
define power_unit_rules
$(POWER_BUILD)/$(1)/shr_$(1).v: $(POWER_NETLIST)
	@mkdir -p $$(@D)
	awk -v name=shr_$(1) '/^module /{ split($$$$2, word, "("); inside = word[1] == name } \
	  inside { print } /^endmodule/ { inside = 0 }' $$< > $$@.part
	@grep -q "^module shr_$(1)(" $$@.part || { rm -f $$@.part; echo "no module shr_$(1) in $$<"; exit 1; }
	@mv $$@.part $$@

$(POWER_BUILD)/$(1)/%.vcd: $(POWER_BUILD)/%.vcd $(POWER_BUILD)/$(1)/shr_$(1).v tools/power_vcd.py
	python3 tools/power_vcd.py --netlist $(POWER_BUILD)/$(1)/shr_$(1).v --top shr_$(1) \
	  --scope tb_shr_attn/dut/u_$(1) --vcd $$< --out $$@ $$(call power_still,$$*,$(1)) \
	  > $$(@:.vcd=_map.log) 2>&1 || { rm -f $$@; cat $$(@:.vcd=_map.log); exit 1; }

$(POWER_BUILD)/$(1)/%.rpt: $(POWER_BUILD)/$(1)/%.vcd tools/power.tcl $(SYNTH_SDC)
	POWER_LIBS="$(SYNTH_LIBS)" POWER_NETLIST=$(POWER_BUILD)/$(1)/shr_$(1).v POWER_TOP=shr_$(1) \
	  POWER_SDC=$(SYNTH_SDC) POWER_SCOPE=tb_shr_attn/dut/u_$(1) POWER_VCD=$$< \
	  POWER_WINDOW=$$* POWER_UNIT=u_$(1) POWER_CLOCK_STOPPED=$$(call power_stopped,$$*,$(1)) \
	  sta -no_splash -threads $(POWER_THREADS) -exit tools/power.tcl > $$@.log 2>&1 \
	  || { tail -30 $$@.log; exit 1; }
	@grep -q "^power $$* u_$(1) " $$@.log || { echo "no figure in $$@.log"; exit 1; }
	@grep -v "^Warning 1212" $$@.log > $$@
endef
$(foreach unit,$(POWER_UNITS),$(eval $(call power_unit_rules,$(unit))))

# The job's average weights the windows by the cycles that the job log of the
# first window measured.
$(POWER_BUILD)/power.rpt: $(POWER_REPORTS) syn/power_sum.py
	python3 syn/power_sum.py --job-log $(POWER_BUILD)/$(firstword $(POWER_NAMES)).log \
	  --units "$(addprefix u_,$(POWER_UNITS))" --windows "$(POWER_NAMES)" $(POWER_REPORTS) > $@.part \
	  || { rm -f $@.part; exit 1; }
	@grep -q "^power job total " $@.part || { rm -f $@.part; echo "no job average"; exit 1; }
	@mv $@.part $@

power: $(POWER_BUILD)/power.rpt
	@cat $<
