// Counter list state

`include "trm_assert.svh"

module trm_counter_list
  import trm_pkg::*;
  import trm_counter_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Access in the first stage of the counter pipeline, and the counts that
    // the count stages hold for it two and three cycles later
    input  logic    s0_valid_i,
    // Count fields of the access are used by the count stages only
    // verilator lint_off UNUSEDSIGNAL
    input  access_t s0_i,
    // verilator lint_on UNUSEDSIGNAL
    input  count_t  s2_count_i,
    input  count_t  s3_count_i,

    // Counter of the decision stage, and whether the walker or the sweep
    // holds posts of that counter
    output counter_t decide_index_o,
    input  logic     walker_hold_i,
    input  logic     sweep_hold_i,

    // A post taken again: whether an update reached it while it waited, and
    // whether the count at its decision reached it, with that count
    input logic   retry_reached_i,
    input logic   retry_due_i,
    input count_t retry_count_i,

    // Links of a walked post and of a swept slot, held until their access ends
    input slot_t  walk_prev_i,
    input slot_t  walk_next_i,
    input logic   sweep_unlink_i,
    input slot_t  sweep_prev_i,
    input slot_t  sweep_next_i,
    input count_t sweep_tail_threshold_i,

    // Busy flags of every counter
    output logic [NumCounters-1:0] busy_o,

    // Actions of the access in the last stage
    output logic                       run_push_o,
    output counter_t                   run_index_o,
    output logic                       post_done_o,
    output logic                       post_retry_o,
    output place_e                     post_place_o,
    output walk_t                      walk_o,
    output link_write_t                next_write_o,
    output link_write_t                prev_write_o,
    output logic                       listed_o,
    output slot_t                      listed_slot_o,
    output append_t                    append_o,
    output logic                       answer_valid_o,
    output trm_post_answer_t           answer_o,
    output logic                       check_done_o,
    output logic                       lock_done_o,
    output logic                       lock_ok_o,
    output logic                       sweep_done_o,
    output list_t                      list_o,
    output logic                       start_o,
    output counter_t                   start_index_o,
    output logic                       update_o,
    output counter_t                   update_index_o,
    output count_t                     update_count_o,
    output logic                       raise_o,
    output counter_t                   raise_index_o,
    output count_t                     raise_count_o,

    output logic active_o
);

  // Fields of an access that the list stages keep
  typedef struct packed {
    access_e           kind;
    logic              releases;
    counter_t          index;
    count_t            value;
    slot_t             slot;
    logic              listed;
    logic [QueueW-1:0] queue;
    logic              retry;
  } stage_t;

  // Post decision inputs, compared a stage ahead
  typedef struct packed {
    logic reached;       // count >= threshold
    logic before_head;   // threshold < head threshold
    logic after_tail;    // threshold >= tail threshold
    logic head_reached;  // head threshold <= count
  } post_compare_t;

  logic s0_list;
  stage_t s0_stage;

  logic s1_valid_q;
  stage_t s1_q;
  logic s1_from_s4_q;
  logic s1_from_s5_q;
  list_t list_rdata;
  list_t s1_list;

  logic s2_valid_q;
  stage_t s2_q;
  logic s2_from_s4_q;
  list_t s2_list_q;
  list_t s2_list;
  post_compare_t s2_compare;

  logic s3_valid_q;
  stage_t s3_q;
  logic s3_from_s4_q;
  list_t s3_list_q;
  post_compare_t s3_compare_q;
  post_compare_t s4_compare;
  post_compare_t compare;
  count_t s3_post_count_q;
  list_t s3_list;
  logic s3_listed;
  logic s3_busy;
  logic s3_listed_q;
  logic s3_busy_q;
  count_t s3_head_q;
  logic s3_head_given_q;
  logic count_reaches_head;
  logic count_above_due;
  logic head_due;
  logic hold;
  logic s4_reached_q;
  count_t s4_post_count_q;
  logic retry_below_head;
  count_t s4_count_q;
  logic is_head;
  logic is_tail;

  list_t list_d;
  logic listed_d;
  logic busy_d;
  logic write_d;
  logic run_d;
  logic start_d;
  logic raise_d;
  logic post_d;
  place_e place_d;
  logic check_d;
  logic lock_d;
  logic lock_ok_d;
  logic sweep_d;
  logic answer_d;
  logic answer_at_once_d;
  logic listed_slot_d;
  link_write_t next_d;
  link_write_t prev_d;
  append_t append_d;

  logic s4_valid_q;
  // The last stage keeps the whole access
  // verilator lint_off UNUSEDSIGNAL
  stage_t s4_q;
  // verilator lint_on UNUSEDSIGNAL
  list_t s4_list_q;
  logic s4_listed_q;
  logic s4_busy_q;
  logic s4_write_q;
  logic s4_run_q;
  logic s4_start_q;
  logic s4_raise_q;
  logic s4_post_q;
  place_e s4_place_q;
  logic s4_check_q;
  logic s4_lock_q;
  logic s4_lock_ok_q;
  logic s4_sweep_q;
  logic s4_answer_q;
  logic s4_answer_at_once_q;
  logic s4_listed_slot_q;
  link_write_t s4_next_q;
  link_write_t s4_prev_q;
  append_t s4_append_q;
  slot_t s4_head_q;
  slot_t s4_tail_q;

  list_t s5_list_q;

  // Listed and busy flags of every counter, in flops so that reset clears them
  logic [NumCounters-1:0] listed_q;
  logic [NumCounters-1:0] busy_q;

  // Take accesses that read or change list state
  assign s0_list = s0_valid_i && ((s0_i.kind != ACCESS_COUNT) || s0_i.releases);

  always_comb begin
    s0_stage.kind = s0_i.kind;
    s0_stage.releases = s0_i.releases;
    s0_stage.index = s0_i.index;
    s0_stage.value = s0_i.value;
    s0_stage.slot = s0_i.slot;
    s0_stage.listed = s0_i.listed;
    s0_stage.queue = s0_i.queue;
    s0_stage.retry = s0_i.retry;
  end

  // ---------------------------------------------------------------------------
  // Read and forwarding stages
  // ---------------------------------------------------------------------------

  trm_ram_1r1w #(
      .Width($bits(list_t)),
      .Depth(NumCounters)
  ) u_lists (
      .clk_i  (clk_i),
      .we_i   (s4_valid_q && s4_write_q),
      .waddr_i(s4_q.index),
      .wdata_i(s4_list_q),
      .re_i   (s0_list),
      .raddr_i(s0_i.index),
      .rdata_o(list_rdata)
  );

  // Every stage forwards from the last stage, whose state is final, and the
  // read stage also from the state written a cycle before its read. The
  // selects are compared a cycle ahead.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q   <= 1'b0;
      s2_valid_q   <= 1'b0;
      s3_valid_q   <= 1'b0;
      s4_valid_q   <= 1'b0;
      s1_from_s4_q <= 1'b0;
      s1_from_s5_q <= 1'b0;
      s2_from_s4_q <= 1'b0;
      s3_from_s4_q <= 1'b0;
    end else begin
      s1_valid_q   <= s0_list;
      s2_valid_q   <= s1_valid_q;
      s3_valid_q   <= s2_valid_q;
      s4_valid_q   <= s3_valid_q;
      s1_from_s4_q <= s0_list && s3_valid_q && (s0_i.index == s3_q.index);
      s1_from_s5_q <= s0_list && s4_valid_q && (s0_i.index == s4_q.index);
      s2_from_s4_q <= s1_valid_q && s3_valid_q && (s1_q.index == s3_q.index);
      s3_from_s4_q <= s2_valid_q && s3_valid_q && (s2_q.index == s3_q.index);
    end
  end

  always_ff @(posedge clk_i) begin
    if (s0_list) begin
      s1_q <= s0_stage;
    end
  end

  always_comb begin
    if (s1_from_s4_q) begin
      s1_list = s4_list_q;
    end else if (s1_from_s5_q) begin
      s1_list = s5_list_q;
    end else begin
      s1_list = list_rdata;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_q <= s1_q;
      s2_list_q <= s1_list;
    end
  end

  assign s2_list = s2_from_s4_q ? s4_list_q : s2_list_q;

  // Compare a post's threshold with the count and the list ends. The access
  // now in the decision stage may still change the ends, so the decision
  // stage compares again with the state it leaves.
  always_comb begin
    s2_compare.reached = !count_less(s2_count_i, s2_q.value);
    s2_compare.before_head = count_less(s2_q.value, s2_list.head_threshold);
    s2_compare.after_tail = !count_less(s2_q.value, s2_list.tail_threshold);
    s2_compare.head_reached = !count_less(s2_count_i, s2_list.head_threshold);
  end

  // A resume or a sweep brings the new head threshold with it
  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_q <= s2_q;
      s3_list_q <= s2_list;
      s3_head_given_q <= (s2_q.kind == ACCESS_RESUME) || (s2_q.kind == ACCESS_SWEEP);
      s3_head_q <= ((s2_q.kind == ACCESS_RESUME) || (s2_q.kind == ACCESS_SWEEP)) ? s2_q.value
                                                                                 : s2_list.head_threshold;
    end
  end

  // Look up the counter's flags a stage ahead of the decision
  // The select over every counter does not fit the decision cycle. The last
  // stage's write of this cycle is forwarded here, and that of the next cycle
  // in the decision stage.
  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      if (s4_valid_q && (s4_q.index == s2_q.index)) begin
        s3_listed_q <= s4_listed_q;
        s3_busy_q   <= s4_busy_q;
      end else begin
        s3_listed_q <= listed_q[s2_q.index];
        s3_busy_q   <= busy_q[s2_q.index];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q && (s2_q.kind == ACCESS_POST)) begin
      s3_compare_q <= s2_compare;
      s3_post_count_q <= s2_count_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Decision stage
  // ---------------------------------------------------------------------------

  assign s3_list   = s3_from_s4_q ? s4_list_q : s3_list_q;
  assign s3_listed = s3_from_s4_q ? s4_listed_q : s3_listed_q;
  assign s3_busy   = s3_from_s4_q ? s4_busy_q : s3_busy_q;
  assign decide_index_o = s3_q.index;

  // Compare the new count and the candidate head with the list state, both as
  // registered and as the last stage leaves it, and pick the result after
  always_comb begin
    logic reaches_head[2];
    logic above_due[2];
    logic head_within[2];
    reaches_head[0] = !count_less(s3_count_i, s3_list_q.head_threshold);
    reaches_head[1] = !count_less(s3_count_i, s4_list_q.head_threshold);
    above_due[0] = count_less(s3_list_q.due_count, s3_count_i);
    above_due[1] = count_less(s4_list_q.due_count, s3_count_i);
    head_within[0] = !count_less(s3_list_q.due_count, s3_head_q);
    head_within[1] = !count_less(s4_list_q.due_count,
                                 s3_head_given_q ? s3_head_q : s4_list_q.head_threshold);
    count_reaches_head = reaches_head[s3_from_s4_q];
    count_above_due = above_due[s3_from_s4_q];
    head_due = head_within[s3_from_s4_q];
  end

  always_comb begin
    s4_compare.reached = s3_compare_q.reached;
    s4_compare.before_head = count_less(s3_q.value, s4_list_q.head_threshold);
    s4_compare.after_tail = !count_less(s3_q.value, s4_list_q.tail_threshold);
    s4_compare.head_reached = !count_less(s3_post_count_q, s4_list_q.head_threshold);
    compare = s3_from_s4_q ? s4_compare : s3_compare_q;

    // A post taken again is released at once if an update reached it while
    // it waited, or if it was due at its decision against the list it would
    // have met then, which is the list now less the nodes that left since.
    // Otherwise it is placed by thresholds, because a register write since its
    // decision must release nothing.
    retry_below_head = s3_from_s4_q ? count_less(retry_count_i, s4_list_q.head_threshold)
                                    : count_less(retry_count_i, s3_list_q.head_threshold);
    if (s3_q.retry) begin
      compare.reached = retry_reached_i || (retry_due_i && (!s3_listed || retry_below_head));
    end
  end

  // Keep posts of a counter in posting order behind those that the walker
  // holds, including one that the last stage hands to it now
  assign hold = !s3_q.retry && (walker_hold_i || (s4_valid_q && s4_post_q
                                                  && (s4_place_q == PLACE_DEFER)
                                                  && (s4_q.index == s3_q.index)));

  // Place a post. A counter that is walked still takes appends and prepends
  // that release nothing at once, until an update reaches it. Every other post of a busy counter waits in
  // the walker and is taken again once the counter is idle. A post that was
  // due while it waited is released at once when it is taken again, because
  // the updates that passed it did not see it.
  always_comb begin
    place_d = PLACE_DEFER;
    if (hold || sweep_hold_i || (s3_busy && !s3_list.walking)) begin
      place_d = PLACE_DEFER;
    end else if (s3_q.retry && compare.reached) begin
      place_d = PLACE_AT_ONCE;
    end else if (s3_busy) begin
      // Once an update has raised the due count, a new node could be taken
      // by a count that it never saw, so it waits for the walk
      if (s3_list.due) begin
        place_d = PLACE_DEFER;
      end else if (compare.after_tail && (!compare.reached || compare.head_reached)) begin
        place_d = PLACE_APPEND;
      end else if (compare.before_head && (!compare.reached || compare.head_reached)) begin
        place_d = PLACE_PREPEND;
      end
    end else if (compare.reached && (!s3_listed || !compare.head_reached)) begin
      place_d = PLACE_AT_ONCE;
    end else if (!s3_listed) begin
      place_d = PLACE_FIRST;
    end else if (compare.after_tail) begin
      place_d = PLACE_APPEND;
    end else if (compare.before_head) begin
      place_d = PLACE_PREPEND;
    end else begin
      place_d = PLACE_WALK;
    end
  end

  assign is_head = (s3_list.head == s3_q.slot);
  assign is_tail = (s3_list.tail == s3_q.slot);

  always_comb begin
    list_d = s3_list;
    listed_d = s3_listed;
    busy_d = s3_busy;
    write_d = 1'b0;
    run_d = 1'b0;
    start_d = 1'b0;
    raise_d = 1'b0;
    post_d = 1'b0;
    check_d = 1'b0;
    lock_d = 1'b0;
    lock_ok_d = 1'b0;
    sweep_d = 1'b0;
    answer_d = 1'b0;
    answer_at_once_d = 1'b0;
    listed_slot_d = 1'b0;
    next_d = '0;
    prev_d = '0;
    append_d = '0;
    append_d.slot = s3_q.slot;
    append_d.queue = s3_q.queue;

    unique case (s3_q.kind)
      ACCESS_POST: begin
        post_d = 1'b1;
        unique case (place_d)
          PLACE_AT_ONCE: begin
            answer_d = 1'b1;
            answer_at_once_d = 1'b1;
            append_d.enable = 1'b1;
            append_d.at_once = 1'b1;
          end
          PLACE_FIRST: begin
            write_d = 1'b1;
            listed_d = 1'b1;
            answer_d = 1'b1;
            listed_slot_d = 1'b1;
            list_d.head = s3_q.slot;
            list_d.tail = s3_q.slot;
            list_d.head_threshold = s3_q.value;
            list_d.tail_threshold = s3_q.value;
            list_d.due = 1'b0;
            list_d.walking = 1'b0;
          end
          PLACE_APPEND: begin
            write_d = 1'b1;
            answer_d = 1'b1;
            listed_slot_d = 1'b1;
            next_d = '{enable: 1'b1, address: s3_list.tail, data: s3_q.slot};
            prev_d = '{enable: 1'b1, address: s3_q.slot, data: s3_list.tail};
            list_d.tail = s3_q.slot;
            list_d.tail_threshold = s3_q.value;
          end
          PLACE_PREPEND: begin
            write_d = 1'b1;
            answer_d = 1'b1;
            listed_slot_d = 1'b1;
            next_d = '{enable: 1'b1, address: s3_q.slot, data: s3_list.head};
            prev_d = '{enable: 1'b1, address: s3_list.head, data: s3_q.slot};
            list_d.head = s3_q.slot;
            list_d.head_threshold = s3_q.value;
          end
          PLACE_WALK: begin
            // Walk from the head, with the counter's releases held until the
            // link is written
            write_d = 1'b1;
            busy_d = 1'b1;
            list_d.walking = 1'b1;
            list_d.due = 1'b0;
          end
          default: begin
          end
        endcase
      end

      ACCESS_START: begin
        start_d = 1'b1;
      end

      ACCESS_RESUME, ACCESS_CHECK, ACCESS_SWEEP: begin
        write_d = 1'b1;
        if (s3_q.kind == ACCESS_RESUME) begin
          listed_d = s3_q.listed;
          list_d.head = s3_q.slot;
          list_d.head_threshold = s3_q.value;
        end
        if (s3_q.kind == ACCESS_CHECK) begin
          // Link the walked post between the two nodes that the walk found
          check_d = 1'b1;
          answer_d = 1'b1;
          listed_slot_d = 1'b1;
          list_d.walking = 1'b0;
          next_d = '{enable: 1'b1, address: walk_prev_i, data: s3_q.slot};
          prev_d = '{enable: 1'b1, address: walk_next_i, data: s3_q.slot};
        end
        if (s3_q.kind == ACCESS_SWEEP) begin
          // Unlink a swept slot and move it to its queue's released list
          sweep_d = 1'b1;
          if (sweep_unlink_i) begin
            append_d.enable = 1'b1;
            append_d.cancelled = 1'b1;
            if (is_head && is_tail) begin
              listed_d = 1'b0;
            end else if (is_head) begin
              list_d.head = sweep_next_i;
              list_d.head_threshold = s3_q.value;
            end else if (is_tail) begin
              list_d.tail = sweep_prev_i;
              list_d.tail_threshold = sweep_tail_threshold_i;
            end else begin
              next_d = '{enable: 1'b1, address: sweep_prev_i, data: sweep_next_i};
              prev_d = '{enable: 1'b1, address: sweep_next_i, data: sweep_prev_i};
            end
          end
        end
        if (listed_d && s3_list.due && head_due) begin
          run_d = 1'b1;
        end else begin
          busy_d = 1'b0;
          list_d.due = 1'b0;
        end
      end

      ACCESS_LOCK: begin
        lock_d = 1'b1;
        if (!s3_busy) begin
          write_d = 1'b1;
          lock_ok_d = 1'b1;
          busy_d = 1'b1;
          list_d.due = 1'b0;
          list_d.walking = 1'b0;
        end
      end

      default: begin
        if (s3_q.releases && s3_busy) begin
          // Raise the due count of a busy counter whose head the count reaches
          if (count_reaches_head) begin
            write_d = 1'b1;
            raise_d = 1'b1;
            list_d.due = 1'b1;
            if (!s3_list.due || count_above_due) begin
              list_d.due_count = s3_count_i;
            end
          end
        end else if (s3_q.releases && s3_listed && count_reaches_head) begin
          // The head is due: queue the counter for a release run
          write_d = 1'b1;
          run_d = 1'b1;
          busy_d = 1'b1;
          list_d.due = 1'b1;
          list_d.due_count = s3_count_i;
        end
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Last stage: write the state and act
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      s4_q <= s3_q;
      s4_list_q <= list_d;
      s4_listed_q <= listed_d;
      s4_busy_q <= busy_d;
      s4_write_q <= write_d;
      s4_run_q <= run_d;
      s4_start_q <= start_d;
      s4_raise_q <= raise_d;
      s4_post_q <= post_d;
      s4_place_q <= place_d;
      s4_check_q <= check_d;
      s4_lock_q <= lock_d;
      s4_lock_ok_q <= lock_ok_d;
      s4_sweep_q <= sweep_d;
      s4_answer_q <= answer_d;
      s4_answer_at_once_q <= answer_at_once_d;
      s4_listed_slot_q <= listed_slot_d;
      s4_next_q <= next_d;
      s4_prev_q <= prev_d;
      s4_append_q <= append_d;
      s4_head_q <= s3_list.head;
      s4_reached_q <= compare.reached;
      s4_post_count_q <= s3_post_count_q;
      s4_count_q <= s3_count_i;
      s4_tail_q <= s3_list.tail;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      listed_q <= '0;
      busy_q   <= '0;
    end else if (s4_valid_q) begin
      listed_q[s4_q.index] <= s4_listed_q;
      busy_q[s4_q.index]   <= s4_busy_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s4_valid_q) begin
      s5_list_q <= s4_list_q;
    end
  end

  assign run_push_o = s4_valid_q && s4_run_q;
  assign run_index_o = s4_q.index;
  assign post_done_o = s4_valid_q && s4_post_q;
  assign post_retry_o = s4_q.retry;
  assign post_place_o = s4_place_q;
  assign walk_o = '{
          slot: s4_q.slot,
          index: s4_q.index,
          threshold: s4_q.value,
          head: s4_head_q,
          tail: s4_tail_q,
          queue: s4_q.queue,
          walk: (s4_place_q == PLACE_WALK),
          reached: s4_reached_q,
          count: s4_post_count_q
      };
  assign next_write_o = s4_valid_q ? s4_next_q : '0;
  assign prev_write_o = s4_valid_q ? s4_prev_q : '0;
  assign listed_o = s4_valid_q && s4_listed_slot_q;
  assign listed_slot_o = s4_q.slot;
  assign append_o = s4_valid_q ? s4_append_q : '0;
  assign answer_valid_o = s4_valid_q && s4_answer_q;
  assign answer_o = '{queue: s4_q.queue, at_once: s4_answer_at_once_q};
  assign check_done_o = s4_valid_q && s4_check_q;
  assign lock_done_o = s4_valid_q && s4_lock_q;
  assign lock_ok_o = s4_lock_ok_q;
  assign sweep_done_o = s4_valid_q && s4_sweep_q;
  assign list_o = s4_list_q;
  assign start_o = s4_valid_q && s4_start_q;
  assign start_index_o = s4_q.index;
  assign update_o = s4_valid_q && (s4_q.kind == ACCESS_COUNT) && s4_q.releases;
  assign update_index_o = s4_q.index;
  assign update_count_o = s4_count_q;
  assign raise_o = s4_valid_q && s4_raise_q;
  assign raise_index_o = s4_q.index;
  assign raise_count_o = s4_list_q.due_count;

  assign busy_o = busy_q;
  assign active_o = s1_valid_q || s2_valid_q || s3_valid_q || s4_valid_q;

  // Checks
`ifndef SYNTHESIS
  logic s3_post;
  logic s3_engine;
  assign s3_post   = s3_valid_q && (s3_q.kind == ACCESS_POST);
  assign s3_engine = s3_valid_q && (s3_q.kind inside {ACCESS_START, ACCESS_RESUME, ACCESS_CHECK,
                                                      ACCESS_SWEEP});
