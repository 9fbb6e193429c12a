# Murphi model checks

MODEL_SRC := model
MODEL_OUT := $(BUILD)/model
MODEL_NAMES := fence_quiet atomic_pipe atomic_tickets atomic_invalidate post_order post_progress post_stall \
  post_release post_disable post_walk post_chain
MODEL_TIMEOUT := 900
MODEL_REPLAY_TIMEOUT := 900
MODEL_CC := cc
MODEL_CFLAGS := -O2 -mcx16 -pthread
MODEL_RUMUR_FLAGS := --pack-state off --set-capacity 2147483648
# Threads of each verifier, all cores unless set (make model MODEL_THREADS=2)
MODEL_THREADS ?=
MODEL_RUMUR_FLAGS += $(if $(MODEL_THREADS),--threads $(MODEL_THREADS))

# The fence model ends in an idle state, and the pipeline model clocks forever
model_deadlock_fence_quiet := stuck
model_deadlock_atomic_pipe := stuttering
model_deadlock_atomic_tickets := stuttering
model_deadlock_post_order := stuck
model_deadlock_post_progress := stuck
model_deadlock_post_stall := stuck
model_deadlock_post_release := stuck
model_deadlock_post_disable := stuck
model_deadlock_post_walk := stuck
model_deadlock_post_chain := stuck
model_deadlock_atomic_invalidate := stuttering

# Each counterexample comes back when its fix is switched off
model_fixes_fence_quiet := FENCE_WAITS_FOR_RELEASED COUNTER_WAITS_FOR_TAKEN STALE_EPOCH_DROPPED \
  RELEASES_KEPT STALE_FETCH_DROPPED CONSUMER_COUNTS_TAKEN
model_fixes_atomic_pipe := GRANT_WAITS_FOR_FILLS MARK_FILLS_IN_FLIGHT MARK_WAITS_FOR_WRITES \
  MARKED_LINE_HOLDS_OPS
model_fixes_atomic_invalidate := REQUEST_WHILE_PENDING_MARKS
model_fixes_atomic_tickets := FILL_WAITS_FOR_BUCKET TICKET_SEES_FILLS DROP_RETURNS_GRANT \
  OVERFLOW_HOLDS_WRITER FILL_WAITS_ONLY_FOR_GRANTED
model_fixes_post_order := POST_FAILS_WITHOUT_SLOT WAIT_FOR_ANSWERS RELEASE_ANSWERS_POST \
  SWITCHED_FENCE_HOLDS_RELEASES DONE_COUNTS_RECORDS_AHEAD AT_ONCE_COUNTS_RECORDS_AHEAD
model_fixes_post_progress :=
model_fixes_post_stall := RELEASES_PASS_HELD_INPUT
model_fixes_post_release := AT_ONCE_OPEN_UNTIL_LEAVES
model_fixes_post_disable := REPORT_WAITS_FOR_PARKED
model_fixes_post_walk := WALK_HOLDS_RELEASES SWEEP_WAITS_FOR_ANSWERS SWEEP_WAITS_FOR_WALK \
  RELEASES_CANCELLED_AT_DECISION
