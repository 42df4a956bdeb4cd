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
power_names = $(foreach window,$(1),$(firstword $(subst :, ,$(window))))
power_plusargs = $(subst $(comma), ,$(word 2,$(subst :, ,$(filter $(1):%,$($(2))))))
comma := ,

# The idle window fails if the clock of a gated unit moves in it, and the
# report then takes that clock as stopped at 0. The front end of either block
# runs on the free clock.
power_stopped = $(if $(and $(filter idle,$(1)),$(filter-out frontend,$(2))),1,0)
power_still = $(if $(filter 1,$(call power_stopped,$(1),$(2))),--still clk)

POWER_REPORTS := $(foreach unit,$(POWER_UNITS),$(foreach name,$(POWER_NAMES),$(POWER_BUILD)/$(unit)/$(name).rpt))

.PHONY: power power-kvq
.PRECIOUS: $(POWER_BUILD)/%.vcd
.SECONDARY: $(POWER_REPORTS:.rpt=.vcd)

$(BUILD)/synth/shr_attn/shr_attn.v: $(BUILD)/synth/shr_attn/summary.txt ;

# power_window_rules: folder, variable of the windows, testbench top, its
# sources, seed, RTL and testbench inputs, and the prefix of the closing
# line's name if the testbench prints one
# Each window is a run of the standard job that must pass.
define power_window_rules
$(addprefix $(1)/,$(addsuffix .vcd,$(call power_names,$($(2))))): $(1)/%.vcd: $(6)
	@mkdir -p $(1)
	$(SIM) $(SIM_FLAGS) $(4) --top $(3) --seed $(5) +TEST=standard \
	  +SEED=$(5) +VCD=$$@ +VCD_DEPTH=0 +vcd_arrays $$(call power_plusargs,$$*,$(2)) > $(1)/$$*.log 2>&1 \
	  || { rm -f $$@; tail -20 $(1)/$$*.log; exit 1; }
	@grep -q "^$(7)standard: [0-9]* passed, 0 failed$$$$" $(1)/$$*.log \
	  || { rm -f $$@; echo "standard job failed: $(1)/$$*.log"; exit 1; }
	@test -s $$@ || { echo "the window was never reached: no $$@"; exit 1; }
endef
$(eval $(call power_window_rules,$(POWER_BUILD),POWER_WINDOWS,tb_shr_attn,$(TB_SOURCES),$(POWER_SEED),$(POWER_RUN_INPUTS)))

# power_unit_rules: folder, unit, its module, netlist, testbench top
# The unit's module is cut from the whole netlist, and its window VCD holds the
# unit's ports and register pins under the unit's own scope.
define power_unit_rules
$(1)/$(2)/$(3).v: $(4)
	@mkdir -p $$(@D)
	awk -v name=$(3) '/^module /{ split($$$$2, word, "("); inside = word[1] == name } \
	  inside { print } /^endmodule/ { inside = 0 }' $$< > $$@.part
	@grep -q "^module $(3)(" $$@.part || { rm -f $$@.part; echo "no module $(3) in $$<"; exit 1; }
	@mv $$@.part $$@

$(1)/$(2)/%.vcd: $(1)/%.vcd $(1)/$(2)/$(3).v tools/power_vcd.py
	python3 tools/power_vcd.py --netlist $(1)/$(2)/$(3).v --top $(3) \
	  --scope $(5)/dut/u_$(2) --vcd $$< --out $$@ $$(call power_still,$$*,$(2)) \
	  > $$(@:.vcd=_map.log) 2>&1 || { rm -f $$@; cat $$(@:.vcd=_map.log); exit 1; }

$(1)/$(2)/%.rpt: $(1)/$(2)/%.vcd tools/power.tcl $(SYNTH_SDC)
	POWER_LIBS="$(if $(filter shr_kvq_%,$(3)),$(KVQ_SYNTH_LIBS),$(if $(filter shr_topp_%,$(3)),$(TOPP_SYNTH_LIBS),$(SYNTH_LIBS)))" \
	  POWER_NETLIST=$(1)/$(2)/$(3).v POWER_TOP=$(3) \
	  POWER_SDC=$(SYNTH_SDC) POWER_SCOPE=$(5)/dut/u_$(2) POWER_VCD=$$< \
	  POWER_WINDOW=$$* POWER_UNIT=u_$(2) POWER_CLOCK_STOPPED=$$(call power_stopped,$$*,$(2)) \
	  sta -no_splash -threads $(POWER_THREADS) -exit tools/power.tcl > $$@.log 2>&1 \
	  || { tail -30 $$@.log; exit 1; }
	@grep -q "^power $$* u_$(2) " $$@.log || { echo "no figure in $$@.log"; exit 1; }
	@grep -v "^Warning 1212" $$@.log > $$@
