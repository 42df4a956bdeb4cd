# Quantizer reference model: its NumPy check and the quantizer unit's testbench.

KVQ_BUILD := $(BUILD)/kvq-model
KVQ_MODEL_F := dv/kvq/model/model.f
KVQ_STIM := dv/kvq/model/shr_kvq_stim_pkg.sv
KVQ_CASES := dv/tests/cases/kvq_model_cases.txt

UNIT_TESTS += check-kvq-model

# The model writes its cases, and NumPy with ml-dtypes recomputes them bit for bit.
.PHONY: check-kvq-model check-kvq-model-verilator
check-kvq-model:
	@mkdir -p $(KVQ_BUILD)
	@$(SIM) $(SIM_FLAGS) -f $(KVQ_MODEL_F) $(KVQ_STIM) dv/kvq/tb_shr_kvq_model_check.sv \
	  --top tb_shr_kvq_model_check --seed 1 +CASES=$(KVQ_CASES) \
	  +DUMP=$(KVQ_BUILD)/model_cases.txt > $(KVQ_BUILD)/model_dump.log 2>&1 \
	  || { tail -20 $(KVQ_BUILD)/model_dump.log; exit 1; }
	python3 dv/kvq/py/check_kvq_model.py $(KVQ_BUILD)/model_cases.txt

# The same dump from a Verilator build must match the simulator's byte for byte.
check-kvq-model-verilator: check-kvq-model
	@mkdir -p $(KVQ_BUILD)/verilator
	verilator --binary --timing --assert --timescale 1ns/1ps -j 2 -Wno-fatal -Wno-lint -Wno-style \
	  --top-module tb_shr_kvq_model_check -o tb_shr_kvq_model_check -Mdir $(KVQ_BUILD)/verilator \
	  -f $(KVQ_MODEL_F) $(KVQ_STIM) dv/kvq/tb_shr_kvq_model_check.sv > $(KVQ_BUILD)/verilator/build.log 2>&1 \
	  || { grep -e "%Error" $(KVQ_BUILD)/verilator/build.log | head -20; exit 1; }
	$(KVQ_BUILD)/verilator/tb_shr_kvq_model_check +CASES=$(KVQ_CASES) \
	  +DUMP=$(KVQ_BUILD)/verilator/model_cases.txt > $(KVQ_BUILD)/verilator/model_dump.log 2>&1 \
	  || { tail -20 $(KVQ_BUILD)/verilator/model_dump.log; exit 1; }
	@grep -q "kvq-model-dump: [0-9]* cases, 0 failed" $(KVQ_BUILD)/verilator/model_dump.log \
	  || { tail -20 $(KVQ_BUILD)/verilator/model_dump.log; exit 1; }
	cmp $(KVQ_BUILD)/model_cases.txt $(KVQ_BUILD)/verilator/model_cases.txt

-include dv/kvq/unit/quant/unit.mk
