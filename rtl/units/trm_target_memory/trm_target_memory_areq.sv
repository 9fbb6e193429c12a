// Target memory engine atomic and signal requests

`include "trm_assert.svh"

module trm_target_memory_areq
  import trm_pkg::*;
  import trm_target_memory_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clk_en_i,

    // Checked atomics in arrival order
    input  logic      atomic_valid_i,
    output logic      atomic_ready_o,
    input  trm_areq_t atomic_i,

    // Signals, read by slot
    output logic                          signal_read_o,
    output logic           [RspSlotW-1:0] signal_read_slot_o,
    input  logic                          signal_read_ready_i,
    input  trm_tm_signal_t                signal_rdata_i,

    // Segments whose data is written, ready for their signal
    input  logic                written_valid_i,
    output logic                written_ready_o,
    input  logic [RspSlotW-1:0] written_slot_i,

    // Atomic unit
    output logic      areq_valid_o,
    input  logic      areq_ready_i,
    output trm_areq_t areq_o,

    output logic busy_o
);

  localparam int unsigned FifoDepth = 2;
  localparam int unsigned CountW = $clog2(FifoDepth + 1);
  localparam int unsigned NumSources = 2;
  localparam int unsigned SrcAtomic = 0;
  localparam int unsigned SrcSignal = 1;

  // ---------------------------------------------------------------------------
  // Atomics
  // ---------------------------------------------------------------------------

  logic      [NumSources-1:0] grant;
  logic                       atomic_push;
  logic                       atomic_valid;
  trm_areq_t                  atomic_head;
  logic      [    CountW-1:0] atomic_count;

  assign atomic_push = atomic_valid_i && atomic_ready_o;

  trm_fifo #(
      .Width($bits(trm_areq_t)),
      .Depth(FifoDepth)
  ) u_atomic_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (atomic_push),
      .in_ready_o (atomic_ready_o),
      .in_data_i  (atomic_i),
      .out_valid_o(atomic_valid),
      .out_ready_i(grant[SrcAtomic]),
      .out_data_o (atomic_head),
      .count_o    (atomic_count)
  );

  // ---------------------------------------------------------------------------
  // Signals: read the stored signal once the segment's data is written
  // ---------------------------------------------------------------------------

  logic                          signal_read;
  logic                          read_pending_q;
  logic           [RspSlotW-1:0] read_slot_q;
  trm_tm_signal_t                signal_rdata;
  trm_areq_t                     signal_new;
  logic                          signal_valid;
  trm_areq_t                     signal_head;
  logic                          signal_fifo_ready;
  logic           [  CountW-1:0] signal_count;

  assign signal_read = written_valid_i && ((32'(signal_count) + 32'(read_pending_q)) < FifoDepth)
      && signal_read_ready_i;
  assign written_ready_o = signal_read;

  assign signal_read_o = signal_read;
  assign signal_read_slot_o = written_slot_i;
  assign signal_rdata = signal_rdata_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= signal_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (signal_read) begin
      read_slot_q <= written_slot_i;
    end
  end

  always_comb begin
    signal_new = '0;
    signal_new.slot = read_slot_q;
    signal_new.atomic_op.wide = 1'b1;
    signal_new.atomic_op.op = signal_rdata.add ? AOP_SIGNAL_ADD : AOP_SIGNAL_SET;
    signal_new.addr = signal_rdata.addr;
    signal_new.operand = signal_rdata.value;
  end

  trm_fifo #(
      .Width($bits(trm_areq_t)),
      .Depth(FifoDepth)
  ) u_signal_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (read_pending_q),
      .in_ready_o (signal_fifo_ready),
      .in_data_i  (signal_new),
      .out_valid_o(signal_valid),
      .out_ready_i(grant[SrcSignal]),
      .out_data_o (signal_head),
      .count_o    (signal_count)
  );

  // ---------------------------------------------------------------------------
  // Merge into one held request
  // ---------------------------------------------------------------------------

  logic      [NumSources-1:0] request;
  logic                       grant_idx;
  logic                       grant_valid;
  logic                       out_valid_q;
  trm_areq_t                  out_q;
  logic                       out_fire;
  logic                       out_free;

  assign out_fire = areq_valid_o && areq_ready_i;
  assign out_free = !out_valid_q || out_fire;
  assign request[SrcAtomic] = atomic_valid && out_free;
  assign request[SrcSignal] = signal_valid && out_free;

  trm_rr_arb #(
      .N(NumSources)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (request),
      .advance_i  (grant_valid),
      .gnt_o      (grant),
      .gnt_idx_o  (grant_idx),
      .gnt_valid_o(grant_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (grant_valid) begin
      out_valid_q <= 1'b1;
    end else if (out_fire) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant_valid) begin
      out_q <= grant[SrcSignal] ? signal_head : atomic_head;
    end
  end

  assign areq_valid_o = clk_en_i && out_valid_q;
  assign areq_o = out_q;
  assign busy_o = atomic_valid || signal_valid || read_pending_q || out_valid_q;

  logic unused_index;
  assign unused_index = ^{grant_idx, atomic_count};

  // Checks
  `TRM_ASSERT_STABLE_VALID(AreqHeld_A, areq_valid_o, areq_ready_i, areq_o)
  `TRM_ASSERT(SignalNeverOverflows_A, read_pending_q |-> signal_fifo_ready)
  `TRM_ASSERT_KNOWN(WrittenValidKnown_A, written_valid_i)

endmodule
