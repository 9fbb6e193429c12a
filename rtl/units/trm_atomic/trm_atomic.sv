// Atomic unit

`include "trm_assert.svh"

module trm_atomic
  import trm_pkg::*;
  import trm_atomic_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     clk_en_i,
    output logic     idle_o,
    output trm_err_t err_o,

    // Register bus
    input  logic         reg_req_valid_i,
    output logic         reg_req_ready_o,
    input  trm_reg_req_t reg_req_i,
    output logic         reg_rsp_valid_o,
    output trm_reg_rsp_t reg_rsp_o,

    // Atomics and results
    input  logic      areq_valid_i,
    output logic      areq_ready_o,
    input  trm_areq_t areq_i,
    output logic      arsp_valid_o,
    input  logic      arsp_ready_i,
    output trm_arsp_t arsp_o,

    // Line fills
    output logic         fill_req_valid_o,
    input  logic         fill_req_ready_i,
    output trm_rd_req_t  fill_req_o,
    input  logic         fill_data_valid_i,
    output logic         fill_data_ready_o,
    input  trm_rd_data_t fill_data_i,

    // Write-throughs
    output logic         wt_req_valid_o,
    input  logic         wt_req_ready_i,
    output trm_wr_req_t  wt_req_o,
    output logic         wt_data_valid_o,
    input  logic         wt_data_ready_i,
    output trm_wr_data_t wt_data_o,
    input  logic         wt_rsp_valid_i,
    output logic         wt_rsp_ready_o,
    input  trm_wr_rsp_t  wt_rsp_i,

    // Interlock of the target memory engine
    input  logic                        tm_lock_req_valid_i,
    output logic                        tm_lock_req_ready_o,
    input  trm_lock_req_t               tm_lock_req_i,
    output logic                        tm_lock_gnt_valid_o,
    input  logic                        tm_lock_gnt_ready_i,
    output logic          [LockIdW-1:0] tm_lock_gnt_id_o,
    input  logic                        tm_lock_rel_valid_i,
    output logic                        tm_lock_rel_ready_o,
    input  logic          [LockIdW-1:0] tm_lock_rel_id_i,

    // Interlock of the request tracker
    input  logic                        trk_lock_req_valid_i,
    output logic                        trk_lock_req_ready_o,
    input  trm_lock_req_t               trk_lock_req_i,
    output logic                        trk_lock_gnt_valid_o,
    input  logic                        trk_lock_gnt_ready_i,
    output logic          [LockIdW-1:0] trk_lock_gnt_id_o,
    input  logic                        trk_lock_rel_valid_i,
    output logic                        trk_lock_rel_ready_o,
    input  logic          [LockIdW-1:0] trk_lock_rel_id_i
);

  localparam int unsigned WriterTm = 0;
  localparam int unsigned WriterTrk = 1;
  localparam int unsigned LineCountW = 8;
  localparam int unsigned FillFieldW = 4;

  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup
  // ---------------------------------------------------------------------------

  trm_ato_line_addr_t                   line_addr       [CacheLines];
  logic               [ CacheLines-1:0] line_alloc;
  logic               [ CacheLines-1:0] line_ready;
  logic               [ CacheLines-1:0] line_hold;
  logic               [ CacheLines-1:0] line_busy;
  logic               [ CacheLines-1:0] line_inval;
  logic               [ CacheLines-1:0] decide_line;
  logic                                 victim_valid;
  logic               [      LineW-1:0] victim_line;
  logic               [ FillCountW-1:0] fill_count;
  logic                                 fill_room;
  logic               [ValidCountW-1:0] valid_count;
  logic                                 marked;
  logic                                 fill_waiting;
  logic                                 fill_error;
  logic               [      WaitW-1:0] fill_owner;
  logic                                 fill_write;
  logic               [      LineW-1:0] fill_line;
  logic               [      DataW-1:0] fill_data;
  logic                                 alloc;
  logic               [      LineW-1:0] alloc_line;
  trm_ato_line_addr_t                   alloc_addr;
  logic               [      WaitW-1:0] alloc_owner;
  logic                                 issue;
  trm_ato_issue_t                       decide;
  logic                                 hazard;
  logic                                 credit;
  logic                                 fail_valid;
  logic                                 fail_ready;
  logic               [   RspSlotW-1:0] fail_slot;
  logic                                 writeback_busy;
  logic                                 done;
  logic               [      LineW-1:0] done_line;
  logic                                 done_error;
  logic                                 lookup_busy;
  logic                                 lines_busy;
  logic                                 exec_busy;
  logic               [   NumLocks-1:0] lock_active;
  logic               [     BlockW-1:0] lock_block      [  NumLocks];
  logic                                 lock_busy;
  logic                                 inval_start;
  logic               [ CacheLines-1:0] fill_wait;
  logic               [    BucketW-1:0] fill_wait_bucket[CacheLines];
  logic               [     BlockW-1:0] fill_wait_block;
  logic                                 fill_clear;
  logic               [   NumLocks-1:0] lock_granted;

  trm_atomic_lookup u_lookup (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clk_en_i      (clk_en_i),
      .areq_valid_i  (areq_valid_i),
      .areq_ready_o  (areq_ready_o),
      .areq_i        (areq_i),
      .line_addr_i   (line_addr),
      .line_alloc_i  (line_alloc),
      .line_hold_i   (line_hold),
      .victim_valid_i(victim_valid),
      .victim_line_i (victim_line),
      .fill_room_i   (fill_room),
      .fill_waiting_i(fill_waiting),
      .fill_error_i  (fill_error),
      .fill_owner_i  (fill_owner),
      .alloc_o       (alloc),
      .alloc_line_o  (alloc_line),
      .alloc_addr_o  (alloc_addr),
      .alloc_owner_o (alloc_owner),
      .issue_o       (issue),
      .decide_line_o (decide_line),
      .lock_active_i (lock_active),
      .lock_block_i  (lock_block),
      .decide_o      (decide),
      .hazard_i      (hazard),
      .credit_i      (credit),
      .fail_valid_o  (fail_valid),
      .fail_ready_i  (fail_ready),
      .fail_slot_o   (fail_slot),
      .busy_o        (lookup_busy)
  );

  // ---------------------------------------------------------------------------
  // Lines and fills
  // ---------------------------------------------------------------------------

  trm_atomic_lines u_lines (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clk_en_i          (clk_en_i),
      .alloc_i           (alloc),
      .alloc_line_i      (alloc_line),
      .alloc_addr_i      (alloc_addr),
      .alloc_owner_i     (alloc_owner),
      .issue_i           (issue),
      .issue_line_i      (decide.ctx.line),
      .decide_line_i     (decide_line),
      .done_i            (done),
      .done_line_i       (done_line),
      .done_error_i      (done_error),
      .lock_inval_i      (line_inval),
      .mark_i            (inval_start),
      .lock_block_i      (lock_block),
      .lock_granted_i    (lock_granted),
      .fill_wait_o       (fill_wait),
      .fill_wait_bucket_o(fill_wait_bucket),
      .fill_wait_block_o (fill_wait_block),
      .fill_clear_i      (fill_clear),
      .fill_req_valid_o  (fill_req_valid_o),
      .fill_req_ready_i  (fill_req_ready_i),
      .fill_req_o        (fill_req_o),
      .fill_data_valid_i (fill_data_valid_i),
      .fill_data_ready_o (fill_data_ready_o),
      .fill_data_i       (fill_data_i),
      .writeback_busy_i  (writeback_busy),
      .fill_write_o      (fill_write),
      .fill_line_o       (fill_line),
      .fill_data_o       (fill_data),
      .fill_waiting_o    (fill_waiting),
      .fill_error_o      (fill_error),
      .fill_owner_o      (fill_owner),
      .line_addr_o       (line_addr),
      .line_alloc_o      (line_alloc),
      .line_ready_o      (line_ready),
      .line_hold_o       (line_hold),
      .line_busy_o       (line_busy),
      .victim_valid_o    (victim_valid),
      .victim_line_o     (victim_line),
      .fill_count_o      (fill_count),
      .fill_room_o       (fill_room),
      .valid_count_o     (valid_count),
      .marked_o          (marked),
      .busy_o            (lines_busy)
  );

  // ---------------------------------------------------------------------------
  // Execution and write-throughs
  // ---------------------------------------------------------------------------

  trm_atomic_exec u_exec (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clk_en_i        (clk_en_i),
      .decide_i        (decide),
      .hazard_o        (hazard),
      .credit_o        (credit),
      .issue_i         (issue),
      .fill_write_i    (fill_write),
      .fill_line_i     (fill_line),
      .fill_data_i     (fill_data),
      .writeback_busy_o(writeback_busy),
      .line_addr_i     (line_addr),
      .fail_valid_i    (fail_valid),
      .fail_ready_o    (fail_ready),
      .fail_slot_i     (fail_slot),
      .wt_req_valid_o  (wt_req_valid_o),
      .wt_req_ready_i  (wt_req_ready_i),
      .wt_req_o        (wt_req_o),
      .wt_data_valid_o (wt_data_valid_o),
      .wt_data_ready_i (wt_data_ready_i),
      .wt_data_o       (wt_data_o),
      .wt_rsp_valid_i  (wt_rsp_valid_i),
      .wt_rsp_ready_o  (wt_rsp_ready_o),
      .wt_rsp_i        (wt_rsp_i),
      .arsp_valid_o    (arsp_valid_o),
      .arsp_ready_i    (arsp_ready_i),
      .arsp_o          (arsp_o),
      .done_o          (done),
      .done_line_o     (done_line),
      .done_error_o    (done_error),
      .err_o           (err_o),
      .busy_o          (exec_busy)
  );

  // ---------------------------------------------------------------------------
  // Coherence interlock
  // ---------------------------------------------------------------------------

  logic          [NumWriters-1:0] lock_req_valid;
  logic          [NumWriters-1:0] lock_req_ready;
  trm_lock_req_t                  lock_req        [NumWriters];
  logic          [NumWriters-1:0] lock_gnt_valid;
  logic          [NumWriters-1:0] lock_gnt_ready;
  logic          [   LockIdW-1:0] lock_gnt_id     [NumWriters];
  logic          [NumWriters-1:0] lock_gnt_ticket;
  logic          [NumWriters-1:0] lock_rel_valid;
  logic          [NumWriters-1:0] lock_rel_ready;
  logic          [   LockIdW-1:0] lock_rel_id     [NumWriters];

  assign lock_req_valid[WriterTm] = tm_lock_req_valid_i;
  assign lock_req[WriterTm] = tm_lock_req_i;
  assign lock_gnt_ready[WriterTm] = tm_lock_gnt_ready_i;
  assign lock_rel_valid[WriterTm] = tm_lock_rel_valid_i;
  assign lock_rel_id[WriterTm] = tm_lock_rel_id_i;
  assign tm_lock_req_ready_o = lock_req_ready[WriterTm];
  assign tm_lock_gnt_valid_o = lock_gnt_valid[WriterTm];
  assign tm_lock_gnt_id_o = lock_gnt_id[WriterTm];
  assign tm_lock_rel_ready_o = lock_rel_ready[WriterTm];

  assign lock_req_valid[WriterTrk] = trk_lock_req_valid_i;
  assign lock_req[WriterTrk] = trk_lock_req_i;
  assign lock_gnt_ready[WriterTrk] = trk_lock_gnt_ready_i;
  assign lock_rel_valid[WriterTrk] = trk_lock_rel_valid_i;
  assign lock_rel_id[WriterTrk] = trk_lock_rel_id_i;
  assign trk_lock_req_ready_o = lock_req_ready[WriterTrk];
  assign trk_lock_gnt_valid_o = lock_gnt_valid[WriterTrk];
  assign trk_lock_gnt_id_o = lock_gnt_id[WriterTrk];
  assign trk_lock_rel_ready_o = lock_rel_ready[WriterTrk];

  // A line being filled counts as present, and busy once its fill is requested.
  // Whether a grant is a ticket matters only inside the interlock.
  trm_atomic_lock #(
      .NumLines(CacheLines)
  ) u_lock (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clk_en_i          (clk_en_i),
      .req_valid_i       (lock_req_valid),
      .req_ready_o       (lock_req_ready),
      .req_i             (lock_req),
      .gnt_valid_o       (lock_gnt_valid),
      .gnt_ready_i       (lock_gnt_ready),
      .gnt_id_o          (lock_gnt_id),
      .gnt_ticket_o      (lock_gnt_ticket),
      .rel_valid_i       (lock_rel_valid),
      .rel_ready_o       (lock_rel_ready),
      .rel_id_i          (lock_rel_id),
      .line_valid_i      (line_alloc),
      .line_addr_i       (line_addr),
      .line_busy_i       (line_busy),
      .line_inval_o      (line_inval),
      .fill_wait_i       (fill_wait),
      .fill_wait_bucket_i(fill_wait_bucket),
      .fill_block_i      (fill_wait_block),
      .fill_clear_o      (fill_clear),
      .lock_active_o     (lock_active),
      .lock_granted_o    (lock_granted),
      .lock_block_o      (lock_block),
      .busy_o            (lock_busy)
  );

  // ---------------------------------------------------------------------------
  // Register window
  // ---------------------------------------------------------------------------

  logic         reg_fire;
  logic         reg_rsp_valid_q;
  trm_reg_rsp_t reg_rsp_q;
  trm_reg_rsp_t reg_rsp_d;

  assign reg_req_ready_o = clk_en_i && running_q && !reg_rsp_valid_q;
  assign reg_fire = reg_req_valid_i && reg_req_ready_o;

  // Decode the window
  always_comb begin
    reg_rsp_d   = '0;
    inval_start = 1'b0;
    unique case (reg_req_i.addr)
      AtoRegInvalidate: begin
        reg_rsp_d.rdata[0] = marked;
        inval_start = reg_fire && reg_req_i.write && reg_req_i.wdata[0];
      end
      AtoRegStatus: begin
        reg_rsp_d.rdata[LineCountW-1:0] = LineCountW'(valid_count);
        reg_rsp_d.rdata[LineCountW+:FillFieldW] = FillFieldW'(fill_count);
      end
      default: reg_rsp_d.error = 1'b1;
    endcase
    if (reg_req_i.write) begin
      reg_rsp_d.rdata = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_rsp_valid_q <= 1'b0;
    end else begin
      reg_rsp_valid_q <= reg_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (reg_fire) begin
      reg_rsp_q <= reg_rsp_d;
    end
  end

  assign reg_rsp_valid_o = clk_en_i && reg_rsp_valid_q;
  assign reg_rsp_o = reg_rsp_q;

  // ---------------------------------------------------------------------------
  // Activity
  // ---------------------------------------------------------------------------

  assign idle_o = !lookup_busy && !lines_busy && !exec_busy && !lock_busy && !reg_rsp_valid_q;

  // Unused bits
  logic unused_reg;
  assign unused_reg = ^{reg_req_i.window, reg_req_i.wstrb, reg_req_i.wdata[RegDataW-1:1],
                        line_ready, lock_gnt_ticket};

  // Checks
  `TRM_ASSERT_STABLE_VALID(TmGntHeld_A, tm_lock_gnt_valid_o, tm_lock_gnt_ready_i, tm_lock_gnt_id_o)
  `TRM_ASSERT_STABLE_VALID(TrkGntHeld_A, trk_lock_gnt_valid_o, trk_lock_gnt_ready_i,
                           trk_lock_gnt_id_o)
  `TRM_ASSERT(InvalidateOnlyIdle_A, (line_inval & line_busy) == '0)
  `TRM_ASSERT(DecideOnOneLine_A, $onehot0(decide_line))
  `TRM_ASSERT(
      IdleMeansEmpty_A,
      idle_o |-> (line_busy == '0) && !fill_req_valid_o && !arsp_valid_o && !wt_req_valid_o && !wt_data_valid_o)
  `TRM_ASSERT_KNOWN(RegReqValidKnown_A, reg_req_valid_i)
  `TRM_ASSERT_KNOWN(IdleKnown_A, idle_o)

endmodule
