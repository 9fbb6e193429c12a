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
    output logic             ctr_cmd_valid_o,
    input  logic             ctr_cmd_ready_i,
    output trm_ctr_cmd_t     ctr_cmd_o,
    input  logic             post_answer_valid_i,
    input  trm_post_answer_t post_answer_i,

    // releases that each queue can take, and trigger slots coming back
    output logic             [NumQueues-1:0] rel_open_o,
    output logic                             slot_return_valid_o,
    output trm_slot_return_t                 slot_return_o,

    // disable sweeps of the trigger slots
    output logic              sweep_valid_o,
    input  logic              sweep_ready_i,
    output logic [QueueW-1:0] sweep_queue_o,
    input  logic              sweep_done_valid_i,
    input  logic [QueueW-1:0] sweep_done_queue_i,

    output logic park_busy_o
);

  localparam int unsigned SlotW = (NumParking > 1) ? $clog2(NumParking) : 1;
  // Counter commands toward the counter unit, one more than a stream needs,
  // so that an add or set enters the decision stage only with room kept for it
  localparam int unsigned CtrDepth = 3;
  localparam int unsigned CtrCountW = $clog2(CtrDepth + 1);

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

  logic ring_avail;
  logic [SlotW-1:0] ring_slot;
  logic kept_avail;
  logic [SlotW-1:0] kept_slot;
  logic kept_queue;
  logic [NumQueues-1:0] kept_queues;
  logic retry_valid;
  logic [SlotW-1:0] retry_slot;
  trm_op_t retry_op;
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
  logic [NumQueues-1:0] disabling;

  logic b_valid_q;
  logic b_go;
  logic b_retry_q;
  logic [SlotW-1:0] b_slot_q;
  trm_op_t b_op_q;
  decide_e decide;
  logic park;
  logic [SlotW-1:0] park_slot;
  park_kind_e park_kind;
  park_kind_e wait_kind;
  logic [DestSlotW-1:0] sel_index;
  logic [DestEntries-1:0] sel;
  logic join_select;
  logic wait_select;
  count_t park_count;
  logic counts_op;
  logic advance;
  logic take_retry;
  logic take_release;
  logic take_new;
  logic cpl_accept;
  logic fence_applied;
  logic [QueueW-1:0] unfence_queue;
  logic [DestSlotW-1:0] unfence_entry;
  logic unfence_waited;

  trm_ordering_park u_park (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ring_avail_o     (ring_avail),
      .ring_slot_o      (ring_slot),
      .kept_avail_o     (kept_avail),
      .kept_slot_o      (kept_slot),
      .queue_i          (b_op_q.queue),
      .kept_queue_o     (kept_queue),
      .kept_queues_o    (kept_queues),
      .retry_valid_o    (retry_valid),
      .retry_slot_o     (retry_slot),
      .retry_op_o       (retry_op),
      .retry_take_i     (take_retry),
      .disabling_i      (disabling),
      .decide_i         (b_go),
      .retry_i          (b_retry_q),
      .retry_held_i     (b_slot_q),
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
      .count_tracked_i  (|sel),
      .count_entry_i    (sel_index),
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
  // Posts and sweeps
  // ---------------------------------------------------------------------------

  logic post_send;
  logic once_leave;
  logic park_leave;
  logic answer_block;
  logic room_block;
  logic trigger_credit;
  logic [$clog2(NumTriggered + 1)-1:0] trigger_free;
  logic post_room;
  logic open_posts;
  logic [NumQueues-1:0] unanswered;
  logic [NumQueues-1:0] swept;
  logic [NumQueues-1:0] event_hold;
  logic answer_resume;
  logic [QueueW-1:0] answer_resume_queue;
  logic posts_idle;
  logic sweep_idle;
  logic ctr_in_ready;
  logic slot_return_q;
  trm_slot_return_t slot_return_data_q;
  logic is_disabled_event;
  logic disable_seen;
  logic event_taken;

  // A parked release at once closes its post when it leaves the slot
  assign park_leave = release_go && release_issue.op.released && release_issue.op.rel_info.at_once;
  assign event_hold = ~swept | kept_queues;

  trm_ordering_posts u_posts (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clk_en_i          (clk_en_i),
      .answer_valid_i    (post_answer_valid_i),
      .answer_i          (post_answer_i),
      .slot_free_i       (slot_return_q && !slot_return_data_q.handback),
      .decide_queue_i    (b_op_q.queue),
      .post_send_i       (post_send),
      .once_leave_i      (once_leave),
      .answer_block_i    (answer_block),
      .room_block_i      (room_block),
      .event_block_i     (answer_block && is_disabled_event),
      .park_leave_i      (park_leave),
      .park_leave_queue_i(release_issue.op.queue),
      .event_hold_i      (event_hold),
      .ctr_room_i        (ctr_in_ready),
      .trigger_credit_o  (trigger_credit),
      .trigger_credits_o (trigger_free),
      .post_room_o       (post_room),
      .open_o            (open_posts),
      .unanswered_o      (unanswered),
      .resume_valid_o    (answer_resume),
      .resume_queue_o    (answer_resume_queue),
      .idle_o            (posts_idle)
  );

  trm_ordering_sweep u_sweep (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clk_en_i     (clk_en_i),
      .mark_i       (b_go && disable_seen),
      .taken_i      (event_taken),
      .queue_i      (b_op_q.queue),
      .unanswered_i (unanswered),
      .sweep_valid_o(sweep_valid_o),
      .sweep_ready_i(sweep_ready_i),
      .sweep_queue_o(sweep_queue_o),
      .done_valid_i (sweep_done_valid_i),
      .done_queue_i (sweep_done_queue_i),
      .disabling_o  (disabling),
      .swept_o      (swept),
      .idle_o       (sweep_idle)
  );

  // ---------------------------------------------------------------------------
  // Table read
  // ---------------------------------------------------------------------------

  // A list release whose wait ended goes first, then a release, then a ring
  // command. A release never waits here: one that must wait and cannot park
  // is handed back. An add or set enters only with room on ctr_cmd for it and
  // for a counter command still in the decision stage, so it never waits
  // there, and a post enters without room, because it waits in its queue.
  logic release_in;
  logic new_go;
  logic a_add_set;
  logic b_holds_counter;
  logic ctr_space;
  logic [CtrCountW-1:0] ctr_count;

  assign a_add_set = (a_op.status == ST_OK) && (a_op.event_type == EV_COMPLETION) && !a_op.released
                     && !a_op.cmd.flags.triggered
                     && ((a_op.cmd.opcode == OP_CTR_ADD) || (a_op.cmd.opcode == OP_CTR_SET));
  assign release_in = rel_valid_i && clk_en_i;
  assign b_holds_counter = b_valid_q && (b_op_q.status == ST_OK)
                           && (b_op_q.event_type == EV_COMPLETION) && !b_op_q.released
                           && (b_op_q.cmd.flags.triggered || (b_op_q.cmd.opcode == OP_CTR_ADD)
                               || (b_op_q.cmd.opcode == OP_CTR_SET));
  assign ctr_space = (32'(ctr_count) + 32'(b_holds_counter)) < CtrDepth;
  assign new_go = a_valid && (!a_add_set || ctr_space);
  assign advance = (!b_valid_q || b_go) && (retry_valid || release_in || new_go);
  assign take_retry = advance && retry_valid;
  assign take_release = advance && !retry_valid && release_in;
  assign take_new = advance && !retry_valid && !release_in;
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
  logic head_event;
  logic head_done_event;
  logic count_switch;
  logic is_fence;
  logic head_clear;
  logic head_done_set;
  logic [QueueW-1:0] head_done_queue;

  // Read again while the decision stage waits, so retirements are never missed
  assign table_re = advance || (b_valid_q && !b_go);
  always_comb begin
    if (take_retry) begin
      table_raddr = retry_op.queue;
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
      .head_event_o    (head_event),
      .switch_i        (count_switch),
      .switch_fence_i  (is_fence),
      .head_clear_i    (head_clear),
      .drained_i       (head_done_set),
      .drained_queue_i (head_done_queue),
      .drained_event_i (head_done_event)
  );

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------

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
        b_op_q <= retry_op;
      end else if (take_release) begin
        b_op_q <= rel_i;
      end else begin
        b_op_q <= a_op;
      end
      b_slot_q <= retry_slot;
    end
  end

  // Replay epochs, one per queue
  logic [NumQueues-1:0][EpochW-1:0] epoch_q;

  logic [DestEntries-1:0] busy;
  logic [DestEntries-1:0] free_pick;
  logic [DestEntries-1:0] fenced_row;
  logic hit;
  logic any_free;
  logic overflow;
  logic c1_same_queue;
  logic must_wait;
  logic stale;
  logic is_ring;
  logic is_post;
  logic is_disable;
  logic needs_tag;
  logic is_counted;
  logic to_counter;
  logic cancel;
  logic post_fail;
  logic answer_wait;
  logic head_done_here;
  logic whole_after;
  logic whole_switch;

  trm_ordering_decide u_decide (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .valid_i             (b_valid_q),
      .op_i                (b_op_q),
      .retry_i             (b_retry_q),
      .table_i             (table_now),
      .retired_i           (retired_now),
      .c1_valid_i          (c1_valid_q),
      .c1_queue_i          (c1_queue_q),
      .c1_tracked_i        (c1_tracked_q),
      .c1_entry_i          (c1_entry_q),
      .c1_select_i         (c1_select_q),
      .select_i            (cur_select),
      .fence_switched_i    (fence_switched),
      .head_done_i         (head_done),
      .head_event_i        (head_event),
      .fenced_i            (fenced_row),
      .overflow_i          (overflow),
      .epoch_i             (epoch_q[b_op_q.queue]),
      .open_i              (open_posts),
      .disabling_i         (disabling[b_op_q.queue]),
      .swept_i             (swept[b_op_q.queue]),
      .kept_queue_i        (kept_queue),
      .trigger_credit_i    (trigger_credit),
      .post_room_i         (post_room),
      .ring_avail_i        (ring_avail),
      .kept_avail_i        (kept_avail),
      .decide_o            (decide),
      .wait_kind_o         (wait_kind),
      .must_wait_o         (must_wait),
      .stale_o             (stale),
      .sel_o               (sel),
      .sel_index_o         (sel_index),
      .hit_o               (hit),
      .busy_o              (busy),
      .free_pick_o         (free_pick),
      .any_free_o          (any_free),
      .join_select_o       (join_select),
      .wait_select_o       (wait_select),
      .park_count_o        (park_count),
      .table_o             (table_wdata),
      .c1_same_queue_o     (c1_same_queue),
      .is_ring_o           (is_ring),
      .is_post_o           (is_post),
      .is_fence_o          (is_fence),
      .is_disable_o        (is_disable),
      .is_disabled_event_o (is_disabled_event),
      .needs_tag_o         (needs_tag),
      .is_counted_o        (is_counted),
      .to_counter_o        (to_counter),
      .cancel_o            (cancel),
      .post_fail_o         (post_fail),
      .answer_wait_o       (answer_wait),
      .head_done_here_o    (head_done_here),
      .whole_after_o       (whole_after),
      .whole_switch_o      (whole_switch),
      .disable_seen_o      (disable_seen)
  );

  // Move on once every outlet the kind can use is free, with no term of this
  // cycle's retirement so that the tracker's completion stays off this path.
  // A stale operation, a wait and a handback need no outlet.
  logic b_issue_ready;
  logic merge_ready;
  logic b_cpl_ready;
  logic b_issue;
  logic b_complete;
  logic b_block;
  logic b_wait;
  logic b_handback;
  logic park_want;
  logic reported;
  logic b_counter;
  logic no_outlet;

  assign no_outlet = stale || (decide == DecideBlock) || (decide == DecideAnswerWait)
                     || (decide == DecideRoomWait) || (decide == DecideHandback)
                     || (decide == DecideParkRelease) || (decide == DecideParkDrain);
  assign b_go = b_valid_q && (no_outlet
                              || ((!needs_tag || (tag_avail && b_issue_ready))
                                  && (needs_tag || to_counter || b_cpl_ready)
                                  && (!to_counter || ctr_in_ready)
                                  && (!park_want || b_op_q.released || ring_avail)));

  assign b_issue = b_go && (decide == DecideIssue);
  assign b_block = b_go && (decide == DecideBlock);
  // A fence applies when it switches, also when it blocks, and not again when
  // it comes back with its wait drained. A fence that waits for its open
  // posts does not apply.
  assign fence_applied = b_go && !stale && is_fence && !head_done_here && !whole_after
                         && !answer_wait;
  assign b_complete = b_go && (decide == DecideComplete);
  assign b_counter = b_go && (decide == DecideCounter);
  assign b_handback = b_go && (decide == DecideHandback);
  assign answer_block = b_go && (decide == DecideAnswerWait);
  assign room_block = b_go && (decide == DecideRoomWait);
  assign post_send = b_counter && is_post;
  assign once_leave = b_go && b_op_q.released && b_op_q.rel_info.at_once
                      && ((decide == DecideIssue) || (decide == DecideComplete));
  assign counts_op = b_go && ((decide == DecideIssue) || (decide == DecideParkEntry));
  assign tag_take = counts_op;
  assign park_want = (decide == DecideParkEntry) || (decide == DecideParkFence)
                     || (decide == DecideParkQueue) || (decide == DecideParkDrain)
                     || (decide == DecideParkRelease);
  assign count_switch = b_go && !stale && whole_switch && !answer_wait;
  assign park = b_go && park_want;
  assign b_wait = b_go && is_ring && (park || b_block || answer_block || room_block);
  assign reported = (is_ring && !stale) || is_disable;
  assign head_clear = b_go && reported && !answer_wait;
  assign event_taken = b_go && is_disabled_event && !answer_wait && (decide == DecideComplete);

  // Releases park in a kept slot, a retried one in its own
  always_comb begin
    if (b_retry_q) begin
      park_slot = b_slot_q;
    end else if (b_op_q.released) begin
      park_slot = kept_slot;
    end else begin
      park_slot = ring_slot;
    end
  end

  always_comb begin
    case (decide)
      DecideParkEntry: park_kind = ParkEntry;
      DecideParkFence: park_kind = ParkFence;
      DecideParkDrain: park_kind = ParkDrain;
      DecideParkRelease: park_kind = ParkRelease;
      default: park_kind = ParkQueue;
    endcase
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

  // Return the slot of every release that reached the decision stage, once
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
      report_q.taken  <= !b_block && !answer_block && !room_block;
      report_q.rewind <= b_wait || b_block || answer_block;
    end
  end

  assign report_valid_o = report_valid_q && clk_en_i;
  assign report_o = report_q;

  // ---------------------------------------------------------------------------
  // Release waits
  // ---------------------------------------------------------------------------

  // A handed-back release keeps its queue's bit clear until the count that it
  // waits for reaches zero. A queue that is disabling takes every release.
  logic [NumQueues-1:0] release_waits;
  logic [NumQueues-1:0] rel_open_q;

  // verilator lint_off PINCONNECTEMPTY
  trm_ordering_blocked u_release_wait (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .clk_en_i              (clk_en_i),
      .retire_valid_i        (c1_valid_q),
      .retire_queue_i        (c1_queue_q),
      .retire_tracked_i      (c1_tracked_q),
      .retire_entry_i        (c1_entry_q),
      .retire_select_i       (c1_select_q),
      .queue_i               (b_op_q.queue),
      .count_i               (1'b0),
      .count_select_i        (1'b0),
      .block_i               (b_handback),
      .block_total_i         (wait_kind == ParkDrain),
      .block_entry_i         (sel_index),
      .block_select_i        (wait_select),
      .block_switched_i      (1'b0),
      .block_event_i         (1'b0),
      .block_count_i         (park_count),
      .slot_resume_i         (1'b0),
      .slot_resume_queue_i   ('0),
      .release_resume_i      (1'b0),
      .release_resume_queue_i('0),
      .blocked_o             (release_waits),
      .queue_waits_total_o   (),
      .head_done_o           (),
      .head_done_queue_o     (),
      .head_done_event_o     (),
      .resume_valid_o        (),
      .resume_queue_o        (),
      .idle_o                ()
  );
  // verilator lint_on PINCONNECTEMPTY

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_open_q <= '0;
    end else begin
      rel_open_q <= ~release_waits | disabling;
    end
  end

  assign rel_open_o = rel_open_q;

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
      .block_event_i         (is_disable),
      .block_count_i         (park_count),
      .slot_resume_i         (slot_resume),
      .slot_resume_queue_i   (slot_resume_queue),
      .release_resume_i      (release_resume),
      .release_resume_queue_i(release_resume_queue),
      .blocked_o             (blocked),
      .queue_waits_total_o   (park_quiet),
      .head_done_o           (head_done_set),
      .head_done_queue_o     (head_done_queue),
      .head_done_event_o     (head_done_event),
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
    ctr_in.count_select = cur_select;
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

  assign trk_cpl_ready_o = clk_en_i && merge_ready && !done_valid;
  assign cpl_accept = trk_cpl_valid_i && trk_cpl_ready_o;

  // ---------------------------------------------------------------------------
  // Completion merge
  // ---------------------------------------------------------------------------

  logic merge_idle;
  trm_op_t own_op;

  // A post with no trigger slot left completes at once with its own status,
  // and a release or post of a disabling queue as cancelled
  always_comb begin
    own_op = b_op_q;
    if (post_fail) begin
      own_op.status = ST_NO_TRIGGER_SLOT;
    end else if (cancel) begin
      own_op.status = ST_CANCELLED;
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

  // Parked operations and free trigger slots, both read-only
  always_ff @(posedge clk_i) begin
    if (reg_accept) begin
      rsp_q.error <= (reg_req_i.addr != OrdRegParked) && (reg_req_i.addr != OrdRegTriggerFree);
      if (reg_req_i.write) begin
        rsp_q.rdata <= '0;
      end else if (reg_req_i.addr == OrdRegParked) begin
        rsp_q.rdata <= RegDataW'(park_used);
      end else if (reg_req_i.addr == OrdRegTriggerFree) begin
        rsp_q.rdata <= RegDataW'(trigger_free);
      end else begin
        rsp_q.rdata <= '0;
      end
    end
  end

  assign reg_rsp_valid_o = rsp_valid_q && clk_en_i;
  assign reg_rsp_o = rsp_q;

  // The control unit decodes the window, both registers are read-only, and
  // a completion does not say whether its operation was released
  // verilator lint_off UNUSEDSIGNAL
  logic unused_bits;
  assign unused_bits = ^{reg_req_i.window, reg_req_i.wdata, reg_req_i.wstrb, tag_count,
                         done_op.released, done_op.rel_info, hit, must_wait, is_counted};
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Idle and errors
  // ---------------------------------------------------------------------------

  assign idle_o = !a_valid && !b_valid_q && !c1_valid_q && !park_busy_o && issue_idle
                  && fenced_idle && !report_valid_q && blocked_idle
                  && merge_idle && !rsp_valid_q && posts_idle && sweep_idle && !ctr_out_valid
                  && !slot_return_q;
  assign err_o = '0;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `TRM_ASSERT(TagOnHand_A, tag_take |-> tag_avail)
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
  `TRM_ASSERT(AnswerWaitChangesNothing_A, answer_block |-> !fence_applied && !counts_op && !park)
  `TRM_ASSERT(CounterCommandRoom_A, ctr_push |-> ctr_in_ready)
  `TRM_ASSERT(CounterNeverWaits_A, (b_valid_q && to_counter) |-> ctr_in_ready)
  `TRM_ASSERT(RoomWaitOnlyPost_A, room_block |-> is_post && is_ring)
  `TRM_ASSERT(HandbackOnlyRelease_A, b_handback |-> b_op_q.released && !b_retry_q)
  `TRM_ASSERT(ReleaseNeverWaitsAtInput_A, (rel_valid_i && clk_en_i && (!b_valid_q || b_go) && !retry_valid) |-> rel_ready_o)
  `TRM_ASSERT(OnlyDisablingCancels_A, (b_go && cancel && !b_op_q.rel_info.cancelled) |-> disabling[b_op_q.queue])
  `TRM_ASSERT(OpenWhileDisabling_A, ((disabling & $past(disabling)) & ~rel_open_o) == '0)
  `TRM_COVER(Block_C, b_block)
  `TRM_COVER(Handback_C, b_handback)
  `TRM_COVER(ReleaseParks_C, park && b_op_q.released && !b_retry_q)
  `TRM_COVER(OnceParks_C, park && b_op_q.released && b_op_q.rel_info.at_once)
  `TRM_COVER(CancelRelease_C, b_go && b_op_q.released && cancel)
  `TRM_COVER(SweepSent_C, sweep_valid_o && sweep_ready_i)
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
      !b_valid_q || ((u_decide.total_of[0] == outstanding[b_op_q.queue][0]) && (u_decide.total_of[1] == outstanding[b_op_q.queue][1])))
`endif

  `TRM_ASSERT_KNOWN(OpValidKnown_A, op_valid_i)
  `TRM_ASSERT_KNOWN(CplValidKnown_A, trk_cpl_valid_i)
  `TRM_ASSERT_KNOWN(IssueReadyKnown_A, issue_ready_i)

endmodule
