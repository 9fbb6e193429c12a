// Atomic execution, write-throughs and results

`include "trm_assert.svh"

module trm_atomic_exec
  import trm_pkg::*;
  import trm_atomic_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clk_en_i,

    // Operation of the decide stage, and whether it can issue this cycle
    input  trm_ato_issue_t decide_i,
    output logic           hazard_o,
    output logic           credit_o,
    input  logic           issue_i,

    // Fill data into the line storage
    input  logic             fill_write_i,
    input  logic [LineW-1:0] fill_line_i,
    input  logic [DataW-1:0] fill_data_i,
    output logic             writeback_busy_o,

    // Host line of every cache line
    input trm_ato_line_addr_t line_addr_i[CacheLines],

    // Operations that fail without a write-through
    input  logic                fail_valid_i,
    output logic                fail_ready_o,
    input  logic [RspSlotW-1:0] fail_slot_i,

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

    // Results
    output logic      arsp_valid_o,
    input  logic      arsp_ready_i,
    output trm_arsp_t arsp_o,

    // Write-throughs that have their response, for the line counts
    output logic             done_o,
    output logic [LineW-1:0] done_line_o,
    output logic             done_error_o,

    output trm_err_t err_o,
    output logic     busy_o
);

  localparam int unsigned HistDepth = FloatLatency + 1;
  localparam int unsigned WtCountW = $clog2(WtDepth + 1);
  localparam int unsigned ArspCountW = $clog2(ArspDepth + 1);
  localparam int unsigned WtLaneW = WordIdxW + WordW + WordBytes;
  localparam logic [WordBytes-1:0] LowMask = WordBytes'(8'h0F);
  localparam logic [WordBytes-1:0] HighMask = WordBytes'(8'hF0);
  localparam logic [WordBytes-1:0] FullMask = '1;

  function automatic logic [WordW-1:0] swap_halves(logic [WordW-1:0] word);
    return {word[HalfW-1:0], word[WordW-1:HalfW]};
  endfunction

  function automatic logic is_float(trm_aop_e op);
    return op == AOP_FADD;
  endfunction

  typedef struct packed {
    logic                valid;
    logic                float;
    logic [LineW-1:0]    line;
    logic [WordIdxW-1:0] word;
  } hist_t;

  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Issue history, hazards and forwarding
  // ---------------------------------------------------------------------------

  hist_t hist_q[HistDepth];
  logic decide_float;
  logic fwd_result;
  logic fwd_float;
  logic fwd_last;

  assign decide_float = is_float(decide_i.atomic_op.op);

  // A result reaches its register IntLatency or FloatLatency cycles after the
  // operand register. An operation on the same word may read it from there, or
  // from the last writeback one cycle later, and waits while it is earlier.
  always_comb begin
    hazard_o   = 1'b0;
    fwd_result = 1'b0;
    fwd_float  = 1'b0;
    fwd_last   = 1'b0;
    for (int unsigned k = 0; k < HistDepth; k++) begin
      int unsigned age;
      int unsigned latency;
      logic same;
      age = k + 1;
      latency = hist_q[k].float ? FloatLatency : IntLatency;
      same = hist_q[k].valid && (hist_q[k].line == decide_i.ctx.line)
             && (hist_q[k].word == decide_i.ctx.word);
      if (same && age < latency) begin
        hazard_o = 1'b1;
      end
      if (same && age == latency) begin
        fwd_result = 1'b1;
        fwd_float  = hist_q[k].float;
      end
      if (same && age == latency + 1) begin
        fwd_last = 1'b1;
      end
    end

    // An integer result must not meet a floating-point one in writeback
    if (!decide_float && hist_q[FloatLatency-IntLatency-1].valid
        && hist_q[FloatLatency-IntLatency-1].float) begin
      hazard_o = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned k = 0; k < HistDepth; k++) begin
        hist_q[k] <= '0;
      end
    end else begin
      hist_q[0].valid <= issue_i;
      hist_q[0].float <= decide_float;
      hist_q[0].line  <= decide_i.ctx.line;
      hist_q[0].word  <= decide_i.ctx.word;
      for (int unsigned k = 1; k < HistDepth; k++) begin
        hist_q[k] <= hist_q[k-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Line storage, one bank per word
  // ---------------------------------------------------------------------------

  logic                     wb_valid;
  trm_ato_ctx_t             wb_ctx;
  logic         [WordW-1:0] wb_word;
  logic         [WordW-1:0] bank_rdata[WordsPerLine];

  for (genvar b = 0; b < WordsPerLine; b++) begin : g_bank
    logic read;
    logic write;
    assign read  = issue_i && (decide_i.ctx.word == WordIdxW'(b));
    assign write = fill_write_i || (wb_valid && wb_ctx.word == WordIdxW'(b));

    trm_ram_1r1w #(
        .Width(WordW),
        .Depth(CacheLines),
        .Macro(1'b1)
    ) u_bank (
        .clk_i  (clk_i),
        .we_i   (write),
        .waddr_i(fill_write_i ? fill_line_i : wb_ctx.line),
        .wdata_i(fill_write_i ? fill_data_i[b*WordW+:WordW] : wb_word),
        .re_i   (read),
        .raddr_i(decide_i.ctx.line),
        .rdata_o(bank_rdata[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Operand stage
  // ---------------------------------------------------------------------------

  logic                       e0_valid_q;
  trm_ato_issue_t             e0_q;
  logic                       e0_fwd_result_q;
  logic                       e0_fwd_float_q;
  logic           [WordW-1:0] alu_word;
  logic           [WordW-1:0] fpu_word;
  logic                       e0_fwd_last_q;
  logic           [WordW-1:0] last_word_q;
  logic           [WordW-1:0] e0_word;
  logic           [WordW-1:0] e0_old;
  logic                       e0_float;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e0_valid_q <= 1'b0;
    end else begin
      e0_valid_q <= issue_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_i) begin
      e0_q <= decide_i;
      e0_fwd_result_q <= fwd_result;
      e0_fwd_float_q <= fwd_float;
      e0_fwd_last_q <= fwd_last;
    end
  end

  // Take the newest value of the word, then bring a high 32-bit half down.
  // A result in writeback is taken from the unit that the issue history
  // named, not through the writeback select, because that select is driven
  // from the result valid and is late for the alignment stage.
  always_comb begin
    if (e0_fwd_result_q) begin
      e0_word = e0_fwd_float_q ? fpu_word : alu_word;
    end else if (e0_fwd_last_q) begin
      e0_word = last_word_q;
    end else begin
      e0_word = bank_rdata[e0_q.ctx.word];
    end
  end

  assign e0_old   = e0_q.ctx.upper ? swap_halves(e0_word) : e0_word;
  assign e0_float = is_float(e0_q.atomic_op.op);

  // ---------------------------------------------------------------------------
  // Arithmetic units
  // ---------------------------------------------------------------------------

  logic             alu_valid;
  logic [ CtxW-1:0] alu_tag;
  logic [WordW-1:0] alu_new;
  logic [WordW-1:0] alu_fetched;
  logic             alu_busy;
  logic             fpu_valid;
  logic [ CtxW-1:0] fpu_tag;
  logic [WordW-1:0] fpu_new;
  logic [WordW-1:0] fpu_fetched;
  logic             fpu_busy;

  trm_atomic_alu #(
      .OpTagW(CtxW)
  ) u_alu (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (e0_valid_q && !e0_float),
      .in_tag_i   (e0_q.ctx),
      .in_op_i    (e0_q.atomic_op),
      .old_i      (e0_old),
      .operand_i  (e0_q.operand),
      .compare_i  (e0_q.compare),
      .out_valid_o(alu_valid),
      .out_tag_o  (alu_tag),
      .new_o      (alu_new),
      .fetched_o  (alu_fetched),
      .busy_o     (alu_busy)
  );

  trm_atomic_fpadd #(
      .OpTagW(CtxW)
  ) u_fpadd (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (e0_valid_q && e0_float),
      .in_tag_i   (e0_q.ctx),
      .in_op_i    (e0_q.atomic_op),
      .old_i      (e0_old),
      .operand_i  (e0_q.operand),
      .out_valid_o(fpu_valid),
      .out_tag_o  (fpu_tag),
      .new_o      (fpu_new),
      .fetched_o  (fpu_fetched),
      .busy_o     (fpu_busy)
  );

  // ---------------------------------------------------------------------------
  // Writeback
  // ---------------------------------------------------------------------------

  logic [WordW-1:0] wb_fetched;
  logic [WordBytes-1:0] wb_mask;
  logic [WordW-1:0] wb_value;
  trm_ato_ctx_t alu_ctx;
  trm_ato_ctx_t fpu_ctx;

  assign wb_valid = alu_valid || fpu_valid;
  assign alu_ctx = trm_ato_ctx_t'(alu_tag);
  assign fpu_ctx = trm_ato_ctx_t'(fpu_tag);
  assign wb_ctx = alu_valid ? alu_ctx : fpu_ctx;
  assign wb_fetched = alu_valid ? alu_fetched : fpu_fetched;
  assign alu_word = alu_ctx.upper ? swap_halves(alu_new) : alu_new;
  assign fpu_word = fpu_ctx.upper ? swap_halves(fpu_new) : fpu_new;
  assign wb_word = alu_valid ? alu_word : fpu_word;

  always_comb begin
    if (wb_ctx.wide) begin
      wb_mask = FullMask;
    end else begin
      wb_mask = wb_ctx.upper ? HighMask : LowMask;
    end
  end

  // Keep the last written word for the operand stage
  always_ff @(posedge clk_i) begin
    if (wb_valid) begin
      last_word_q <= wb_word;
    end
  end

  // ---------------------------------------------------------------------------
  // Write-throughs
  // ---------------------------------------------------------------------------

  logic                        req_ready;
  logic                        req_valid;
  logic        [    LineW-1:0] req_line;
  logic        [ RspSlotW-1:0] req_slot;
  logic        [ WtCountW-1:0] req_count;
  logic                        lane_ready;
  logic                        lane_valid;
  logic        [  WtLaneW-1:0] lane_head;
  logic        [ WordIdxW-1:0] lane_word;
  logic        [    WordW-1:0] lane_data;
  logic        [WordBytes-1:0] lane_mask;
  logic        [ WtCountW-1:0] lane_count;
  logic                        wt_req_fire;
  trm_wr_req_t                 req_next;
  logic                        req_take;
  logic                        req_out_ready;
  logic                        req_out_valid;
  logic                        wt_data_fire;
  logic        [ WtCountW-1:0] unsent_req_q;
  logic        [ WtCountW-1:0] unsent_lane_q;

  trm_fifo #(
      .Width(LineW + RspSlotW),
      .Depth(WtDepth)
  ) u_req (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (wb_valid),
      .in_ready_o (req_ready),
      .in_data_i  ({wb_ctx.line, wb_ctx.slot}),
      .out_valid_o(req_valid),
      .out_ready_i(req_take),
      .out_data_o ({req_line, req_slot}),
      .count_o    (req_count)
  );

  trm_fifo #(
      .Width(WtLaneW),
      .Depth(WtDepth)
  ) u_lane (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (wb_valid),
      .in_ready_o (lane_ready),
      .in_data_i  ({wb_ctx.word, wb_word, wb_mask}),
      .out_valid_o(lane_valid),
      .out_ready_i(wt_data_fire),
      .out_data_o (lane_head),
      .count_o    (lane_count)
  );

  assign {lane_word, lane_data, lane_mask} = lane_head;

  // Register the request with its host address, which the line keeps while a
  // write-through to it is outstanding
  assign req_next.addr = {line_addr_i[req_line], LineLsb'(0)};
  assign req_next.beats = BurstBeatsW'(1);
  assign req_next.tag = ClientTagW'(req_slot);
  assign req_take = req_valid && req_out_ready;

  trm_skid #(
      .Width($bits(trm_wr_req_t))
  ) u_req_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (req_valid),
      .in_ready_o (req_out_ready),
      .in_data_i  (req_next),
      .out_valid_o(req_out_valid),
      .out_ready_i(wt_req_fire),
      .out_data_o (wt_req_o)
  );

  assign wt_req_valid_o = clk_en_i && req_out_valid;
  assign wt_req_fire = wt_req_valid_o && wt_req_ready_i;

  // Place the word in its lane
  always_comb begin
    wt_data_o = '0;
    wt_data_o.last = 1'b1;
    for (int unsigned w = 0; w < WordsPerLine; w++) begin
      if (lane_word == WordIdxW'(w)) begin
        wt_data_o.data[w*WordW+:WordW] = lane_data;
        wt_data_o.strb[w*WordBytes+:WordBytes] = lane_mask;
      end
    end
  end

  assign wt_data_valid_o = clk_en_i && lane_valid;
  assign wt_data_fire = wt_data_valid_o && wt_data_ready_i;

  // Issue only with room for the request and the beat, which the host may take in either order.
  // An issue is counted from the operand stage, a cycle later, off the decide stage's path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unsent_req_q  <= '0;
      unsent_lane_q <= '0;
    end else begin
      if (e0_valid_q != wt_req_fire) begin
        unsent_req_q <= e0_valid_q ? unsent_req_q + 1'b1 : unsent_req_q - 1'b1;
      end
      if (e0_valid_q != wt_data_fire) begin
        unsent_lane_q <= e0_valid_q ? unsent_lane_q + 1'b1 : unsent_lane_q - 1'b1;
      end
    end
  end

  assign credit_o = (32'(unsent_req_q) + 32'(e0_valid_q) < WtDepth)
                    && (32'(unsent_lane_q) + 32'(e0_valid_q) < WtDepth);

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------

  localparam int unsigned AnswerCountW = $clog2(RspSlots + 1);

  typedef struct packed {
    logic [RspSlotW-1:0] slot;
    logic                error;
  } answer_t;

  logic                         wt_rsp_fire;
  logic                         rsp_pending_q;
  logic      [    RspSlotW-1:0] rsp_slot_q;
  logic                         rsp_error_q;
  logic      [       LineW-1:0] rsp_line;
  answer_t                      answer_new;
  answer_t                      answer_head;
  answer_t                      answer_q;
  logic                         answer_ready;
  logic                         answer_valid;
  logic                         answer_pop;
  logic                         answer_pending_q;
  logic      [AnswerCountW-1:0] answer_count;
  logic      [       WordW-1:0] answer_value;
  logic                         arsp_push;
  trm_arsp_t                    arsp_new;
  logic                         arsp_ready;
  logic                         arsp_valid;
  logic      [  ArspCountW-1:0] arsp_count;
  logic                         fail_fire;
  logic      [  WorkCountW-1:0] inflight_q;
  trm_err_t                     err_q;

  assign wb_value = wb_ctx.fetch ? wb_fetched : '0;

  // Keep the line and the value of each result by slot
  // The line is read as the response is taken and the value as the answer
  // leaves, so they sit in two arrays with a read each.
  trm_ram_1r1w #(
      .Width(LineW),
      .Depth(RspSlots)
  ) u_result_line (
      .clk_i  (clk_i),
      .we_i   (wb_valid),
      .waddr_i(wb_ctx.slot),
      .wdata_i(wb_ctx.line),
      .re_i   (wt_rsp_fire),
      .raddr_i(wt_rsp_i.tag[RspSlotW-1:0]),
      .rdata_o(rsp_line)
  );

  trm_ram_1r1w #(
      .Width(WordW),
      .Depth(RspSlots)
  ) u_result (
      .clk_i  (clk_i),
      .we_i   (wb_valid),
      .waddr_i(wb_ctx.slot),
      .wdata_i(wb_value),
      .re_i   (answer_pop),
      .raddr_i(answer_head.slot),
      .rdata_o(answer_value)
  );

  // Take every write-through response
  assign wt_rsp_ready_o = clk_en_i && running_q;
  assign wt_rsp_fire = wt_rsp_valid_i && wt_rsp_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_pending_q <= 1'b0;
    end else begin
      rsp_pending_q <= wt_rsp_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wt_rsp_fire) begin
      rsp_slot_q  <= wt_rsp_i.tag[RspSlotW-1:0];
      rsp_error_q <= (wt_rsp_i.resp != AxiOkay);
    end
  end

  // Queue answers for the result stream
  // Every answer and every write-through in flight holds its own response
  // slot, so the queue has room for all of them.
  assign answer_new.slot  = rsp_slot_q;
  assign answer_new.error = rsp_error_q;

  trm_fifo_ram #(
      .Width($bits(answer_t)),
      .Depth(RspSlots)
  ) u_answer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rsp_pending_q),
      .in_ready_o (answer_ready),
      .in_data_i  (answer_new),
      .out_valid_o(answer_valid),
      .out_ready_i(answer_pop),
      .out_data_o (answer_head),
      .count_o    (answer_count)
  );

  // Keep one place in the result queue for a failure
  assign answer_pop = answer_valid && ((32'(arsp_count) + 32'(answer_pending_q) + 1) < ArspDepth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_pending_q <= 1'b0;
    end else begin
      answer_pending_q <= answer_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (answer_pop) begin
      answer_q <= answer_head;
    end
  end

  assign fail_ready_o = clk_en_i && running_q && !answer_pending_q && (32'(arsp_count) < ArspDepth);
  assign fail_fire = fail_valid_i && fail_ready_o;

  always_comb begin
    arsp_new = '0;
    if (answer_pending_q) begin
      arsp_new.slot   = answer_q.slot;
      arsp_new.status = answer_q.error ? ST_ATOMIC_HOST : ST_OK;
      arsp_new.value  = answer_q.error ? '0 : answer_value;
    end else begin
      arsp_new.slot   = fail_slot_i;
      arsp_new.status = ST_ATOMIC_HOST;
    end
  end

  assign arsp_push = answer_pending_q || fail_fire;

  trm_fifo #(
      .Width($bits(trm_arsp_t)),
      .Depth(ArspDepth)
  ) u_arsp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (arsp_push),
      .in_ready_o (arsp_ready),
      .in_data_i  (arsp_new),
      .out_valid_o(arsp_valid),
      .out_ready_i(arsp_valid_o && arsp_ready_i),
      .out_data_o (arsp_o),
      .count_o    (arsp_count)
  );

  assign arsp_valid_o = clk_en_i && arsp_valid;

  assign done_o = rsp_pending_q;
  assign done_line_o = rsp_line;
  assign done_error_o = rsp_error_q;

  // Report each failed atomic once
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else if (arsp_push || err_q.valid) begin
      err_q.valid <= arsp_push && (arsp_new.status != ST_OK);
      err_q.unit  <= UNIT_ATOMIC;
      err_q.code  <= ST_ATOMIC_HOST;
      err_q.info  <= 32'(arsp_new.slot);
    end
  end

  assign err_o = err_q;

  // Operations from the operand stage to their response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else if (e0_valid_q != rsp_pending_q) begin
      inflight_q <= e0_valid_q ? inflight_q + 1'b1 : inflight_q - 1'b1;
    end
  end

  assign writeback_busy_o = wb_valid;
  assign busy_o = e0_valid_q || (inflight_q != '0) || answer_valid || answer_pending_q
                  || arsp_valid || err_q.valid;

  // Unused bits
  logic unused_exec;
  assign unused_exec = ^{alu_busy, fpu_busy, req_count, lane_count, wt_rsp_i.tag[ClientTagW-1:RspSlotW]};

  // Checks
  `TRM_ASSERT(OneWriteback_A, !(alu_valid && fpu_valid))
  `TRM_ASSERT(ForwardFromWriteback_A,
              (e0_valid_q && e0_fwd_result_q) |-> (wb_valid && (e0_fwd_float_q == fpu_valid)))
  `TRM_ASSERT(IssueWithoutHazard_A, issue_i |-> (!hazard_o && credit_o))
  `TRM_ASSERT(NoFillDuringWriteback_A, fill_write_i |-> !wb_valid)
  `TRM_ASSERT(ReqNeverOverflows_A, wb_valid |-> req_ready)
  `TRM_ASSERT(LaneNeverOverflows_A, wb_valid |-> lane_ready)
  `TRM_ASSERT(UnsentCoversQueues_A,
              (32'(req_count) <= 32'(unsent_req_q)) && (32'(lane_count) <= 32'(unsent_lane_q)))
  `TRM_ASSERT(ArspNeverOverflows_A, arsp_push |-> arsp_ready)
  `TRM_ASSERT(ResponseOfIssued_A, wt_rsp_fire |-> (inflight_q != '0))
  `TRM_ASSERT(AnswerNeverOverflows_A, rsp_pending_q |-> answer_ready)
  `TRM_ASSERT(AnswersWithinSlots_A,
              32'(answer_count) + 32'(answer_pending_q) + 32'(inflight_q) <= RspSlots)
  `TRM_ASSERT(WtReqHeld_A, (wt_req_valid_o && !wt_req_ready_i) |=> wt_req_valid_o && $stable
                           (wt_req_o))
  `TRM_ASSERT(WtDataHeld_A, (wt_data_valid_o && !wt_data_ready_i) |=> wt_data_valid_o && $stable
                            (wt_data_o))
  `TRM_ASSERT(ArspHeld_A, (arsp_valid_o && !arsp_ready_i) |=> arsp_valid_o && $stable(arsp_o))
  `TRM_ASSERT(FailHeld_A, (fail_valid_i && !fail_ready_o) |=> fail_valid_i)
  `TRM_ASSERT_KNOWN(WtRspValidKnown_A, wt_rsp_valid_i)
  `TRM_ASSERT_KNOWN(ArspReadyKnown_A, arsp_ready_i)
  `TRM_ASSERT(WtRspKnown_A, wt_rsp_valid_i |-> !$isunknown(wt_rsp_i))

endmodule
