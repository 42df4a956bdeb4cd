# Top-level tests of the quantizer: the whole block, its checkers and the class-based testbench.

KVQ_TB_BUILD := $(BUILD)/kvq-tb
KVQ_RTL_F := rtl/kvq/shr_kvq.f
KVQ_TB_F := dv/kvq/tb/tb.f
KVQ_TB_CHECKERS = $(sort $(wildcard dv/checkers/shr_kvq_*.sv))
KVQ_TB_SOURCES = -f $(KVQ_RTL_F) -f $(MACROS_F) $(KVQ_TB_CHECKERS) -f $(KVQ_TB_F)

# Each test has its own fixed seed. The random-start test runs the smoke jobs
# with every flop of the block starting from a random value.
KVQ_TEST_SEEDS := \
  smoke:101 \
  standard:102 \
  formats:103 \
  one-token:104 \
  special-halves:105 \
  placed-specials:106 \
  back-to-back:107 \
  same-frame:125 \
  random-mix-1:108 \
  random-mix-2:109 \
  random-mix-3:110 \
  validation:111 \
  read-errors:112 \
  table-errors:113 \
  address-fault:114 \
  write-errors:115 \
  write-error-long:116 \
  table-end:117 \
  nonfinite-error:118 \
  fatal-descriptor:119 \
  fatal-completion:120 \
  reset:121 \
  power:122 \
  registers:123 \
  write-error-late:126 \
  lookahead-close:127 \
  desc-wrap:128 \
  comp-full:129 \
  tail-fetch:130 \
  long-then-short:131 \
  desc-error-window:132 \
  table-error-reuse:133 \
  write-error-halves:134 \
  late-page-error:135 \
  table-close-stall:136 \
  random-start:124

kvq_test_name = $(word 1,$(subst :, ,$(1)))
kvq_test_seed = $(word 2,$(subst :, ,$(1)))

# Tests that fail on a known design fault stay in the suite: they run with the
# rest, their result is printed, and they do not fail the build. Each one is
# listed with its reason in the README's known issues.
KVQ_KNOWN_ISSUES :=

KVQ_ALL := $(foreach test,$(KVQ_TEST_SEEDS),kvq-$(call kvq_test_name,$(test)))
KVQ_TESTS := $(filter-out $(addprefix kvq-,$(KVQ_KNOWN_ISSUES)),$(KVQ_ALL)) kvq-known-issues
TOP_TESTS += $(KVQ_TESTS) kvq-cover-points

.PHONY: kvq-test kvq-known-issues kvq-cover-points
kvq-test: $(KVQ_TESTS) kvq-cover-points

kvq-known-issues:
	@for test in $(KVQ_KNOWN_ISSUES); do \
	  $(MAKE) --no-print-directory kvq-$$test 2>&1 | sed 's/^/known issue: /'; \
	done

# The run and its pass rule are shared with the other block's testbench.
include dv/common/top_test.mk

KVQ_TEST_SHOWN := -e "^ERROR" -e "target" -e "(bound" -e "a page"

$(foreach test,$(KVQ_TEST_SEEDS),$(eval $(call shr_top_test_rule,kvq,$(test),tb_shr_kvq,shr_kvq,KVQ_TB_SOURCES,$(KVQ_TB_BUILD),KVQ_TEST_SHOWN)))

# The cover points of the suite, summed over the logs of every test.
KVQ_COVER_TESTS = $(foreach test,$(KVQ_TEST_SEEDS),$(call kvq_test_name,$(test)))

kvq-cover-points: $(filter-out $(addprefix kvq-,$(KVQ_KNOWN_ISSUES)),$(KVQ_ALL)) kvq-known-issues
	python3 dv/coverage/cover_points.py --table $(KVQ_TB_BUILD)/cover_points.txt \
	  $(addprefix $(KVQ_TB_BUILD)/,$(addsuffix .log,$(KVQ_COVER_TESTS)))

# THE SAME TESTBENCH UNDER VERILATOR
# Its binary exits 0 after $error once the error limit is raised, so a run
# passes only on its closing line with no failure and no %Error line.
KVQ_VERILATOR_DIR := $(KVQ_TB_BUILD)/verilator
KVQ_COVERAGE_DIR := $(KVQ_TB_BUILD)/coverage
KVQ_VERILATOR_FLAGS := --binary --timing --assert --timescale 1ns/1ps -j $(VERILATOR_JOBS) \
  -Wno-fatal -Wno-lint -Wno-style --x-initial unique --top-module tb_shr_kvq -o tb_shr_kvq
KVQ_VERILATOR_TESTS := smoke read-errors fatal-completion random-start

# $(1) build folder, $(2) extra Verilator options
define kvq_verilator_build
	@mkdir -p $(1)
	verilator $(KVQ_VERILATOR_FLAGS) $(2) -Mdir $(1) $(KVQ_TB_SOURCES) > $(1)/build.log 2>&1 \
	  || { grep -e "%Error" $(1)/build.log | head -20; exit 1; }
endef

