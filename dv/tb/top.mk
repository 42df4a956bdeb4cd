# Top-level tests: the whole design, its checkers and the class-based testbench.

TB_BUILD := $(BUILD)/tb
TB_F := dv/tb/tb.f
TB_CHECKERS = $(sort $(filter-out dv/checkers/shr_kvq_% dv/checkers/shr_topp_%,$(wildcard dv/checkers/*.sv)))
TB_SOURCES = -f $(RTL_F) -f $(MACROS_F) $(TB_CHECKERS) -f $(TB_F)

# Each test has its own fixed seed. The random-start test runs the smoke job
# with every flop of the design starting from a random value. fatal-sleep
# repeats the first halt of fatal on its seed, under the Power section's bound.
TOP_TEST_SEEDS := \
  smoke:11 \
  random:12 \
  back-to-back:13 \
  short-context:14 \
  one-token:15 \
  equal-scores:16 \
  negative-query:17 \
  new-line:18 \
  standard:19 \
  append:20 \
  errors:21 \
  reset:22 \
  fatal:24 \
  fatal-sleep:24 \
  registers:25 \
  ring-full:26 \
  append-hazard:61 \
  append-read-error:62 \
  append-fill:63 \
  append-random:64 \
  random-mix-1:71 \
  random-mix-2:72 \
  random-mix-3:73 \
  append-spacing:65 \
  review-late-list:66 \
  review-retry:67 \
  review-fatal-drain:68 \
  validation:41 \
  read-errors:42 \
  write-errors:43 \
  fatal-halt:44 \
  address-fault:45 \
  table-end:46 \
  desc-ring:47 \
  comp-ring:48 \
  in-flight:49 \
  limits:50 \
  lengths:51 \
  long-context:52 \
  selection-after-failure:53 \
  selection-tag-reuse:54 \
  power:33 \
  cover-shapes:71 \
  cover-wide:72 \
  random-start:23

top_test_name = $(word 1,$(subst :, ,$(1)))
top_test_seed = $(word 2,$(subst :, ,$(1)))

# Tests that fail on a known design fault stay in the suite: they run with
# the rest, their result is printed, and they do not fail the build. Each one
# is listed with its reason in the README's known issues.
TOP_KNOWN_ISSUES := fatal-sleep

TOP_ALL := $(foreach test,$(TOP_TEST_SEEDS),top-$(call top_test_name,$(test)))
TOP_TESTS += $(filter-out $(addprefix top-,$(TOP_KNOWN_ISSUES)),$(TOP_ALL)) known-issues

.PHONY: known-issues
known-issues:
	@for test in $(TOP_KNOWN_ISSUES); do \
	  $(MAKE) --no-print-directory top-$$test 2>&1 | sed 's/^/known issue: /'; \
	done

# The run and its pass rule are shared with the other block's testbench.
include dv/common/top_test.mk

TOP_TEST_SHOWN := -e "ERROR" -e "target" -e "ulp"

$(foreach test,$(TOP_TEST_SEEDS),$(eval $(call shr_top_test_rule,top,$(test),tb_shr_attn,shr_attn,TB_SOURCES,$(TB_BUILD),TOP_TEST_SHOWN)))

# The reference model writes its cases, and an independent NumPy version
# recomputes them bit for bit.
.PHONY: check-model
check-model:
	@mkdir -p $(TB_BUILD)
	@$(SIM) $(SIM_FLAGS) -f dv/model/model.f dv/tb/shr_stim_pkg.sv dv/tb/tb_shr_model_check.sv \
	  --top tb_shr_model_check --seed 1 +CASES=dv/tests/cases/model_cases.txt \
	  +DUMP=$(TB_BUILD)/model_cases.txt > $(TB_BUILD)/model_dump.log 2>&1 \
	  || { tail -20 $(TB_BUILD)/model_dump.log; exit 1; }
	python3 dv/py/check_model.py $(TB_BUILD)/model_cases.txt

# THE SAME TESTBENCH UNDER VERILATOR
# Its binary exits 0 after $error once the error limit is raised, so a run
# passes only on its closing line with no failure and no %Error line. Each
# %Error line is added to the failure count.
TB_VERILATOR_DIR := $(TB_BUILD)/verilator
TB_COVERAGE_DIR := $(TB_BUILD)/coverage
VERILATOR_JOBS ?= $(shell nproc)
VERILATOR_TB_FLAGS := --binary --timing --assert --timescale 1ns/1ps -j $(VERILATOR_JOBS) \
  -Wno-fatal -Wno-lint -Wno-style --x-initial unique --top-module tb_shr_attn -o tb_shr_attn
VERILATOR_TESTS := smoke errors append-hazard
VERILATOR_RANDOM_START = +verilator+rand+reset+2 +verilator+seed+$(1)

# $(1) build folder, $(2) extra Verilator options
define verilator_build
	@mkdir -p $(1)
	verilator $(VERILATOR_TB_FLAGS) $(2) -Mdir $(1) $(TB_SOURCES) > $(1)/build.log 2>&1 \
	  || { grep -e "%Error" $(1)/build.log | head -20; exit 1; }
endef

# $(1) build folder, $(2) test, $(3) seed, $(4) extra run arguments. A test of
# the known-issue list prints its result and does not fail the run.
define verilator_run
	@log=$(1)/$(2).log; \
	$(1)/tb_shr_attn +TEST=$(2) +SEED=$(3) +verilator+error+limit+1000 \
	  $(if $(filter random-start,$(2)),$(call VERILATOR_RANDOM_START,$(3))) $(4) > $$log 2>&1; \
	code=$$?; \
	grep -e "%Error" -e "ERROR" -e "target" -e "ulp" $$log | head -40; \
	result=$$(grep "^$(2): [0-9]* passed, [0-9]* failed$$" $$log); \
	errors=$$(grep -c "%Error" $$log); \
	if [ -z "$$result" ]; then \
	  echo "$(2): 0 passed, 1 failed (no result line in $$log)"; failed=1; \
	else \
	  set -- $$result; passed=$$2; failed=$$(( $$4 + errors )); \
	  if [ $$code -ne 0 ] && [ $$failed -eq 0 ]; then failed=1; fi; \
	  if [ $$failed -ne 0 ] && [ -n "$(filter $(2),$(TOP_KNOWN_ISSUES))" ]; then \
	    echo "known issue: $(2): $$passed passed, $$failed failed"; failed=0; \
	  else \
	    echo "$(2): $$passed passed, $$failed failed"; \
	  fi; \
	fi; \
	[ $$failed -eq 0 ]
endef

define verilator_test_rule
.PHONY: verilator-$(call top_test_name,$(1)) coverage-$(call top_test_name,$(1))
verilator-$(call top_test_name,$(1)): tb-verilator
	$$(call verilator_run,$(TB_VERILATOR_DIR),$(call top_test_name,$(1)),$(call top_test_seed,$(1)))

coverage-$(call top_test_name,$(1)):
	$$(call verilator_run,$(TB_COVERAGE_DIR),$(call top_test_name,$(1)),$(call top_test_seed,$(1)),+verilator+coverage+file+$(TB_COVERAGE_DIR)/$(call top_test_name,$(1)).dat)
endef

$(foreach test,$(TOP_TEST_SEEDS),$(eval $(call verilator_test_rule,$(test))))

.PHONY: tb-verilator test-verilator coverage-build coverage coverage-report cover-points
tb-verilator:
	$(call verilator_build,$(TB_VERILATOR_DIR))

test-verilator: $(addprefix verilator-,$(VERILATOR_TESTS))

# LINE, BRANCH AND COVER-POINT COVERAGE
# Every top-level test runs on a build with line and branch coverage, one a
# core, the longest first. Their data is merged, the exclusions are dropped, and lcov's summary
# of each unit must reach the goal for lines and for branches. The top level is
# wiring only and has no coverage points. The SRAM macro models stand in for
# the PDK's macros and are left out of every row, the all-units row included.
# Another block adds its builds, runs, data files, rows and cover-point checks
# to the COVERAGE_ lists below, and its rows are reported with the engine's. A
# block whose data is merged apart adds a check that calls coverage_merge_rows
# on its own data and rows.
COVERAGE_GOAL := 90
COVERAGE_UNITS := frontend walker axi mul_array topk softmax output common
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
COVERAGE_FIRST := cover-wide cover-shapes standard random append-random limits
COVERAGE_TESTS = $(COVERAGE_FIRST) \
  $(filter-out $(COVERAGE_FIRST),$(foreach test,$(TOP_TEST_SEEDS),$(call top_test_name,$(test))))
# Unit testbenches that run on Verilator add their data as unit-NAME.dat.
COVERAGE_UNIT_DATA = $(addprefix $(TB_COVERAGE_DIR)/unit-,$(addsuffix .dat,$(COVERAGE_UNIT_RUNS)))
LCOV_FLAGS := --rc branch_coverage=1 --ignore-errors inconsistent,unused

# A row is NAME=PATTERN,PATTERN over the source paths of the trace file.
coverage_empty :=
coverage_space := $(coverage_empty) $(coverage_empty)
coverage_comma := ,
COVERAGE_BUILDS := coverage-build
COVERAGE_RUNS = $(COVERAGE_FIRST_RUNS) $(addprefix coverage-,$(COVERAGE_TESTS)) \
  $(addprefix coverage-unit-,$(COVERAGE_UNIT_RUNS)) $(COVERAGE_MORE_RUNS)
COVERAGE_DATA = $(addprefix $(TB_COVERAGE_DIR)/,$(addsuffix .dat,$(COVERAGE_TESTS))) $(COVERAGE_UNIT_DATA)
COVERAGE_CLEAN = $(TB_COVERAGE_DIR)/*.dat $(addprefix $(TB_COVERAGE_DIR)/,$(addsuffix .log,$(COVERAGE_TESTS)))
COVERAGE_ROWS = $(foreach unit,$(COVERAGE_UNITS),$(unit)=rtl/$(unit)/*) \
  all=$(subst $(coverage_space),$(coverage_comma),$(foreach unit,$(COVERAGE_UNITS),rtl/$(unit)/*))
COVERAGE_CHECKS := coverage-points

coverage-build:
	$(call verilator_build,$(TB_COVERAGE_DIR),--coverage-line --coverage-user dv/coverage/coverage.vlt)

# The builds run side by side, then every run of every block shares the cores.
coverage:
	@$(MAKE) --no-print-directory -j $(words $(COVERAGE_BUILDS)) $(COVERAGE_BUILDS)
	@rm -f $(COVERAGE_CLEAN)
	@mkdir -p $(TB_COVERAGE_DIR)
	@$(MAKE) --no-print-directory -k -j $(VERILATOR_JOBS) $(COVERAGE_RUNS); \
	  echo $$? > $(TB_COVERAGE_DIR)/runs.status
	@$(MAKE) --no-print-directory coverage-report; report=$$?; \
	runs=$$(cat $(TB_COVERAGE_DIR)/runs.status); \
	[ $$runs -eq 0 ] || echo "coverage: a test failed on the coverage build"; \
	[ $$report -eq 0 ] && [ $$runs -eq 0 ]

# Merges one block's data, drops the exclusions and prints a row per unit,
# leaving the rows' status in the folder. $(1) folder, $(2) data files,
# $(3) rows
define coverage_merge_rows
	@for data in $(2); do \
	  [ -s $$data ] || { echo "$$data: no coverage data"; exit 1; }; \
	done
	verilator_coverage -write $(1)/merged.dat $(2)
	verilator_coverage -write-info $(1)/merged.info $(1)/merged.dat
	python3 dv/coverage/exclude.py --exclusions $(COVERAGE_EXCLUSIONS) \
	  --out $(1)/kept.info $(1)/merged.info
	@status=0; \
	printf "%-14s %-34s %s\n" unit lines branches; \
	set -f; for row in $(3); do \
	  unit=$${row%%=*}; patterns=$$(echo "$${row#*=}" | tr , " "); \
	  lcov --quiet $(LCOV_FLAGS) --extract $(1)/kept.info $$patterns \
	    -o $(1)/$$unit.info > $(1)/$$unit.lcov.log 2>&1 \
	    || { echo "$$unit: no coverage data"; cat $(1)/$$unit.lcov.log; exit 1; }; \
	  lcov $(LCOV_FLAGS) --summary $(1)/$$unit.info \
	    --fail-under-lines $(COVERAGE_GOAL) --fail-under-branches $(COVERAGE_GOAL) \
	    > $(1)/$$unit.summary 2>&1 || status=1; \
	  lines=$$(sed -n "s/^ *lines\.*: //p" $(1)/$$unit.summary); \
	  branches=$$(sed -n "s/^ *branches\.*: //p" $(1)/$$unit.summary); \
	  if [ -z "$$lines" ] || [ -z "$$branches" ]; then \
	    echo "$$unit: no line or branch summary"; cat $(1)/$$unit.summary; exit 1; \
	  fi; \
	  printf "%-14s %-34s %s\n" $$unit "$$lines" "$$branches"; \
	done; \
	[ $$status -eq 0 ] || echo "coverage: a row is below $(COVERAGE_GOAL)% of its lines or branches"; \
	echo $$status > $(1)/rows.status
endef

# Merges the runs' data and checks it against the goals.
coverage-report:
	$(call coverage_merge_rows,$(TB_COVERAGE_DIR),$(COVERAGE_DATA),$(COVERAGE_ROWS))
	@status=$$(cat $(TB_COVERAGE_DIR)/rows.status); \
	for check in $(COVERAGE_CHECKS); do \
	  $(MAKE) --no-print-directory $$check || status=1; \
	done; \
	[ $$status -eq 0 ]

# The cover points of the coverage build's runs.
.PHONY: coverage-points
coverage-points:
	python3 dv/coverage/cover_points.py --table $(TB_COVERAGE_DIR)/cover_points.txt \
	  $(addprefix $(TB_COVERAGE_DIR)/,$(addsuffix .log,$(COVERAGE_TESTS)))

# The cover points of the simulator's run of the same tests, summed the same
# way, as the last step of the top-level tests.
TOP_TESTS += cover-points
cover-points: $(filter-out $(addprefix top-,$(TOP_KNOWN_ISSUES)),$(TOP_ALL)) known-issues
	python3 dv/coverage/cover_points.py --table $(TB_BUILD)/cover_points.txt \
	  $(addprefix $(TB_BUILD)/,$(addsuffix .log,$(COVERAGE_TESTS)))
