# Formal proofs with SymbiYosys, and the deliberate test faults that show each proof can fail.

FORMAL_BUILD := $(BUILD)/formal

.PHONY: formal formal-faults

formal:
	TMPDIR=/tmp python3 dv/formal/run.py --build $(FORMAL_BUILD) --jobs 4

formal-faults:
	TMPDIR=/tmp python3 dv/formal/run.py --build $(FORMAL_BUILD) --jobs 4 --faults
