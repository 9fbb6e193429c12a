# Murphi model checks

MODEL_SRC := model
MODEL_OUT := build/model
MODEL_NAMES := fence_quiet atomic_pipe atomic_tickets
MODEL_FIXED := fence_quiet atomic_pipe
MODEL_TIMEOUT := 300
MODEL_CC := cc
MODEL_CFLAGS := -O2 -mcx16 -pthread
MODEL_RUMUR_FLAGS := --pack-state off --set-capacity 2147483648

# The fence model ends in an idle state, and the pipeline model clocks forever
model_deadlock_fence_quiet := stuck
model_deadlock_atomic_pipe := stuttering
model_deadlock_atomic_tickets := stuttering

# Each counterexample comes back when its fix is switched off
model_fix_fence_quiet := FENCE_WAITS_FOR_RELEASED
model_expect_fence_quiet := post-fence write lands before a pre-fence write
model_fix_atomic_pipe := GRANT_WAITS_FOR_FILLS
model_expect_atomic_pipe := granted write owns its host line

# The ticket run of the pipeline model: two bursts on two colliding blocks,
# which may be dropped, and two atomics, without software stores or the
# progress proof, which take it past the time limit
ATOMIC_TICKETS_SETTINGS := -e 's/^  WRITES: 1;/  WRITES: 2;/' \
  -e 's/^  WRITE_LINES: 1;/  WRITE_LINES: 2;/' \
  -e 's/^  ATOMICS: 3;/  ATOMICS: 2;/' \
  -e 's/^  STORES: 1;/  STORES: 0;/' \
  -e 's/^  DROPS: false;/  DROPS: true;/' \
  -e 's/^  CHECK_PROGRESS: true;/  CHECK_PROGRESS: false;/'
ATOMIC_TICKETS_FIXES := FILL_WAITS_FOR_BUCKET TICKET_SEES_FILLS DROP_RETURNS_GRANT \
  OVERFLOW_HOLDS_WRITER FILL_WAITS_ONLY_FOR_GRANTED
model_expect_FILL_WAITS_FOR_BUCKET := granted write owns its host line
model_expect_TICKET_SEES_FILLS := granted write owns its host line
model_expect_DROP_RETURNS_GRANT := bucket count equals the tickets held
model_expect_OVERFLOW_HOLDS_WRITER := bucket count within its limit
model_expect_FILL_WAITS_ONLY_FOR_GRANTED := deadlock

.PRECIOUS: $(MODEL_OUT)/%.c $(MODEL_OUT)/%.bin $(MODEL_OUT)/%_without_fix.m $(MODEL_OUT)/%_without_fix.c
.PHONY: model model-counterexamples $(MODEL_NAMES:%=model-run-%) $(MODEL_NAMES:%=model-counterexample-%)
.PRECIOUS: $(MODEL_OUT)/atomic_tickets_without_%.bin

model: $(MODEL_NAMES:%=model-run-%)
	@echo "model: all models passed"

model-counterexamples: $(MODEL_FIXED:%=model-counterexample-%) model-counterexample-atomic_tickets
	@echo "model: every counterexample reproduced"

# Generate and compile

$(MODEL_OUT)/%.c: $(MODEL_SRC)/%.m $(MODEL_SRC)/model.mk
	@mkdir -p $(MODEL_OUT)
	@echo "model: generating $@"
	rumur $(MODEL_RUMUR_FLAGS) --deadlock-detection $(model_deadlock_$*) --output $@ $<

$(MODEL_OUT)/%.bin: $(MODEL_OUT)/%.c
	@echo "model: compiling $@"
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $<

$(MODEL_OUT)/atomic_tickets.m: $(MODEL_SRC)/atomic_pipe.m $(MODEL_SRC)/model.mk
	@mkdir -p $(MODEL_OUT)
	sed $(ATOMIC_TICKETS_SETTINGS) $< > $@
	@grep -q "^  WRITES: 2;" $@ || { echo "model: settings of atomic_tickets not applied"; exit 1; }

$(MODEL_OUT)/atomic_tickets.c: $(MODEL_OUT)/atomic_tickets.m
	@echo "model: generating $@"
	rumur $(MODEL_RUMUR_FLAGS) --deadlock-detection stuttering --output $@ $<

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

$(MODEL_FIXED:%=model-counterexample-%): model-counterexample-%: $(MODEL_OUT)/%_without_fix.bin
	@echo "model: replaying the counterexample of $* with $(model_fix_$*) off"
	@status=0; \
	timeout $(MODEL_TIMEOUT) ./$< > $(MODEL_OUT)/$*_without_fix.log 2>&1 || status=$$?; \
	if [ $$status -ne 1 ] || ! grep -q "$(model_expect_$*)" $(MODEL_OUT)/$*_without_fix.log; then \
	  echo "model: $* did not reproduce: $(model_expect_$*)"; exit 1; \
	fi
	@grep -E "^Rule" $(MODEL_OUT)/$*_without_fix.log | sed 's/^/model: $*: /'
	@echo "model: $* reproduced: $(model_expect_$*)"

# Each fix of the ticket run, switched off in turn

$(MODEL_OUT)/atomic_tickets_without_%.m: $(MODEL_OUT)/atomic_tickets.m
	sed 's/$*: true/$*: false/' $< > $@
	@grep -q "$*: false" $@ || { echo "model: no switch $* in $<"; exit 1; }

$(MODEL_OUT)/atomic_tickets_without_%.c: $(MODEL_OUT)/atomic_tickets_without_%.m
	@echo "model: generating $@"
	rumur $(MODEL_RUMUR_FLAGS) --threads 1 --deadlock-detection stuttering --output $@ $<

model-counterexample-atomic_tickets: $(ATOMIC_TICKETS_FIXES:%=$(MODEL_OUT)/atomic_tickets_without_%.bin)
	@for fix in $(ATOMIC_TICKETS_FIXES); do \
	  case $$fix in \
	    FILL_WAITS_FOR_BUCKET) expect="$(model_expect_FILL_WAITS_FOR_BUCKET)";; \
	    TICKET_SEES_FILLS) expect="$(model_expect_TICKET_SEES_FILLS)";; \
	    DROP_RETURNS_GRANT) expect="$(model_expect_DROP_RETURNS_GRANT)";; \
	    OVERFLOW_HOLDS_WRITER) expect="$(model_expect_OVERFLOW_HOLDS_WRITER)";; \
	    FILL_WAITS_ONLY_FOR_GRANTED) expect="$(model_expect_FILL_WAITS_ONLY_FOR_GRANTED)";; \
	  esac; \
	  echo "model: replaying the counterexample of atomic_tickets with $$fix off"; \
	  status=0; \
	  timeout $(MODEL_TIMEOUT) ./$(MODEL_OUT)/atomic_tickets_without_$$fix.bin \
	    > $(MODEL_OUT)/atomic_tickets_without_$$fix.log 2>&1 || status=$$?; \
	  if [ $$status -ne 1 ] || ! grep -q "$$expect" $(MODEL_OUT)/atomic_tickets_without_$$fix.log; then \
	    echo "model: atomic_tickets did not reproduce: $$expect"; exit 1; \
	  fi; \
	  grep -E "^Rule" $(MODEL_OUT)/atomic_tickets_without_$$fix.log | sed "s/^/model: atomic_tickets: /"; \
	  echo "model: atomic_tickets with $$fix off reproduced: $$expect"; \
	done
