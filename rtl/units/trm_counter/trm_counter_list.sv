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

    // Admission of a post to a counter
    input  counter_t post_index_i,
    output logic     post_blocked_o,

    // Actions of the access in the last stage
    output logic                  run_push_o,
    output counter_t              run_index_o,
    output logic                  walk_push_o,
    output walk_t                 walk_o,
    output logic                  link_write_o,
    output slot_t                 link_addr_o,
    output link_t                 link_data_o,
    output logic                  release_o,
    output slot_t                 release_slot_o,
    output logic                  post_done_o,
    output logic     [QueueW-1:0] post_done_queue_o,
    output logic                  start_o,
    output run_t                  start_run_o,
    output logic                  raise_o,
    output counter_t              raise_index_o,
    output count_t                raise_count_o,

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
  list_t s3_list;
  logic s3_listed;
  logic s3_busy;
  logic s3_listed_q;
  logic s3_busy_q;
  count_t s3_head_q;
  logic count_reaches_head;
  logic count_above_due;
  logic head_due;

  list_t list_d;
  logic listed_d;
  logic busy_d;
  logic write_d;
  logic run_d;
  logic walk_d;
  logic release_d;
  logic post_done_d;
  logic start_d;
  logic raise_d;
  logic link_d;
  slot_t link_addr_d;
  link_t link_data_d;

  logic s4_valid_q;
  counter_t s4_index_q;
  count_t s4_value_q;
  slot_t s4_slot_q;
  logic [QueueW-1:0] s4_queue_q;
  list_t s4_list_q;
  logic s4_listed_q;
  logic s4_busy_q;
  logic s4_write_q;
  logic s4_run_q;
  logic s4_walk_q;
  logic s4_release_q;
  logic s4_post_done_q;
  logic s4_start_q;
  logic s4_raise_q;
  logic s4_link_q;
  slot_t s4_link_addr_q;
  link_t s4_link_data_q;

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
  end

  // Hold posts while the counter is busy or has an access in flight, so that
  // a post always reads settled list state and never needs forwarding
  always_comb begin
    post_blocked_o = busy_q[post_index_i];
    if (s0_list && (s0_i.index == post_index_i)) post_blocked_o = 1'b1;
    if (s1_valid_q && (s1_q.index == post_index_i)) post_blocked_o = 1'b1;
    if (s2_valid_q && (s2_q.index == post_index_i)) post_blocked_o = 1'b1;
    if (s3_valid_q && (s3_q.index == post_index_i)) post_blocked_o = 1'b1;
    if (s4_valid_q && (s4_index_q == post_index_i)) post_blocked_o = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Read and forwarding stages
  // ---------------------------------------------------------------------------

  // Read the list state with the first stage
  trm_ram_1r1w #(
      .Width($bits(list_t)),
      .Depth(NumCounters)
  ) u_lists (
      .clk_i  (clk_i),
      .we_i   (s4_valid_q && s4_write_q),
      .waddr_i(s4_index_q),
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
      s1_from_s5_q <= s0_list && s4_valid_q && (s0_i.index == s4_index_q);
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

  // Compare a post's threshold with the count and the list ends. A post never
  // follows an access to its counter closely, so the registered state is final.
  always_comb begin
    s2_compare.reached = !count_less(s2_count_i, s2_q.value);
    s2_compare.before_head = count_less(s2_q.value, s2_list_q.head_threshold);
    s2_compare.after_tail = !count_less(s2_q.value, s2_list_q.tail_threshold);
    s2_compare.head_reached = !count_less(s2_count_i, s2_list_q.head_threshold);
  end

  // Only posts and resumes change a head threshold, and neither is ever just
  // ahead of a resume or check of its counter, so the candidate head of a
  // resume or check is final here
  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_q <= s2_q;
      s3_list_q <= s2_list;
      s3_head_q <= (s2_q.kind == ACCESS_RESUME) ? s2_q.value : s2_list.head_threshold;
    end
  end

  // Look up the counter's flags a stage ahead of the decision
  // The select over every counter does not fit the decision cycle. The last
  // stage's write of this cycle is forwarded here, and that of the next cycle
  // in the decision stage.
  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      if (s4_valid_q && (s4_index_q == s2_q.index)) begin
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
    end
  end

  // ---------------------------------------------------------------------------
  // Decision stage
  // ---------------------------------------------------------------------------

  assign s3_list   = s3_from_s4_q ? s4_list_q : s3_list_q;
  assign s3_listed = s3_from_s4_q ? s4_listed_q : s3_listed_q;
  assign s3_busy   = s3_from_s4_q ? s4_busy_q : s3_busy_q;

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
    head_within[1] = !count_less(s4_list_q.due_count, s3_head_q);
    count_reaches_head = reaches_head[s3_from_s4_q];
    count_above_due = above_due[s3_from_s4_q];
    head_due = head_within[s3_from_s4_q];
  end

  always_comb begin
    list_d = s3_list;
    listed_d = s3_listed;
    busy_d = s3_busy;
    write_d = 1'b0;
    run_d = 1'b0;
    walk_d = 1'b0;
    release_d = 1'b0;
    post_done_d = 1'b0;
    start_d = 1'b0;
    raise_d = 1'b0;
    link_d = 1'b0;
    link_addr_d = s3_q.slot;
    link_data_d = '{next: s3_list.head, threshold: s3_list.head_threshold};

    unique case (s3_q.kind)
      ACCESS_POST: begin
        // The counter is idle, and its due flag may be left from before a reset
        list_d.due = 1'b0;
        if (s3_compare_q.reached && (!s3_listed || !s3_compare_q.head_reached)) begin
          // Release at once: nothing listed is due. The post is reported only
          // when the front end takes the release, so that a fence behind it
          // cannot pass it on the way.
          release_d = 1'b1;
        end else if (!s3_listed) begin
          // Start the list
          write_d = 1'b1;
          listed_d = 1'b1;
          post_done_d = 1'b1;
          list_d.head = s3_q.slot;
          list_d.tail = s3_q.slot;
          list_d.head_threshold = s3_q.value;
          list_d.tail_threshold = s3_q.value;
        end else if (s3_compare_q.after_tail) begin
          // Append behind the tail
          write_d = 1'b1;
          post_done_d = 1'b1;
          link_d = 1'b1;
          link_addr_d = s3_list.tail;
          link_data_d = '{next: s3_q.slot, threshold: s3_q.value};
          list_d.tail = s3_q.slot;
          list_d.tail_threshold = s3_q.value;
        end else if (s3_compare_q.before_head) begin
          // Prepend ahead of the head
          write_d = 1'b1;
          post_done_d = 1'b1;
          link_d = 1'b1;
          list_d.head = s3_q.slot;
          list_d.head_threshold = s3_q.value;
        end else begin
          // Walk from the head, with the counter busy until the link is in
          write_d = 1'b1;
          walk_d  = 1'b1;
          busy_d  = 1'b1;
        end
      end

      ACCESS_START: begin
        start_d = 1'b1;
      end

      ACCESS_RESUME, ACCESS_CHECK: begin
        write_d = 1'b1;
        if (s3_q.kind == ACCESS_RESUME) begin
          listed_d = s3_q.listed;
          list_d.head = s3_q.slot;
          list_d.head_threshold = s3_q.value;
        end
        if (listed_d && s3_list.due && head_due) begin
          run_d = 1'b1;
        end else begin
          busy_d = 1'b0;
          list_d.due = 1'b0;
        end
      end

      default: begin
        if (s3_q.releases && s3_busy) begin
          // Raise the due count of a busy counter
          write_d = 1'b1;
          raise_d = 1'b1;
          list_d.due = 1'b1;
          if (!s3_list.due || count_above_due) begin
            list_d.due_count = s3_count_i;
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
      s4_index_q <= s3_q.index;
      s4_value_q <= s3_q.value;
      s4_slot_q <= s3_q.slot;
      s4_queue_q <= s3_q.queue;
      s4_list_q <= list_d;
      s4_listed_q <= listed_d;
      s4_busy_q <= busy_d;
      s4_write_q <= write_d;
      s4_run_q <= run_d;
      s4_walk_q <= walk_d;
      s4_release_q <= release_d;
      s4_post_done_q <= post_done_d;
      s4_start_q <= start_d;
      s4_raise_q <= raise_d;
      s4_link_q <= link_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_q && link_d) begin
      s4_link_addr_q <= link_addr_d;
      s4_link_data_q <= link_data_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      listed_q <= '0;
      busy_q   <= '0;
    end else if (s4_valid_q) begin
      listed_q[s4_index_q] <= s4_listed_q;
      busy_q[s4_index_q]   <= s4_busy_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s4_valid_q) begin
      s5_list_q <= s4_list_q;
    end
  end

  assign run_push_o = s4_valid_q && s4_run_q;
  assign run_index_o = s4_index_q;
  assign walk_push_o = s4_valid_q && s4_walk_q;
  assign walk_o = '{
          slot: s4_slot_q,
          index: s4_index_q,
          threshold: s4_value_q,
          head: s4_list_q.head,
          queue: s4_queue_q
      };
  assign link_write_o = s4_valid_q && s4_link_q;
  assign link_addr_o = s4_link_addr_q;
  assign link_data_o = s4_link_data_q;
  assign release_o = s4_valid_q && s4_release_q;
  assign release_slot_o = s4_slot_q;
  assign post_done_o = s4_valid_q && s4_post_done_q;
  assign post_done_queue_o = s4_queue_q;
  assign start_o = s4_valid_q && s4_start_q;
  assign start_run_o = '{
          index: s4_index_q,
          head: s4_list_q.head,
          tail: s4_list_q.tail,
          due_count: s4_list_q.due_count
      };
  assign raise_o = s4_valid_q && s4_raise_q;
  assign raise_index_o = s4_index_q;
  assign raise_count_o = s4_list_q.due_count;

  assign active_o = s1_valid_q || s2_valid_q || s3_valid_q || s4_valid_q;

  // Checks
