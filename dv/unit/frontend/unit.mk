FRONTEND_BUILD := $(BUILD)/frontend
UNIT_TESTS += test-frontend

$(FRONTEND_BUILD)/header_dump: dv/unit/frontend/header_dump.c sw/shr_attn_regs.h
	mkdir -p $(FRONTEND_BUILD)
	gcc -O1 -Wall -Wextra -Werror -Isw -o $@ $<

$(FRONTEND_BUILD)/shr_attn_regs.svh: $(FRONTEND_BUILD)/header_dump
	$< > $@

test-frontend: $(FRONTEND_BUILD)/shr_attn_regs.svh
	$(SIM) $(SIM_FLAGS) -f dv/unit/frontend/tb.f +incdir+$(FRONTEND_BUILD) \
		+incdir+dv/unit/frontend --top tb_frontend --seed $(SEED)
	$(SIM) $(SIM_FLAGS) -f dv/unit/frontend/tb.f +incdir+$(FRONTEND_BUILD) \
		+incdir+dv/unit/frontend --top tb_frontend --seed $(SEED) \
		$(call SIM_RANDOM_START,$(SEED),shr_frontend)