# $(1) build folder, $(2) test, $(3) seed, $(4) extra run arguments
define kvq_verilator_run
	@log=$(1)/$(2).log; \
	$(1)/tb_shr_kvq +TEST=$(2) +SEED=$(3) +verilator+error+limit+1000 \
	  $(if $(filter random-start,$(2)),$(call VERILATOR_RANDOM_START,$(3))) $(4) > $$log 2>&1; \
	code=$$?; \
	grep -e "%Error" -e "^ERROR" -e "target" $$log | head -40; \
	result=$$(grep "^$(2): [0-9]* passed, [0-9]* failed$$" $$log); \
	errors=$$(grep -c "%Error" $$log); \
	if [ -z "$$result" ]; then \
	  echo "$(2): 0 passed, 1 failed (no result line in $$log)"; failed=1; \
	else \
	  set -- $$result; passed=$$2; failed=$$(( $$4 + errors )); \
	  if [ $$code -ne 0 ] && [ $$failed -eq 0 ]; then failed=1; fi; \
	  if [ $$failed -ne 0 ] && [ -n "$(filter $(2),$(KVQ_KNOWN_ISSUES))" ]; then \
	    echo "known issue: $(2): $$passed passed, $$failed failed"; failed=0; \
	  else \
	    echo "$(2): $$passed passed, $$failed failed"; \
	  fi; \
	fi; \
	[ $$failed -eq 0 ]
endef

define kvq_verilator_test_rule
.PHONY: kvq-verilator-$(call kvq_test_name,$(1)) kvq-coverage-$(call kvq_test_name,$(1))
kvq-verilator-$(call kvq_test_name,$(1)): kvq-tb-verilator
	$$(call kvq_verilator_run,$(KVQ_VERILATOR_DIR),$(call kvq_test_name,$(1)),$(call kvq_test_seed,$(1)))

kvq-coverage-$(call kvq_test_name,$(1)):
	$$(call kvq_verilator_run,$(KVQ_COVERAGE_DIR),$(call kvq_test_name,$(1)),$(call kvq_test_seed,$(1)),+verilator+coverage+file+$(KVQ_COVERAGE_DIR)/$(call kvq_test_name,$(1)).dat)
endef

$(foreach test,$(KVQ_TEST_SEEDS),$(eval $(call kvq_verilator_test_rule,$(test))))

.PHONY: kvq-tb-verilator kvq-test-verilator kvq-coverage-build
kvq-tb-verilator:
	$(call kvq_verilator_build,$(KVQ_VERILATOR_DIR))

kvq-test-verilator: $(addprefix kvq-verilator-,$(KVQ_VERILATOR_TESTS))

kvq-coverage-build:
	$(call kvq_verilator_build,$(KVQ_COVERAGE_DIR),--coverage-line --coverage-user dv/coverage/coverage.vlt)
test-verilator: kvq-test-verilator

# LINE, BRANCH AND COVER-POINT COVERAGE
# make coverage builds this testbench beside the engine's, runs every test of
# KVQ_TEST_SEEDS and the quantizer unit testbench on it, and merges their data
# with the engine's. Each unit is a row of files named by its prefix, and its
# submodules are in its row. The top level is wiring only. The cover points are
# summed over the same runs' logs.
KVQ_COVERAGE_UNITS := frontend reader buffer quant writer
KVQ_COVERAGE_FIRST := standard
KVQ_COVERAGE_TESTS = $(KVQ_COVERAGE_FIRST) \
  $(filter-out $(KVQ_COVERAGE_FIRST),$(foreach test,$(KVQ_TEST_SEEDS),$(call kvq_test_name,$(test))))

COVERAGE_BUILDS += kvq-coverage-build
COVERAGE_FIRST_RUNS += $(addprefix kvq-coverage-,$(KVQ_COVERAGE_FIRST))
COVERAGE_MORE_RUNS += $(addprefix kvq-coverage-,$(filter-out $(KVQ_COVERAGE_FIRST),$(KVQ_COVERAGE_TESTS)))
COVERAGE_UNIT_RUNS += kvq-quant
COVERAGE_DATA += $(addprefix $(KVQ_COVERAGE_DIR)/,$(addsuffix .dat,$(KVQ_COVERAGE_TESTS)))
COVERAGE_CLEAN += $(KVQ_COVERAGE_DIR)/*.dat $(addprefix $(KVQ_COVERAGE_DIR)/,$(addsuffix .log,$(KVQ_COVERAGE_TESTS)))
COVERAGE_ROWS += $(foreach unit,$(KVQ_COVERAGE_UNITS),kvq-$(unit)=rtl/kvq/shr_kvq_$(unit)*) kvq-all=rtl/kvq/*
COVERAGE_CHECKS += kvq-coverage-points

.PHONY: kvq-coverage-points coverage-unit-kvq-quant
kvq-coverage-points:
	python3 dv/coverage/cover_points.py --table $(KVQ_COVERAGE_DIR)/cover_points.txt \
	  $(addprefix $(KVQ_COVERAGE_DIR)/,$(addsuffix .log,$(KVQ_COVERAGE_TESTS)))

coverage-unit-kvq-quant:
	@mkdir -p $(TB_COVERAGE_DIR)
	@$(MAKE) --no-print-directory test-kvq-quant-verilator KVQ_QUANT_VERILATOR=$(KVQ_COVERAGE_DIR)/quant \
	  KVQ_QUANT_VERILATOR_OPTIONS="--coverage-line --coverage-user dv/coverage/coverage.vlt" \
	  KVQ_QUANT_VERILATOR_ARGS=+verilator+coverage+file+$(TB_COVERAGE_DIR)/unit-kvq-quant.dat
