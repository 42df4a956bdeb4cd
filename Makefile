# Build, lint and test entry points.

BUILD := build
SEED ?= 1

include tools/tools.mk

.DEFAULT_GOAL := all

RTL_F := rtl/shr_attn.f
KVQ_F := rtl/kvq/shr_kvq.f
TOPP_F := rtl/topp/shr_topp.f
MACROS_F := rtl/macros/macros.f

UNIT_TESTS :=
TOP_TESTS :=

include $(sort $(wildcard dv/unit/*/unit.mk))
-include dv/tb/top.mk
-include dv/kvq/tb/top.mk
-include dv/topp/tb/top.mk
-include $(sort $(wildcard dv/topp/unit/*/unit.mk))
-include dv/topp/tb/coverage.mk
-include dv/topp/model.mk
include dv/formal/formal.mk
include dv/kvq/model.mk

.PHONY: all lint test elab model clean $(UNIT_TESTS) $(TOP_TESTS)

all: lint test elab

test: $(UNIT_TESTS) $(TOP_TESTS) check-model

SV_SOURCES := $(sort $(shell find rtl dv -name '*.sv' -o -name '*.svh'))

lint:
	verilator --lint-only -Wall -f $(RTL_F) -f $(MACROS_F) --top-module shr_attn lint/verilator.vlt
	slang -f $(RTL_F) -f $(MACROS_F) --top shr_attn
	verilator --lint-only -Wall -f $(KVQ_F) -f $(MACROS_F) --top-module shr_kvq lint/verilator.vlt \
	  lint/kvq.vlt
	slang -f $(KVQ_F) -f $(MACROS_F) --top shr_kvq
	verilator --lint-only -Wall -f $(TOPP_F) -f $(MACROS_F) --top-module shr_topp lint/verilator.vlt \
	  lint/topp.vlt
	slang -f $(TOPP_F) -f $(MACROS_F) --top shr_topp
	@status=0; for file in $(SV_SOURCES); do \
	  verible-verilog-format --verify $$file > /dev/null 2>&1 || { echo "not formatted: $$file"; status=1; }; \
	done; exit $$status

clean:
	rm -rf $(BUILD)

include tools/elab.mk tools/synth.mk tools/power.mk tools/pnr.mk
include tools/eqcheck.mk tools/gls.mk

# MODEL CHECKING (outside CI)
MODELS := read_stream append_hazard

model: $(addprefix $(BUILD)/model/,$(addsuffix .log,$(MODELS)))

$(BUILD)/model/%.log: model/%.m
	@mkdir -p $(BUILD)/model
	rumur --output $(BUILD)/model/$*.c $<
	cc -std=c11 -O2 -mcx16 -o $(BUILD)/model/$* $(BUILD)/model/$*.c -lpthread
	$(BUILD)/model/$* > $@ 2>&1 || (tail -40 $@; exit 1)
	@grep -q "No error found" $@ || (tail -40 $@; exit 1)
	@grep -E "states, .* rules fired" $@

# MUTANTS
# Each block has its own table. The quantizer's rows other than the
# quantizer unit's, and the sampler's rows other than its buffer's and
# histogram's, run a short list of top-level tests that stops at the first
# failure.
UNITS ?=
KVQ_MUTANT_TESTS := smoke random-mix-1 read-errors table-errors write-errors validation \
  fatal-descriptor fatal-completion address-fault registers reset power back-to-back \
  long-then-short table-error-reuse write-error-halves late-page-error
TOPP_MUTANT_TESTS := smoke random-mix-1 read-errors nonfinite no-finite changed validation \
  greedy-fields skips lengths zero-ties fatal-descriptor fatal-completion reset registers \
  interleaved rings
.PHONY: mutants mutants-attn mutants-kvq mutants-topp kvq-mutant-check topp-mutant-check
mutants: mutants-attn mutants-kvq mutants-topp

mutants-attn:
	python3 dv/mutants/run.py --block attn $(if $(UNITS),--units $(UNITS))

mutants-kvq:
	python3 dv/mutants/run.py --block kvq $(if $(UNITS),--units $(UNITS))

kvq-mutant-check:
	@for test in $(KVQ_MUTANT_TESTS); do $(MAKE) --no-print-directory kvq-$$test || exit 1; done

mutants-topp:
	python3 dv/mutants/run.py --block topp $(if $(UNITS),--units $(UNITS))

topp-mutant-check:
	@for test in $(TOPP_MUTANT_TESTS); do $(MAKE) --no-print-directory topp-$$test || exit 1; done
