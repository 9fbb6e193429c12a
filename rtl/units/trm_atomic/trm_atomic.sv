// Atomic unit

`include "trm_assert.svh"

module trm_atomic
  import trm_pkg::*;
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

  localparam int unsigned NumWriters = 2;
  localparam int unsigned WriterTm = 0;
  localparam int unsigned WriterTrk = 1;
  localparam int unsigned LineLsb = $clog2(BeatBytes);
  localparam int unsigned BlockLsb = $clog2(MaxBurstBytes);
  localparam int unsigned NumLocks = NumWriters * (2 ** LockIdW);
  localparam int unsigned LineCountW = 8;
  localparam int unsigned FillCountW = 4;

  // ---------------------------------------------------------------------------
  // Cache lines
  // ---------------------------------------------------------------------------

  // Lines are allocated and filled only by the operation pipeline, which is not
  // built yet, so every line stays invalid and idle.
  logic [ CacheLines-1:0] line_valid;
  logic [AddrW-1:LineLsb] line_addr  [CacheLines];
  logic [ CacheLines-1:0] line_busy;
  logic [ CacheLines-1:0] line_inval;
  logic [ FillCountW-1:0] fills_out;

  assign line_valid = '0;
  assign line_busy  = '0;
  assign fills_out  = '0;
  for (genvar i = 0; i < CacheLines; i++) begin : g_line
    assign line_addr[i] = '0;
  end

  assign areq_ready_o = 1'b0;
  assign arsp_valid_o = 1'b0;
  assign arsp_o = '0;
  assign fill_req_valid_o = 1'b0;
  assign fill_req_o = '0;
  assign fill_data_ready_o = 1'b0;
  assign wt_req_valid_o = 1'b0;
  assign wt_req_o = '0;
  assign wt_data_valid_o = 1'b0;
  assign wt_data_o = '0;
  assign wt_rsp_ready_o = 1'b0;
  assign err_o = '0;

  // ---------------------------------------------------------------------------
  // Coherence interlock
  // ---------------------------------------------------------------------------

  logic          [  NumWriters-1:0] lock_req_valid;
  logic          [  NumWriters-1:0] lock_req_ready;
  trm_lock_req_t                    lock_req       [NumWriters];
  logic          [  NumWriters-1:0] lock_gnt_valid;
  logic          [  NumWriters-1:0] lock_gnt_ready;
  logic          [     LockIdW-1:0] lock_gnt_id    [NumWriters];
  logic          [  NumWriters-1:0] lock_rel_valid;
  logic          [  NumWriters-1:0] lock_rel_ready;
  logic          [     LockIdW-1:0] lock_rel_id    [NumWriters];
  logic          [    NumLocks-1:0] lock_active;
  logic          [AddrW-1:BlockLsb] lock_block     [  NumLocks];
  logic                             lock_busy;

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

  trm_atomic_lock #(
      .NumWriters(NumWriters),
      .NumLines  (CacheLines)
  ) u_lock (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clk_en_i     (clk_en_i),
      .req_valid_i  (lock_req_valid),
      .req_ready_o  (lock_req_ready),
      .req_i        (lock_req),
      .gnt_valid_o  (lock_gnt_valid),
      .gnt_ready_i  (lock_gnt_ready),
      .gnt_id_o     (lock_gnt_id),
      .rel_valid_i  (lock_rel_valid),
      .rel_ready_o  (lock_rel_ready),
      .rel_id_i     (lock_rel_id),
      .line_valid_i (line_valid),
      .line_addr_i  (line_addr),
      .line_busy_i  (line_busy),
      .line_inval_o (line_inval),
      .lock_active_o(lock_active),
      .lock_block_o (lock_block),
      .busy_o       (lock_busy)
  );

  // ---------------------------------------------------------------------------
  // Register window
  // ---------------------------------------------------------------------------

  logic                          running_q;
  logic                          reg_fire;
  logic                          reg_rsp_valid_q;
  trm_reg_rsp_t                  reg_rsp_q;
  trm_reg_rsp_t                  reg_rsp_d;
  logic                          inval_pending_q;
  logic                          inval_start;
  logic                          inval_done;
  logic         [LineCountW-1:0] valid_lines;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  assign reg_req_ready_o = clk_en_i && running_q && !reg_rsp_valid_q;
  assign reg_fire = reg_req_valid_i && reg_req_ready_o;

  always_comb begin
    valid_lines = '0;
    for (int unsigned i = 0; i < CacheLines; i++) begin
      valid_lines = valid_lines + LineCountW'(line_valid[i]);
    end
  end

  // Decode the window
  always_comb begin
    reg_rsp_d   = '0;
    inval_start = 1'b0;
    unique case (reg_req_i.addr)
      AtoRegInvalidate: begin
        reg_rsp_d.rdata[0] = inval_pending_q;
        inval_start = reg_fire && reg_req_i.write && reg_req_i.wdata[0];
      end
      AtoRegStatus: begin
        reg_rsp_d.rdata[LineCountW-1:0] = valid_lines;
        reg_rsp_d.rdata[LineCountW+:FillCountW] = fills_out;
      end
      default: reg_rsp_d.error = 1'b1;
    endcase
    if (reg_req_i.write) begin
      reg_rsp_d.rdata = '0;
    end
  end

  // Invalidation ends once every line is invalid and no fill is outstanding
  assign inval_done = inval_pending_q && (line_valid == '0) && (fills_out == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_rsp_valid_q <= 1'b0;
      inval_pending_q <= 1'b0;
    end else begin
      reg_rsp_valid_q <= reg_fire;
      if (inval_start) begin
        inval_pending_q <= 1'b1;
      end else if (inval_done) begin
        inval_pending_q <= 1'b0;
      end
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

  assign idle_o = !lock_busy && !reg_rsp_valid_q && !inval_pending_q;

  // The operation pipeline will use these
  logic unused_pipeline;
  assign unused_pipeline = ^{areq_valid_i, areq_i, arsp_ready_i, fill_req_ready_i,
                             fill_data_valid_i, fill_data_i, wt_req_ready_i, wt_data_ready_i,
                             wt_rsp_valid_i, wt_rsp_i, line_inval, lock_active, reg_req_i.window,
                             reg_req_i.wstrb, reg_req_i.wdata[RegDataW-1:1]};
  for (genvar i = 0; i < NumLocks; i++) begin : g_unused_block
    logic unused_block;
    assign unused_block = ^lock_block[i];
  end

  // Checks
  `TRM_ASSERT_STABLE_VALID(TmGntHeld_A, tm_lock_gnt_valid_o, tm_lock_gnt_ready_i, tm_lock_gnt_id_o)
  `TRM_ASSERT_STABLE_VALID(TrkGntHeld_A, trk_lock_gnt_valid_o, trk_lock_gnt_ready_i,
                           trk_lock_gnt_id_o)
  `TRM_ASSERT_KNOWN(RegReqValidKnown_A, reg_req_valid_i)
  `TRM_ASSERT_KNOWN(IdleKnown_A, idle_o)

endmodule
