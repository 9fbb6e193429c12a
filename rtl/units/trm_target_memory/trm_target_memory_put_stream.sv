// Put data streamer

`include "trm_assert.svh"

module trm_target_memory_put_stream
  import trm_pkg::*;
  import trm_target_memory_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clk_en_i,

    // Bursts and skips in request order
    input  logic           stream_valid_i,
    output logic           stream_pop_o,
    input  trm_tm_stream_t stream_i,

    // Buffer reads, and the free pointer that they move
    output logic               read_o,
    output logic [BufIdxW-1:0] read_addr_o,
    input  logic               read_ready_i,
    input  logic [  DataW-1:0] read_data_i,
    output logic [  BufIdxW:0] free_ptr_o,
    input  logic [  BufIdxW:0] alloc_ptr_i,

    // Host write data
    output logic         wr_data_valid_o,
    input  logic         wr_data_ready_i,
    output trm_wr_data_t wr_data_o,

    output logic busy_o
);

  localparam int unsigned OutFifoDepth = 3;
  localparam int unsigned OutCountW = $clog2(OutFifoDepth + 1);

  typedef struct packed {
    logic [DataW-1:0] data;
    logic [KeepW-1:0] strb;
    logic             last;
  } out_beat_t;

  logic [BeatInBlockW-1:0] stream_beat_q, stream_beat_d;
  logic [BufIdxW:0] free_ptr_q, free_ptr_d;
  logic                      ram_read;
  logic                      stream_last_beat;
  logic                      stream_skip;
  logic                      read_pending_q;
  logic      [    KeepW-1:0] read_strb_q;
  logic                      read_last_q;
  logic      [    KeepW-1:0] beat_strb;
  logic      [    LaneW-1:0] low_lane;
  logic      [    LaneW-1:0] high_lane;
  logic      [OutCountW-1:0] out_count;
  logic                      out_credit;
  logic                      out_fifo_ready;
  logic                      out_valid;
  out_beat_t                 out_in;
  out_beat_t                 out_head;
  logic                      out_pop;

  // Read one buffered beat a cycle while the output and the buffer's port have room
  assign out_credit = (32'(out_count) + 32'(read_pending_q)) < OutFifoDepth;
  assign stream_skip = stream_valid_i && stream_i.skip;
  assign ram_read = stream_valid_i && !stream_i.skip && out_credit && read_ready_i;
  assign read_o = ram_read;
  assign read_addr_o = stream_i.ring_addr + BufIdxW'(stream_beat_q);
  assign stream_last_beat = (SegBeatsW'(stream_beat_q) == stream_i.beats_m1);
  assign stream_pop_o = stream_skip || (ram_read && stream_last_beat);

  // Select the segment's bytes of the beat
  assign low_lane = (stream_i.first && (stream_beat_q == '0)) ? stream_i.first_lane : '0;
  assign high_lane = (stream_i.last && stream_last_beat) ? stream_i.last_lane : '1;
  assign beat_strb = ({KeepW{1'b1}} << low_lane) & ({KeepW{1'b1}} >> (LaneW'(KeepW - 1) - high_lane));

  always_comb begin
    stream_beat_d = stream_beat_q;
    free_ptr_d = free_ptr_q;
    if (ram_read) begin
      stream_beat_d = stream_last_beat ? '0 : stream_beat_q + 1'b1;
      free_ptr_d = free_ptr_q + 1'b1;
    end else if (stream_skip) begin
      free_ptr_d = free_ptr_q + (BufIdxW + 1)'(stream_i.beats_m1) + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_beat_q <= '0;
      free_ptr_q <= '0;
      read_pending_q <= 1'b0;
    end else begin
      stream_beat_q <= stream_beat_d;
      free_ptr_q <= free_ptr_d;
      read_pending_q <= ram_read;
    end
  end

  assign free_ptr_o = free_ptr_q;

  always_ff @(posedge clk_i) begin
    if (ram_read) begin
      read_strb_q <= beat_strb;
      read_last_q <= stream_last_beat;
    end
  end

  assign out_in.data = read_data_i;
  assign out_in.strb = read_strb_q;
  assign out_in.last = read_last_q;

  trm_fifo #(
      .Width($bits(out_beat_t)),
      .Depth(OutFifoDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (read_pending_q),
      .in_ready_o (out_fifo_ready),
      .in_data_i  (out_in),
      .out_valid_o(out_valid),
      .out_ready_i(out_pop),
      .out_data_o (out_head),
      .count_o    (out_count)
  );

  assign wr_data_valid_o = clk_en_i && out_valid;
  assign wr_data_o.data = out_head.data;
  assign wr_data_o.strb = out_head.strb;
  assign wr_data_o.last = out_head.last;
  assign out_pop = wr_data_valid_o && wr_data_ready_i;

  // The output's room is counted by credit
  logic unused_ready;
  assign unused_ready = out_fifo_ready;

  assign busy_o = read_pending_q || out_valid;

  // Checks
  `TRM_ASSERT_STABLE_VALID(WrDataHeld_A, wr_data_valid_o, wr_data_ready_i, wr_data_o)
  `TRM_ASSERT(OutputNeverOverflows_A, read_pending_q |-> (32'(out_count) < OutFifoDepth))
  `TRM_ASSERT(ReadWithinBuffered_A, ram_read |-> ((alloc_ptr_i - free_ptr_q) != '0))

endmodule
