# Build, lint and test entry points.

BUILD := build
SEED ?= 1

include tools/tools.mk

RTL_F := rtl/shr_attn.f
MACROS_F := rtl/macros/macros.f

UNIT_TESTS :=
TOP_TESTS :=

include $(sort $(wildcard dv/unit/*/unit.mk))
-include dv/tb/top.mk

.PHONY: all lint test elab clean $(UNIT_TESTS) $(TOP_TESTS)

all: lint test elab

test: $(UNIT_TESTS) $(TOP_TESTS)

lint:
	verilator --lint-only -Wall -Wno-fatal -f $(RTL_F) -f $(MACROS_F) --top-module shr_attn lint/verilator.vlt
	slang -f $(RTL_F) -f $(MACROS_F) --top shr_attn

clean:
	rm -rf $(BUILD)