model_fixes_post_chain := WALKER_KEEPS_POSTING_ORDER DUE_CHAIN_BEFORE_WALK
model_expect_FENCE_WAITS_FOR_RELEASED := post-fence write lands before a pre-fence write
model_expect_COUNTER_WAITS_FOR_TAKEN := takes effect twice
model_expect_STALE_EPOCH_DROPPED := a command is taken out of ring order
model_expect_RELEASES_KEPT := queue total matches counted operations
model_expect_STALE_FETCH_DROPPED := front end buffer holds the oldest untaken commands
model_expect_CONSUMER_COUNTS_TAKEN := CONSUMER passed a command not taken
model_expect_GRANT_WAITS_FOR_FILLS := granted write owns its host line
model_expect_FILL_WAITS_FOR_BUCKET := granted write owns its host line
model_expect_TICKET_SEES_FILLS := granted write owns its host line
model_expect_DROP_RETURNS_GRANT := bucket count equals the tickets held
model_expect_OVERFLOW_HOLDS_WRITER := bucket count within its limit
model_expect_FILL_WAITS_ONLY_FOR_GRANTED := deadlock
model_expect_POST_FAILS_WITHOUT_SLOT := deadlock
model_expect_WAIT_FOR_ANSWERS := quiet completes before an earlier operation
model_expect_RELEASE_ANSWERS_POST := quiet completes before an earlier operation
model_expect_SWITCHED_FENCE_HOLDS_RELEASES := post-fence write lands before a pre-fence write
model_expect_DONE_COUNTS_RECORDS_AHEAD := reported before the record of an operation it waited for
model_expect_AT_ONCE_COUNTS_RECORDS_AHEAD := reported before the record of an operation it waited for
model_expect_RELEASES_PASS_HELD_INPUT := deadlock
model_expect_AT_ONCE_OPEN_UNTIL_LEAVES := quiet completes before an earlier operation
model_expect_REPORT_WAITS_FOR_PARKED := outlives its disabled report
model_expect_WALK_HOLDS_RELEASES := a walk reads a slot that is not in its counter's list
model_expect_SWEEP_WAITS_FOR_ANSWERS := outlives its disabled report
model_expect_SWEEP_WAITS_FOR_WALK := a walk reads a slot that is not in its counter's list
model_expect_RELEASES_CANCELLED_AT_DECISION := a release of a disabled queue issues
model_expect_WALKER_KEEPS_POSTING_ORDER := equal thresholds released out of posting order
model_expect_DUE_CHAIN_BEFORE_WALK := a due release waits for a second walk
model_expect_MARK_FILLS_IN_FLIGHT := fetched value fits no serial order
model_expect_MARK_WAITS_FOR_WRITES := integer overflow in subtraction
model_expect_MARKED_LINE_HOLDS_OPS := invalidation outlasts the write-throughs and fills it waits for
model_expect_REQUEST_WHILE_PENDING_MARKS := fetched value fits no serial order

# The ticket run of the pipeline model: two bursts on two colliding blocks,
# which may be dropped, two atomics and one host error, without software
# stores or the progress proof, which take it past the time limit
ATOMIC_TICKETS_SETTINGS := -e 's/^  WRITES: 1;/  WRITES: 2;/' \
  -e 's/^  ERRORS: 0;/  ERRORS: 1;/' \
  -e 's/^  WRITE_LINES: 1;/  WRITE_LINES: 2;/' \
  -e 's/^  ATOMICS: 3;/  ATOMICS: 2;/' \
  -e 's/^  STORES: 1;/  STORES: 0;/' \
  -e 's/^  DROPS: false;/  DROPS: true;/' \
  -e 's/^  CHECK_PROGRESS: true;/  CHECK_PROGRESS: false;/'

# The progress run of the post model: three commands, with the proof that
# every state can still reach the end of all work, which takes the standard
# run past the time limit
POST_PROGRESS_SETTINGS := -e 's/^  COMMANDS: 4;/  COMMANDS: 3;/' \
  -e '$$a liveness "all work can finish" Quiescent();'

# The stall run of the post model: two trigger slots, one place in front of
# the counter unit and a release run that lasts until its last release is
# taken, as a run longer than the front end's release buffer does
POST_STALL_SETTINGS := -e 's/^  NODES: 2;/  NODES: 1;/' \
  -e 's/^  TRIGGER_SLOTS: 1;/  TRIGGER_SLOTS: 2;/' \
  -e 's/^  COUNTER_PATH: 2;/  COUNTER_PATH: 1;/' \
  -e 's/^  RUN_ENDS_AT_TAKE: false;/  RUN_ENDS_AT_TAKE: true;/'

# The disable run of the released list model: one disable, without the quiet
POST_DISABLE_SETTINGS := -e 's/^  QUIETS: 1;/  QUIETS: 0;/' \
  -e 's/^  DISABLES: 0;/  DISABLES: 1;/'

