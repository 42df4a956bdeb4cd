# Formal proofs with SymbiYosys, and the deliberate test faults that show each proof can fail.

FORMAL_BUILD := $(BUILD)/formal

.PHONY: formal formal-faults

# abc can hang when TMPDIR is a long path, so the proofs keep their scratch files in /tmp.
formal:
	TMPDIR=/tmp python3 dv/formal/run.py --build $(FORMAL_BUILD) --jobs 4

formal-faults:
	TMPDIR=/tmp python3 dv/formal/run.py --build $(FORMAL_BUILD) --jobs 4 --faults