`endif

  `TRM_ASSERT(EngineOnBusyCounter_A, s3_engine |-> s3_busy)
  `TRM_ASSERT(CheckOnWalkedCounter_A,
              s3_valid_q && (s3_q.kind == ACCESS_CHECK) |-> s3_listed && s3_list.walking)
  `TRM_ASSERT(WalkBetweenEnds_A,
              s3_post && (place_d == PLACE_WALK) |-> !compare.before_head && !compare.after_tail)
  `TRM_ASSERT(WalkedCounterStaysListed_A, s3_valid_q && s3_list.walking && s3_busy |-> s3_listed)
  `TRM_ASSERT(StartOnDueList_A,
              s3_valid_q && (s3_q.kind == ACCESS_START) |-> s3_listed && s3_list.due && head_due)
  `TRM_ASSERT(DueOnlyWhileBusy_A, s4_valid_q && s4_write_q && s4_list_q.due |-> s4_busy_q)
  `TRM_ASSERT(OneLastStageAction_A, s4_valid_q |-> $onehot0({s4_run_q, s4_start_q, s4_raise_q,
                                                             s4_lock_q}))
  `TRM_ASSERT(RetryIsPost_A, s3_valid_q && s3_q.retry |-> s3_post)
  `TRM_ASSERT_KNOWN(ActionsKnown_A, {run_push_o, post_done_o, listed_o, answer_valid_o, start_o,
                                     raise_o, check_done_o, lock_done_o, sweep_done_o})
  `TRM_ASSERT_KNOWN(FlagsKnown_A, {s4_valid_q && s4_listed_q, s4_valid_q && s4_busy_q})
  `TRM_ASSERT_KNOWN(ValidKnown_A, s0_valid_i)

endmodule