# The walk run of the released list model: three trigger slots, thresholds
# up to 2, three posts, two counter adds and a disable, without puts,
# fences, quiets or the progress proof
POST_WALK_SETTINGS := -e 's/^  TRIGGER_SLOTS: 2;/  TRIGGER_SLOTS: 3;/' \
  -e 's/^  MAX_THRESHOLD: 1;/  MAX_THRESHOLD: 2;/' \
  -e 's/^  POSTS: 2;/  POSTS: 3;/' \
  -e 's/^  ADDS: 1;/  ADDS: 2;/' \
  -e 's/^  PUTS: 1;/  PUTS: 0;/' \
  -e 's/^  FENCES: 1;/  FENCES: 0;/' \
  -e 's/^  QUIETS: 1;/  QUIETS: 0;/' \
  -e 's/^  DISABLES: 0;/  DISABLES: 1;/' \
  -e 's/^  CHECK_PROGRESS: true;/  CHECK_PROGRESS: false;/'

# The chain run of the released list model: one queue with four tags, four
# posts, room for two, two counter adds and thresholds up to 2, so that a
# post can wait in the walker while a later one of the same threshold
# arrives
POST_CHAIN_SETTINGS := -e 's/^  TRIGGER_SLOTS: 2;/  TRIGGER_SLOTS: 3;/' \
  -e 's/^  MAX_THRESHOLD: 1;/  MAX_THRESHOLD: 2;/' \
  -e 's/^  QUEUES: 2;/  QUEUES: 1;/' \
  -e 's/^  OPS: 3;/  OPS: 4;/' \
  -e 's/^  RING_SIZE: 4;/  RING_SIZE: 6;/' \
  -e 's/^  POST_ROOM: 1;/  POST_ROOM: 2;/' \
  -e 's/^  POSTS: 2;/  POSTS: 4;/' \
  -e 's/^  ADDS: 1;/  ADDS: 2;/' \
  -e 's/^  PUTS: 1;/  PUTS: 0;/' \
  -e 's/^  FENCES: 1;/  FENCES: 0;/' \
  -e 's/^  QUIETS: 1;/  QUIETS: 0;/'

# The invalidation run of the pipeline model: two stores, each followed by
# a write of the invalidate register, so that the second may come while the
# first is pending, and one host error, without bursts, which take it past
# the time limit
ATOMIC_INVALIDATE_SETTINGS := -e 's/^  STORES: 1;/  STORES: 2;/' \
  -e 's/^  ERRORS: 0;/  ERRORS: 1;/' \
  -e 's/^  WRITE_LINES: 1;/  WRITE_LINES: 0;/'

# Source of each model
model_source_fence_quiet := $(MODEL_SRC)/fence_quiet.m
model_source_atomic_pipe := $(MODEL_SRC)/atomic_pipe.m
model_source_atomic_tickets := $(MODEL_OUT)/atomic_tickets.m
model_source_post_order := $(MODEL_SRC)/post_order.m
model_source_post_progress := $(MODEL_OUT)/post_progress.m
model_source_post_stall := $(MODEL_OUT)/post_stall.m
model_source_atomic_invalidate := $(MODEL_OUT)/atomic_invalidate.m
model_source_post_release := $(MODEL_SRC)/post_release.m
model_source_post_disable := $(MODEL_OUT)/post_disable.m
model_source_post_walk := $(MODEL_OUT)/post_walk.m
model_source_post_chain := $(MODEL_OUT)/post_chain.m

# One check per model and fix, named <model>-<fix>
MODEL_COUNTEREXAMPLES := $(foreach m,$(MODEL_NAMES),$(addprefix $(m)-,$(model_fixes_$(m))))

.PRECIOUS: $(MODEL_OUT)/%.c $(MODEL_OUT)/%.bin $(MODEL_OUT)/%.m
.PHONY: model model-counterexamples $(MODEL_NAMES:%=model-run-%) \
  $(MODEL_COUNTEREXAMPLES:%=model-counterexample-%)

