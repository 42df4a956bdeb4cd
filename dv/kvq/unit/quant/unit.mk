# Quantizer unit testbench: the unit alone between a modelled page buffer and writer.

KVQ_QUANT_BUILD := $(KVQ_BUILD)/quant
KVQ_QUANT_F := dv/kvq/unit/quant/tb.f
KVQ_QUANT_SEED := 1
KVQ_QUANT_RANDOM_SEED := 5
KVQ_QUANT_RESET_SEED := 3

# Tests that fail on a known design fault print their result and do not fail
# the build. Each one is listed with its reason in the README's known issues.
KVQ_QUANT_KNOWN_ISSUES :=

UNIT_TESTS += test-kvq-quant test-kvq-quant-random-start test-kvq-quant-reset

# $(1) test name, $(2) seed, $(3) extra simulator options
define kvq_quant_run
	@mkdir -p $(KVQ_QUANT_BUILD)
	@log=$(KVQ_QUANT_BUILD)/$(1).log; \
	$(SIM) $(SIM_FLAGS) -f $(KVQ_QUANT_F) --top tb_kvq_quant --seed $(2) $(3) \
	  +SEED=$(2) +NAME=$(1) > $$log 2>&1; \
	code=$$?; \
	grep -e "ERROR" $$log | head -20; \
	result=$$(grep "^$(1): [0-9]* passed, [0-9]* failed$$" $$log); \
	if [ -z "$$result" ]; then echo "$(1): 0 passed, 1 failed (no result line in $$log)"; failed=1; \
	else set -- $$result; failed=$$4; [ $$code -ne 0 ] && [ $$failed -eq 0 ] && failed=1; echo "$$result"; fi; \
	if [ $$failed -ne 0 ] && [ -n "$(filter $(1),$(KVQ_QUANT_KNOWN_ISSUES))" ]; then \
	  echo "known issue: $(1) still fails"; failed=0; \
	fi; \
	[ $$failed -eq 0 ]
endef

.PHONY: test-kvq-quant test-kvq-quant-random-start test-kvq-quant-reset test-kvq-quant-verilator
test-kvq-quant:
	$(call kvq_quant_run,test-kvq-quant,$(KVQ_QUANT_SEED))

# The same streams from a random start state of every flop in the unit.
test-kvq-quant-random-start:
	$(call kvq_quant_run,test-kvq-quant-random-start,$(KVQ_QUANT_RANDOM_SEED),$(call SIM_RANDOM_START,$(KVQ_QUANT_RANDOM_SEED),shr_kvq_quant))

# A reset in mid-traffic after 4,000 beats, then a new scenario from the first
# cycle out of reset.
test-kvq-quant-reset:
	$(call kvq_quant_run,test-kvq-quant-reset,$(KVQ_QUANT_RESET_SEED),+RESET_AFTER=4000)

# The same testbench built by Verilator. A coverage run passes its own folder,
# build options (--coverage-line, --coverage-user) and run arguments
# (+verilator+coverage+file+NAME).
KVQ_QUANT_VERILATOR ?= $(KVQ_QUANT_BUILD)/verilator
KVQ_QUANT_VERILATOR_OPTIONS ?=
KVQ_QUANT_VERILATOR_ARGS ?=
test-kvq-quant-verilator:
	@mkdir -p $(KVQ_QUANT_VERILATOR)
	verilator --binary --timing --assert --timescale 1ns/1ps -j 2 -Wno-fatal -Wno-lint -Wno-style \
	  --x-initial unique --top-module tb_kvq_quant -o tb_kvq_quant -Mdir $(KVQ_QUANT_VERILATOR) \
	  $(KVQ_QUANT_VERILATOR_OPTIONS) -f $(KVQ_QUANT_F) > $(KVQ_QUANT_VERILATOR)/build.log 2>&1 \
	  || { grep -e "%Error" $(KVQ_QUANT_VERILATOR)/build.log | head -20; exit 1; }
	@log=$(KVQ_QUANT_VERILATOR)/run.log; \
	$(KVQ_QUANT_VERILATOR)/tb_kvq_quant +SEED=$(KVQ_QUANT_SEED) +NAME=test-kvq-quant-verilator \
	  +verilator+error+limit+1000 $(KVQ_QUANT_VERILATOR_ARGS) > $$log 2>&1; \
	errors=$$(grep -c "%Error" $$log); \
	result=$$(grep "^test-kvq-quant-verilator: [0-9]* passed, [0-9]* failed$$" $$log); \
	grep -e "%Error" $$log | head -20; \
	if [ -z "$$result" ]; then echo "test-kvq-quant-verilator: no result line in $$log"; exit 1; fi; \
	set -- $$result; failed=$$(( $$4 + errors )); \
	echo "test-kvq-quant-verilator: $$2 passed, $$failed failed"; \
	if [ $$failed -ne 0 ] && [ -n "$(filter test-kvq-quant,$(KVQ_QUANT_KNOWN_ISSUES))" ]; then \
	  echo "known issue: test-kvq-quant still fails"; failed=0; \
	fi; \
	[ $$failed -eq 0 ]
