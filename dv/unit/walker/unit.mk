UNIT_TESTS += test-walker

WALKER_BUILD := $(BUILD)/walker

# The second run starts the walker's flops from random values.
test-walker:
	mkdir -p $(WALKER_BUILD)
	python3 dv/unit/walker/gen_walker_vectors.py --seed $(SEED) --out $(WALKER_BUILD)/vectors.txt
	$(SIM) $(SIM_FLAGS) -f dv/unit/walker/tb.f --top tb_walker --seed $(SEED) +vectors=$(WALKER_BUILD)/vectors.txt
	$(SIM) $(SIM_FLAGS) $(call SIM_RANDOM_START,$(SEED),shr_walker) -f dv/unit/walker/tb.f --top tb_walker --seed $(SEED) +vectors=$(WALKER_BUILD)/vectors.txt

# Deliberate test bugs on copies of the walker; the test must fail on each. Not part of make test.
.PHONY: mutants-walker
mutants-walker:
	mkdir -p $(WALKER_BUILD)
	python3 dv/unit/walker/mutants.py prepare --out $(WALKER_BUILD)/mutants
	python3 dv/unit/walker/gen_walker_vectors.py --seed $(SEED) --out $(WALKER_BUILD)/vectors.txt
	@status=0; for name in $$(cat $(WALKER_BUILD)/mutants/names.txt); do \
	  $(SIM) $(SIM_FLAGS) -f $(WALKER_BUILD)/mutants/$$name/tb.f --top tb_walker --seed $(SEED) \
	    +vectors=$(WALKER_BUILD)/vectors.txt > $(WALKER_BUILD)/mutants/$$name.log 2>&1; \
	  python3 dv/unit/walker/mutants.py judge --name $$name --log $(WALKER_BUILD)/mutants/$$name.log || status=1; \
	done; exit $$status
