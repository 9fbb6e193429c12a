// Counter walker

`include "trm_assert.svh"

module trm_counter_walker
  import trm_pkg::*;
  import trm_counter_pkg::*;
#(
    parameter int unsigned Slots = NumTriggered
) (
    input logic clk_i,
    input logic rst_ni,

    // Posts that leave the last stage of the pipeline
    input logic   post_done_i,
    input logic   post_retry_i,
    input place_e post_place_i,
    input walk_t  post_i,
    input logic   check_done_i,

    // Success updates, which mark the held posts that they reach
    input logic     update_i,
    input counter_t update_index_i,
    input count_t   update_count_i,

    // Posts of the counter in the decision stage wait behind held ones
    input  counter_t decide_index_i,
    output logic     hold_o,
    output logic     retry_reached_o,
    output logic     retry_due_o,
    output count_t   retry_count_o,

    // Counter flags and the counter that the sweep holds
    input logic [NumCounters-1:0] busy_i,
    input logic                   sweep_hold_valid_i,
    input counter_t               sweep_hold_index_i,

    // Links of the slots
    input  slot_t       [Slots-1:0] next_i,
    output link_write_t             next_write_o,
    output link_write_t             prev_write_o,
    output slot_t                   link_prev_o,
    output slot_t                   link_next_o,

    // Slot word reads, granted in at least every other cycle
    output logic       word_request_o,
    output slot_t      word_address_o,
    input  logic       word_grant_i,
    // A walk reads thresholds only
    // verilator lint_off UNUSEDSIGNAL
    input  slot_word_t word_rdata_i,
    // verilator lint_on UNUSEDSIGNAL

    // Accesses for the counter pipeline
    output logic    access_valid_o,
    input  logic    access_ready_i,
    output access_t access_o,

    output logic active_o
);

  localparam int unsigned Entries = PostCredits;
  localparam int unsigned StepW = $clog2(Slots + 2);

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_STEP,
    WALK_LINK,
    WALK_CHECK,
    WALK_WAIT
  } walk_state_e;

  // A post that waits to be taken again, or to be walked
  typedef struct packed {
    logic              walk;
    slot_t             slot;
    counter_t          index;
    count_t            threshold;
    logic [QueueW-1:0] queue;
    slot_t             head;
    slot_t             tail;
  } entry_t;

  logic [Entries-1:0] valid_q;
  logic [Entries-1:0] reached_q;
  logic [Entries-1:0] due_q;
  count_t [Entries-1:0] count_q;
  logic [Entries-1:0] update_reaches;
  logic [Entries-1:0] busy_entry_q;  // taken again or walked now
  entry_t [Entries-1:0] entry_q;
  logic [Entries-1:0][Entries-1:0] older_q;
  logic [Entries-1:0][Entries-1:0] same_counter;
  logic [Entries-1:0] first_of_counter;
  logic [Entries-1:0] walk_clash;
  logic allocate;
  logic [EntryW-1:0] free_entry;
  logic free_found;

  // Retries
  logic retry_active_q;
  logic [EntryW-1:0] retry_entry_q;
  logic [Entries-1:0] retry_candidate;
  // The grant index is used
  // verilator lint_off UNUSEDSIGNAL
  logic [Entries-1:0] retry_grant;
  // verilator lint_on UNUSEDSIGNAL
  logic [EntryW-1:0] retry_index;
  logic retry_any;
  logic retry_request;
  logic retry_take;

  // Walk
  walk_state_e state_q;
  logic [EntryW-1:0] walk_entry_q;
  logic [EntryW-1:0] walk_pick;
  logic walk_found;
  logic walk_start;
  slot_t issue_node_q;
  logic issue_done_q;
  logic read_valid_q;
  slot_t read_node_q;
  logic compare_valid_q;
  slot_t compare_node_q;
  count_t compare_threshold_q;
  slot_t prev_node_q;
  slot_t next_node_q;
  logic stop;
  logic [StepW-1:0] steps_q;
  logic check_request;

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int unsigned i = 0; i < Entries; i++) begin
      for (int unsigned j = 0; j < Entries; j++) begin
        same_counter[i][j] = valid_q[i] && valid_q[j] && (entry_q[i].index == entry_q[j].index);
      end
    end
    for (int unsigned i = 0; i < Entries; i++) begin
      walk_clash[i] = 1'b0;
      for (int unsigned j = 0; j < Entries; j++) begin
        if ((i != j) && same_counter[i][j] && entry_q[i].walk && entry_q[j].walk) walk_clash[i] = 1'b1;
      end
    end
    for (int unsigned i = 0; i < Entries; i++) begin
      first_of_counter[i] = 1'b1;
      for (int unsigned j = 0; j < Entries; j++) begin
        if (same_counter[j][i] && older_q[j][i]) first_of_counter[i] = 1'b0;
      end
    end
  end

  assign allocate = post_done_i && !post_retry_i
                    && ((post_place_i == PLACE_DEFER) || (post_place_i == PLACE_WALK));

  always_comb begin
    free_entry = '0;
    free_found = 1'b0;
    for (int unsigned i = 0; i < Entries; i++) begin
      if (!valid_q[i] && !free_found) begin
        free_entry = EntryW'(i);
        free_found = 1'b1;
      end
    end
  end

  // Mark held posts that an update reaches, so that they are released at
  // once when taken again
  always_comb begin
    for (int unsigned i = 0; i < Entries; i++) begin
      update_reaches[i] = update_i && valid_q[i] && !entry_q[i].walk
                          && (entry_q[i].index == update_index_i)
                          && !count_less(update_count_i, entry_q[i].threshold);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reached_q <= '0;
    end else begin
      reached_q <= reached_q | update_reaches;
      if (allocate) reached_q[free_entry] <= 1'b0;
    end
  end

  // Keep the count at a post's first decision, against which it is placed
  // when taken again
  always_ff @(posedge clk_i) begin
    if (allocate) begin
      due_q[free_entry] <= post_i.reached;
      count_q[free_entry] <= post_i.count;
    end
  end

  // Give the decision of a post taken again the updates ahead of it,
  // including one in the last stage now
  assign retry_reached_o = reached_q[retry_entry_q] || update_reaches[retry_entry_q];
  assign retry_due_o = due_q[retry_entry_q];
  assign retry_count_o = count_q[retry_entry_q];

  // Hold posts of a counter with deferred posts, one taken again included
  always_comb begin
    hold_o = 1'b0;
    for (int unsigned i = 0; i < Entries; i++) begin
      if (valid_q[i] && !entry_q[i].walk && (entry_q[i].index == decide_index_i)) hold_o = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      busy_entry_q <= '0;
      older_q <= '0;
    end else begin
      if (allocate) begin
        valid_q[free_entry] <= 1'b1;
        busy_entry_q[free_entry] <= 1'b0;
        for (int unsigned j = 0; j < Entries; j++) begin
          older_q[j][free_entry] <= valid_q[j];
          older_q[free_entry][j] <= 1'b0;
        end
      end
      if (retry_take) begin
        busy_entry_q[retry_index] <= 1'b1;
      end
      if (post_done_i && post_retry_i) begin
        busy_entry_q[retry_entry_q] <= 1'b0;
        if ((post_place_i != PLACE_DEFER) && (post_place_i != PLACE_WALK)) begin
          valid_q[retry_entry_q] <= 1'b0;
        end
      end
      if (walk_start) begin
        busy_entry_q[walk_pick] <= 1'b1;
      end
      if (check_done_i) begin
        valid_q[walk_entry_q] <= 1'b0;
        busy_entry_q[walk_entry_q] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (allocate) begin
      entry_q[free_entry] <= '{
          walk: post_i.walk,
          slot: post_i.slot,
          index: post_i.index,
          threshold: post_i.threshold,
          queue: post_i.queue,
          head: post_i.head,
          tail: post_i.tail
      };
    end
    if (post_done_i && post_retry_i && (post_place_i == PLACE_WALK)) begin
      entry_q[retry_entry_q].walk <= 1'b1;
      entry_q[retry_entry_q].head <= post_i.head;
      entry_q[retry_entry_q].tail <= post_i.tail;
    end
  end

  // ---------------------------------------------------------------------------
  // Take deferred posts again
  // ---------------------------------------------------------------------------

  // Take again the oldest deferred post of an idle counter, one at a time, so
  // that posts of one counter keep their order
  always_comb begin
    for (int unsigned i = 0; i < Entries; i++) begin
      retry_candidate[i] = valid_q[i] && !entry_q[i].walk && !busy_entry_q[i] && first_of_counter[i]
                           && !retry_active_q;
    end
  end

  trm_rr_arb #(
      .N(Entries)
  ) u_retry_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (retry_candidate),
      .advance_i  (retry_any),
      .gnt_o      (retry_grant),
      .gnt_idx_o  (retry_index),
      .gnt_valid_o(retry_any)
  );

  assign retry_request = retry_any && !busy_i[entry_q[retry_index].index]
                         && !(sweep_hold_valid_i && (sweep_hold_index_i == entry_q[retry_index].index));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_active_q <= 1'b0;
      retry_entry_q  <= '0;
    end else if (retry_take) begin
      retry_active_q <= 1'b1;
      retry_entry_q  <= retry_index;
    end else if (post_done_i && post_retry_i) begin
      retry_active_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Walk
  // ---------------------------------------------------------------------------

  always_comb begin
    walk_pick  = '0;
    walk_found = 1'b0;
    for (int unsigned i = 0; i < Entries; i++) begin
      if (valid_q[i] && entry_q[i].walk && !busy_entry_q[i] && !walk_found) begin
        walk_pick  = EntryW'(i);
        walk_found = 1'b1;
      end
    end
  end

  assign walk_start = (state_q == WALK_IDLE) && walk_found;

  // Read the threshold of each next node while the ones before it are
  // compared, so that a node takes one read. The walk passes every node at or
  // below the post's threshold, so equal thresholds stay in posting order, and
  // it stops before the tail, whose threshold is above the post's.
  assign word_request_o = (state_q == WALK_STEP) && !issue_done_q;
  assign word_address_o = issue_node_q;
  assign stop = compare_valid_q && count_less(entry_q[walk_entry_q].threshold, compare_threshold_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WALK_IDLE;
      walk_entry_q <= '0;
      read_valid_q <= 1'b0;
      compare_valid_q <= 1'b0;
    end else begin
      read_valid_q <= (state_q == WALK_STEP) && word_grant_i && !stop;
      compare_valid_q <= (state_q == WALK_STEP) && read_valid_q && !stop;
      unique case (state_q)
        WALK_IDLE: begin
          if (walk_start) begin
            state_q <= WALK_STEP;
            walk_entry_q <= walk_pick;
          end
        end
        WALK_STEP: begin
          if (stop) state_q <= WALK_LINK;
        end
        WALK_LINK: begin
          state_q <= WALK_CHECK;
        end
        WALK_CHECK: begin
          if (access_ready_i) state_q <= WALK_WAIT;
        end
        default: begin
          if (check_done_i) state_q <= WALK_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_start) begin
      issue_node_q <= next_i[entry_q[walk_pick].head];
      issue_done_q <= 1'b0;
      prev_node_q  <= entry_q[walk_pick].head;
      steps_q      <= '0;
    end else begin
      // Read no further than the tail that the walk started with, because a
      // walk always stops at or before it
      if ((state_q == WALK_STEP) && word_grant_i) begin
        issue_node_q <= next_i[issue_node_q];
        issue_done_q <= (issue_node_q == entry_q[walk_entry_q].tail);
      end
      if ((state_q == WALK_STEP) && compare_valid_q && !stop) begin
        prev_node_q <= compare_node_q;
        steps_q <= steps_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == WALK_STEP) && word_grant_i) begin
      read_node_q <= issue_node_q;
    end
    if (read_valid_q) begin
      compare_node_q <= read_node_q;
      compare_threshold_q <= word_rdata_i.threshold;
    end
    if (stop) begin
      next_node_q <= compare_node_q;
    end
  end

  // Link the post's own slot first. The links into it are written by the
  // check access, which also answers the post.
  assign next_write_o = '{
          enable: (state_q == WALK_LINK),
          address: entry_q[walk_entry_q].slot,
          data: next_node_q
      };
  assign prev_write_o = '{
          enable: (state_q == WALK_LINK),
          address: entry_q[walk_entry_q].slot,
          data: prev_node_q
      };
  assign link_prev_o = prev_node_q;
  assign link_next_o = next_node_q;

  // ---------------------------------------------------------------------------
  // Accesses for the pipeline
  // ---------------------------------------------------------------------------

  // Check accesses go first, because they end a walk that holds releases
  assign check_request = (state_q == WALK_CHECK);
  assign access_valid_o = check_request || retry_request;
  assign retry_take = retry_request && !check_request && access_ready_i;

  always_comb begin
    access_o = '0;
    access_o.field = FIELD_SUCCESS;
    if (check_request) begin
      access_o.kind  = ACCESS_CHECK;
      access_o.index = entry_q[walk_entry_q].index;
      access_o.slot  = entry_q[walk_entry_q].slot;
      access_o.queue = entry_q[walk_entry_q].queue;
    end else begin
      access_o.kind  = ACCESS_POST;
      access_o.index = entry_q[retry_index].index;
      access_o.value = entry_q[retry_index].threshold;
      access_o.slot  = entry_q[retry_index].slot;
      access_o.queue = entry_q[retry_index].queue;
      access_o.retry = 1'b1;
    end
  end

  assign active_o = (valid_q != '0) || (state_q != WALK_IDLE);

  // Checks
  `TRM_ASSERT(EntryFree_A, allocate |-> free_found)
  `TRM_ASSERT(RetryOnlyOnce_A, post_done_i && post_retry_i |-> retry_active_q)
  `TRM_ASSERT(RetryEntryValid_A, retry_active_q |-> valid_q[retry_entry_q] && busy_entry_q[retry_entry_q])
  `TRM_ASSERT(WalkEntryValid_A, (state_q != WALK_IDLE) |-> valid_q[walk_entry_q] && entry_q[walk_entry_q].walk)
  `TRM_ASSERT(CheckOnlyWaiting_A, check_done_i |-> (state_q == WALK_WAIT))
  `TRM_ASSERT(WalkWithinList_A, (state_q == WALK_STEP) |-> (32'(steps_q) < Slots))
  `TRM_ASSERT(OneWalkPerCounter_A, walk_clash == '0)
  `TRM_ASSERT_KNOWN(AccessValidKnown_A, access_valid_o)
  `TRM_ASSERT_KNOWN(WordRequestKnown_A, word_request_o)

endmodule
