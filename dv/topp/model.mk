# Top-p reference model and its NumPy check.

TOPP_MODEL_BUILD := $(BUILD)/topp-model
TOPP_MODEL_F := dv/topp/model/model.f
TOPP_MODEL_TB := dv/topp/tb_shr_topp_model_check.sv
TOPP_MODEL_CASES := dv/tests/cases/topp_model_cases.txt

UNIT_TESTS += check-topp-model

# The model writes its cases, and NumPy recomputes them bit for bit.
.PHONY: check-topp-model check-topp-model-verilator
check-topp-model:
	@mkdir -p $(TOPP_MODEL_BUILD)
	@$(SIM) $(SIM_FLAGS) -f $(TOPP_MODEL_F) $(TOPP_MODEL_TB) --top tb_shr_topp_model_check --seed 1 \
	  +CASES=$(TOPP_MODEL_CASES) +DUMP=$(TOPP_MODEL_BUILD)/model_cases.txt \
	  > $(TOPP_MODEL_BUILD)/model_dump.log 2>&1 || { tail -20 $(TOPP_MODEL_BUILD)/model_dump.log; exit 1; }
	@grep "topp-model-dump: [0-9]* cases, 0 failed" $(TOPP_MODEL_BUILD)/model_dump.log \
	  || { tail -20 $(TOPP_MODEL_BUILD)/model_dump.log; exit 1; }
	python3 dv/topp/py/check_topp_model.py $(TOPP_MODEL_BUILD)/model_cases.txt --cases $(TOPP_MODEL_CASES)

# The same dump from a Verilator build must match the simulator's byte for byte.
check-topp-model-verilator: check-topp-model
	@mkdir -p $(TOPP_MODEL_BUILD)/verilator
	verilator --binary --timing --assert --timescale 1ns/1ps -j 2 -Wno-fatal -Wno-lint -Wno-style \
	  --top-module tb_shr_topp_model_check -o tb_shr_topp_model_check -Mdir $(TOPP_MODEL_BUILD)/verilator \
	  -f $(TOPP_MODEL_F) $(TOPP_MODEL_TB) > $(TOPP_MODEL_BUILD)/verilator/build.log 2>&1 \
	  || { grep -e "%Error" $(TOPP_MODEL_BUILD)/verilator/build.log | head -20; exit 1; }
	$(TOPP_MODEL_BUILD)/verilator/tb_shr_topp_model_check +CASES=$(TOPP_MODEL_CASES) \
	  +DUMP=$(TOPP_MODEL_BUILD)/verilator/model_cases.txt > $(TOPP_MODEL_BUILD)/verilator/model_dump.log 2>&1 \
	  || { tail -20 $(TOPP_MODEL_BUILD)/verilator/model_dump.log; exit 1; }
	@grep "topp-model-dump: [0-9]* cases, 0 failed" $(TOPP_MODEL_BUILD)/verilator/model_dump.log \
	  || { tail -20 $(TOPP_MODEL_BUILD)/verilator/model_dump.log; exit 1; }
	cmp $(TOPP_MODEL_BUILD)/model_cases.txt $(TOPP_MODEL_BUILD)/verilator/model_cases.txt

# The committed weight table must be exactly what its generator writes.
UNIT_TESTS += test-topp-weight-table
.PHONY: test-topp-weight-table
test-topp-weight-table:
	@mkdir -p $(TOPP_MODEL_BUILD)
	python3 rtl/common/gen_tables.py --weight-output $(TOPP_MODEL_BUILD)/shr_topp_weight_pkg.sv
	@if diff -u rtl/topp/shr_topp_weight_pkg.sv $(TOPP_MODEL_BUILD)/shr_topp_weight_pkg.sv; then \
	  echo "test-topp-weight-table: 1 passed, 0 failed"; \
	else \
	  echo "test-topp-weight-table: 0 passed, 1 failed"; exit 1; \
	fi
