// Ordering unit decision stage

`include "trm_assert.svh"

module trm_ordering_decide
  import trm_pkg::*;
  import trm_ordering_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clk_en_i,

    // ring commands, releases and list releases whose wait ended
    input  logic                op_valid_i,
    output logic                op_ready_o,
    input  trm_op_t             op_i,
    input  logic                rel_valid_i,
    output logic                rel_ready_o,
    input  trm_op_t             rel_i,
    input  logic                retry_valid_i,
    output logic                retry_take_o,
    input  trm_op_t             retry_op_i,
    input  logic    [SlotW-1:0] retry_slot_i,

    // table of the queue read for the next operation, and the retirement not
    // yet in the retired copy
    output logic                     table_re_o,
    output logic     [   QueueW-1:0] table_raddr_o,
    input  table_t                   table_i,
    input  numbers_t                 retired_i,
    input  logic                     c1_valid_i,
    input  logic     [   QueueW-1:0] c1_queue_i,
    input  logic                     c1_tracked_i,
    input  logic     [DestSlotW-1:0] c1_entry_i,
    input  logic                     c1_select_i,

    // state of the operation's queue
    input logic                   select_i,
    input logic                   fence_switched_i,
    input logic                   head_done_i,
    input logic                   head_event_i,
    input logic [DestEntries-1:0] fenced_i,
    input logic                   overflow_i,
    input logic                   open_i,
    input logic                   kept_queue_i,
    input logic [  NumQueues-1:0] disabling_i,
    input logic [  NumQueues-1:0] swept_i,

    // shared room and outlets
    input logic                     trigger_credit_i,
    input logic                     post_room_i,
    input logic                     ring_avail_i,
    input logic     [    SlotW-1:0] ring_slot_i,
    input logic                     kept_avail_i,
    input logic     [    SlotW-1:0] kept_slot_i,
    input logic                     tag_avail_i,
    input trm_tag_t                 tag_i,
    input logic                     issue_ready_i,
    input logic                     cpl_ready_i,
    input logic                     ctr_ready_i,
    input logic     [CtrCountW-1:0] ctr_adds_i,

    // the operation and what became of it
    output logic                     valid_o,
    output trm_op_t                  op_o,
    output trm_op_t                  own_op_o,
    output logic                     retry_o,
    output logic         [SlotW-1:0] slot_o,
    output logic                     go_o,
    output logic                     issue_o,
    output logic                     complete_o,
    output logic                     counter_o,
    output logic                     block_o,
    output logic                     handback_o,
    output logic                     answer_block_o,
    output logic                     room_block_o,
    output logic                     event_block_o,
    output logic                     post_send_o,
    output logic                     once_leave_o,
    output logic                     counts_op_o,
    output logic                     count_new_o,
    output logic                     park_o,
    output park_kind_e               park_kind_o,
    output logic         [SlotW-1:0] park_slot_o,
    output logic                     count_switch_o,
    output logic                     fence_applied_o,
    output logic                     head_clear_o,
    output logic                     head_decided_o,
    output logic                     disable_mark_o,
    output logic                     event_taken_o,
    output logic                     is_fence_o,
    output logic                     is_disable_o,
    output trm_ctr_cmd_t             ctr_o,
    output trm_issue_t               issue_data_o,
    output logic                     ring_live_o,

    // what it waits for and which entry it takes
    output park_kind_e                   wait_kind_o,
    output logic                         whole_switch_o,
    output logic       [DestEntries-1:0] sel_o,
    output logic       [  DestSlotW-1:0] sel_index_o,
    output logic       [DestEntries-1:0] busy_o,
    output logic       [DestEntries-1:0] free_pick_o,
    output logic                         any_free_o,
    output logic                         join_select_o,
    output logic                         wait_select_o,
    output count_t                       park_count_o,
    output table_t                       table_o,

    // what the front end and the counter unit are told
    output logic             report_valid_o,
    output trm_ord_report_t  report_o,
    output logic             slot_return_valid_o,
    output trm_slot_return_t slot_return_o,
    output logic             idle_o
);

  logic b_valid_q;
  logic b_retry_q;
  logic [SlotW-1:0] b_slot_q;
  trm_op_t b_op_q;
  logic b_go;
  decide_e decide;
  logic must_wait;
  logic stale;
  logic hit;
  logic c1_same_queue;
  logic is_ring;
  logic is_post;
  logic is_fence;
  logic is_disable;
  logic is_disabled_event;
  logic needs_tag;
  logic is_counted;
  logic to_counter;
  logic cancel;
  logic post_fail;
  logic answer_wait;
  logic head_done_here;
  logic whole_after;
  logic whole_switch;
  logic disable_seen;
  park_kind_e wait_kind;
  logic [DestEntries-1:0] sel;
  logic [DestSlotW-1:0] sel_index;
  logic [DestEntries-1:0] busy;
  logic [DestEntries-1:0] free_pick;
  logic any_free;
  logic join_select;
  logic wait_select;
  count_t park_count;

  // ---------------------------------------------------------------------------
  // Input
  // ---------------------------------------------------------------------------

  // A list release whose wait ended goes first, then a release, then a ring
  // command. A release never waits here: one that must wait and cannot park
  // is handed back. An add or set enters only with room on ctr_cmd for it and
  // for an add or set still in this stage, so it never waits here. A post
  // enters without that check, because every post with post room has a place.
  logic release_in;
  logic new_go;
  logic a_add_set;
  logic b_holds_add;
  logic ctr_space;
  logic advance;
  logic take_retry;
  logic take_release;
  logic take_new;
  logic a_valid;
  trm_op_t a_op;
  logic a_in_ready;

  trm_skid #(
      .Width($bits(trm_op_t))
  ) u_op_in (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (op_valid_i && clk_en_i),
      .in_ready_o (a_in_ready),
      .in_data_i  (op_i),
      .out_valid_o(a_valid),
      .out_ready_i(take_new),
      .out_data_o (a_op)
  );

  assign op_ready_o = a_in_ready && clk_en_i;

  assign a_add_set = (a_op.status == ST_OK) && (a_op.event_type == EV_COMPLETION)
                     && !a_op.released && !a_op.cmd.flags.triggered
                     && ((a_op.cmd.opcode == OP_CTR_ADD) || (a_op.cmd.opcode == OP_CTR_SET));
  assign release_in = rel_valid_i && clk_en_i;
  assign b_holds_add = b_valid_q && (b_op_q.status == ST_OK)
                       && (b_op_q.event_type == EV_COMPLETION) && !b_op_q.released
                       && !b_op_q.cmd.flags.triggered
                       && ((b_op_q.cmd.opcode == OP_CTR_ADD) || (b_op_q.cmd.opcode == OP_CTR_SET));
  assign ctr_space = (32'(ctr_adds_i) + 32'(b_holds_add)) < AddDepth;
  assign new_go = a_valid && (!a_add_set || ctr_space);
  assign advance = (!b_valid_q || b_go) && (retry_valid_i || release_in || new_go);
  assign take_retry = advance && retry_valid_i;
  assign take_release = advance && !retry_valid_i && release_in;
  assign take_new = advance && !retry_valid_i && !release_in;
  assign rel_ready_o = take_release;
  assign retry_take_o = take_retry;

  // Read again while the stage waits, so retirements are never missed
  assign table_re_o = advance || (b_valid_q && !b_go);
  always_comb begin
    if (take_retry) begin
      table_raddr_o = retry_op_i.queue;
    end else if (take_release) begin
      table_raddr_o = rel_i.queue;
    end else if (take_new) begin
      table_raddr_o = a_op.queue;
    end else begin
      table_raddr_o = b_op_q.queue;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_retry_q <= 1'b0;
    end else if (advance || b_go) begin
      b_valid_q <= advance;
      b_retry_q <= take_retry;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      if (take_retry) begin
        b_op_q <= retry_op_i;
      end else if (take_release) begin
        b_op_q <= rel_i;
      end else begin
        b_op_q <= a_op;
      end
      b_slot_q <= retry_slot_i;
    end
  end

  // Replay epochs, one per queue
  logic [NumQueues-1:0][EpochW-1:0] epoch_q;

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
  assign c1_same_queue = c1_valid_i && (c1_queue_i == b_op_q.queue);
  for (genvar k = 0; k < QueueCounts; k++) begin : g_total
    assign total_of[k] = table_i.issued.total[k] - retired_i.total[k]
                         - count_t'(c1_same_queue && (c1_select_i == 1'(k)));
  end
  assign total_cur = total_of[select_i];
  assign total_old = total_of[!select_i];

  for (genvar e = 0; e < DestEntries; e++) begin : g_entry
    logic c1_here;
    assign c1_here = c1_same_queue && c1_tracked_i && (c1_entry_i == DestSlotW'(e));
    assign count[e] = table_i.issued.entry[e] - retired_i.entry[e] - count_t'(c1_here);
    assign busy[e] = (count[e] != '0);
    assign match[e] = busy[e] && (table_i.node[e] == b_op_q.cmd.dest);
    assign free_entry[e] = !busy[e];
  end

  assign hit = |match;
  assign hit_fenced = |(match & fenced_i);
  assign any_free = |free_entry;
  assign free_pick = free_entry & (~free_entry + 1'b1);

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

  assign released = b_op_q.released;
  assign at_once = released && b_op_q.rel_info.at_once;
  assign event_op = (b_op_q.event_type == EV_COMPLETION);

  // Releases of a disabling queue, releases moved by its sweep and its posts
  // complete as cancelled
  assign cancel = ((b_op_q.status == ST_OK) && event_op && disabling_i[b_op_q.queue]
                     && (released || b_op_q.cmd.flags.triggered))
                    || (released && b_op_q.rel_info.cancelled);

  assign is_op = (b_op_q.status == ST_OK) && event_op && !cancel;
  assign is_ring = !released && event_op;
  assign is_post = is_op && is_ring && b_op_q.cmd.flags.triggered;
  assign is_counter = is_op && ((b_op_q.cmd.opcode == OP_CTR_ADD) || (b_op_q.cmd.opcode == OP_CTR_SET));
  assign to_counter = is_counter || (is_post && trigger_credit_i && post_room_i);
  assign post_fail = is_post && !trigger_credit_i;
  assign room_wait = is_post && trigger_credit_i && !post_room_i;
  assign needs_tag = is_op && !is_post && ((b_op_q.cmd.opcode == OP_PUT)
                                   || (b_op_q.cmd.opcode == OP_PUT_INLINE)
                                   || (b_op_q.cmd.opcode == OP_PUT_SIGNAL)
                                   || (b_op_q.cmd.opcode == OP_GET)
                                   || (b_op_q.cmd.opcode == OP_ATOMIC));
  assign is_counted = needs_tag && (b_op_q.cmd.opcode != OP_GET);
  assign is_fence = is_op && is_ring && (b_op_q.cmd.opcode == OP_FENCE);
  // A quiet cancelled by a queue disable still waits, so that its completion
  // is reported after those of the earlier operations of its queue
  assign is_quiet = is_ring && (b_op_q.cmd.opcode == OP_QUIET)
                    && ((b_op_q.status == ST_OK) || (b_op_q.status == ST_CANCELLED));
  assign is_disable = (b_op_q.event_type == EV_QUEUE_DISABLED)
                        || (b_op_q.event_type == EV_QUEUE_ERROR);
  assign is_disabled_event = (b_op_q.event_type == EV_QUEUE_DISABLED);

  assign stale = is_ring && (b_op_q.epoch != epoch_q[b_op_q.queue]);

  // A cancelled command or the disabled event marks its queue disabling
  assign disable_seen = !stale && (is_disabled_event
                                       || (is_ring && (b_op_q.status == ST_CANCELLED)));

  // A fence, quiet or queue event acts only once no post of its queue is
  // open, and the disabled event only once the queue is swept and holds no
  // parked release
  assign answer_wait = ((is_fence || is_quiet || is_disable) && open_i)
                         || (is_disabled_event && (!swept_i[b_op_q.queue] || kept_queue_i));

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
  assign head_done_here = head_done_i && (head_event_i ? is_disable : (is_quiet || is_fence));
  assign whole_kind = !head_done_here && !answer_wait
                      && (is_quiet || is_disable || (is_fence && overflow_i));
  assign whole_after = whole_kind && (total_old != '0);
  assign whole_switch = whole_kind && (total_old == '0) && (total_cur != '0);
  assign drain_wait = is_counted && !at_once && fence_switched_i && (total_old != '0);
  assign join_select = at_once ? b_op_q.rel_info.count_select : select_i;
  assign wait_select = whole_switch ? select_i : !select_i;

  // What the operation must wait for, if anything
  always_comb begin
    must_wait = 1'b0;
    wait_kind = ParkEntry;
    sel = '0;
    if (is_counted && hit) begin
      must_wait = hit_fenced;
      sel = match;
    end else if (is_counted && any_free) begin
      sel = free_pick;
    end
    if (drain_wait) begin
      must_wait = 1'b1;
      wait_kind = ParkDrain;
    end else if (whole_after || whole_switch) begin
      must_wait = 1'b1;
      wait_kind = is_fence ? ParkFence : ParkQueue;
    end
  end

  always_comb begin
    sel_index = '0;
    for (int unsigned e = 0; e < DestEntries; e++) begin
      if (sel[e]) begin
        sel_index = sel_index | DestSlotW'(e);
      end
    end
  end

  always_comb begin
    if (wait_kind == ParkEntry) begin
      park_count = count[sel_index];
    end else if (whole_switch) begin
      park_count = total_cur;
    end else begin
      park_count = total_old;
    end
  end

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------

  // A release that must wait parks in a kept slot when its queue holds none,
  // counted and with its tag when it waits on its entry, and is handed back
  // otherwise. A retried release parks again in its own
  // slot. A ring command that must wait takes a free ring slot, or else blocks
  // its queue without taking effect. A queue event never parks. A ring
  // command behind a fence that switched cannot occur, because the fence
  // stops its ring, and blocks if it does.
  logic release_parks;

  assign release_parks = b_retry_q || (!kept_queue_i && kept_avail_i);

  always_comb begin
    if (stale) begin
      decide = DecideDrop;
    end else if (answer_wait) begin
      decide = DecideAnswerWait;
    end else if (room_wait) begin
      decide = DecideRoomWait;
    end else if (to_counter) begin
      decide = DecideCounter;
    end else if (must_wait && released && !release_parks) begin
      decide = DecideHandback;
    end else if (must_wait && released && (wait_kind == ParkDrain)) begin
      decide = DecideParkDrain;
    end else if (must_wait && released) begin
      decide = DecideParkEntry;
    end else if (must_wait && (!ring_avail_i || is_disable || whole_after
                                 || (wait_kind == ParkDrain))) begin
      decide = DecideBlock;
    end else if (must_wait && (wait_kind == ParkEntry)) begin
      decide = DecideParkEntry;
    end else if (must_wait && (wait_kind == ParkFence)) begin
      decide = DecideParkFence;
    end else if (must_wait) begin
      decide = DecideParkQueue;
    end else if (needs_tag) begin
      decide = DecideIssue;
    end else begin
      decide = DecideComplete;
    end
  end

  // Count the operation in its count and its entry
  always_comb begin
    table_o = table_i;
    table_o.issued.total[join_select] = table_i.issued.total[join_select] + 1'b1;
    for (int unsigned e = 0; e < DestEntries; e++) begin
      if (sel[e]) begin
        table_o.issued.entry[e] = table_i.issued.entry[e] + 1'b1;
        table_o.node[e] = b_op_q.cmd.dest;
      end
    end
  end

  always_comb begin
    case (decide)
      DecideParkEntry: park_kind_o = ParkEntry;
      DecideParkFence: park_kind_o = ParkFence;
      DecideParkDrain: park_kind_o = ParkDrain;
      default: park_kind_o = ParkQueue;
    endcase
  end

  // Releases park in a kept slot, a retried one in its own
  always_comb begin
    if (b_retry_q) begin
      park_slot_o = b_slot_q;
    end else if (b_op_q.released) begin
      park_slot_o = kept_slot_i;
    end else begin
      park_slot_o = ring_slot_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Outlets
  // ---------------------------------------------------------------------------

  // Move on once every outlet the kind can use is free, with no term of this
  // cycle's retirement so that the tracker's completion stays off this path.
  // A stale operation, a wait, a handback and an uncounted park need none.
  logic park_want;
  logic no_outlet;
  logic b_wait;
  logic reported;

  assign park_want = (decide == DecideParkEntry) || (decide == DecideParkFence)
                     || (decide == DecideParkQueue) || (decide == DecideParkDrain);
  assign no_outlet = stale || (decide == DecideBlock) || (decide == DecideAnswerWait)
                     || (decide == DecideRoomWait) || (decide == DecideHandback)
                     || (decide == DecideParkDrain);
  assign b_go = b_valid_q && (no_outlet
                              || ((!needs_tag || (tag_avail_i && issue_ready_i))
                                  && (needs_tag || to_counter || cpl_ready_i)
                                  && (!to_counter || ctr_ready_i)
                                  && (!park_want || b_op_q.released || ring_avail_i)));

  assign go_o = b_go;
  assign issue_o = b_go && (decide == DecideIssue);
  assign block_o = b_go && (decide == DecideBlock);
  assign complete_o = b_go && (decide == DecideComplete);
  assign counter_o = b_go && (decide == DecideCounter);
  assign handback_o = b_go && (decide == DecideHandback);
  assign answer_block_o = b_go && (decide == DecideAnswerWait);
  assign room_block_o = b_go && (decide == DecideRoomWait);
  assign event_block_o = answer_block_o && is_disabled_event;
  assign post_send_o = counter_o && is_post;
  assign once_leave_o = b_go && b_op_q.released && b_op_q.rel_info.at_once
                        && ((decide == DecideIssue) || (decide == DecideComplete));
  assign counts_op_o = b_go && ((decide == DecideIssue) || (decide == DecideParkEntry));
  assign count_new_o = counts_op_o && is_counted && !hit;
  assign park_o = b_go && park_want;
  // A fence applies when it switches, also when it blocks, and not again when
  // it comes back with its wait drained. A fence that waits for its open
  // posts does not apply.
  assign fence_applied_o = b_go && !stale && is_fence && !head_done_here && !whole_after
                           && !answer_wait;
  assign count_switch_o = b_go && !stale && whole_switch && !answer_wait;
  assign b_wait = b_go && is_ring && (park_o || block_o || answer_block_o || room_block_o);
  assign reported = (is_ring && !stale) || is_disable;
  assign head_clear_o = b_go && reported && !answer_wait;
  assign head_decided_o = b_go && reported;
  assign disable_mark_o = b_go && disable_seen;
  assign event_taken_o = b_go && is_disabled_event && !answer_wait && (decide == DecideComplete);

  // A post with no trigger slot left completes at once with its own status,
  // and a release or post of a disabling queue as cancelled
  always_comb begin
    own_op_o = b_op_q;
    if (post_fail) begin
      own_op_o.status = ST_NO_TRIGGER_SLOT;
    end else if (cancel) begin
      own_op_o.status = ST_CANCELLED;
    end
  end

  assign valid_o = b_valid_q;
  assign op_o = b_op_q;
  assign retry_o = b_retry_q;
  assign slot_o = b_slot_q;
  assign is_fence_o = is_fence;
  assign is_disable_o = is_disable;

  // Build the counter command, with the count select current at a post
  always_comb begin
    ctr_o.cmd = b_op_q.cmd;
    ctr_o.queue = b_op_q.queue;
    ctr_o.ring_index = b_op_q.ring_index;
    ctr_o.count_select = join_select;
    if (is_post) begin
      ctr_o.kind = CTR_CMD_POST;
    end else if (b_op_q.cmd.opcode == OP_CTR_SET) begin
      ctr_o.kind = CTR_CMD_SET;
    end else begin
      ctr_o.kind = CTR_CMD_ADD;
    end
  end
  assign ring_live_o = is_ring && !stale;
  assign wait_kind_o = wait_kind;
  assign whole_switch_o = whole_switch;
  assign sel_o = sel;
  assign sel_index_o = sel_index;
  assign busy_o = busy;
  assign free_pick_o = free_pick;
  assign any_free_o = any_free;
  assign join_select_o = join_select;
  assign wait_select_o = wait_select;
  assign park_count_o = park_count;

  // A waiting ring command makes the later commands of its queue stale
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
    end else if (b_wait) begin
      epoch_q[b_op_q.queue] <= epoch_q[b_op_q.queue] + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Reports and slot returns
  // ---------------------------------------------------------------------------

  // Tell the front end what became of each ring command
  logic report_valid_q;
  trm_ord_report_t report_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_valid_q <= 1'b0;
    end else begin
      report_valid_q <= b_go && reported;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_go && reported) begin
      report_q.queue  <= b_op_q.queue;
      report_q.taken  <= !block_o && !answer_block_o && !room_block_o;
      report_q.rewind <= b_wait || block_o || answer_block_o;
    end
  end

  assign report_valid_o = report_valid_q && clk_en_i;
  assign report_o = report_q;

  // Return the slot of every release that reached this stage, once
  logic slot_return_q;
  trm_slot_return_t slot_return_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_return_q <= 1'b0;
    end else begin
      slot_return_q <= b_go && b_op_q.released && !b_retry_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_go && b_op_q.released && !b_retry_q) begin
      slot_return_data_q.slot <= b_op_q.rel_info.slot;
      slot_return_data_q.queue <= b_op_q.queue;
      slot_return_data_q.handback <= (decide == DecideHandback);
    end
  end

  assign slot_return_valid_o = slot_return_q;
  assign slot_return_o = slot_return_data_q;

  assign idle_o = !a_valid && !b_valid_q && !report_valid_q && !slot_return_q;

  // Issue with the tag on hand, the entry taken and the count joined
  assign issue_data_o.op = b_op_q;
  assign issue_data_o.tag = tag_i;
  assign issue_data_o.dest_slot = sel_index;
  assign issue_data_o.tracked = |sel;
  assign issue_data_o.count_select = join_select;


  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `TRM_ASSERT(OneEntryPerDest_A, $onehot0(match))
  `TRM_ASSERT(TotalCoversEntries_A,
              b_valid_q |-> (32'(total_cur) + 32'(total_old) >= 32'(count[sel_index])))
  `TRM_ASSERT(ReleaseNeverDropped_A,
              (b_valid_q && b_op_q.released) |-> !stale && (decide != DecideBlock))
  `TRM_ASSERT(RingNeverDrains_A, (b_valid_q && is_ring && !stale) |-> !drain_wait)
  `TRM_ASSERT(RetryOnlyListRelease_A, (b_valid_q && b_retry_q) |-> b_op_q.released && !at_once)
  `TRM_ASSERT(OnceKeepsSelect_A, (b_valid_q && at_once && is_op) |-> (join_select == select_i))
  `TRM_ASSERT(AnswerWaitOnlyRing_A, (b_valid_q && answer_wait) |-> (is_ring || is_disable))
  `TRM_ASSERT(AnswerWaitChangesNothing_A,
              answer_block_o |-> !fence_applied_o && !counts_op_o && !park_o)
  `TRM_ASSERT(BlockOnlyRing_A,
              block_o |-> (is_ring && (!ring_avail_i || whole_after)) || is_disable)
  `TRM_ASSERT(EventNeverParks_A, park_o |-> !is_disable)
  `TRM_ASSERT(PostNeverParks_A, (b_go && is_post) |-> !park_o && !counts_op_o)
  `TRM_ASSERT(CounterNeverWaits_A, (b_valid_q && to_counter) |-> ctr_ready_i)
  `TRM_ASSERT(RoomWaitOnlyPost_A, room_block_o |-> is_post && is_ring)
  `TRM_ASSERT(HandbackOnlyRelease_A, handback_o |-> b_op_q.released && !b_retry_q)
  `TRM_ASSERT(ReleaseNeverWaitsAtInput_A,
              (rel_valid_i && clk_en_i && (!b_valid_q || b_go) && !retry_valid_i) |-> rel_ready_o)
  `TRM_ASSERT(OnlyDisablingCancels_A,
              (b_go && cancel && !b_op_q.rel_info.cancelled) |-> disabling_i[b_op_q.queue])
  `TRM_ASSERT(ReleaseHeldUntilDecided_A,
              (b_valid_q && b_op_q.released && !b_go) |=> b_valid_q && $stable(b_op_q))
  `TRM_ASSERT(ReleaseEntersStage_A, take_release |=> b_valid_q && b_op_q.released && !b_retry_q)
  `TRM_COVER(Block_C, block_o)
  `TRM_COVER(StaleDropped_C, b_go && stale)
  `TRM_COVER(Handback_C, handback_o)
  `TRM_COVER(ReleaseParks_C, park_o && b_op_q.released && !b_retry_q)
  `TRM_COVER(OnceParks_C, park_o && b_op_q.released && b_op_q.rel_info.at_once)
  `TRM_COVER(CancelRelease_C, b_go && b_op_q.released && cancel)

endmodule
