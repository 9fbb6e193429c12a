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

    // retirements and completion records from the tracker, merged
    // completions out
    input  logic        trk_retire_valid_i,
    output logic        trk_retire_ready_o,
    input  trm_retire_t trk_retire_i,
    input  logic        trk_cpl_valid_i,
    output logic        trk_cpl_ready_o,
    input  trm_cpl_t    trk_cpl_i,
    output logic        ctr_cpl_valid_o,
    input  logic        ctr_cpl_ready_i,
    output trm_cpl_t    ctr_cpl_o,
    output logic        evt_cpl_valid_o,
    input  logic        evt_cpl_ready_i,
    output trm_cpl_t    evt_cpl_o,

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

  // ---------------------------------------------------------------------------
  // Tags
  // ---------------------------------------------------------------------------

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
  // Decision stage
  // ---------------------------------------------------------------------------

  logic retry_valid;
  logic retry_take;
  logic [SlotW-1:0] retry_slot;
  trm_op_t retry_op;
  logic table_re;
  logic [QueueW-1:0] table_raddr;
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
  logic [DestEntries-1:0] fenced_row;
  logic overflow;
  logic open_posts;
  logic kept_queue;
  logic [NumQueues-1:0] disabling;
  logic [NumQueues-1:0] swept;
  logic trigger_credit;
  logic post_room;
  logic ring_avail;
  logic [SlotW-1:0] ring_slot;
  logic kept_avail;
  logic [SlotW-1:0] kept_slot;
  logic b_issue_ready;
  logic b_cpl_ready;
  logic ctr_in_ready;
  logic [CtrCountW-1:0] ctr_count;
  logic [CtrCountW-1:0] ctr_adds;
  logic [CtrCountW-1:0] ctr_posts_q;

  logic b_valid;
  trm_op_t b_op;
  trm_op_t own_op;
  logic b_retry;
  logic [SlotW-1:0] b_slot;
  logic b_go;
  logic b_issue;
  logic b_complete;
  logic b_counter;
  logic b_block;
  logic b_handback;
  logic answer_block;
  logic room_block;
  logic event_block;
  logic post_send;
  logic once_leave;
  logic counts_op;
  logic count_new;
  logic park;
  park_kind_e park_kind;
  logic [SlotW-1:0] park_slot;
  logic count_switch;
  logic fence_applied;
  logic head_clear;
  logic head_decided;
  logic disable_mark;
  logic event_taken;
  logic is_fence;
  logic is_disable;
  trm_ctr_cmd_t ctr_in;
  trm_issue_t issue_data;
  logic ring_live;
  park_kind_e wait_kind;
  logic whole_switch;
  logic [DestEntries-1:0] sel;
  logic [DestSlotW-1:0] sel_index;
  logic [DestEntries-1:0] busy;
  logic [DestEntries-1:0] free_pick;
  logic any_free;
  logic join_select;
  logic wait_select;
  count_t park_count;
  logic report_valid;
  logic slot_return_valid;
  trm_slot_return_t slot_return;
  logic decide_idle;

  trm_ordering_decide u_decide (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clk_en_i           (clk_en_i),
      .op_valid_i         (op_valid_i),
      .op_ready_o         (op_ready_o),
      .op_i               (op_i),
      .rel_valid_i        (rel_valid_i),
      .rel_ready_o        (rel_ready_o),
      .rel_i              (rel_i),
      .retry_valid_i      (retry_valid),
      .retry_take_o       (retry_take),
      .retry_op_i         (retry_op),
      .retry_slot_i       (retry_slot),
      .table_re_o         (table_re),
      .table_raddr_o      (table_raddr),
      .table_i            (table_now),
      .retired_i          (retired_now),
      .c1_valid_i         (c1_valid_q),
      .c1_queue_i         (c1_queue_q),
      .c1_tracked_i       (c1_tracked_q),
      .c1_entry_i         (c1_entry_q),
      .c1_select_i        (c1_select_q),
      .select_i           (cur_select),
      .fence_switched_i   (fence_switched),
      .head_done_i        (head_done),
      .head_event_i       (head_event),
      .fenced_i           (fenced_row),
      .overflow_i         (overflow),
      .open_i             (open_posts),
      .kept_queue_i       (kept_queue),
      .disabling_i        (disabling),
      .swept_i            (swept),
      .trigger_credit_i   (trigger_credit),
      .post_room_i        (post_room),
      .ring_avail_i       (ring_avail),
      .ring_slot_i        (ring_slot),
      .kept_avail_i       (kept_avail),
      .kept_slot_i        (kept_slot),
      .tag_avail_i        (tag_avail),
      .tag_i              (tag_head),
      .issue_ready_i      (b_issue_ready),
      .cpl_ready_i        (b_cpl_ready),
      .ctr_ready_i        (ctr_in_ready),
      .ctr_adds_i         (ctr_adds),
      .valid_o            (b_valid),
      .op_o               (b_op),
      .own_op_o           (own_op),
      .retry_o            (b_retry),
      .slot_o             (b_slot),
      .go_o               (b_go),
      .issue_o            (b_issue),
      .complete_o         (b_complete),
      .counter_o          (b_counter),
      .block_o            (b_block),
      .handback_o         (b_handback),
      .answer_block_o     (answer_block),
      .room_block_o       (room_block),
      .event_block_o      (event_block),
      .post_send_o        (post_send),
      .once_leave_o       (once_leave),
      .counts_op_o        (counts_op),
      .count_new_o        (count_new),
      .park_o             (park),
      .park_kind_o        (park_kind),
      .park_slot_o        (park_slot),
      .count_switch_o     (count_switch),
      .fence_applied_o    (fence_applied),
      .head_clear_o       (head_clear),
      .head_decided_o     (head_decided),
      .disable_mark_o     (disable_mark),
      .event_taken_o      (event_taken),
      .is_fence_o         (is_fence),
      .is_disable_o       (is_disable),
      .ctr_o              (ctr_in),
      .issue_data_o       (issue_data),
      .ring_live_o        (ring_live),
      .wait_kind_o        (wait_kind),
      .whole_switch_o     (whole_switch),
      .sel_o              (sel),
      .sel_index_o        (sel_index),
      .busy_o             (busy),
      .free_pick_o        (free_pick),
      .any_free_o         (any_free),
      .join_select_o      (join_select),
      .wait_select_o      (wait_select),
      .park_count_o       (park_count),
      .table_o            (table_wdata),
      .report_valid_o     (report_valid),
      .report_o           (report_o),
      .slot_return_valid_o(slot_return_valid),
      .slot_return_o      (slot_return),
      .idle_o             (decide_idle)
  );

  assign tag_take = counts_op;
  assign report_valid_o = report_valid;
  assign slot_return_valid_o = slot_return_valid;
  assign slot_return_o = slot_return;

  // ---------------------------------------------------------------------------
  // Parking slots
  // ---------------------------------------------------------------------------

  logic [NumQueues-1:0] kept_queues;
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
  logic retire_accept;
  logic cpl_accept;
  pending_t pending;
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
      .queue_i          (b_op.queue),
      .kept_queue_o     (kept_queue),
      .kept_queues_o    (kept_queues),
      .retry_valid_o    (retry_valid),
      .retry_slot_o     (retry_slot),
      .retry_op_o       (retry_op),
      .retry_take_i     (retry_take),
      .disabling_i      (disabling),
      .decide_i         (b_go),
      .retry_i          (b_retry),
      .retry_held_i     (b_slot),
      .park_i           (park),
      .park_kind_i      (park_kind),
      .park_slot_i      (park_slot),
      .park_op_i        (b_op),
      .park_tag_i       (tag_head),
      .park_entry_i     (sel_index),
      .park_tracked_i   (|sel),
      .park_select_i    (join_select),
      .wait_select_i    (wait_select),
      .park_count_i     (park_count),
      .park_quiet_i     (park_quiet),
      .count_i          (counts_op),
      .count_queue_i    (b_op.queue),
      .count_select_i   (join_select),
      .fence_i          (fence_applied),
      .fence_queue_i    (b_op.queue),
      .retire_i         (retire_accept),
      .retire_queue_i   (trk_retire_i.queue),
      .retire_tracked_i (trk_retire_i.tracked),
      .retire_entry_i   (trk_retire_i.dest_slot),
      .retire_select_i  (trk_retire_i.count_select),
      .release_valid_o  (release_valid),
      .release_ready_i  (release_go),
      .release_o        (release_issue),
      .release_unfence_o(release_unfence),
      .unfence_queue_i  (unfence_queue),
      .unfence_entry_i  (unfence_entry),
      .unfence_waited_o (unfence_waited),
      .pending_i        (pending),
      .record_i         (cpl_accept),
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
  // Posts, release waits and sweeps
  // ---------------------------------------------------------------------------

  logic park_leave;
  logic [$clog2(NumTriggered + 1)-1:0] trigger_free;
  logic answer_resume;
  logic [QueueW-1:0] answer_resume_queue;
  logic posts_idle;

  // A parked release at once closes its post when it leaves the slot
  assign park_leave = release_go && release_issue.op.released && release_issue.op.rel_info.at_once;

  trm_ordering_posts u_posts (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clk_en_i          (clk_en_i),
      .answer_valid_i    (post_answer_valid_i),
      .answer_i          (post_answer_i),
      .slot_free_i       (slot_return_valid && !slot_return.handback),
      .decide_queue_i    (b_op.queue),
      .post_send_i       (post_send),
      .once_leave_i      (once_leave),
      .answer_block_i    (answer_block),
      .room_block_i      (room_block),
      .event_block_i     (event_block),
      .head_decided_i    (head_decided),
      .ctr_posts_i       (ctr_posts_q),
      .park_leave_i      (park_leave),
      .park_leave_queue_i(release_issue.op.queue),
      .kept_queues_i     (kept_queues),
      .handback_i        (b_handback),
      .wait_drain_i      (wait_kind == ParkDrain),
      .wait_entry_i      (sel_index),
      .wait_select_i     (wait_select),
      .wait_count_i      (park_count),
      .retire_valid_i    (c1_valid_q),
      .retire_queue_i    (c1_queue_q),
      .retire_tracked_i  (c1_tracked_q),
      .retire_entry_i    (c1_entry_q),
      .retire_select_i   (c1_select_q),
      .rel_open_o        (rel_open_o),
      .disable_mark_i    (disable_mark),
      .event_taken_i     (event_taken),
      .sweep_valid_o     (sweep_valid_o),
      .sweep_ready_i     (sweep_ready_i),
      .sweep_queue_o     (sweep_queue_o),
      .sweep_done_valid_i(sweep_done_valid_i),
      .sweep_done_queue_i(sweep_done_queue_i),
      .disabling_o       (disabling),
      .swept_o           (swept),
      .trigger_credit_o  (trigger_credit),
      .trigger_credits_o (trigger_free),
      .post_room_o       (post_room),
      .open_o            (open_posts),
      .resume_valid_o    (answer_resume),
      .resume_queue_o    (answer_resume_queue),
      .idle_o            (posts_idle)
  );

  // ---------------------------------------------------------------------------
  // Counts and flags
  // ---------------------------------------------------------------------------

  logic head_done_set;
  logic [QueueW-1:0] head_done_queue;
  logic head_done_event;

  trm_ordering_counts u_counts (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .read_i          (table_re),
      .read_queue_i    (table_raddr),
      .table_o         (table_now),
      .retired_o       (retired_now),
      .write_i         (counts_op),
      .write_queue_i   (b_op.queue),
      .write_data_i    (table_wdata),
      .retire_i        (retire_accept),
      .retire_queue_i  (trk_retire_i.queue),
      .retire_tracked_i(trk_retire_i.tracked),
      .retire_entry_i  (trk_retire_i.dest_slot),
      .retire_select_i (trk_retire_i.count_select),
      .c1_valid_o      (c1_valid_q),
      .c1_queue_o      (c1_queue_q),
      .c1_tracked_o    (c1_tracked_q),
      .c1_entry_o      (c1_entry_q),
      .c1_select_o     (c1_select_q),
      .flag_queue_i    (b_op.queue),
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
      .queue_i               (b_op.queue),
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
      .queue_i         (b_op.queue),
      .entry_i         (sel_index),
      .busy_i          (busy),
      .free_pick_i     (free_pick),
      .park_entry_i    (park && (park_kind == ParkEntry)),
      .fence_i         (fence_applied),
      .count_new_i     (count_new),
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

  logic issue_idle;


  trm_ordering_issue u_issue (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .clk_en_i              (clk_en_i),
      .decided_valid_i       (b_issue),
      .decided_ready_o       (b_issue_ready),
      .decided_i             (issue_data),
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

  logic ctr_out_valid;

  trm_fifo #(
      .Width($bits(trm_ctr_cmd_t)),
      .Depth(CtrDepth)
  ) u_ctr_cmd (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (b_counter),
      .in_ready_o (ctr_in_ready),
      .in_data_i  (ctr_in),
      .out_valid_o(ctr_out_valid),
      .out_ready_i(ctr_cmd_ready_i && clk_en_i),
      .out_data_o (ctr_cmd_o),
      .count_o    (ctr_count)
  );

  assign ctr_cmd_valid_o = ctr_out_valid && clk_en_i;

  // Count the posts in the buffer, to leave the adds and sets their own room
  logic ctr_post_in;
  logic ctr_post_out;

  assign ctr_post_in = b_counter && (ctr_in.kind == CTR_CMD_POST);
  assign ctr_post_out = ctr_out_valid && ctr_cmd_ready_i && clk_en_i
                        && (ctr_cmd_o.kind == CTR_CMD_POST);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctr_posts_q <= '0;
    end else if (ctr_post_in || ctr_post_out) begin
      ctr_posts_q <= ctr_posts_q + CtrCountW'(ctr_post_in) - CtrCountW'(ctr_post_out);
    end
  end

  assign ctr_adds = ctr_count - ctr_posts_q;

  // ---------------------------------------------------------------------------
  // Retirement
  // ---------------------------------------------------------------------------

  logic record_ready;

  // Take a retirement in every enabled cycle, whatever the outputs hold
  assign trk_retire_ready_o = clk_en_i;
  assign retire_accept = trk_retire_valid_i && clk_en_i;

  assign trk_cpl_ready_o = record_ready;
  assign cpl_accept = trk_cpl_valid_i && trk_cpl_ready_o;

  // ---------------------------------------------------------------------------
  // Completion merge
  // ---------------------------------------------------------------------------

  logic merge_idle;

  trm_ordering_merge u_merge (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clk_en_i       (clk_en_i),
      .trk_cpl_valid_i(trk_cpl_valid_i),
      .trk_cpl_i      (trk_cpl_i),
      .cpl_accept_i   (cpl_accept),
      .record_ready_o (record_ready),
      .retire_i       (retire_accept),
      .pending_o      (pending),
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

  trm_ordering_regs u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clk_en_i       (clk_en_i),
      .reg_req_valid_i(reg_req_valid_i),
      .reg_req_ready_o(reg_req_ready_o),
      .reg_req_i      (reg_req_i),
      .reg_rsp_valid_o(reg_rsp_valid_o),
      .reg_rsp_o      (reg_rsp_o),
      .parked_i       (park_used),
      .trigger_free_i (trigger_free),
      .busy_o         (rsp_valid_q)
  );

  // A completion does not say whether its operation was released
  // verilator lint_off UNUSEDSIGNAL
  logic unused_bits;
  assign unused_bits = ^{tag_count, done_op.released, done_op.rel_info, release_unfence};
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Idle and errors
  // ---------------------------------------------------------------------------

  assign idle_o = decide_idle && !c1_valid_q && !park_busy_o && issue_idle
                  && fenced_idle && blocked_idle && merge_idle && !rsp_valid_q && posts_idle
                  && !ctr_out_valid;
  assign err_o = '0;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `TRM_ASSERT(TagOnHand_A, tag_take |-> tag_avail)
  `TRM_ASSERT(BlockedQueueQuiet_A,
              (b_go && ring_live) |-> !blocked[b_op.queue] || (b_op.status != ST_OK))
  `TRM_ASSERT(
      ResumeAfterReport_A,
      (resume_valid_o[BlockResumeWays-1] && report_valid_o) |-> (report_o.queue != resume_queue_o[BlockResumeWays-1]) || !report_o.rewind)
  `TRM_ASSERT(
      AnswerResumeAfterReport_A,
      (resume_valid_o[AnswerResumeWay] && report_valid_o) |-> (report_o.queue != resume_queue_o[AnswerResumeWay]) || !report_o.rewind)
  `TRM_ASSERT(CounterCommandRoom_A, b_counter |-> ctr_in_ready)
  `TRM_ASSERT(PostsWithinPlaces_A, 32'(ctr_posts_q) <= PostPlaces)
  `TRM_ASSERT(CounterReadyForPost_A, (b_valid && post_send) |-> ctr_in_ready)
  `TRM_COVER(SweepSent_C, sweep_valid_o && sweep_ready_i)
  `TRM_COVER(
      CountBesideRetire_C,
      counts_op && c1_valid_q && (c1_queue_q == b_op.queue) && c1_tracked_q && (c1_entry_q == sel_index) && (|sel))
  `TRM_COVER(ReleaseOnRetire_C, release_go && retire_accept)
  `TRM_COVER(ReleaseBeforeRecord_C, release_go && (pending != '0))
  `TRM_COVER(TableFull_C, count_new && !any_free)

`ifndef SYNTHESIS
  trm_ordering_shadow u_shadow (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .retire_i       (retire_accept),
      .retire_data_i  (trk_retire_i),
      .issue_i        (b_issue),
      .issue_op_i     (b_op),
      .issue_sel_i    (sel),
      .issue_entry_i  (sel_index),
      .release_i      (release_go),
      .release_issue_i(release_issue),
      .fence_i        (fence_applied),
      .count_i        (counts_op),
      .count_select_i (join_select),
      .decide_valid_i (b_valid),
      .totals_i       (u_decide.total_of)
  );
`endif

  `TRM_ASSERT_KNOWN(OpValidKnown_A, op_valid_i)
  `TRM_ASSERT_KNOWN(RetireValidKnown_A, trk_retire_valid_i)
  `TRM_ASSERT_KNOWN(CplValidKnown_A, trk_cpl_valid_i)
  `TRM_ASSERT_KNOWN(IssueReadyKnown_A, issue_ready_i)

endmodule
