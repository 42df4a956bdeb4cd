# The SRAM macros are read as port-only boxes, and the clock gate holds the one
# intended latch. The run record is checked as well as the exit code, so a run
# that ends early without a verdict cannot pass.
ELAB_BOXES := syn/blackbox/fakeram7_256x256.v syn/blackbox/fakeram7_128x64.v
ELAB_RECORD := $(BUILD)/elab/shr_attn.json

.PHONY: elab
elab:
	@mkdir -p $(BUILD)/elab
	@rm -f $(ELAB_RECORD)
	$(ELAB) --run-record $(ELAB_RECORD) lint --top shr_attn $(ELAB_FLAGS) \
	  $(addprefix --ours ,$(ELAB_BOXES)) -f $(RTL_F)
	@grep -q '"end": "pass"' $(ELAB_RECORD) || { echo "elaboration check gave no pass" >&2; exit 1; }

# Each unit alone, as its owner lands it.
ELAB_UNITS := frontend walker axi mul_array topk softmax output

.PHONY: elab-units
elab-units: $(addprefix elab-unit-,$(ELAB_UNITS))

elab-unit-%:
	@mkdir -p $(BUILD)/elab
	@rm -f $(BUILD)/elab/shr_$*.json
	$(ELAB) --run-record $(BUILD)/elab/shr_$*.json lint --top shr_$* $(ELAB_FLAGS) \
	  $(addprefix --ours ,$(ELAB_BOXES)) -f rtl/common/common.f -f rtl/$*/$*.f
	@grep -q '"end": "pass"' $(BUILD)/elab/shr_$*.json || { echo "elaboration check of shr_$* gave no pass" >&2; exit 1; }

# The quantizer is read the same way, with its own macro.
KVQ_ELAB_BOXES := syn/blackbox/fakeram7_64x256.v
KVQ_ELAB_RECORD := $(BUILD)/elab/shr_kvq.json

.PHONY: elab-kvq
elab: elab-kvq

elab-kvq:
	@mkdir -p $(BUILD)/elab
	@rm -f $(KVQ_ELAB_RECORD)
	$(ELAB) --run-record $(KVQ_ELAB_RECORD) lint --top shr_kvq $(ELAB_FLAGS) \
	  $(addprefix --ours ,$(KVQ_ELAB_BOXES)) -f $(KVQ_F)
	@grep -q '"end": "pass"' $(KVQ_ELAB_RECORD) || { echo "elaboration check of shr_kvq gave no pass" >&2; exit 1; }

# The sampler, with the landing FIFO's macro and the histogram's register file.
TOPP_ELAB_BOXES := syn/blackbox/fakeram7_256x256.v syn/blackbox/fakeregfile_128x64.v
TOPP_ELAB_RECORD := $(BUILD)/elab/shr_topp.json

.PHONY: elab-topp
elab: elab-topp

elab-topp:
	@mkdir -p $(BUILD)/elab
	@rm -f $(TOPP_ELAB_RECORD)
	$(ELAB) --run-record $(TOPP_ELAB_RECORD) lint --top shr_topp $(ELAB_FLAGS) \
	  $(addprefix --ours ,$(TOPP_ELAB_BOXES)) -f $(TOPP_F)
	@grep -q '"end": "pass"' $(TOPP_ELAB_RECORD) || { echo "elaboration check of shr_topp gave no pass" >&2; exit 1; }

# Each sampler unit alone, from the shared cells, the sampler's package and its
# own file list, as synthesis reads it.
TOPP_ELAB_UNITS := frontend reader buffer lanes hist select

.PHONY: elab-topp-units
elab-topp-units: $(addprefix elab-topp-unit-,$(TOPP_ELAB_UNITS))

elab-topp-unit-%:
	@mkdir -p $(BUILD)/elab
	@rm -f $(BUILD)/elab/shr_topp_$*.json
	$(ELAB) --run-record $(BUILD)/elab/shr_topp_$*.json lint --top shr_topp_$* $(ELAB_FLAGS) \
	  $(addprefix --ours ,$(TOPP_ELAB_BOXES)) -f rtl/common/common.f rtl/topp/shr_topp_pkg.sv -f rtl/topp/$*.f
	@grep -q '"end": "pass"' $(BUILD)/elab/shr_topp_$*.json || { echo "elaboration check of shr_topp_$* gave no pass" >&2; exit 1; }