endef
$(foreach unit,$(POWER_UNITS),$(eval $(call power_unit_rules,$(POWER_BUILD),$(unit),shr_$(unit),$(POWER_NETLIST),tb_shr_attn)))

# The job's average weights the windows by the cycles that the job log of the
# first window measured.
$(POWER_BUILD)/power.rpt: $(POWER_REPORTS) syn/power_sum.py
	python3 syn/power_sum.py --block attn --job-log $(POWER_BUILD)/$(firstword $(POWER_NAMES)).log \
	  --units "$(addprefix u_,$(POWER_UNITS))" --windows "$(POWER_NAMES)" $(POWER_REPORTS) > $@.part \
	  || { rm -f $@.part; exit 1; }
	@grep -q "^power job total " $@.part || { rm -f $@.part; echo "no job average"; exit 1; }
	@mv $@.part $@

power: $(POWER_BUILD)/power.rpt
	@cat $<

# THE QUANTIZER
# The same method on the netlist of synth-kvq and the quantizer's standard job,
# with its seed from the test list. The job runs 265,125 cycles from the
# doorbell, 263,685 of them from its first page beat to its last, so the
# stream window sits well inside the stream. The standard job asks for no
# interrupt, so the idle window starts after the first 64 cycles with no AXI
# or APB activity once writes have begun. The testbench leaves such a gap only
# in its closing idle check, long after the unit clocks have stopped.
KVQ_POWER_BUILD := $(BUILD)/power/kvq
KVQ_POWER_NETLIST ?= $(BUILD)/synth/shr_kvq/shr_kvq.v
KVQ_POWER_SEED = $(call kvq_test_seed,$(filter standard:%,$(KVQ_TEST_SEEDS)))
KVQ_POWER_RUN_INPUTS := $(KVQ_F) $(wildcard rtl/common/*.sv rtl/common/*.f rtl/kvq/*.sv rtl/kvq/*.f \
  dv/kvq/tb/*.sv dv/kvq/tb/*.svh dv/kvq/tb/*.f dv/common/*.sv dv/common/*.f dv/common/*.svh \
  dv/kvq/model/*.sv dv/kvq/model/*.svh dv/kvq/model/*.f dv/checkers/shr_kvq_*.sv)
KVQ_POWER_UNITS := quant writer reader buffer frontend
KVQ_POWER_WINDOWS := \
  stream:+VCD_START=100000,+VCD_CYCLES=1000 \
  idle:+VCD_AFTER_QUIET=64,+VCD_START=0,+VCD_CYCLES=32
KVQ_POWER_NAMES := $(call power_names,$(KVQ_POWER_WINDOWS))
KVQ_POWER_REPORTS := $(foreach unit,$(KVQ_POWER_UNITS),$(foreach name,$(KVQ_POWER_NAMES),$(KVQ_POWER_BUILD)/$(unit)/$(name).rpt))

.PRECIOUS: $(KVQ_POWER_BUILD)/%.vcd
.SECONDARY: $(KVQ_POWER_REPORTS:.rpt=.vcd)

$(KVQ_POWER_NETLIST): $(KVQ_SYNTH_OUT)/summary.txt ;

$(eval $(call power_window_rules,$(KVQ_POWER_BUILD),KVQ_POWER_WINDOWS,tb_shr_kvq,$(KVQ_TB_SOURCES),$(KVQ_POWER_SEED),$(KVQ_POWER_RUN_INPUTS)))
$(foreach unit,$(KVQ_POWER_UNITS),$(eval $(call power_unit_rules,$(KVQ_POWER_BUILD),$(unit),shr_kvq_$(unit),$(KVQ_POWER_NETLIST),tb_shr_kvq)))

$(KVQ_POWER_BUILD)/power.rpt: $(KVQ_POWER_REPORTS) syn/power_sum.py
	python3 syn/power_sum.py --block kvq --job-log $(KVQ_POWER_BUILD)/$(firstword $(KVQ_POWER_NAMES)).log \
	  --units "$(addprefix u_,$(KVQ_POWER_UNITS))" --windows "$(KVQ_POWER_NAMES)" $(KVQ_POWER_REPORTS) > $@.part \
	  || { rm -f $@.part; exit 1; }
	@grep -q "^power job total " $@.part || { rm -f $@.part; echo "no job average"; exit 1; }
	@mv $@.part $@

power-kvq: $(KVQ_POWER_BUILD)/power.rpt
	@cat $<

# THE SAMPLER
# The same method on the netlist of synth-topp and the sampler's standard job,
# with its seed from the test list. The job reads the row four times with a
# read beat on every cycle from its first logits beat (about cycle 660) to its
# last, so pass N holds the R channel for 16,384 cycles from about cycle
# 16,384 x (N - 1) + 660. Each window sits in the middle of one pass, over
# 7,000 cycles from its boundaries, so that the holds at the boundaries (about
# 300 cycles) cannot move a window out of its pass. The standard job asks for
# an interrupt, which rises after the completion record's write response. The
# testbench goes on to read registers before 64 cycles with no AXI or APB
# activity have passed, so the idle window starts after the first 16 such
# cycles and takes in the register reads that follow, which only the front end
# serves. Every unit clock but the front end's is stopped by then, as the
# window's check of the unit clocks shows.
TOPP_POWER_BUILD := $(BUILD)/power/topp
TOPP_POWER_NETLIST ?= $(TOPP_SYNTH_OUT)/shr_topp.v
TOPP_POWER_SEED = $(call shr_test_seed,$(filter standard:%,$(TOPP_TEST_SEEDS)))
TOPP_POWER_RUN_INPUTS := $(TOPP_F) $(wildcard rtl/common/*.sv rtl/common/*.f rtl/topp/*.sv rtl/topp/*.f \
  rtl/macros/*.sv rtl/macros/*.f dv/topp/tb/*.sv dv/topp/tb/*.svh dv/topp/tb/*.f dv/common/*.sv \
  dv/common/*.f dv/common/*.svh dv/model/*.sv dv/model/*.svh dv/topp/model/*.sv dv/topp/model/*.svh \
  dv/topp/model/*.f dv/checkers/shr_topp_*.sv)
TOPP_POWER_UNITS := lanes hist buffer select frontend reader
TOPP_POWER_WINDOWS := \
  pass1:+VCD_START=9000,+VCD_CYCLES=1000 \
  pass2:+VCD_START=25000,+VCD_CYCLES=1000 \
  pass3:+VCD_START=41000,+VCD_CYCLES=1000 \
  pass4:+VCD_START=58000,+VCD_CYCLES=1000 \
  idle:+VCD_AFTER_QUIET=16,+VCD_START=0,+VCD_CYCLES=32
TOPP_POWER_NAMES := $(call power_names,$(TOPP_POWER_WINDOWS))
TOPP_POWER_REPORTS := $(foreach unit,$(TOPP_POWER_UNITS),$(foreach name,$(TOPP_POWER_NAMES),$(TOPP_POWER_BUILD)/$(unit)/$(name).rpt))

.PHONY: power-topp
.PRECIOUS: $(TOPP_POWER_BUILD)/%.vcd
.SECONDARY: $(TOPP_POWER_REPORTS:.rpt=.vcd)

$(TOPP_POWER_NETLIST): $(TOPP_SYNTH_OUT)/summary.txt ;

$(eval $(call power_window_rules,$(TOPP_POWER_BUILD),TOPP_POWER_WINDOWS,tb_shr_topp,$(TOPP_TB_SOURCES),$(TOPP_POWER_SEED),$(TOPP_POWER_RUN_INPUTS),topp-))
$(foreach unit,$(TOPP_POWER_UNITS),$(eval $(call power_unit_rules,$(TOPP_POWER_BUILD),$(unit),shr_topp_$(unit),$(TOPP_POWER_NETLIST),tb_shr_topp)))

$(TOPP_POWER_BUILD)/power.rpt: $(TOPP_POWER_REPORTS) syn/power_sum.py
	python3 syn/power_sum.py --block topp --job-log $(TOPP_POWER_BUILD)/$(firstword $(TOPP_POWER_NAMES)).log \
	  --units "$(addprefix u_,$(TOPP_POWER_UNITS))" --windows "$(TOPP_POWER_NAMES)" $(TOPP_POWER_REPORTS) > $@.part \
	  || { rm -f $@.part; exit 1; }
	@grep -q "^power job total " $@.part || { rm -f $@.part; echo "no job average"; exit 1; }
	@mv $@.part $@

power-topp: $(TOPP_POWER_BUILD)/power.rpt
	@cat $<
