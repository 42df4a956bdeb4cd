UNIT_TESTS += test-topk test-topk-random-start

TOPK_BUILD := $(BUILD)/topk
TOPK_RANDOM_SEED := 7

test-topk:
	mkdir -p $(TOPK_BUILD)
	python3 dv/unit/topk/gen_topk_jobs.py --seed $(SEED) --out $(TOPK_BUILD)/jobs.txt
	$(SIM) $(SIM_FLAGS) -f dv/unit/topk/tb.f --top tb_topk --seed $(SEED) \
	    +jobs=$(TOPK_BUILD)/jobs.txt +name=test-topk

# Same streams from a random start state of every flop in the selector.
test-topk-random-start:
	mkdir -p $(TOPK_BUILD)/random-start
	python3 dv/unit/topk/gen_topk_jobs.py --seed $(TOPK_RANDOM_SEED) \
	    --out $(TOPK_BUILD)/random-start/jobs.txt
	$(SIM) $(SIM_FLAGS) -f dv/unit/topk/tb.f --top tb_topk --seed $(TOPK_RANDOM_SEED) \
	    $(call SIM_RANDOM_START,$(TOPK_RANDOM_SEED),shr_topk) \
	    +jobs=$(TOPK_BUILD)/random-start/jobs.txt +name=test-topk-random-start

# THE SAME TESTBENCH UNDER VERILATOR
# Its binary exits 0 after $error once the error limit is raised, so a run passes only on its
# closing line with no failure and no %Error line. Each %Error line is added to the failures.
UNIT_TESTS += test-topk-verilator
COVERAGE_UNIT_RUNS += topk

TOPK_VERILATOR_FLAGS := --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint \
  -Wno-style --x-initial unique --top-module tb_topk -o tb_topk

# $(1) build folder, $(2) extra Verilator options
define topk_verilator_build
	@mkdir -p $(1)
	verilator $(TOPK_VERILATOR_FLAGS) -j $(VERILATOR_JOBS) $(2) -Mdir $(1) -f dv/unit/topk/tb.f \
	  > $(1)/build.log 2>&1 || { grep -e "%Error" $(1)/build.log | head -20; exit 1; }
	python3 dv/unit/topk/gen_topk_jobs.py --seed $(SEED) --out $(1)/jobs.txt
endef

# $(1) build folder, $(2) run name, $(3) extra run arguments
define topk_verilator_run
	@log=$(1)/$(2).log; \
	$(1)/tb_topk +jobs=$(1)/jobs.txt +name=$(2) +verilator+seed+$(SEED) \
	  +verilator+error+limit+1000 $(3) > $$log 2>&1; \
	code=$$?; \
	grep -e "%Error" -e "ERROR" -e "MISMATCH" $$log | head -20; \
	result=$$(grep "^$(2): [0-9]* passed, [0-9]* failed$$" $$log | tail -1); \
	errors=$$(grep -c "%Error" $$log); \
	if [ -z "$$result" ]; then echo "$(2): 0 passed, 1 failed (no result line in $$log)"; exit 1; fi; \
	set -- $$result; passed=$$2; failed=$$(( $$4 + errors )); \
	if [ $$code -ne 0 ] && [ $$failed -eq 0 ]; then failed=1; fi; \
	echo "$(2): $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
endef

.PHONY: test-topk-verilator coverage-unit-topk

test-topk-verilator:
	$(call topk_verilator_build,$(TOPK_BUILD)/verilator)
	$(call topk_verilator_run,$(TOPK_BUILD)/verilator,test-topk-verilator)

# Line and branch data of the unit run, merged by make coverage with the top-level tests.
TOPK_COVERAGE_FLAGS := --coverage-line --coverage-user dv/coverage/coverage.vlt
TOPK_COVERAGE_DATA = +verilator+coverage+file+$(TB_COVERAGE_DIR)/unit-topk.dat

coverage-unit-topk:
	$(call topk_verilator_build,$(TOPK_BUILD)/coverage,$(TOPK_COVERAGE_FLAGS))
	@mkdir -p $(TB_COVERAGE_DIR)
	$(call topk_verilator_run,$(TOPK_BUILD)/coverage,coverage-unit-topk,$(TOPK_COVERAGE_DATA))
