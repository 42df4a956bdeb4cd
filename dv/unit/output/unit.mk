UNIT_TESTS += test-output

OUTPUT_BUILD := $(BUILD)/cells/output

# The second run starts the unit from random flop values instead of unknowns.
test-output:
	mkdir -p $(OUTPUT_BUILD)
	python3 dv/unit/output/gen_output.py --seed $(SEED) --out $(OUTPUT_BUILD)/scenario.txt
	$(SIM) $(SIM_FLAGS) -f dv/unit/output/tb.f --top tb_output --seed $(SEED) +scenario=$(OUTPUT_BUILD)/scenario.txt
	$(SIM) $(SIM_FLAGS) -f dv/unit/output/tb.f --top tb_output --seed $(SEED) $(call SIM_RANDOM_START,$(SEED),shr_output) +scenario=$(OUTPUT_BUILD)/scenario.txt
