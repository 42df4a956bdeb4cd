# GATE-LEVEL SIMULATION (outside CI)
# The synthesized netlist of the whole design in the simulator, with the PDK's
# cell models and the SRAM macros' own models, from unknown state. Cell timing
# is off, so the runs check function and reset, not delays.
GLS_DIR := $(BUILD)/gls
GLS_NETLIST ?= $(BUILD)/synth/shr_attn/shr_attn.v
GLS_CELL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS = $(sort $(wildcard $(GLS_CELL_DIR)/asap7sc7p5t_*_RVT_TT_*.v)) $(GLS_CELL_DIR)/empty.v
GLS_THREADS ?= 4
GLS_FLAGS = $(SIM_FLAGS) -nospecify --threads $(GLS_THREADS)
GLS_DESIGN = $(GLS_NETLIST) $(addprefix -v ,$(GLS_CELLS)) -f $(MACROS_F)
GLS_SMOKE_SEED := 11

# The checkers are left out, because they bind to signals inside the units
# that the netlist no longer has. The tests still read the counter package of
# the power monitor, so it is cut from the monitor's file unchanged.
$(GLS_DIR)/shr_power_pkg.sv: dv/checkers/shr_power_monitor.sv
	@mkdir -p $(@D)
	sed -n '/^package shr_power_pkg;/,/^endpackage/p' $< > $@
	@grep -q '^endpackage' $@ || { echo "no counter package in $<"; rm -f $@; exit 1; }

# gls_result: log, test name. Exit 0 and the closing line with no failure.
define gls_result
	status=$$?; \
	grep -e "ERROR" -e "Error" -e "ulp" $(1) | grep -v "^cover " | head -20; \
	result=$$(grep "^$(2): [0-9]* passed, [0-9]* failed" $(1)); \
	if [ -z "$$result" ]; then echo "$(2): no result line in $(1)"; exit 1; fi; \
	echo "$$result"; \
	set -- $$result; [ $$status -eq 0 ] && [ $$2 -ge 1 ] && [ $$4 -eq 0 ]
endef

.PHONY: gls-smoke gls-reset gls-reset-rtl

gls-smoke: $(GLS_DIR)/shr_power_pkg.sv
	@test -f $(GLS_NETLIST) || { echo "no netlist: $(GLS_NETLIST) (make synth)"; exit 1; }
	@mkdir -p $(GLS_DIR)
	@start=$$(date +%s); \
	$(SIM) $(GLS_FLAGS) $(GLS_DESIGN) $(GLS_DIR)/shr_power_pkg.sv -f $(TB_F) --top tb_shr_attn \
	  --seed $(GLS_SMOKE_SEED) +TEST=smoke +SEED=$(GLS_SMOKE_SEED) > $(GLS_DIR)/smoke.log 2>&1; \
	status=$$?; echo "run time $$(( $$(date +%s) - start )) s"; (exit $$status); \
	$(call gls_result,$(GLS_DIR)/smoke.log,smoke)

gls-reset:
	@test -f $(GLS_NETLIST) || { echo "no netlist: $(GLS_NETLIST) (make synth)"; exit 1; }
	@mkdir -p $(GLS_DIR)
	@start=$$(date +%s); \
	$(SIM) $(GLS_FLAGS) rtl/common/shr_pkg.sv $(GLS_DESIGN) dv/gls/tb_shr_gls_reset.sv \
	  --top tb_shr_gls_reset > $(GLS_DIR)/reset.log 2>&1; \
	status=$$?; echo "run time $$(( $$(date +%s) - start )) s"; (exit $$status); \
	$(call gls_result,$(GLS_DIR)/reset.log,gls-reset)

# The same bench on the RTL, to show that it passes where the design is known good.
gls-reset-rtl:
	@mkdir -p $(GLS_DIR)
	@$(SIM) $(SIM_FLAGS) -f $(RTL_F) -f $(MACROS_F) dv/gls/tb_shr_gls_reset.sv \
	  --top tb_shr_gls_reset > $(GLS_DIR)/reset_rtl.log 2>&1; \
	$(call gls_result,$(GLS_DIR)/reset_rtl.log,gls-reset)

