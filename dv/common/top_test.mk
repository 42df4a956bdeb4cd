# Top-level test rule shared by the engine's and the quantizer's testbenches.

shr_test_name = $(word 1,$(subst :, ,$(1)))
shr_test_seed = $(word 2,$(subst :, ,$(1)))

# A run passes only when the simulator exits 0 and the closing line reports no
# failure. Assertion failures of the checkers are added to the testbench's count.
# $(1) target prefix, $(2) NAME:SEED, $(3) testbench top, $(4) design top for
# the random start, $(5) variable holding the sources, $(6) log folder,
# $(7) variable holding the grep options of the lines echoed from the log,
# $(8) optional prefix of the closing line's name (empty: the test's name alone)
define shr_top_test_rule
.PHONY: $(1)-$(call shr_test_name,$(2))
$(1)-$(call shr_test_name,$(2)): TEST_LOG := $(6)/$(call shr_test_name,$(2)).log
$(1)-$(call shr_test_name,$(2)):
	@mkdir -p $(6)
	@$$(SIM) $$(SIM_FLAGS) $$($(5)) --top $(3) --seed $(call shr_test_seed,$(2)) \
	  $(if $(filter random-start,$(call shr_test_name,$(2))),$$(call SIM_RANDOM_START,$(call shr_test_seed,$(2)),$(4))) \
	  +TEST=$(call shr_test_name,$(2)) +SEED=$(call shr_test_seed,$(2)) > $$(TEST_LOG) 2>&1; \
	status=$$$$?; \
	grep $$($(7)) $$(TEST_LOG) | head -40; \
	result=$$$$(grep "^$(8)$(call shr_test_name,$(2)): [0-9]* passed, [0-9]* failed$$$$" $$(TEST_LOG)); \
	assertions=$$$$(grep -c -e "^ERROR: dv/checkers" -e "^ERROR: rtl/" $$(TEST_LOG)); \
	if [ -z "$$$$result" ]; then \
	  echo "$(8)$(call shr_test_name,$(2)): 0 passed, 1 failed (no result line in $$(TEST_LOG))"; \
	  exit 1; \
	fi; \
	set -- $$$$result; passed=$$$$2; failed=$$$$(( $$$$4 + assertions )); \
	if [ $$$$status -ne 0 ] && [ $$$$failed -eq 0 ]; then failed=1; fi; \
	echo "$(8)$(call shr_test_name,$(2)): $$$$passed passed, $$$$failed failed"; \
	[ $$$$failed -eq 0 ]
endef
