# Stream buffer unit testbench: the unit alone between a modelled reader, memory, front end and consumers.

TOPP_BUFFER_BUILD := $(BUILD)/topp/buffer
TOPP_BUFFER_F := dv/topp/unit/buffer/tb.f
TOPP_BUFFER_SEED := 1
TOPP_BUFFER_RANDOM_SEED := 5
TOPP_BUFFER_RESET_SEED := 3

# Tests that fail on a known design fault print their result and do not fail
# the build. Each one is listed with its reason in the README's known issues.
TOPP_BUFFER_KNOWN_ISSUES :=

UNIT_TESTS += test-topp-buffer test-topp-buffer-random-start test-topp-buffer-reset

# $(1) test name, $(2) seed, $(3) extra simulator options
define topp_buffer_run
	@mkdir -p $(TOPP_BUFFER_BUILD)
	@log=$(TOPP_BUFFER_BUILD)/$(1).log; \
	$(SIM) $(SIM_FLAGS) -f $(TOPP_BUFFER_F) --top tb_topp_buffer --seed $(2) $(3) \
	  +SEED=$(2) +NAME=$(1) > $$log 2>&1; \
	code=$$?; \
	grep -e "ERROR" $$log | head -20; \
	result=$$(grep "^$(1): [0-9]* passed, [0-9]* failed$$" $$log); \
	if [ -z "$$result" ]; then echo "$(1): 0 passed, 1 failed (no result line in $$log)"; failed=1; \
	else set -- $$result; failed=$$4; [ $$code -ne 0 ] && [ $$failed -eq 0 ] && failed=1; echo "$$result"; fi; \
	if [ $$failed -ne 0 ] && [ -n "$(filter $(1),$(TOPP_BUFFER_KNOWN_ISSUES))" ]; then \
	  echo "known issue: $(1) still fails"; failed=0; \
	fi; \
	[ $$failed -eq 0 ]
endef

.PHONY: test-topp-buffer test-topp-buffer-random-start test-topp-buffer-reset test-topp-buffer-verilator
test-topp-buffer:
	$(call topp_buffer_run,test-topp-buffer,$(TOPP_BUFFER_SEED))

# The same phases from a random start state of every flop in the unit.
test-topp-buffer-random-start:
	$(call topp_buffer_run,test-topp-buffer-random-start,$(TOPP_BUFFER_RANDOM_SEED),$(call SIM_RANDOM_START,$(TOPP_BUFFER_RANDOM_SEED),shr_topp_buffer))

# A reset in mid-traffic after 20,000 delivered items, then every phase again
# with traffic from the first cycle out of reset.
test-topp-buffer-reset:
	$(call topp_buffer_run,test-topp-buffer-reset,$(TOPP_BUFFER_RESET_SEED),+RESET_AFTER=20000)

# The same testbench built by Verilator. A coverage run passes its own folder,
# build options (--coverage-line, --coverage-user) and run arguments
# (+verilator+coverage+file+NAME).
TOPP_BUFFER_VERILATOR ?= $(TOPP_BUFFER_BUILD)/verilator
TOPP_BUFFER_VERILATOR_OPTIONS ?=
TOPP_BUFFER_VERILATOR_ARGS ?=
test-topp-buffer-verilator:
	@mkdir -p $(TOPP_BUFFER_VERILATOR)
	verilator --binary --timing --assert --timescale 1ns/1ps -j 2 -Wno-fatal -Wno-lint -Wno-style \
	  --x-initial unique --top-module tb_topp_buffer -o tb_topp_buffer -Mdir $(TOPP_BUFFER_VERILATOR) \
	  $(TOPP_BUFFER_VERILATOR_OPTIONS) -f $(TOPP_BUFFER_F) > $(TOPP_BUFFER_VERILATOR)/build.log 2>&1 \
	  || { grep -e "%Error" $(TOPP_BUFFER_VERILATOR)/build.log | head -20; exit 1; }
	@log=$(TOPP_BUFFER_VERILATOR)/run.log; \
	$(TOPP_BUFFER_VERILATOR)/tb_topp_buffer +SEED=$(TOPP_BUFFER_SEED) +NAME=test-topp-buffer-verilator \
	  +verilator+error+limit+1000 $(TOPP_BUFFER_VERILATOR_ARGS) > $$log 2>&1; \
	errors=$$(grep -c "%Error" $$log); \
	result=$$(grep "^test-topp-buffer-verilator: [0-9]* passed, [0-9]* failed$$" $$log); \
	grep -e "%Error" $$log | head -20; \
	if [ -z "$$result" ]; then echo "test-topp-buffer-verilator: no result line in $$log"; exit 1; fi; \
	set -- $$result; failed=$$(( $$4 + errors )); \
	echo "test-topp-buffer-verilator: $$2 passed, $$failed failed"; \
	if [ $$failed -ne 0 ] && [ -n "$(filter test-topp-buffer,$(TOPP_BUFFER_KNOWN_ISSUES))" ]; then \
	  echo "known issue: test-topp-buffer still fails"; failed=0; \
	fi; \
	[ $$failed -eq 0 ]
