UNIT_TESTS += test-common

COMMON_BUILD := $(BUILD)/cells/common

# The second run starts the FIFO from random flop values instead of unknowns.
test-common:
	mkdir -p $(COMMON_BUILD)
	python3 dv/unit/common/gen_vectors.py --seed $(SEED) --out $(COMMON_BUILD)/vectors.txt
	$(SIM) $(SIM_FLAGS) -f dv/unit/common/tb.f --top tb_common --seed $(SEED) +vectors=$(COMMON_BUILD)/vectors.txt
	$(SIM) $(SIM_FLAGS) -f dv/unit/common/tb.f --top tb_common --seed $(SEED) $(call SIM_RANDOM_START,$(SEED),shr_fifo) +vectors=$(COMMON_BUILD)/vectors.txt
