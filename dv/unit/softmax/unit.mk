UNIT_TESTS += test-softmax

SOFTMAX_BUILD := $(BUILD)/softmax

.PHONY: test-softmax-table test-softmax-exp2 test-softmax-unit test-softmax-random-start

test-softmax: test-softmax-table test-softmax-exp2 test-softmax-unit test-softmax-random-start

# The committed table must be exactly what its generator writes.
test-softmax-table:
	mkdir -p $(SOFTMAX_BUILD)
	python3 rtl/common/gen_tables.py --output $(SOFTMAX_BUILD)/shr_exp2_table_pkg.sv
	@if diff -u rtl/common/shr_exp2_table_pkg.sv $(SOFTMAX_BUILD)/shr_exp2_table_pkg.sv; then \
	  echo "test-softmax-table: 1 passed, 0 failed"; \
	else \
	  echo "test-softmax-table: 0 passed, 1 failed"; exit 1; \
	fi

test-softmax-exp2:
	mkdir -p $(SOFTMAX_BUILD)
	PYTHONDONTWRITEBYTECODE=1 python3 dv/unit/softmax/gen_vectors.py exp2 --seed $(SEED) --out $(SOFTMAX_BUILD)/exp2_vectors.txt
	$(SIM) $(SIM_FLAGS) -f dv/unit/softmax/exp2.f --top tb_softmax_exp2 --seed $(SEED) \
	  +vectors=$(SOFTMAX_BUILD)/exp2_vectors.txt

test-softmax-unit:
	mkdir -p $(SOFTMAX_BUILD)
	PYTHONDONTWRITEBYTECODE=1 python3 dv/unit/softmax/gen_vectors.py unit --seed $(SEED) \
	  --out $(SOFTMAX_BUILD)/unit_stimulus.txt --expected $(SOFTMAX_BUILD)/unit_expected.txt
	$(SIM) $(SIM_FLAGS) -f dv/unit/softmax/tb.f --top tb_softmax --seed $(SEED) \
	  +stimulus=$(SOFTMAX_BUILD)/unit_stimulus.txt +expected=$(SOFTMAX_BUILD)/unit_expected.txt

# The same traffic with every flop of the unit starting from a random value
test-softmax-random-start: test-softmax-unit
	$(SIM) $(SIM_FLAGS) -f dv/unit/softmax/tb.f --top tb_softmax --seed $(SEED) \
	  $(call SIM_RANDOM_START,$(SEED),shr_softmax) +test_name=test-softmax-random-start \
	  +stimulus=$(SOFTMAX_BUILD)/unit_stimulus.txt +expected=$(SOFTMAX_BUILD)/unit_expected.txt
