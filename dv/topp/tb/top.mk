# Top-level tests of the top-p sampler: the whole block, its checkers and the class-based testbench.

TOPP_TB_BUILD := $(BUILD)/topp-tb
TOPP_RTL_F := rtl/topp/shr_topp.f
TOPP_TB_F := dv/topp/tb/tb.f
TOPP_TB_CHECKERS = $(sort $(wildcard dv/checkers/shr_topp_*.sv))
TOPP_TB_SOURCES = -f $(TOPP_RTL_F) -f $(MACROS_F) $(TOPP_TB_CHECKERS) -f $(TOPP_TB_F)

# Each test has its own fixed seed. The random-start test runs the smoke jobs
# with every flop of the block starting from a random value.
TOPP_TEST_SEEDS := \
  smoke:201 \
  standard:202 \
  batch:203 \
  greedy:204 \
  lengths:205 \
  all-equal:206 \
  zero-ties:207 \
  masks:208 \
  one-finite:209 \
  scale-limits:210 \
  p-limits:211 \
  draw-limits:212 \
  skips:213 \
  interleaved:214 \
  random-mix-1:215 \
  random-mix-2:216 \
  random-mix-3:217 \
  validation:218 \
  greedy-fields:219 \
  read-errors:220 \
  nonfinite:221 \
  no-finite:222 \
  changed:223 \
  fatal-descriptor:224 \
  fatal-completion:225 \
  reset:226 \
  registers:227 \
  rings:229 \
  boundary-keys:253 \
  random-start:228 \
  read-error-beats:240 \
  nonfinite-next:241 \
  changed-cases:242 \
  fault-mix-1:243 \
  fault-mix-2:244 \
  fault-mix-3:245 \
  fatal-windows:246 \
  halt-races:247 \
  clear-races:248 \
  doorbell-races:249 \
  record-overlap:250 \
  reset-passes:251 \
  reset-writes:252

topp_test_name = $(word 1,$(subst :, ,$(1)))

# Tests that fail on a known design fault stay in the suite: they run with the
# rest, their result is printed, and they do not fail the build. Each one is
# listed with its reason in the README's known issues.
TOPP_KNOWN_ISSUES :=

TOPP_ALL := $(foreach test,$(TOPP_TEST_SEEDS),topp-$(call topp_test_name,$(test)))
TOPP_TESTS := $(filter-out $(addprefix topp-,$(TOPP_KNOWN_ISSUES)),$(TOPP_ALL)) topp-known-issues
TOP_TESTS += $(TOPP_TESTS) topp-cover-points

.PHONY: topp-test topp-known-issues topp-cover-points
topp-test: $(TOPP_TESTS) topp-cover-points

topp-known-issues:
	@for test in $(TOPP_KNOWN_ISSUES); do \
	  $(MAKE) --no-print-directory topp-$$test 2>&1 | sed 's/^/known issue: /'; \
	done

# The run and its pass rule are shared with the other blocks' testbenches.
include dv/common/top_test.mk

TOPP_TEST_SHOWN := -e "^ERROR" -e "target" -e "bytes read" -e "beats in sweep" -e "IN_FLIGHT"

$(foreach test,$(TOPP_TEST_SEEDS),$(eval $(call shr_top_test_rule,topp,$(test),tb_shr_topp,shr_topp,TOPP_TB_SOURCES,$(TOPP_TB_BUILD),TOPP_TEST_SHOWN,topp-)))

# The cover points of the suite, summed over the logs of every test.
TOPP_COVER_TESTS = $(foreach test,$(TOPP_TEST_SEEDS),$(call topp_test_name,$(test)))

topp-cover-points: $(filter-out $(addprefix topp-,$(TOPP_KNOWN_ISSUES)),$(TOPP_ALL)) topp-known-issues
	python3 dv/coverage/cover_points.py --table $(TOPP_TB_BUILD)/cover_points.txt \
	  $(addprefix $(TOPP_TB_BUILD)/,$(addsuffix .log,$(TOPP_COVER_TESTS)))

# THE SAME TESTBENCH UNDER VERILATOR
# Its binary exits 0 after $error once the error limit is raised, so a run
# passes only on its closing line with no failure and no %Error line.
TOPP_VERILATOR_DIR := $(TOPP_TB_BUILD)/verilator
TOPP_VERILATOR_FLAGS := --binary --timing --assert --timescale 1ns/1ps -j $(VERILATOR_JOBS) \
  -Wno-fatal -Wno-lint -Wno-style --x-initial unique --top-module tb_shr_topp -o tb_shr_topp
TOPP_VERILATOR_TESTS := smoke read-errors fatal-completion random-mix-3 random-start

# $(1) build folder, $(2) extra Verilator options
define topp_verilator_build
	@mkdir -p $(1)
	verilator $(TOPP_VERILATOR_FLAGS) $(2) -Mdir $(1) $(TOPP_TB_SOURCES) > $(1)/build.log 2>&1 \
	  || { grep -e "%Error" $(1)/build.log | head -20; exit 1; }
endef

# $(1) build folder, $(2) test, $(3) seed, $(4) extra run arguments
define topp_verilator_run
	@log=$(1)/$(2).log; \
	$(1)/tb_shr_topp +TEST=$(2) +SEED=$(3) +verilator+error+limit+1000 \
	  $(if $(filter random-start,$(2)),$(call VERILATOR_RANDOM_START,$(3))) $(4) > $$log 2>&1; \
	code=$$?; \
	grep -e "%Error" -e "^ERROR" -e "target" $$log | head -40; \
	result=$$(grep "^topp-$(2): [0-9]* passed, [0-9]* failed$$" $$log); \
	errors=$$(grep -c "%Error" $$log); \
	if [ -z "$$result" ]; then \
	  echo "topp-$(2): 0 passed, 1 failed (no result line in $$log)"; failed=1; \
	else \
	  set -- $$result; passed=$$2; failed=$$(( $$4 + errors )); \
	  if [ $$code -ne 0 ] && [ $$failed -eq 0 ]; then failed=1; fi; \
	  if [ $$failed -ne 0 ] && [ -n "$(filter $(2),$(TOPP_KNOWN_ISSUES))" ]; then \
	    echo "known issue: topp-$(2): $$passed passed, $$failed failed"; failed=0; \
	  else \
	    echo "topp-$(2): $$passed passed, $$failed failed"; \
	  fi; \
	fi; \
	[ $$failed -eq 0 ]
endef

define topp_verilator_test_rule
.PHONY: topp-verilator-$(call topp_test_name,$(1))
topp-verilator-$(call topp_test_name,$(1)): topp-tb-verilator
	$$(call topp_verilator_run,$(TOPP_VERILATOR_DIR),$(call topp_test_name,$(1)),$(word 2,$(subst :, ,$(1))))
endef

$(foreach test,$(TOPP_TEST_SEEDS),$(eval $(call topp_verilator_test_rule,$(test))))

.PHONY: topp-tb-verilator topp-test-verilator
topp-tb-verilator:
	$(call topp_verilator_build,$(TOPP_VERILATOR_DIR))

topp-test-verilator: $(addprefix topp-verilator-,$(TOPP_VERILATOR_TESTS))

# The standard job's power figures. The power monitor fails every test on a
# miss of its rules, and this prints what it measured on the standard job.
.PHONY: topp-power
topp-power: topp-standard
	@grep "^power: standard: " $(TOPP_TB_BUILD)/standard.log
