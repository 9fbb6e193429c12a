// Ordering unit

`include "trm_assert.svh"

module trm_ordering
  import trm_pkg::*;
  import trm_ordering_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     clk_en_i,
    output logic     idle_o,
    output trm_err_t err_o,

    // register window
    input  logic         reg_req_valid_i,
    output logic         reg_req_ready_o,
    input  trm_reg_req_t reg_req_i,
    output logic         reg_rsp_valid_o,
    output trm_reg_rsp_t reg_rsp_o,

    // ring commands and released operations from the front end
    input  logic    op_valid_i,
    output logic    op_ready_o,
    input  trm_op_t op_i,
    input  logic    rel_valid_i,
    output logic    rel_ready_o,
    input  trm_op_t rel_i,

    // what the decision stage did with each ring command, and queues that
    // may go on
    output logic                                         report_valid_o,
    output trm_ord_report_t                              report_o,
    output logic            [ResumeWays-1:0]             resume_valid_o,
    output logic            [ResumeWays-1:0][QueueW-1:0] resume_queue_o,

    // free tags and issue to the tracker
    input  logic       tag_valid_i,
    output logic       tag_ready_o,
    input  trm_tag_t   tag_i,
    output logic       issue_valid_o,
    input  logic       issue_ready_i,
    output trm_issue_t issue_o,

    // tracker completions in, merged completions out
    input  logic     trk_cpl_valid_i,
    output logic     trk_cpl_ready_o,
    input  trm_cpl_t trk_cpl_i,
    output logic     ctr_cpl_valid_o,
    input  logic     ctr_cpl_ready_i,
    output trm_cpl_t ctr_cpl_o,
    output logic     evt_cpl_valid_o,
    input  logic     evt_cpl_ready_i,
    output trm_cpl_t evt_cpl_o,

    // read-ahead notices of parked puts
    output logic       prefetch_valid_o,
    input  logic       prefetch_ready_i,
    output trm_issue_t prefetch_o,

    // counter commands and posts to the counter unit, and its answers
    output logic              ctr_cmd_valid_o,
    input  logic              ctr_cmd_ready_i,
    output trm_ctr_cmd_t      ctr_cmd_o,
    input  logic              stored_valid_i,
    input  logic [QueueW-1:0] stored_queue_i,
    input  logic              answer_valid_i,
    input  trm_slot_answer_t  answer_i,

    output logic park_busy_o
);

  localparam int unsigned SlotW = (NumParking > 1) ? $clog2(NumParking) : 1;
  // Counter commands toward the counter unit, one more than a stream needs,
  // so that one enters the decision stage only with room kept for it
  localparam int unsigned CtrDepth = 3;
  localparam int unsigned CtrCountW = $clog2(CtrDepth + 1);

  typedef enum logic [3:0] {
    DecideDrop,
    DecideBlock,
    DecideAnswerWait,
    DecideIssue,
    DecideParkEntry,
    DecideParkQueue,
    DecideParkFence,
    DecideParkDrain,
    DecideCounter,
    DecideComplete
  } decide_e;

  // ---------------------------------------------------------------------------
  // Inputs
  // ---------------------------------------------------------------------------

  logic a_valid;
  logic a_ready;
  trm_op_t a_op;
  logic op_in_ready;

  trm_skid #(
      .Width($bits(trm_op_t))
  ) u_op_in (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (op_valid_i && clk_en_i),
      .in_ready_o (op_in_ready),
      .in_data_i  (op_i),
      .out_valid_o(a_valid),
      .out_ready_i(a_ready),
      .out_data_o (a_op)
  );

  assign op_ready_o = op_in_ready && clk_en_i;

  logic tag_avail;
  logic tag_take;
  logic tag_in_ready;
  trm_tag_t tag_head;
  logic [1:0] tag_count;

  // Two tags on hand keep one operation per cycle going
  trm_fifo #(
      .Width($bits(trm_tag_t)),
      .Depth(2)
  ) u_tags (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (tag_valid_i && clk_en_i),
      .in_ready_o (tag_in_ready),
      .in_data_i  (tag_i),
      .out_valid_o(tag_avail),
      .out_ready_i(tag_take),
      .out_data_o (tag_head),
      .count_o    (tag_count)
  );

  assign tag_ready_o = tag_in_ready && clk_en_i;

  // ---------------------------------------------------------------------------
  // Parking slots
  // ---------------------------------------------------------------------------

  logic reserve_avail;
  logic [SlotW-1:0] reserve_slot;
  logic ring_avail;
  logic [SlotW-1:0] ring_slot;
  logic release_valid;
  logic release_go;
  trm_issue_t release_issue;
  logic release_unfence;
  logic done_valid;
  logic done_go;
  trm_op_t done_op;
  logic [SlotW:0] park_used;
  logic slot_resume;
  logic [QueueW-1:0] slot_resume_queue;
  logic release_resume;
  logic [QueueW-1:0] release_resume_queue;
  logic prefetch_valid;
  logic park_quiet;

  logic b_valid_q;
  logic b_go;
  logic [SlotW-1:0] b_slot_q;
  trm_op_t b_op_q;
  decide_e decide;
  logic park;
  logic [SlotW-1:0] park_slot;
  park_kind_e park_kind;
  logic [DestSlotW-1:0] sel_index;
  logic [DestEntries-1:0] sel;
  logic join_select;
  logic wait_select;
  count_t park_count;
  logic counts_op;
  logic advance;
  logic take_release;
  logic take_answer;
  logic take_new;
  logic cpl_accept;
  logic fence_applied;
  logic [QueueW-1:0] unfence_queue;
  logic [DestSlotW-1:0] unfence_entry;
  logic unfence_waited;

  trm_ordering_park u_park (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .reserve_avail_o  (reserve_avail),
      .reserve_slot_o   (reserve_slot),
      .reserve_i        (take_release || take_answer),
      .ring_avail_o     (ring_avail),
      .ring_slot_o      (ring_slot),
      .decide_i         (b_go),
      .released_i       (b_op_q.released),
      .reserved_slot_i  (b_slot_q),
      .park_i           (park),
      .park_kind_i      (park_kind),
      .park_slot_i      (park_slot),
      .park_op_i        (b_op_q),
      .park_tag_i       (tag_head),
      .park_entry_i     (sel_index),
      .park_tracked_i   (|sel),
      .park_select_i    (join_select),
      .wait_select_i    (wait_select),
      .park_count_i     (park_count),
      .park_quiet_i     (park_quiet),
      .count_i          (counts_op),
      .count_queue_i    (b_op_q.queue),
      .count_select_i   (join_select),
      .fence_i          (fence_applied),
      .fence_queue_i    (b_op_q.queue),
      .retire_i         (cpl_accept),
      .retire_queue_i   (trk_cpl_i.queue),
      .retire_tracked_i (trk_cpl_i.tracked),
      .retire_entry_i   (trk_cpl_i.dest_slot),
      .retire_select_i  (trk_cpl_i.count_select),
      .release_valid_o  (release_valid),
      .release_ready_i  (release_go),
      .release_o        (release_issue),
      .release_unfence_o(release_unfence),
      .unfence_queue_i  (unfence_queue),
      .unfence_entry_i  (unfence_entry),
      .unfence_waited_o (unfence_waited),
      .done_valid_o     (done_valid),
      .done_ready_i     (done_go),
      .done_op_o        (done_op),
      .resume_valid_o   (slot_resume),
      .resume_queue_o   (slot_resume_queue),
      .prefetch_valid_o (prefetch_valid),
      .prefetch_ready_i (prefetch_ready_i && clk_en_i),
      .prefetch_o       (prefetch_o),
      .busy_o           (park_busy_o),
      .used_o           (park_used)
  );

  assign prefetch_valid_o = prefetch_valid && clk_en_i;

  // ---------------------------------------------------------------------------
  // Post answers
  // ---------------------------------------------------------------------------

  logic answer_head_valid;
  trm_op_t answer_head_op;
  logic a_post;
  logic post_enter;
  logic post_send;
  logic post_drop;
  logic answer_decided;
  logic answer_block;
  logic post_credit;
  logic post_room;
  logic unanswered;
  logic answer_resume;
  logic [QueueW-1:0] answer_resume_queue;
  logic answers_idle;
  logic b_answer_q;

  trm_ordering_answers u_answers (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clk_en_i        (clk_en_i),
      .stored_valid_i  (stored_valid_i),
      .stored_queue_i  (stored_queue_i),
      .answer_valid_i  (answer_valid_i),
      .answer_i        (answer_i),
      .head_valid_o    (answer_head_valid),
      .head_op_o       (answer_head_op),
      .head_take_i     (take_answer),
      .post_enter_i    (post_enter),
      .queue_i         (b_op_q.queue),
      .post_send_i     (post_send),
      .post_drop_i     (post_drop),
      .answer_decided_i(answer_decided),
      .answer_block_i  (answer_block),
      .list_release_i  (take_release),
      .credit_o        (post_credit),
      .room_o          (post_room),
      .unanswered_o    (unanswered),
      .resume_valid_o  (answer_resume),
      .resume_queue_o  (answer_resume_queue),
      .idle_o          (answers_idle)
  );

  // ---------------------------------------------------------------------------
  // Table read
  // ---------------------------------------------------------------------------

  // A released operation goes first when a parking slot is free, so that it
  // always has a slot to wait in and never stops ring commands. One behind a
  // fence of its queue waits in that slot, not here. A release at once goes
  // ahead of list releases, and a post enters only while the answer buffer
  // has room for its answer.
  logic answer_go;
  logic release_go_in;
  logic new_go;
  logic a_counter;
  logic b_holds_counter;
  logic ctr_space;
  logic [CtrCountW-1:0] ctr_count;

  assign a_post = (a_op.status == ST_OK) && (a_op.event_type == EV_COMPLETION) && !a_op.released
                  && a_op.cmd.flags.triggered;
  assign a_counter = a_post || ((a_op.status == ST_OK) && (a_op.event_type == EV_COMPLETION)
                                && ((a_op.cmd.opcode == OP_CTR_ADD)
                                    || (a_op.cmd.opcode == OP_CTR_SET)));
  assign answer_go = answer_head_valid && reserve_avail;
  assign release_go_in = rel_valid_i && clk_en_i && reserve_avail;

  // A counter command or post enters only with room on ctr_cmd for it and for
  // one still in the decision stage, so it never waits there and releases
  // and answers always pass it
  assign b_holds_counter = b_valid_q && (b_op_q.status == ST_OK)
                           && (b_op_q.event_type == EV_COMPLETION) && !b_op_q.released
                           && (b_op_q.cmd.flags.triggered || (b_op_q.cmd.opcode == OP_CTR_ADD)
                               || (b_op_q.cmd.opcode == OP_CTR_SET));
  assign ctr_space = (32'(ctr_count) + 32'(b_holds_counter)) < CtrDepth;
  assign new_go = a_valid && (!a_post || post_room) && (!a_counter || ctr_space);
  assign advance = (!b_valid_q || b_go) && (answer_go || release_go_in || new_go);
  assign take_answer = advance && answer_go;
  assign take_release = advance && !answer_go && release_go_in;
  assign take_new = advance && !answer_go && !release_go_in;
  assign post_enter = take_new && a_post;
  assign a_ready = take_new;
  assign rel_ready_o = take_release;

  logic table_re;
  logic [QueueW-1:0] table_raddr;
  logic table_we;
  table_t table_wdata;
  table_t table_now;
  numbers_t retired_now;

  logic c1_valid_q;
  logic [QueueW-1:0] c1_queue_q;
  logic c1_tracked_q;
  logic [DestSlotW-1:0] c1_entry_q;
  logic c1_select_q;
  logic cur_select;
  logic fence_switched;
  logic head_done;
  logic count_switch;
  logic is_fence;
  logic head_clear;
  logic head_done_set;
  logic [QueueW-1:0] head_done_queue;

  // Read again while the decision stage waits, so retirements are never missed
  assign table_re = advance || (b_valid_q && !b_go);
  always_comb begin
    if (take_answer) begin
      table_raddr = answer_head_op.queue;
    end else if (take_release) begin
      table_raddr = rel_i.queue;
    end else if (take_new) begin
      table_raddr = a_op.queue;
    end else begin
      table_raddr = b_op_q.queue;
    end
  end

  trm_ordering_counts u_counts (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .read_i          (table_re),
      .read_queue_i    (table_raddr),
      .table_o         (table_now),
      .retired_o       (retired_now),
      .write_i         (table_we),
      .write_queue_i   (b_op_q.queue),
      .write_data_i    (table_wdata),
      .retire_i        (cpl_accept),
      .retire_queue_i  (trk_cpl_i.queue),
      .retire_tracked_i(trk_cpl_i.tracked),
      .retire_entry_i  (trk_cpl_i.dest_slot),
      .retire_select_i (trk_cpl_i.count_select),
      .c1_valid_o      (c1_valid_q),
      .c1_queue_o      (c1_queue_q),
      .c1_tracked_o    (c1_tracked_q),
      .c1_entry_o      (c1_entry_q),
      .c1_select_o     (c1_select_q),
      .flag_queue_i    (b_op_q.queue),
      .select_o        (cur_select),
      .fence_switched_o(fence_switched),
      .head_done_o     (head_done),
      .switch_i        (count_switch),
      .switch_fence_i  (is_fence),
      .head_clear_i    (head_clear),
      .drained_i       (head_done_set),
      .drained_queue_i (head_done_queue)
  );

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else if (advance || b_go) begin
      b_valid_q <= advance;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      if (take_answer) begin
        b_op_q <= answer_head_op;
      end else if (take_release) begin
        b_op_q <= rel_i;
      end else begin
        b_op_q <= a_op;
      end
      b_slot_q <= reserve_slot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_answer_q <= 1'b0;
    end else if (advance) begin
      b_answer_q <= take_answer;
    end
  end

  logic c1_same_queue;
  count_t [QueueCounts-1:0] total_of;
  count_t total_cur;
  count_t total_old;
  count_t [DestEntries-1:0] count;
  logic [DestEntries-1:0] busy;
  logic [DestEntries-1:0] match;
  logic [DestEntries-1:0] free_entry;
  logic [DestEntries-1:0] free_pick;
  logic [DestEntries-1:0] fenced_row;
  logic hit;
  logic hit_fenced;
  logic any_free;

  logic overflow;

  // Take off the retirement not yet in the copy, and leave this cycle's to the
  // parking slot, off this path
  assign c1_same_queue = c1_valid_q && (c1_queue_q == b_op_q.queue);
  for (genvar k = 0; k < QueueCounts; k++) begin : g_total
    assign total_of[k] = table_now.issued.total[k] - retired_now.total[k]
                         - count_t'(c1_same_queue && (c1_select_q == 1'(k)));
  end
  assign total_cur = total_of[cur_select];
  assign total_old = total_of[!cur_select];

  for (genvar e = 0; e < DestEntries; e++) begin : g_entry
    logic c1_here;
    assign c1_here = c1_same_queue && c1_tracked_q && (c1_entry_q == DestSlotW'(e));
    assign count[e] = table_now.issued.entry[e] - retired_now.entry[e] - count_t'(c1_here);
    assign busy[e] = (count[e] != '0);
    assign match[e] = busy[e] && (table_now.node[e] == b_op_q.cmd.dest);
    assign free_entry[e] = !busy[e];
  end

  assign hit = |match;
  assign hit_fenced = |(match & fenced_row);
  assign any_free = |free_entry;
  assign free_pick = free_entry & (~free_entry + 1'b1);

  // Operation kinds
  logic is_op;
  logic is_ring;
  logic needs_tag;
  logic is_counted;
  logic is_quiet;
  logic is_disable;
  logic is_post;
  logic is_counter;
  logic to_counter;
  logic post_fail;
  logic answer_wait;
  logic stale;
  logic must_wait;
  park_kind_e wait_kind;

  assign is_op = (b_op_q.status == ST_OK) && (b_op_q.event_type == EV_COMPLETION);
  assign is_ring = !b_op_q.released && (b_op_q.event_type == EV_COMPLETION);
  assign is_post = is_op && is_ring && b_op_q.cmd.flags.triggered;
  assign is_counter = is_op && ((b_op_q.cmd.opcode == OP_CTR_ADD)
                                || (b_op_q.cmd.opcode == OP_CTR_SET));
  assign to_counter = is_counter || (is_post && post_credit);
  assign post_fail = is_post && !post_credit;
  assign needs_tag = is_op && !is_post && ((b_op_q.cmd.opcode == OP_PUT)
                               || (b_op_q.cmd.opcode == OP_PUT_INLINE)
                               || (b_op_q.cmd.opcode == OP_PUT_SIGNAL)
                               || (b_op_q.cmd.opcode == OP_GET)
                               || (b_op_q.cmd.opcode == OP_ATOMIC));
  assign is_counted = needs_tag && (b_op_q.cmd.opcode != OP_GET);
  assign is_fence = is_op && (b_op_q.cmd.opcode == OP_FENCE);
  // A quiet cancelled by a queue disable still waits, so that its completion
  // is reported after those of the earlier operations of its queue
  assign is_quiet = (b_op_q.event_type == EV_COMPLETION) && (b_op_q.cmd.opcode == OP_QUIET)
                    && ((b_op_q.status == ST_OK) || (b_op_q.status == ST_CANCELLED));
  // A queue error or disabled event waits for the queue's whole count
  assign is_disable = (b_op_q.event_type == EV_QUEUE_DISABLED)
                      || (b_op_q.event_type == EV_QUEUE_ERROR);

  // Replay epochs, one per queue
  logic [NumQueues-1:0][EpochW-1:0] epoch_q;

  assign stale = is_ring && (b_op_q.epoch != epoch_q[b_op_q.queue]);

  // A fence, quiet or queue event acts only once every earlier post of its
  // queue is answered
  assign answer_wait = (is_fence || is_quiet || is_disable) && unanswered;

  // Whole-queue waits. One whose blocked wait already drained completes. One
  // behind an earlier wait that has not drained blocks without switching, and
  // otherwise it switches the queue's count and waits for the old one. An
  // operation behind a fence that switched waits for the old count as well.
  logic head_done_here;
  logic whole_kind;
  logic whole_after;
  logic whole_switch;
  logic drain_wait;

  assign head_done_here = head_done && (is_quiet || is_disable || is_fence);
  assign whole_kind = !head_done_here && (is_quiet || is_disable || (is_fence && overflow));
  assign whole_after = whole_kind && (total_old != '0);
  assign whole_switch = whole_kind && (total_old == '0) && (total_cur != '0);
  assign drain_wait = is_counted && fence_switched && (total_old != '0);
  assign join_select = cur_select;
  assign wait_select = whole_switch ? cur_select : !cur_select;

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

  // A released operation always has its kept slot. A ring command that must
  // wait takes a free ring slot, or else blocks its queue without taking
  // effect. A queue's disabled event never parks. It blocks its queue until
  // the whole count is zero, and the front end sends it again.
  always_comb begin
    if (stale) begin
      decide = DecideDrop;
    end else if (answer_wait) begin
      decide = DecideAnswerWait;
    end else if (to_counter) begin
      decide = DecideCounter;
    end else if (must_wait && ((is_ring && !ring_avail) || is_disable || whole_after)) begin
      decide = DecideBlock;
    end else if (must_wait && (wait_kind == ParkEntry)) begin
      decide = DecideParkEntry;
    end else if (must_wait && (wait_kind == ParkDrain)) begin
      decide = DecideParkDrain;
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

  always_comb begin
    sel_index = '0;
    for (int unsigned e = 0; e < DestEntries; e++) begin
      if (sel[e]) begin
        sel_index = sel_index | DestSlotW'(e);
      end
    end
  end

  // Move on once every outlet the kind can use is free, with no term of this
  // cycle's retirement so that the tracker's completion stays off this path.
  // A stale operation and a block need no outlet.
  logic b_issue_ready;
  logic merge_ready;
  logic b_cpl_ready;
  logic b_issue;
  logic b_complete;
  logic b_block;
  logic b_wait;
  logic park_want;
  logic reported;
  logic ctr_in_ready;
  logic b_counter;

  assign b_go = b_valid_q && (stale || (decide == DecideBlock) || answer_wait
                              || ((!needs_tag || (tag_avail && b_issue_ready))
                                  && (needs_tag || to_counter || b_cpl_ready)
                                  && (!to_counter || ctr_in_ready)
                                  && (!park_want || b_op_q.released || ring_avail)));

  assign b_issue = b_go && (decide == DecideIssue);
  assign b_block = b_go && (decide == DecideBlock);
  // A fence applies when it switches, also when it blocks, and not again when
  // it comes back with its wait drained. A fence that waits for the answers to
  // earlier posts does not apply.
  assign fence_applied = b_go && !stale && is_fence && !head_done_here && !whole_after
                         && !answer_wait;
  assign b_complete = b_go && (decide == DecideComplete);
  assign b_counter = b_go && (decide == DecideCounter);
  assign answer_block = b_go && (decide == DecideAnswerWait);
  assign post_send = b_counter && is_post;
  assign post_drop = b_go && is_post && (stale || post_fail);
  assign answer_decided = b_go && b_answer_q && (b_op_q.status == ST_OK);
  assign counts_op = b_go && ((decide == DecideIssue) || (decide == DecideParkEntry)
                              || (decide == DecideParkDrain));
  assign tag_take = counts_op;
  assign park_want = (decide == DecideParkEntry) || (decide == DecideParkFence)
                     || (decide == DecideParkQueue) || (decide == DecideParkDrain);
  assign count_switch = b_go && !stale && whole_switch && !answer_wait;
  assign park = b_go && park_want;
  assign park_slot = b_op_q.released ? b_slot_q : ring_slot;
  assign b_wait = b_go && is_ring && (park || b_block || answer_block);
  assign reported = (is_ring && !stale) || is_disable;
  assign head_clear = b_go && reported && !answer_wait;

  always_comb begin
    case (decide)
      DecideParkEntry: park_kind = ParkEntry;
      DecideParkFence: park_kind = ParkFence;
      DecideParkDrain: park_kind = ParkDrain;
      default: park_kind = ParkQueue;
    endcase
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

  // Count the operation in its queue's current count and its entry
  always_comb begin
    table_wdata = table_now;
    table_wdata.issued.total[join_select] = table_now.issued.total[join_select] + 1'b1;
    for (int unsigned e = 0; e < DestEntries; e++) begin
      if (sel[e]) begin
        table_wdata.issued.entry[e] = table_now.issued.entry[e] + 1'b1;
        table_wdata.node[e] = b_op_q.cmd.dest;
      end
    end
  end

  assign table_we = counts_op;

  // A waiting ring command makes the later commands of its queue stale
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
    end else if (b_wait) begin
      epoch_q[b_op_q.queue] <= epoch_q[b_op_q.queue] + 1'b1;
    end
  end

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
      report_q.taken  <= !b_block && !answer_block;
      report_q.rewind <= b_wait || b_block || answer_block;
    end
  end

  assign report_valid_o = report_valid_q && clk_en_i;
  assign report_o = report_q;

  // ---------------------------------------------------------------------------
  // Blocked queues
  // ---------------------------------------------------------------------------

  logic [NumQueues-1:0] blocked;
  logic blocked_idle;
  logic [BlockResumeWays-1:0] block_resume_valid;
  logic [BlockResumeWays-1:0][QueueW-1:0] block_resume_queue;

  trm_ordering_blocked u_blocked (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .clk_en_i              (clk_en_i),
      .retire_valid_i        (c1_valid_q),
      .retire_queue_i        (c1_queue_q),
      .retire_tracked_i      (c1_tracked_q),
      .retire_entry_i        (c1_entry_q),
      .retire_select_i       (c1_select_q),
      .queue_i               (b_op_q.queue),
      .count_i               (counts_op),
      .count_select_i        (join_select),
      .block_i               (b_block),
      .block_total_i         (wait_kind != ParkEntry),
      .block_entry_i         (sel_index),
      .block_select_i        (wait_select),
      .block_switched_i      (whole_switch),
      .block_count_i         (park_count),
      .slot_resume_i         (slot_resume),
      .slot_resume_queue_i   (slot_resume_queue),
      .release_resume_i      (release_resume),
      .release_resume_queue_i(release_resume_queue),
      .blocked_o             (blocked),
      .queue_waits_total_o   (park_quiet),
      .head_done_o           (head_done_set),
      .head_done_queue_o     (head_done_queue),
      .resume_valid_o        (block_resume_valid),
      .resume_queue_o        (block_resume_queue),
      .idle_o                (blocked_idle)
  );

  assign resume_valid_o = {answer_resume, block_resume_valid};
  assign resume_queue_o = {answer_resume_queue, block_resume_queue};

  // ---------------------------------------------------------------------------
  // Fenced bits
  // ---------------------------------------------------------------------------

  logic fenced_idle;

  trm_ordering_fenced u_fenced (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .queue_i         (b_op_q.queue),
      .entry_i         (sel_index),
      .busy_i          (busy),
      .free_pick_i     (free_pick),
      .park_entry_i    (park && (park_kind == ParkEntry)),
      .fence_i         (fence_applied),
      .count_new_i     (counts_op && is_counted && !hit),
      .any_free_i      (any_free),
      .fenced_o        (fenced_row),
      .overflow_o      (overflow),
      .release_i       (release_go && release_unfence),
      .release_queue_i (unfence_queue),
      .release_entry_i (unfence_entry),
      .release_waited_i(unfence_waited),
      .idle_o          (fenced_idle)
  );

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------

  trm_issue_t b_issue_data;
  logic issue_idle;

  assign b_issue_data.op = b_op_q;
  assign b_issue_data.tag = tag_head;
  assign b_issue_data.dest_slot = sel_index;
  assign b_issue_data.tracked = |sel;
  assign b_issue_data.count_select = join_select;

  trm_ordering_issue u_issue (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .clk_en_i              (clk_en_i),
      .decided_valid_i       (b_issue),
      .decided_ready_o       (b_issue_ready),
      .decided_i             (b_issue_data),
      .release_valid_i       (release_valid),
      .release_go_o          (release_go),
      .release_i             (release_issue),
      .release_queue_o       (unfence_queue),
      .release_entry_o       (unfence_entry),
      .release_resume_o      (release_resume),
      .release_resume_queue_o(release_resume_queue),
      .issue_valid_o         (issue_valid_o),
      .issue_ready_i         (issue_ready_i),
      .issue_o               (issue_o),
      .idle_o                (issue_idle)
  );

  // ---------------------------------------------------------------------------
  // Counter commands
  // ---------------------------------------------------------------------------

  logic ctr_push;
  trm_ctr_cmd_t ctr_in;
  logic ctr_out_valid;

  assign ctr_push = b_counter;

  always_comb begin
    ctr_in.cmd = b_op_q.cmd;
    ctr_in.queue = b_op_q.queue;
    ctr_in.ring_index = b_op_q.ring_index;
    if (is_post) begin
      ctr_in.kind = CTR_CMD_POST;
    end else if (b_op_q.cmd.opcode == OP_CTR_SET) begin
      ctr_in.kind = CTR_CMD_SET;
    end else begin
      ctr_in.kind = CTR_CMD_ADD;
    end
  end

  trm_fifo #(
      .Width($bits(trm_ctr_cmd_t)),
      .Depth(CtrDepth)
  ) u_ctr_cmd (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ctr_push),
      .in_ready_o (ctr_in_ready),
      .in_data_i  (ctr_in),
      .out_valid_o(ctr_out_valid),
      .out_ready_i(ctr_cmd_ready_i && clk_en_i),
      .out_data_o (ctr_cmd_o),
      .count_o    (ctr_count)
  );

  assign ctr_cmd_valid_o = ctr_out_valid && clk_en_i;

  // ---------------------------------------------------------------------------
  // Retirement
  // ---------------------------------------------------------------------------

  assign trk_cpl_ready_o = clk_en_i && merge_ready;
  assign cpl_accept = trk_cpl_valid_i && trk_cpl_ready_o;

  // ---------------------------------------------------------------------------
  // Completion merge
  // ---------------------------------------------------------------------------

  logic merge_idle;
  trm_op_t own_op;

  // A post with no trigger slot left completes at once with its own status
  always_comb begin
    own_op = b_op_q;
    if (post_fail) begin
      own_op.status = ST_NO_TRIGGER_SLOT;
    end
  end

  trm_ordering_merge u_merge (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clk_en_i       (clk_en_i),
      .trk_cpl_valid_i(trk_cpl_valid_i),
      .trk_cpl_i      (trk_cpl_i),
      .cpl_accept_i   (cpl_accept),
      .merge_ready_o  (merge_ready),
      .done_valid_i   (done_valid),
      .done_op_i      (done_op),
      .done_go_o      (done_go),
      .own_valid_i    (b_complete),
      .own_ready_o    (b_cpl_ready),
      .own_op_i       (own_op),
      .ctr_cpl_valid_o(ctr_cpl_valid_o),
      .ctr_cpl_ready_i(ctr_cpl_ready_i),
      .ctr_cpl_o      (ctr_cpl_o),
      .evt_cpl_valid_o(evt_cpl_valid_o),
      .evt_cpl_ready_i(evt_cpl_ready_i),
      .evt_cpl_o      (evt_cpl_o),
      .idle_o         (merge_idle)
  );

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  logic rsp_valid_q;
  trm_reg_rsp_t rsp_q;
  logic reg_accept;
  logic running_q;

  // Take no request until the first cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  assign reg_req_ready_o = clk_en_i && running_q && !rsp_valid_q;
  assign reg_accept = reg_req_valid_i && reg_req_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= reg_accept;
    end
  end

  // Parked operations, the only register of the window
  always_ff @(posedge clk_i) begin
    if (reg_accept) begin
      rsp_q.error <= (reg_req_i.addr != OrdRegParked);
      rsp_q.rdata <= ((reg_req_i.addr == OrdRegParked) && !reg_req_i.write)
                     ? RegDataW'(park_used) : '0;
    end
  end

  assign reg_rsp_valid_o = rsp_valid_q && clk_en_i;
  assign reg_rsp_o = rsp_q;

  // The control unit decodes the window, the only register is read-only, and
  // a completion does not say whether its operation was released
  // verilator lint_off UNUSEDSIGNAL
  logic unused_bits;
  assign unused_bits = ^{reg_req_i.window, reg_req_i.wdata, reg_req_i.wstrb, tag_count,
                         done_op.released};
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Idle and errors
  // ---------------------------------------------------------------------------

  assign idle_o = !a_valid && !b_valid_q && !c1_valid_q && !park_busy_o && issue_idle
                  && fenced_idle && !report_valid_q && blocked_idle
                  && merge_idle && !rsp_valid_q && answers_idle && !ctr_out_valid;
  assign err_o = '0;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `TRM_ASSERT(TagOnHand_A, tag_take |-> tag_avail)
  `TRM_ASSERT(OneEntryPerDest_A, $onehot0(match))
  `TRM_ASSERT(TotalCoversEntries_A,
              b_valid_q |-> (32'(total_cur) + 32'(total_old) >= 32'(count[sel_index])))
  `TRM_ASSERT(ReleaseNeverDropped_A, (b_valid_q && b_op_q.released) |-> !stale && !b_block)
  `TRM_ASSERT(BlockOnlyRing_A, b_block |-> (is_ring && (!ring_avail || whole_after)) || is_disable)
  `TRM_ASSERT(EventNeverParks_A, park |-> !is_disable)
  `TRM_ASSERT(BlockedQueueQuiet_A,
              (b_go && is_ring && !stale) |-> !blocked[b_op_q.queue] || (b_op_q.status != ST_OK))
  `TRM_ASSERT(
      ResumeAfterReport_A,
      (resume_valid_o[BlockResumeWays-1] && report_valid_o) |-> (report_q.queue != resume_queue_o[BlockResumeWays-1]) || !report_q.rewind)
  `TRM_ASSERT(
      AnswerResumeAfterReport_A,
      (resume_valid_o[AnswerResumeWay] && report_valid_o) |-> (report_q.queue != resume_queue_o[AnswerResumeWay]) || !report_q.rewind)
  `TRM_ASSERT(PostNeverParks_A, (b_go && is_post) |-> !park && !counts_op)
  `TRM_ASSERT(AnswerWaitOnlyRing_A, answer_block |-> (is_ring || is_disable))
  `TRM_ASSERT(AnswerWaitChangesNothing_A, answer_block |-> !fence_applied && !counts_op && !park)
  `TRM_ASSERT(CounterCommandRoom_A, ctr_push |-> ctr_in_ready)
  `TRM_ASSERT(CounterNeverWaits_A, (b_valid_q && to_counter) |-> ctr_in_ready)
  `TRM_ASSERT(ReleaseOnlyFromSlot_A, rel_ready_o |-> reserve_avail)
  `TRM_COVER(Block_C, b_block)
  `TRM_COVER(StaleDropped_C, b_go && stale)
  `TRM_ASSERT(OneResponse_A, reg_rsp_valid_o |=> !reg_rsp_valid_o)
  `TRM_COVER(CountBesideRetire_C,
             counts_op && c1_same_queue && c1_tracked_q && (c1_entry_q == sel_index) && (|sel))
  `TRM_COVER(ReleaseOnRetire_C, release_go && cpl_accept)
  `TRM_COVER(TableFull_C, counts_op && is_counted && !hit && !any_free)

  // Independent counts for the fence and retirement properties. An entry's
  // pre-fence number counts the operations issued to it before the queue's
  // latest fence and not yet retired. A retirement is taken off it first,
  // because while it is nonzero nothing later may have issued to the entry. A
  // parked operation counts as issued when it leaves its slot.
`ifndef SYNTHESIS
  count_t pre_fence[NumQueues][DestEntries];
  count_t since_fence[NumQueues][DestEntries];
  count_t outstanding[NumQueues][QueueCounts];
  logic retire_tracked;
  logic issue_here;
  logic release_here;
  logic issue_passes;
  logic release_passes;

  assign retire_tracked = cpl_accept && trk_cpl_i.tracked;
  assign issue_here = retire_tracked && (trk_cpl_i.queue == b_op_q.queue)
                      && (trk_cpl_i.dest_slot == sel_index);
  assign release_here = retire_tracked && (trk_cpl_i.queue == release_issue.op.queue)
                        && (trk_cpl_i.dest_slot == release_issue.dest_slot);
  assign issue_passes = b_issue && (|sel)
                        && (pre_fence[b_op_q.queue][sel_index] > count_t'(issue_here));
  assign release_passes = release_go && release_issue.tracked
      && (pre_fence[release_issue.op.queue][release_issue.dest_slot] > count_t'(release_here));

  // The counts are updated in order within the cycle, so they use blocking
  // assignments
  // verilator lint_off BLKSEQ
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        for (int unsigned k = 0; k < QueueCounts; k++) begin
          outstanding[q][k] = '0;
        end
        for (int unsigned e = 0; e < DestEntries; e++) begin
          pre_fence[q][e]   = '0;
          since_fence[q][e] = '0;
        end
      end
    end else begin
      if (retire_tracked) begin
        if (pre_fence[trk_cpl_i.queue][trk_cpl_i.dest_slot] != '0) begin
          pre_fence[trk_cpl_i.queue][trk_cpl_i.dest_slot]--;
        end else begin
          since_fence[trk_cpl_i.queue][trk_cpl_i.dest_slot]--;
        end
      end
      if (b_issue && (|sel)) begin
        since_fence[b_op_q.queue][sel_index]++;
      end
      if (release_go && release_issue.tracked) begin
        since_fence[release_issue.op.queue][release_issue.dest_slot]++;
      end
      if (fence_applied) begin
        for (int unsigned e = 0; e < DestEntries; e++) begin
          pre_fence[b_op_q.queue][e] += since_fence[b_op_q.queue][e];
          since_fence[b_op_q.queue][e] = '0;
        end
      end
      if (counts_op) begin
        outstanding[b_op_q.queue][join_select]++;
      end
      if (cpl_accept) begin
        outstanding[trk_cpl_i.queue][trk_cpl_i.count_select]--;
      end
    end
  end
  // verilator lint_on BLKSEQ

  // Nothing passes a fence to a fenced destination
  `TRM_ASSERT(NothingPassesFence_A, !issue_passes && !release_passes)

  // Every counted operation retires exactly once
  `TRM_ASSERT(RetireOnlyIssued_A,
              !cpl_accept || (outstanding[trk_cpl_i.queue][trk_cpl_i.count_select] != '0))
  `TRM_ASSERT(
      CountMatchesIssued_A,
      !b_valid_q || ((total_of[0] == outstanding[b_op_q.queue][0]) && (total_of[1] == outstanding[b_op_q.queue][1])))
`endif

  `TRM_ASSERT_KNOWN(OpValidKnown_A, op_valid_i)
  `TRM_ASSERT_KNOWN(CplValidKnown_A, trk_cpl_valid_i)
  `TRM_ASSERT_KNOWN(IssueReadyKnown_A, issue_ready_i)

endmodule
