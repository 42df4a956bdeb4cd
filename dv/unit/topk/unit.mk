UNIT_TESTS += test-topk test-topk-random-start

TOPK_BUILD := $(BUILD)/topk
TOPK_RANDOM_SEED := 7

test-topk:
	mkdir -p $(TOPK_BUILD)
	python3 dv/unit/topk/gen_topk_jobs.py --seed $(SEED) --out $(TOPK_BUILD)/jobs.txt
	$(SIM) $(SIM_FLAGS) -f dv/unit/topk/tb.f --top tb_topk --seed $(SEED) \
	    +jobs=$(TOPK_BUILD)/jobs.txt +name=test-topk

# Same streams from a random start state of every flop in the selector.
test-topk-random-start:
	mkdir -p $(TOPK_BUILD)/random-start
	python3 dv/unit/topk/gen_topk_jobs.py --seed $(TOPK_RANDOM_SEED) \
	    --out $(TOPK_BUILD)/random-start/jobs.txt
	$(SIM) $(SIM_FLAGS) -f dv/unit/topk/tb.f --top tb_topk --seed $(TOPK_RANDOM_SEED) \
	    $(call SIM_RANDOM_START,$(TOPK_RANDOM_SEED),shr_topk) \
	    +jobs=$(TOPK_BUILD)/random-start/jobs.txt +name=test-topk-random-start