`ifndef SYNTHESIS
  logic s3_post;
  logic s3_engine;
  assign s3_post   = s3_valid_q && (s3_q.kind == ACCESS_POST);
  assign s3_engine = s3_valid_q && (s3_q.kind inside {ACCESS_START, ACCESS_RESUME, ACCESS_CHECK});
`endif

  `TRM_ASSERT(PostReadsSettledState_A, s2_valid_q && (s2_q.kind == ACCESS_POST) |-> !s2_from_s4_q)
  `TRM_ASSERT(PostDecidesOnSettledState_A, s3_post |-> !s3_from_s4_q)
  `TRM_ASSERT(PostOnIdleCounter_A, s3_post |-> !s3_busy)
  `TRM_ASSERT(EngineOnBusyCounter_A, s3_engine |-> s3_busy)
  `TRM_ASSERT(StartOnDueList_A,
              s3_valid_q && (s3_q.kind == ACCESS_START) |-> s3_listed && s3_list.due && head_due)
  `TRM_ASSERT(ReleaseAnsweredLater_A, release_o |-> !post_done_o)
  `TRM_ASSERT(DueOnlyWhileBusy_A, s4_valid_q && s4_write_q && s4_list_q.due |-> s4_busy_q)
  `TRM_ASSERT(OneLastStageAction_A, s4_valid_q |-> $onehot0({s4_run_q, s4_walk_q, s4_release_q,
                                                             s4_start_q, s4_raise_q}))
  `TRM_ASSERT_KNOWN(ActionsKnown_A, {run_push_o, walk_push_o, link_write_o, release_o, post_done_o,
                                     start_o, raise_o})
  `TRM_ASSERT_KNOWN(FlagsKnown_A, {s4_valid_q && s4_listed_q, s4_valid_q && s4_busy_q})
  `TRM_ASSERT_KNOWN(ValidKnown_A, s0_valid_i)

endmodule