model: $(MODEL_NAMES:%=model-run-%)
	@echo "model: all models passed"

model-counterexamples: $(MODEL_COUNTEREXAMPLES:%=model-counterexample-%)
	@echo "model: every counterexample reproduced"

# Generate and compile

$(MODEL_OUT)/atomic_tickets.m: $(MODEL_SRC)/atomic_pipe.m $(MODEL_SRC)/model.mk
	@mkdir -p $(MODEL_OUT)
	sed $(ATOMIC_TICKETS_SETTINGS) $< > $@
	@grep -q "^  WRITES: 2;" $@ || { echo "model: settings of atomic_tickets not applied"; exit 1; }

$(MODEL_OUT)/atomic_tickets.c: $(MODEL_OUT)/atomic_tickets.m
	@echo "model: generating $@"
	rumur $(MODEL_RUMUR_FLAGS) --deadlock-detection $(model_deadlock_atomic_tickets) --output $@ $<

$(MODEL_OUT)/post_progress.m: $(MODEL_SRC)/post_order.m $(MODEL_SRC)/model.mk
	@mkdir -p $(MODEL_OUT)
	sed $(POST_PROGRESS_SETTINGS) $< > $@
	@grep -q "^  COMMANDS: 3;" $@ && grep -q "^liveness" $@ \
	  || { echo "model: settings of post_progress not applied"; exit 1; }

$(MODEL_OUT)/post_progress.c: $(MODEL_OUT)/post_progress.m
	@echo "model: generating $@"
	rumur $(MODEL_RUMUR_FLAGS) --deadlock-detection $(model_deadlock_post_progress) --output $@ $<

$(MODEL_OUT)/post_stall.m: $(MODEL_SRC)/post_order.m $(MODEL_SRC)/model.mk
	@mkdir -p $(MODEL_OUT)
	sed $(POST_STALL_SETTINGS) $< > $@
	@grep -q "^  RUN_ENDS_AT_TAKE: true;" $@ \
	  || { echo "model: settings of post_stall not applied"; exit 1; }

$(MODEL_OUT)/post_stall.c: $(MODEL_OUT)/post_stall.m
	@echo "model: generating $@"
	rumur $(MODEL_RUMUR_FLAGS) --deadlock-detection $(model_deadlock_post_stall) --output $@ $<

$(MODEL_OUT)/post_disable.m: $(MODEL_SRC)/post_release.m $(MODEL_SRC)/model.mk
	@mkdir -p $(MODEL_OUT)
	sed $(POST_DISABLE_SETTINGS) $< > $@
	@grep -q "^  DISABLES: 1;" $@ && grep -q "^  QUIETS: 0;" $@ \
	  || { echo "model: settings of post_disable not applied"; exit 1; }

$(MODEL_OUT)/post_disable.c: $(MODEL_OUT)/post_disable.m
	@echo "model: generating $@"
	rumur $(MODEL_RUMUR_FLAGS) --deadlock-detection $(model_deadlock_post_disable) --output $@ $<

$(MODEL_OUT)/post_walk.m: $(MODEL_SRC)/post_release.m $(MODEL_SRC)/model.mk
	@mkdir -p $(MODEL_OUT)
	sed $(POST_WALK_SETTINGS) $< > $@
	@grep -q "^  TRIGGER_SLOTS: 3;" $@ && grep -q "^  FENCES: 0;" $@ \
	  || { echo "model: settings of post_walk not applied"; exit 1; }

$(MODEL_OUT)/post_walk.c: $(MODEL_OUT)/post_walk.m
	@echo "model: generating $@"
	rumur $(MODEL_RUMUR_FLAGS) --deadlock-detection $(model_deadlock_post_walk) --output $@ $<

