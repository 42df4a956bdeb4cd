# Formal proofs with SymbiYosys, and the deliberate test faults that show each proof can fail.

FORMAL_BUILD := $(BUILD)/formal

.PHONY: formal formal-faults formal-topk-deep

# abc can hang when TMPDIR is a long path, so the proofs keep their scratch files in /tmp.
# The runner's own list holds the engine's and the quantizer's proofs, so the sampler's run
# after them.
formal:
	TMPDIR=/tmp python3 dv/formal/run.py --build $(FORMAL_BUILD) --jobs 4
	TMPDIR=/tmp python3 dv/formal/run.py --build $(FORMAL_BUILD) --jobs 4 $(TOPP_PROOFS)

formal-faults:
	TMPDIR=/tmp python3 dv/formal/run.py --build $(FORMAL_BUILD) --jobs 4 --faults
	TMPDIR=/tmp python3 dv/formal/run.py --build $(FORMAL_BUILD) --jobs 4 --faults $(TOPP_PROOFS)

# The heap checks to two overlapping operations and at 16 entries run longer than the proofs'
# time limit, so they stay out of make formal.
formal-topk-deep:
	TMPDIR=/tmp python3 dv/formal/run.py --build $(FORMAL_BUILD) --jobs 2 --limit 1800 \
	  topk_heap_deep topk_heap16

# The quantizer's proofs and their faults alone
KVQ_PROOFS := kvq_buffer kvq_frontend_jobs kvq_writer_retire kvq_writer_jobs kvq_reader_table \
  kvq_reader_table_cover kvq_reader_ring kvq_quant_ring

.PHONY: formal-kvq formal-kvq-faults

formal-kvq:
	TMPDIR=/tmp python3 dv/formal/run.py --build $(FORMAL_BUILD) --jobs 4 $(KVQ_PROOFS)

formal-kvq-faults:
	TMPDIR=/tmp python3 dv/formal/run.py --build $(FORMAL_BUILD) --jobs 4 --faults $(KVQ_PROOFS)

# The sampler's proofs, longest first, and their faults alone
TOPP_PROOFS := topp_buffer topp_reader topp_buffer_cover topp_frontend_jobs topp_hist_lane

.PHONY: formal-topp formal-topp-faults

formal-topp:
	TMPDIR=/tmp python3 dv/formal/run.py --build $(FORMAL_BUILD) --jobs 4 $(TOPP_PROOFS)

formal-topp-faults:
	TMPDIR=/tmp python3 dv/formal/run.py --build $(FORMAL_BUILD) --jobs 4 --faults $(TOPP_PROOFS)
