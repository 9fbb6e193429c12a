# Mutation check

.PHONY: mutants

# Run every mutant row of the joined units against its test
mutants:
	python3 dv/mutants/run.py --jobs $(JOBS) --out $(BUILD)/mutants
