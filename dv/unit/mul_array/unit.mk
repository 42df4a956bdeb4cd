UNIT_TESTS += test-mul_array

MUL_ARRAY_BUILD := $(BUILD)/mul
MUL_ARRAY_VECTORS := $(MUL_ARRAY_BUILD)/vectors
MUL_ARRAY_TB_F ?= dv/unit/mul_array/tb_mul_array.f

# Runs from the unknown state and again from a random two-state start.
test-mul_array:
	mkdir -p $(MUL_ARRAY_BUILD)
	python3 dv/unit/mul_array/gen_mul_array_vectors.py --out $(MUL_ARRAY_VECTORS) --seed $(SEED)
	$(SIM) $(SIM_FLAGS) -f $(MUL_ARRAY_TB_F) --top tb_mul_array --seed $(SEED) \
		+vectors=$(MUL_ARRAY_VECTORS)
	$(SIM) $(SIM_FLAGS) -f $(MUL_ARRAY_TB_F) --top tb_mul_array --seed $(SEED) \
		$(call SIM_RANDOM_START,$(SEED),shr_mul_array) +vectors=$(MUL_ARRAY_VECTORS)