# THE QUANTIZER
# The netlist of synth-kvq in the same runs. Its tests read the unit clock
# edges that the power monitor counts, so the monitor's counter package is cut
# out as above, and a bound module in dv/gls counts the edges at the units'
# clock pins, which the netlist keeps. The smoke run must also print the same
# result and cover-point lines as the RTL run of kvq-smoke.
KVQ_GLS_NETLIST ?= $(BUILD)/synth/shr_kvq/shr_kvq.v
KVQ_GLS_DESIGN = $(KVQ_GLS_NETLIST) $(addprefix -v ,$(GLS_CELLS)) -f $(MACROS_F)
KVQ_GLS_SMOKE_SEED = $(call kvq_test_seed,$(filter smoke:%,$(KVQ_TEST_SEEDS)))
KVQ_GLS_RESET_OPTIONS := -D GLS_TOP=shr_kvq -G AXI_ID_W=7 -G "ID_VALUE=32'h5348_4B51"

.PHONY: gls-kvq-smoke gls-kvq-reset gls-kvq-reset-rtl

$(GLS_DIR)/shr_kvq_power_pkg.sv: dv/checkers/shr_kvq_power_monitor.sv
	@mkdir -p $(@D)
	sed -n '/^package shr_kvq_power_pkg;/,/^endpackage/p' $< > $@
	@grep -q '^endpackage' $@ || { echo "no counter package in $<"; rm -f $@; exit 1; }

gls-kvq-smoke: $(GLS_DIR)/shr_kvq_power_pkg.sv kvq-smoke
	@test -f $(KVQ_GLS_NETLIST) || { echo "no netlist: $(KVQ_GLS_NETLIST) (make synth-kvq)"; exit 1; }
	@test -n "$(KVQ_GLS_SMOKE_SEED)" || { echo "no seed for the smoke test"; exit 1; }
	@start=$$(date +%s); \
	$(SIM) $(GLS_FLAGS) $(KVQ_GLS_DESIGN) $(GLS_DIR)/shr_kvq_power_pkg.sv dv/gls/shr_kvq_gls_clocks.sv \
	  -f $(KVQ_TB_F) --top tb_shr_kvq --seed $(KVQ_GLS_SMOKE_SEED) +TEST=smoke +SEED=$(KVQ_GLS_SMOKE_SEED) \
	  > $(GLS_DIR)/kvq_smoke.log 2>&1; \
	status=$$?; echo "run time $$(( $$(date +%s) - start )) s"; (exit $$status); \
	$(call gls_result,$(GLS_DIR)/kvq_smoke.log,smoke)
	@grep -e '^smoke: ' -e '^cover ' $(KVQ_TB_BUILD)/smoke.log > $(GLS_DIR)/kvq_smoke_rtl.txt
	@grep -e '^smoke: ' -e '^cover ' $(GLS_DIR)/kvq_smoke.log > $(GLS_DIR)/kvq_smoke_netlist.txt
	@diff $(GLS_DIR)/kvq_smoke_rtl.txt $(GLS_DIR)/kvq_smoke_netlist.txt \
	  || { echo "smoke: the netlist run differs from the RTL run"; exit 1; }
	@echo "smoke: $$(grep -c '^cover ' $(GLS_DIR)/kvq_smoke_netlist.txt) cover-point lines as in the RTL run"

gls-kvq-reset:
	@test -f $(KVQ_GLS_NETLIST) || { echo "no netlist: $(KVQ_GLS_NETLIST) (make synth-kvq)"; exit 1; }
	@mkdir -p $(GLS_DIR)
	@start=$$(date +%s); \
	$(SIM) $(GLS_FLAGS) $(KVQ_GLS_RESET_OPTIONS) rtl/common/shr_pkg.sv $(KVQ_GLS_DESIGN) dv/gls/tb_shr_gls_reset.sv \
	  --top tb_shr_gls_reset > $(GLS_DIR)/kvq_reset.log 2>&1; \
	status=$$?; echo "run time $$(( $$(date +%s) - start )) s"; (exit $$status); \
	$(call gls_result,$(GLS_DIR)/kvq_reset.log,gls-reset)

gls-kvq-reset-rtl:
	@mkdir -p $(GLS_DIR)
	@$(SIM) $(SIM_FLAGS) $(KVQ_GLS_RESET_OPTIONS) -f $(KVQ_F) -f $(MACROS_F) dv/gls/tb_shr_gls_reset.sv \
	  --top tb_shr_gls_reset > $(GLS_DIR)/kvq_reset_rtl.log 2>&1; \
	$(call gls_result,$(GLS_DIR)/kvq_reset_rtl.log,gls-reset)

