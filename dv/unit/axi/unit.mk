# AXI engine unit test: reorder buffer, delivery order, errors, write path and delivery rate.

AXI_BUILD := $(BUILD)/axi
AXI_TESTS := random stress errors fast skid reset rate8 rate7 rate1
UNIT_TESTS += test-axi

# Every test runs from X and again from a random start state. A run that ends without its
# result line counts as one failure.
test-axi:
	@mkdir -p $(AXI_BUILD)
	@rm -f $(AXI_BUILD)/*.log
	@status=0; passed=0; failed=0; \
	for test in $(AXI_TESTS); do \
	  $(SIM) $(SIM_FLAGS) -f dv/unit/axi/tb.f --top shr_axi_tb --seed $(SEED) \
	    +test=$$test > $(AXI_BUILD)/$$test.log 2>&1 || status=1; \
	  $(SIM) $(SIM_FLAGS) -f dv/unit/axi/tb.f --top shr_axi_tb --seed $(SEED) \
	    $(call SIM_RANDOM_START,$(SEED),shr_axi) +test=$$test \
	    > $(AXI_BUILD)/$$test-random-start.log 2>&1 || status=1; \
	done; \
	for log in $(AXI_BUILD)/*.log; do \
	  grep -e MISMATCH -e ERROR -e FATAL -e "of cycles" -e "^shr_axi_tb" $$log; \
	  result=$$(grep "^shr_axi_tb .* passed, .* failed" $$log); \
	  if [ -z "$$result" ]; then failed=$$((failed + 1)); status=1; \
	  else set -- $$result; passed=$$((passed + $$3)); failed=$$((failed + $$5)); fi; \
	done; \
	echo "test-axi: $$passed passed, $$failed failed"; \
	exit $$status
