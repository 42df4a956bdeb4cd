# Formal proofs with SymbiYosys, and the deliberate test faults that show each proof can fail.

FORMAL_BUILD := $(BUILD)/formal

.PHONY: formal formal-faults formal-topk-deep

# abc can hang when TMPDIR is a long path, so the proofs keep their scratch files in /tmp.
formal:
	TMPDIR=/tmp python3 dv/formal/run.py --build $(FORMAL_BUILD) --jobs 4

formal-faults:
	TMPDIR=/tmp python3 dv/formal/run.py --build $(FORMAL_BUILD) --jobs 4 --faults

# The heap check to two overlapping operations runs longer than the proofs' time limit, so it
# stays out of make formal.
formal-topk-deep:
	TMPDIR=/tmp python3 dv/formal/run.py --build $(FORMAL_BUILD) --jobs 1 --limit 1800 topk_heap_deep