# THE SAMPLER
# The netlist of synth-topp in the same runs. Its tests read no counter of a
# bound checker, so the testbench needs nothing beside its own sources. The
# smoke run must also print the same result and cover-point lines as the RTL
# run of topp-smoke.
TOPP_GLS_NETLIST ?= $(BUILD)/synth/shr_topp/shr_topp.v
TOPP_GLS_DESIGN = $(TOPP_GLS_NETLIST) $(addprefix -v ,$(GLS_CELLS)) -f $(MACROS_F)
TOPP_GLS_SMOKE_SEED = $(call shr_test_seed,$(filter smoke:%,$(TOPP_TEST_SEEDS)))
TOPP_GLS_RESET_OPTIONS := -D GLS_TOP=shr_topp -G AXI_ID_W=7 -G "ID_VALUE=32'h5348_5450" \
  -G "VERSION_VALUE=32'h0000_0009"

.PHONY: gls-topp-smoke gls-topp-reset gls-topp-reset-rtl

gls-topp-smoke: topp-smoke
	@test -f $(TOPP_GLS_NETLIST) || { echo "no netlist: $(TOPP_GLS_NETLIST) (make synth-topp)"; exit 1; }
	@test -n "$(TOPP_GLS_SMOKE_SEED)" || { echo "no seed for the smoke test"; exit 1; }
	@mkdir -p $(GLS_DIR)
	@start=$$(date +%s); \
	$(SIM) $(GLS_FLAGS) $(TOPP_GLS_DESIGN) -f $(TOPP_TB_F) --top tb_shr_topp --seed $(TOPP_GLS_SMOKE_SEED) \
	  +TEST=smoke +SEED=$(TOPP_GLS_SMOKE_SEED) > $(GLS_DIR)/topp_smoke.log 2>&1; \
	status=$$?; echo "run time $$(( $$(date +%s) - start )) s"; (exit $$status); \
	$(call gls_result,$(GLS_DIR)/topp_smoke.log,topp-smoke)
	@grep -e '^topp-smoke: ' -e '^smoke: ' -e '^cover ' $(TOPP_TB_BUILD)/smoke.log > $(GLS_DIR)/topp_smoke_rtl.txt
	@grep -e '^topp-smoke: ' -e '^smoke: ' -e '^cover ' $(GLS_DIR)/topp_smoke.log > $(GLS_DIR)/topp_smoke_netlist.txt
	@diff $(GLS_DIR)/topp_smoke_rtl.txt $(GLS_DIR)/topp_smoke_netlist.txt \
	  || { echo "topp-smoke: the netlist run differs from the RTL run"; exit 1; }
	@echo "topp-smoke: $$(grep -c '^cover ' $(GLS_DIR)/topp_smoke_netlist.txt) cover-point lines as in the RTL run"

gls-topp-reset:
	@test -f $(TOPP_GLS_NETLIST) || { echo "no netlist: $(TOPP_GLS_NETLIST) (make synth-topp)"; exit 1; }
	@mkdir -p $(GLS_DIR)
	@start=$$(date +%s); \
	$(SIM) $(GLS_FLAGS) $(TOPP_GLS_RESET_OPTIONS) rtl/common/shr_pkg.sv $(TOPP_GLS_DESIGN) dv/gls/tb_shr_gls_reset.sv \
	  --top tb_shr_gls_reset > $(GLS_DIR)/topp_reset.log 2>&1; \
	status=$$?; echo "run time $$(( $$(date +%s) - start )) s"; (exit $$status); \
	$(call gls_result,$(GLS_DIR)/topp_reset.log,gls-reset)

gls-topp-reset-rtl:
	@mkdir -p $(GLS_DIR)
	@$(SIM) $(SIM_FLAGS) $(TOPP_GLS_RESET_OPTIONS) -f $(TOPP_F) -f $(MACROS_F) \
	  dv/gls/tb_shr_gls_reset.sv --top tb_shr_gls_reset > $(GLS_DIR)/topp_reset_rtl.log 2>&1; \
	$(call gls_result,$(GLS_DIR)/topp_reset_rtl.log,gls-reset)
