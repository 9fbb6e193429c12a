# Formal proofs

FORMAL_SECONDS := 900

.PHONY: formal

# Run every proof of formal/*/*.sby
formal:
	python3 formal/run_proofs.py --out $(BUILD)/formal --jobs $(JOBS) --seconds $(FORMAL_SECONDS) $(PROOFS)
