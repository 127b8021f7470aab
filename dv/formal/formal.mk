# Formal proofs with SymbiYosys: make formal, and make formal-bugs for the test bugs
FORMAL_BUILD ?= build/formal

.PHONY: formal formal-bugs

formal:
	@python3 dv/formal/run_formal.py --build $(FORMAL_BUILD)

formal-bugs:
	@python3 dv/formal/run_formal.py --bugs --build $(FORMAL_BUILD)
