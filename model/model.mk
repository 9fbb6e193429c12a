# Murphi model checks

MODEL_SRC := model
MODEL_OUT := build/model
MODEL_NAMES := fence_quiet atomic_pipe
MODEL_TIMEOUT := 300
MODEL_CC := cc
MODEL_CFLAGS := -O2 -mcx16 -pthread
MODEL_RUMUR_FLAGS := --pack-state off --set-capacity 2147483648

# The fence model ends in an idle state, and the pipeline model clocks forever
model_deadlock_fence_quiet := stuck
model_deadlock_atomic_pipe := stuttering

# Each counterexample comes back when its fix is switched off
model_fix_fence_quiet := FENCE_WAITS_FOR_RELEASED
model_expect_fence_quiet := post-fence write lands before a pre-fence write
model_fix_atomic_pipe := GRANT_WAITS_FOR_FILLS
model_expect_atomic_pipe := no valid line inside a granted interlock

.PRECIOUS: $(MODEL_OUT)/%.c $(MODEL_OUT)/%.bin $(MODEL_OUT)/%_without_fix.m $(MODEL_OUT)/%_without_fix.c
.PHONY: model model-counterexamples $(MODEL_NAMES:%=model-run-%) $(MODEL_NAMES:%=model-counterexample-%)

model: $(MODEL_NAMES:%=model-run-%)
	@echo "model: all models passed"

model-counterexamples: $(MODEL_NAMES:%=model-counterexample-%)
	@echo "model: every counterexample reproduced"

# Generate and compile

$(MODEL_OUT)/%.c: $(MODEL_SRC)/%.m $(MODEL_SRC)/model.mk
	@mkdir -p $(MODEL_OUT)
	@echo "model: generating $@"
	rumur $(MODEL_RUMUR_FLAGS) --deadlock-detection $(model_deadlock_$*) --output $@ $<

$(MODEL_OUT)/%.bin: $(MODEL_OUT)/%.c
	@echo "model: compiling $@"
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $<

# Run under the time limit and accept only a clean, finished run

$(MODEL_NAMES:%=model-run-%): model-run-%: $(MODEL_OUT)/%.bin
	@echo "model: checking $* (limit $(MODEL_TIMEOUT) s, log $(MODEL_OUT)/$*.log)"
	@status=0; \
	timeout $(MODEL_TIMEOUT) ./$< > $(MODEL_OUT)/$*.log 2>&1 || status=$$?; \
	grep -E "states, .* rules fired" $(MODEL_OUT)/$*.log | sed 's/^[[:space:]]*/model: $*: /'; \
	if [ $$status -eq 124 ]; then \
	  echo "model: $* did not finish within $(MODEL_TIMEOUT) s"; exit 1; \
	fi; \
	if [ $$status -ne 0 ] || ! grep -q "No error found" $(MODEL_OUT)/$*.log; then \
	  grep -A 2 "error trace for" $(MODEL_OUT)/$*.log | sed 's/^[[:space:]]*/model: $*: /'; \
	  echo "model: $* failed"; exit 1; \
	fi
	@echo "model: $* passed"

# Replay each counterexample on one thread, so the trace is a shortest one

$(MODEL_OUT)/%_without_fix.m: $(MODEL_SRC)/%.m $(MODEL_SRC)/model.mk
	@mkdir -p $(MODEL_OUT)
	sed 's/$(model_fix_$*): true/$(model_fix_$*): false/' $< > $@
	@grep -q "$(model_fix_$*): false" $@ || { echo "model: no switch $(model_fix_$*) in $<"; exit 1; }

$(MODEL_OUT)/%_without_fix.c: $(MODEL_OUT)/%_without_fix.m
	@echo "model: generating $@"
	rumur $(MODEL_RUMUR_FLAGS) --threads 1 --deadlock-detection $(model_deadlock_$*) --output $@ $<

$(MODEL_NAMES:%=model-counterexample-%): model-counterexample-%: $(MODEL_OUT)/%_without_fix.bin
	@echo "model: replaying the counterexample of $* with $(model_fix_$*) off"
	@status=0; \
	timeout $(MODEL_TIMEOUT) ./$< > $(MODEL_OUT)/$*_without_fix.log 2>&1 || status=$$?; \
	if [ $$status -ne 1 ] || ! grep -q "$(model_expect_$*)" $(MODEL_OUT)/$*_without_fix.log; then \
	  echo "model: $* did not reproduce: $(model_expect_$*)"; exit 1; \
	fi
	@grep -E "^Rule" $(MODEL_OUT)/$*_without_fix.log | sed 's/^/model: $*: /'
	@echo "model: $* reproduced: $(model_expect_$*)"