$(MODEL_OUT)/post_chain.m: $(MODEL_SRC)/post_release.m $(MODEL_SRC)/model.mk
	@mkdir -p $(MODEL_OUT)
	sed $(POST_CHAIN_SETTINGS) $< > $@
	@grep -q "^  POSTS: 4;" $@ && grep -q "^  QUEUES: 1;" $@ \
	  || { echo "model: settings of post_chain not applied"; exit 1; }

$(MODEL_OUT)/post_chain.c: $(MODEL_OUT)/post_chain.m
	@echo "model: generating $@"
	rumur $(MODEL_RUMUR_FLAGS) --deadlock-detection $(model_deadlock_post_chain) --output $@ $<

$(MODEL_OUT)/atomic_invalidate.m: $(MODEL_SRC)/atomic_pipe.m $(MODEL_SRC)/model.mk
	@mkdir -p $(MODEL_OUT)
	sed $(ATOMIC_INVALIDATE_SETTINGS) $< > $@
	@grep -q "^  STORES: 2;" $@ || { echo "model: settings of atomic_invalidate not applied"; exit 1; }

$(MODEL_OUT)/atomic_invalidate.c: $(MODEL_OUT)/atomic_invalidate.m
	@echo "model: generating $@"
	rumur $(MODEL_RUMUR_FLAGS) --deadlock-detection $(model_deadlock_atomic_invalidate) --output $@ $<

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
	timeout $(MODEL_TIMEOUT) $(abspath $<) > $(MODEL_OUT)/$*.log 2>&1 || status=$$?; \
	grep -E "states, .* rules fired" $(MODEL_OUT)/$*.log | sed 's/^[[:space:]]*/model: $*: /'; \
	if [ $$status -eq 124 ]; then \
	  echo "model: $* did not finish within $(MODEL_TIMEOUT) s"; exit 1; \
	fi; \
	if [ $$status -ne 0 ] || ! grep -q "No error found" $(MODEL_OUT)/$*.log; then \
	  grep -A 2 "error trace for" $(MODEL_OUT)/$*.log | sed 's/^[[:space:]]*/model: $*: /'; \
	  echo "model: $* failed"; exit 1; \
	fi
	@echo "model: $* passed"

# Replay each counterexample on one thread, so the trace is a shortest one,
# with a longer limit because one thread explores more slowly.
# $(1) model, $(2) fix
define model_counterexample
$(MODEL_OUT)/$(1)-$(2).m: $(model_source_$(1)) $(MODEL_SRC)/model.mk
	@mkdir -p $(MODEL_OUT)
	sed 's/$(2): true/$(2): false/' $$< > $$@
	@grep -q "$(2): false" $$@ || { echo "model: no switch $(2) in $$<"; exit 1; }

$(MODEL_OUT)/$(1)-$(2).c: $(MODEL_OUT)/$(1)-$(2).m
	@echo "model: generating $$@"
	rumur $(MODEL_RUMUR_FLAGS) --threads 1 --deadlock-detection $(model_deadlock_$(1)) --output $$@ $$<

model-counterexample-$(1)-$(2): $(MODEL_OUT)/$(1)-$(2).bin
	@echo "model: replaying the counterexample of $(1) with $(2) off"
	@status=0; \
	timeout $(MODEL_REPLAY_TIMEOUT) $$(abspath $$<) > $(MODEL_OUT)/$(1)-$(2).log 2>&1 || status=$$$$?; \
	if [ $$$$status -ne 1 ] || ! grep -q "$(model_expect_$(2))" $(MODEL_OUT)/$(1)-$(2).log; then \
	  echo "model: $(1) did not reproduce: $(model_expect_$(2))"; exit 1; \
	fi
	@grep -E "^Rule" $(MODEL_OUT)/$(1)-$(2).log | sed 's/^/model: $(1): /'
	@echo "model: $(1) reproduced: $(model_expect_$(2))"
endef

$(foreach m,$(MODEL_NAMES),$(foreach f,$(model_fixes_$(m)),$(eval $(call model_counterexample,$(m),$(f)))))
