# Formal proofs

FORMAL_SECONDS := 900
FORMAL_COMMANDS := sby yosys yosys-abc yosys-smtbmc boolector bitwuzla yices-smt2

.PHONY: formal

# Run every proof of formal/*/*.sby
formal:
	python3 formal/run_proofs.py --out $(BUILD)/formal --jobs $(JOBS) --seconds $(FORMAL_SECONDS) --known-issues $(KNOWN_ISSUES) $(PROOFS)
