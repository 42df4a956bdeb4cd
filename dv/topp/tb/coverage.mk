# LINE, BRANCH AND COVER-POINT COVERAGE OF THE SAMPLER
# make coverage builds this testbench beside the other blocks', runs every test
# of TOPP_TEST_SEEDS and the buffer and histogram unit testbenches on it, and
# merges their data apart from the other blocks' data, so that their rows keep
# their own figures. Each unit is a row of the files named by its prefix, its
# submodules included. The whole-sampler row adds the common cells as the
# sampler uses them; the SRAM and register-file models are in no row. The top
# level is wiring only. The cover points are summed over the same runs' logs,
# with the bins of the bound cover monitor.
TOPP_COVERAGE_DIR := $(TOPP_TB_BUILD)/coverage
TOPP_COVERAGE_UNIT_TBS := hist buffer
TOPP_COVERAGE_FIRST := batch random-mix-3 random-mix-2 random-mix-1 skips standard lengths
TOPP_COVERAGE_NAMES = $(foreach test,$(TOPP_TEST_SEEDS),$(call topp_test_name,$(test)))
TOPP_COVERAGE_TESTS = $(filter $(TOPP_COVERAGE_NAMES),$(TOPP_COVERAGE_FIRST)) \
  $(filter-out $(TOPP_COVERAGE_FIRST),$(TOPP_COVERAGE_NAMES))
TOPP_COVERAGE_RUNS = $(addprefix coverage-topp-unit-,$(TOPP_COVERAGE_UNIT_TBS)) \
  $(addprefix coverage-topp-,$(TOPP_COVERAGE_TESTS))
TOPP_COVERAGE_DATA = $(addprefix $(TOPP_COVERAGE_DIR)/,$(addsuffix .dat,$(TOPP_COVERAGE_TESTS))) \
  $(addprefix $(TOPP_COVERAGE_DIR)/unit-,$(addsuffix .dat,$(TOPP_COVERAGE_UNIT_TBS)))
TOPP_COVERAGE_CLEAN = $(TOPP_COVERAGE_DIR)/*.dat \
  $(addprefix $(TOPP_COVERAGE_DIR)/,$(addsuffix .log,$(TOPP_COVERAGE_TESTS)))
TOPP_COVERAGE_ROWS := topp-frontend=rtl/topp/shr_topp_frontend* \
  topp-reader=rtl/topp/shr_topp_reader* \
  topp-buffer=rtl/topp/shr_topp_buffer* \
  topp-lanes=rtl/topp/shr_topp_lane* \
  topp-hist=rtl/topp/shr_topp_hist* \
  topp-select=rtl/topp/shr_topp_select* \
  topp-all=rtl/topp/*,rtl/common/*

# The unit testbenches build during the runs, each in a core or two, and the
# longest runs start first.
COVERAGE_BUILDS += coverage-topp-build
COVERAGE_FIRST_RUNS += $(addprefix coverage-topp-unit-,$(TOPP_COVERAGE_UNIT_TBS)) \
  $(addprefix coverage-topp-,$(firstword $(TOPP_COVERAGE_TESTS)))
COVERAGE_MORE_RUNS += $(addprefix coverage-topp-,$(wordlist 2,$(words $(TOPP_COVERAGE_TESTS)),$(TOPP_COVERAGE_TESTS)))
COVERAGE_CLEAN += $(TOPP_COVERAGE_CLEAN)
COVERAGE_CHECKS += coverage-topp-report

define topp_coverage_test_rule
.PHONY: coverage-topp-$(call topp_test_name,$(1))
coverage-topp-$(call topp_test_name,$(1)):
	$$(call topp_verilator_run,$(TOPP_COVERAGE_DIR),$(call topp_test_name,$(1)),$(word 2,$(subst :, ,$(1))),+verilator+coverage+file+$(TOPP_COVERAGE_DIR)/$(call topp_test_name,$(1)).dat)
endef

$(foreach test,$(TOPP_TEST_SEEDS),$(eval $(call topp_coverage_test_rule,$(test))))

.PHONY: coverage-topp coverage-topp-build coverage-topp-report coverage-topp-points
.PHONY: coverage-topp-unit-buffer coverage-topp-unit-hist
coverage-topp-build:
	$(call topp_verilator_build,$(TOPP_COVERAGE_DIR),--coverage-line --coverage-user dv/coverage/coverage.vlt)

coverage-topp-unit-buffer:
	@mkdir -p $(TOPP_COVERAGE_DIR)
	@$(MAKE) --no-print-directory test-topp-buffer-verilator \
	  TOPP_BUFFER_VERILATOR=$(TOPP_COVERAGE_DIR)/unit-buffer \
	  TOPP_BUFFER_VERILATOR_OPTIONS="--coverage-line --coverage-user dv/coverage/coverage.vlt" \
	  TOPP_BUFFER_VERILATOR_ARGS=+verilator+coverage+file+$(TOPP_COVERAGE_DIR)/unit-buffer.dat

coverage-topp-unit-hist:
	@mkdir -p $(TOPP_COVERAGE_DIR)
	@$(MAKE) --no-print-directory test-topp-hist-verilator \
	  TOPP_HIST_VERILATOR=$(TOPP_COVERAGE_DIR)/unit-hist \
	  TOPP_HIST_VERILATOR_OPTIONS="--coverage-line --coverage-user dv/coverage/coverage.vlt" \
	  TOPP_HIST_VERILATOR_ARGS=+verilator+coverage+file+$(TOPP_COVERAGE_DIR)/unit-hist.dat

# The sampler's rows, the lines and branches left, and its cover points.
coverage-topp-report:
	$(call coverage_merge_rows,$(TOPP_COVERAGE_DIR),$(TOPP_COVERAGE_DATA),$(TOPP_COVERAGE_ROWS))
	@python3 dv/coverage/uncovered.py --prefix rtl/topp/ --prefix rtl/common/ \
	  $(TOPP_COVERAGE_DIR)/kept.info > $(TOPP_COVERAGE_DIR)/uncovered.txt || exit 1; \
	echo "topp: $$(grep -c . $(TOPP_COVERAGE_DIR)/uncovered.txt) uncovered lines and branches in $(TOPP_COVERAGE_DIR)/uncovered.txt"
	@status=$$(cat $(TOPP_COVERAGE_DIR)/rows.status); \
	$(MAKE) --no-print-directory coverage-topp-points || status=1; \
	[ $$status -eq 0 ]

coverage-topp-points:
	python3 dv/coverage/cover_points.py --table $(TOPP_COVERAGE_DIR)/cover_points.txt \
	  $(addprefix $(TOPP_COVERAGE_DIR)/,$(addsuffix .log,$(TOPP_COVERAGE_TESTS)))

# The sampler alone: its build, its runs and its report.
coverage-topp:
	@$(MAKE) --no-print-directory coverage-topp-build
	@rm -f $(TOPP_COVERAGE_CLEAN)
	@mkdir -p $(TOPP_COVERAGE_DIR)
	@$(MAKE) --no-print-directory -k -j $(VERILATOR_JOBS) $(TOPP_COVERAGE_RUNS); \
	  echo $$? > $(TOPP_COVERAGE_DIR)/runs.status
	@$(MAKE) --no-print-directory coverage-topp-report; report=$$?; \
	runs=$$(cat $(TOPP_COVERAGE_DIR)/runs.status); \
	[ $$runs -eq 0 ] || echo "coverage-topp: a test failed on the coverage build"; \
	[ $$report -eq 0 ] && [ $$runs -eq 0 ]
