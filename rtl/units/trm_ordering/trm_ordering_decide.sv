// Ordering unit decision stage

`include "trm_assert.svh"

module trm_ordering_decide
  import trm_pkg::*;
  import trm_ordering_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // operation in the decision stage
    input logic    valid_i,
    input trm_op_t op_i,
    input logic    retry_i,

    // table of its queue, and the retirement not yet in the retired copy
    input table_t                 table_i,
    input numbers_t               retired_i,
    input logic                   c1_valid_i,
    input logic   [   QueueW-1:0] c1_queue_i,
    input logic                   c1_tracked_i,
    input logic   [DestSlotW-1:0] c1_entry_i,
    input logic                   c1_select_i,

    // state of its queue
    input logic                   select_i,
    input logic                   fence_switched_i,
    input logic                   head_done_i,
    input logic                   head_event_i,
    input logic [DestEntries-1:0] fenced_i,
    input logic                   overflow_i,
    input logic [     EpochW-1:0] epoch_i,
    input logic                   open_i,
    input logic                   disabling_i,
    input logic                   swept_i,
    input logic                   kept_queue_i,

    // shared room
    input logic trigger_credit_i,
    input logic post_room_i,
    input logic ring_avail_i,
    input logic kept_avail_i,

    output decide_e decide_o,
    output park_kind_e wait_kind_o,
    output logic must_wait_o,
    output logic stale_o,
    output logic [DestEntries-1:0] sel_o,
    output logic [DestSlotW-1:0] sel_index_o,
    output logic hit_o,
    output logic [DestEntries-1:0] busy_o,
    output logic [DestEntries-1:0] free_pick_o,
    output logic any_free_o,
    output logic join_select_o,
    output logic wait_select_o,
    output count_t park_count_o,
    output table_t table_o,
    output logic c1_same_queue_o,

    // kinds
    output logic is_ring_o,
    output logic is_post_o,
    output logic is_fence_o,
    output logic is_disable_o,
    output logic is_disabled_event_o,
    output logic needs_tag_o,
    output logic is_counted_o,
    output logic to_counter_o,
    output logic cancel_o,
    output logic post_fail_o,
    output logic answer_wait_o,
    output logic head_done_here_o,
    output logic whole_after_o,
    output logic whole_switch_o,
    output logic disable_seen_o
);

  // ---------------------------------------------------------------------------
  // Counts
  // ---------------------------------------------------------------------------

  count_t [QueueCounts-1:0] total_of;
  count_t total_cur;
  count_t total_old;
  count_t [DestEntries-1:0] count;
  logic [DestEntries-1:0] match;
  logic [DestEntries-1:0] free_entry;
  logic hit_fenced;

  // Take off the retirement not yet in the copy, and leave this cycle's to the
  // parking slot, off this path
  assign c1_same_queue_o = c1_valid_i && (c1_queue_i == op_i.queue);
  for (genvar k = 0; k < QueueCounts; k++) begin : g_total
    assign total_of[k] = table_i.issued.total[k] - retired_i.total[k]
                         - count_t'(c1_same_queue_o && (c1_select_i == 1'(k)));
  end
  assign total_cur = total_of[select_i];
  assign total_old = total_of[!select_i];

  for (genvar e = 0; e < DestEntries; e++) begin : g_entry
    logic c1_here;
    assign c1_here = c1_same_queue_o && c1_tracked_i && (c1_entry_i == DestSlotW'(e));
    assign count[e] = table_i.issued.entry[e] - retired_i.entry[e] - count_t'(c1_here);
    assign busy_o[e] = (count[e] != '0);
    assign match[e] = busy_o[e] && (table_i.node[e] == op_i.cmd.dest);
    assign free_entry[e] = !busy_o[e];
  end

  assign hit_o = |match;
  assign hit_fenced = |(match & fenced_i);
  assign any_free_o = |free_entry;
  assign free_pick_o = free_entry & (~free_entry + 1'b1);

  // ---------------------------------------------------------------------------
  // Kinds
  // ---------------------------------------------------------------------------

  logic released;
  logic at_once;
  logic event_op;
  logic is_op;
  logic is_counter;
  logic is_quiet;
  logic room_wait;
  logic drain_wait;

  assign released = op_i.released;
  assign at_once = released && op_i.rel_info.at_once;
  assign event_op = (op_i.event_type == EV_COMPLETION);

  // Releases of a disabling queue, releases moved by its sweep and its posts
  // complete as cancelled
  assign cancel_o = ((op_i.status == ST_OK) && event_op && disabling_i
                     && (released || op_i.cmd.flags.triggered))
                    || (released && op_i.rel_info.cancelled);

  assign is_op = (op_i.status == ST_OK) && event_op && !cancel_o;
  assign is_ring_o = !released && event_op;
  assign is_post_o = is_op && is_ring_o && op_i.cmd.flags.triggered;
  assign is_counter = is_op && ((op_i.cmd.opcode == OP_CTR_ADD) || (op_i.cmd.opcode == OP_CTR_SET));
  assign to_counter_o = is_counter || (is_post_o && trigger_credit_i && post_room_i);
  assign post_fail_o = is_post_o && !trigger_credit_i;
  assign room_wait = is_post_o && trigger_credit_i && !post_room_i;
  assign needs_tag_o = is_op && !is_post_o && ((op_i.cmd.opcode == OP_PUT)
                                   || (op_i.cmd.opcode == OP_PUT_INLINE)
                                   || (op_i.cmd.opcode == OP_PUT_SIGNAL)
                                   || (op_i.cmd.opcode == OP_GET)
                                   || (op_i.cmd.opcode == OP_ATOMIC));
  assign is_counted_o = needs_tag_o && (op_i.cmd.opcode != OP_GET);
  assign is_fence_o = is_op && is_ring_o && (op_i.cmd.opcode == OP_FENCE);
  // A quiet cancelled by a queue disable still waits, so that its completion
  // is reported after those of the earlier operations of its queue
  assign is_quiet = is_ring_o && (op_i.cmd.opcode == OP_QUIET)
                    && ((op_i.status == ST_OK) || (op_i.status == ST_CANCELLED));
  assign is_disable_o = (op_i.event_type == EV_QUEUE_DISABLED)
                        || (op_i.event_type == EV_QUEUE_ERROR);
  assign is_disabled_event_o = (op_i.event_type == EV_QUEUE_DISABLED);

  assign stale_o = is_ring_o && (op_i.epoch != epoch_i);

  // A cancelled command or the disabled event marks its queue disabling
  assign disable_seen_o = !stale_o && (is_disabled_event_o
                                       || (is_ring_o && (op_i.status == ST_CANCELLED)));

  // A fence, quiet or queue event acts only once no post of its queue is
  // open, and the disabled event only once the queue is swept and holds no
  // parked release
  assign answer_wait_o = ((is_fence_o || is_quiet || is_disable_o) && open_i)
                         || (is_disabled_event_o && (!swept_i || kept_queue_i));

  // ---------------------------------------------------------------------------
  // Waits
  // ---------------------------------------------------------------------------

  // Whole-queue waits. One whose blocked wait already drained completes. One
  // behind an earlier wait that has not drained blocks without switching, and
  // otherwise it switches the queue's count and waits for the old one. A list
  // release behind a fence that switched waits for the old count as well,
  // but not a release at once, which its post placed ahead of that fence.
  logic whole_kind;

  // Only the command that blocked may use its drained wait: a queue event
  // never uses a quiet's or fence's, which a disable may have given back
  assign head_done_here_o = head_done_i && (head_event_i ? is_disable_o : (is_quiet || is_fence_o));
  assign whole_kind = !head_done_here_o && !answer_wait_o
                      && (is_quiet || is_disable_o || (is_fence_o && overflow_i));
  assign whole_after_o = whole_kind && (total_old != '0);
  assign whole_switch_o = whole_kind && (total_old == '0) && (total_cur != '0);
  assign drain_wait = is_counted_o && !at_once && fence_switched_i && (total_old != '0);
  assign join_select_o = at_once ? op_i.rel_info.count_select : select_i;
  assign wait_select_o = whole_switch_o ? select_i : !select_i;

  // What the operation must wait for, if anything
  always_comb begin
    must_wait_o = 1'b0;
    wait_kind_o = released && !at_once ? ParkRelease : ParkEntry;
    sel_o = '0;
    if (is_counted_o && hit_o) begin
      must_wait_o = hit_fenced;
      sel_o = match;
    end else if (is_counted_o && any_free_o) begin
      sel_o = free_pick_o;
    end
    if (drain_wait) begin
      must_wait_o = 1'b1;
      wait_kind_o = ParkDrain;
    end else if (whole_after_o || whole_switch_o) begin
      must_wait_o = 1'b1;
      wait_kind_o = is_fence_o ? ParkFence : ParkQueue;
    end
  end

  always_comb begin
    sel_index_o = '0;
    for (int unsigned e = 0; e < DestEntries; e++) begin
      if (sel_o[e]) begin
        sel_index_o = sel_index_o | DestSlotW'(e);
      end
    end
  end

  always_comb begin
    if ((wait_kind_o == ParkEntry) || (wait_kind_o == ParkRelease)) begin
      park_count_o = count[sel_index_o];
    end else if (whole_switch_o) begin
      park_count_o = total_cur;
    end else begin
      park_count_o = total_old;
    end
  end

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------

  // A release that must wait parks in a kept slot when its queue holds none,
  // and is handed back otherwise. A retried release parks again in its own
  // slot. A ring command that must wait takes a free ring slot, or else blocks
  // its queue without taking effect. A queue event never parks. A ring
  // command behind a fence that switched cannot occur, because the fence
  // stops its ring, and blocks if it does.
  logic release_parks;

  assign release_parks = retry_i || (!kept_queue_i && kept_avail_i);

  always_comb begin
    if (stale_o) begin
      decide_o = DecideDrop;
    end else if (answer_wait_o) begin
      decide_o = DecideAnswerWait;
    end else if (room_wait) begin
      decide_o = DecideRoomWait;
    end else if (to_counter_o) begin
      decide_o = DecideCounter;
    end else if (must_wait_o && released && !release_parks) begin
      decide_o = DecideHandback;
    end else if (must_wait_o && released && (wait_kind_o == ParkRelease)) begin
      decide_o = DecideParkRelease;
    end else if (must_wait_o && released && (wait_kind_o == ParkDrain)) begin
      decide_o = DecideParkDrain;
    end else if (must_wait_o && released) begin
      decide_o = DecideParkEntry;
    end else if (must_wait_o && (!ring_avail_i || is_disable_o || whole_after_o
                                 || (wait_kind_o == ParkDrain))) begin
      decide_o = DecideBlock;
    end else if (must_wait_o && (wait_kind_o == ParkEntry)) begin
      decide_o = DecideParkEntry;
    end else if (must_wait_o && (wait_kind_o == ParkFence)) begin
      decide_o = DecideParkFence;
    end else if (must_wait_o) begin
      decide_o = DecideParkQueue;
    end else if (needs_tag_o) begin
      decide_o = DecideIssue;
    end else begin
      decide_o = DecideComplete;
    end
  end

  // Count the operation in its count and its entry
  always_comb begin
    table_o = table_i;
    table_o.issued.total[join_select_o] = table_i.issued.total[join_select_o] + 1'b1;
    for (int unsigned e = 0; e < DestEntries; e++) begin
      if (sel_o[e]) begin
        table_o.issued.entry[e] = table_i.issued.entry[e] + 1'b1;
        table_o.node[e] = op_i.cmd.dest;
      end
    end
  end

  // The ring index and trigger slot only pass through
  // verilator lint_off UNUSEDSIGNAL
  logic unused_bits;
  assign unused_bits = ^{op_i.ring_index, op_i.rel_info.slot};
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `TRM_ASSERT(OneEntryPerDest_A, $onehot0(match))
  `TRM_ASSERT(TotalCoversEntries_A,
              valid_i |-> (32'(total_cur) + 32'(total_old) >= 32'(count[sel_index_o])))
  `TRM_ASSERT(ReleaseNeverDropped_A, (valid_i && released) |-> !stale_o && (decide_o != DecideBlock))
  `TRM_ASSERT(RingNeverDrains_A, (valid_i && is_ring_o && !stale_o) |-> !drain_wait)
  `TRM_ASSERT(RetryOnlyListRelease_A, (valid_i && retry_i) |-> released && !at_once)
  `TRM_ASSERT(OnceKeepsSelect_A, (valid_i && at_once && is_op) |-> (join_select_o == select_i))
  `TRM_ASSERT(AnswerWaitOnlyRing_A, (valid_i && answer_wait_o) |-> (is_ring_o || is_disable_o))

endmodule
