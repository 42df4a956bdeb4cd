# Histogram unit testbench: the unit alone between modelled lanes and a modelled selector.

TOPP_HIST_BUILD := $(BUILD)/topp/hist
TOPP_HIST_F := dv/topp/unit/hist/tb.f
TOPP_HIST_SEED := 1
TOPP_HIST_RANDOM_SEED := 5
TOPP_HIST_RESET_SEED := 3

# Tests that fail on a known design fault print their result and do not fail
# the build. Each one is listed with its reason in the README's known issues.
TOPP_HIST_KNOWN_ISSUES :=

UNIT_TESTS += test-topp-hist test-topp-hist-random-start test-topp-hist-reset

# $(1) test name, $(2) seed, $(3) extra simulator options
define topp_hist_run
	@mkdir -p $(TOPP_HIST_BUILD)
	@log=$(TOPP_HIST_BUILD)/$(1).log; \
	$(SIM) $(SIM_FLAGS) -f $(TOPP_HIST_F) --top tb_topp_hist --seed $(2) $(3) \
	  +SEED=$(2) +NAME=$(1) > $$log 2>&1; \
	code=$$?; \
	grep -e "ERROR" $$log | head -20; \
	result=$$(grep "^$(1): [0-9]* passed, [0-9]* failed$$" $$log); \
	if [ -z "$$result" ]; then echo "$(1): 0 passed, 1 failed (no result line in $$log)"; failed=1; \
	else set -- $$result; failed=$$4; [ $$code -ne 0 ] && [ $$failed -eq 0 ] && failed=1; echo "$$result"; fi; \
	if [ $$failed -ne 0 ] && [ -n "$(filter $(1),$(TOPP_HIST_KNOWN_ISSUES))" ]; then \
	  echo "known issue: $(1) still fails"; failed=0; \
	fi; \
	[ $$failed -eq 0 ]
endef

.PHONY: test-topp-hist test-topp-hist-random-start test-topp-hist-reset test-topp-hist-verilator

# Scans stopping at every coarse and fine bin, skips, misses, failures in
# both passes, same-bin updates, the widest sums and a random mix.
test-topp-hist:
	$(call topp_hist_run,test-topp-hist,$(TOPP_HIST_SEED),+ALL_BINS)

# A random mix from a random start state of every flop in the unit, the
# register files' words included.
test-topp-hist-random-start:
	$(call topp_hist_run,test-topp-hist-random-start,$(TOPP_HIST_RANDOM_SEED),$(call SIM_RANDOM_START,$(TOPP_HIST_RANDOM_SEED),shr_topp_hist))

# Four resets in traffic, each 300 beats after the last and in a different
# state of the unit, each followed by a beat on the first edge out of reset.
test-topp-hist-reset:
	$(call topp_hist_run,test-topp-hist-reset,$(TOPP_HIST_RESET_SEED),+RESET_AFTER=300 +MIX=60)

# The same testbench built by Verilator. A coverage run passes its own folder,
# build options (--coverage-line, --coverage-user) and run arguments
# (+verilator+coverage+file+NAME).
TOPP_HIST_VERILATOR ?= $(TOPP_HIST_BUILD)/verilator
TOPP_HIST_VERILATOR_OPTIONS ?=
TOPP_HIST_VERILATOR_ARGS ?=
test-topp-hist-verilator:
	@mkdir -p $(TOPP_HIST_VERILATOR)
	verilator --binary --timing --assert --timescale 1ns/1ps -j 2 -Wno-fatal -Wno-lint -Wno-style \
	  --x-initial unique --top-module tb_topp_hist -o tb_topp_hist -Mdir $(TOPP_HIST_VERILATOR) \
	  $(TOPP_HIST_VERILATOR_OPTIONS) -f $(TOPP_HIST_F) > $(TOPP_HIST_VERILATOR)/build.log 2>&1 \
	  || { grep -e "%Error" $(TOPP_HIST_VERILATOR)/build.log | head -20; exit 1; }
	@log=$(TOPP_HIST_VERILATOR)/run.log; \
	$(TOPP_HIST_VERILATOR)/tb_topp_hist +SEED=$(TOPP_HIST_SEED) +NAME=test-topp-hist-verilator \
	  +ALL_BINS +verilator+error+limit+1000 $(TOPP_HIST_VERILATOR_ARGS) > $$log 2>&1; \
	errors=$$(grep -c "%Error" $$log); \
	result=$$(grep "^test-topp-hist-verilator: [0-9]* passed, [0-9]* failed$$" $$log); \
	grep -e "%Error" $$log | head -20; \
	if [ -z "$$result" ]; then echo "test-topp-hist-verilator: no result line in $$log"; exit 1; fi; \
	set -- $$result; failed=$$(( $$4 + errors )); \
	echo "test-topp-hist-verilator: $$2 passed, $$failed failed"; \
	if [ $$failed -ne 0 ] && [ -n "$(filter test-topp-hist,$(TOPP_HIST_KNOWN_ISSUES))" ]; then \
	  echo "known issue: test-topp-hist still fails"; failed=0; \
	fi; \
	[ $$failed -eq 0 ]
