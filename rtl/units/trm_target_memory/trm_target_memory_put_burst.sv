// Put burst requests

`include "trm_assert.svh"

module trm_target_memory_put_burst
  import trm_pkg::*;
  import trm_target_memory_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clk_en_i,

    // Buffered segments
    input  logic        seg_valid_i,
    output logic        seg_ready_o,
    input  trm_tm_seg_t seg_i,

    // Grants in request order
    input  logic               gnt_valid_i,
    output logic               gnt_pop_o,
    input  logic [LockIdW-1:0] gnt_id_i,

    // Segment entry for the write responses
    input  logic                  free_seg_valid_i,
    input  logic [ WriteSegW-1:0] free_seg_i,
    output logic                  seg_alloc_o,
    output logic [  RspSlotW-1:0] seg_slot_o,
    output logic                  seg_signal_o,
    output logic [SegBurstsW-1:0] seg_bursts_o,

    // Host write requests
    output logic        wr_req_valid_o,
    input  logic        wr_req_ready_i,
    output trm_wr_req_t wr_req_o,

    // Work for the data streamer, in request order
    output logic           stream_valid_o,
    input  logic           stream_pop_i,
    output trm_tm_stream_t stream_o,

    // Poisoned or malformed segments dropped
    output logic         refused_valid_o,
    input  logic         refused_ready_i,
    output trm_tm_done_t refused_o,

    output logic busy_o
);

  localparam int unsigned SegFifoDepth = 8;
  localparam int unsigned StreamFifoDepth = 4;
  localparam int unsigned DoneFifoDepth = 2;
  localparam int unsigned ReqFifoDepth = 2;
  localparam int unsigned ReqCountW = $clog2(ReqFifoDepth + 1);
  localparam int unsigned StreamCountW = $clog2(StreamFifoDepth + 1);
  localparam logic [BeatInBlockW-1:0] LastBeatInBlock = '1;

  if (PageW % PageGroupW != 0) begin : g_page_groups
    $error("page number of %0d bits is not whole groups of %0d", PageW, PageGroupW);
  end

  logic        [ $clog2(SegFifoDepth+1)-1:0] write_seg_count;
  logic        [$clog2(DoneFifoDepth+1)-1:0] refused_count;
  logic                                      wseg_valid;
  trm_tm_seg_t                               wseg;
  logic                                      wseg_pop;
  logic                                      wseg_refused;

  trm_fifo #(
      .Width($bits(trm_tm_seg_t)),
      .Depth(SegFifoDepth)
  ) u_write_seg_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (seg_valid_i),
      .in_ready_o (seg_ready_o),
      .in_data_i  (seg_i),
      .out_valid_o(wseg_valid),
      .out_ready_i(wseg_pop),
      .out_data_o (wseg),
      .count_o    (write_seg_count)
  );

  logic write_started_q, write_started_d;
  logic [BeatIdxW-1:0] write_beat_q, write_beat_d;
  logic [AddrW-1:PageLsb] write_page_q, write_page_d;
  logic [AddrW-1:PageLsb] burst_page;
  logic write_step_q, write_step_d;
  logic [WriteSegW-1:0] write_seg_q, write_seg_d;
  logic [BufIdxW-1:0] ring_ptr_q, ring_ptr_d;
  logic [    BeatIdxW-1:0] burst_beat;
  logic [   BlockIdxW-1:0] burst_block;
  logic                    burst_last;
  logic [    BeatIdxW-1:0] burst_end;
  logic [BeatInBlockW-1:0] burst_beats_m1;
  logic [   SegBeatsW-1:0] seg_beats;
  logic [  SegBurstsW-1:0] seg_bursts;

  // A burst request and the stream work of its data
  typedef struct packed {
    trm_wr_req_t    req;
    trm_tm_stream_t stream;
  } burst_t;

  burst_t                            burst_new;
  burst_t                            burst_head;
  logic                              burst_pending;
  logic                              req_fifo_ready;
  logic           [   ReqCountW-1:0] req_count;
  logic                              wr_req_fire;
  logic                              stream_room;
  logic                              burst_load;
  logic                              skip_load;
  logic                              stream_push;
  trm_tm_stream_t                    stream_new;
  trm_tm_stream_t                    stream_in;
  logic                              stream_fifo_ready;
  logic           [StreamCountW-1:0] stream_count;
  logic                              refused_fifo_ready;
  trm_tm_done_t                      refused_new;
  logic                              seg_alloc;

  assign burst_beat = write_started_q ? write_beat_q : wseg.first_beat;
  assign burst_page = write_started_q ? write_page_q : wseg.page;
  assign burst_block = burst_beat[BeatIdxW-1-:BlockIdxW];
  assign burst_last = (burst_block == wseg.last_beat[BeatIdxW-1-:BlockIdxW]);
  assign burst_end = burst_last ? wseg.last_beat : {burst_block, LastBeatInBlock};
  assign burst_beats_m1 = burst_end[BeatInBlockW-1:0] - burst_beat[BeatInBlockW-1:0];
  assign seg_beats = {1'b0, wseg.last_beat - wseg.first_beat} + 1'b1;
  assign seg_bursts = {1'b0, wseg.last_beat[BeatIdxW-1-:BlockIdxW]
                      - wseg.first_beat[BeatIdxW-1-:BlockIdxW]} + 1'b1;

  // Load a burst once its lock is granted, with a stream slot reserved for its data
  // The load looks only at registered room, never at this cycle's request
  // handshake, which arrives late from the host port.
  assign wr_req_fire = wr_req_valid_o && wr_req_ready_i;
  assign stream_room = (32'(stream_count) + 32'(req_count)) < StreamFifoDepth;
  assign wseg_refused = wseg.poisoned || wseg.malformed;
  assign burst_load = wseg_valid && !wseg_refused && gnt_valid_i && req_fifo_ready && stream_room
                      && !write_step_q && (write_started_q || free_seg_valid_i);
  assign skip_load = wseg_valid && wseg_refused && !burst_pending && stream_room
                     && refused_fifo_ready;
  assign gnt_pop_o = burst_load;
  assign wseg_pop = skip_load || (burst_load && burst_last);
  assign seg_alloc = burst_load && !write_started_q;

  // Open the segment's entry with its first burst
  assign seg_alloc_o = seg_alloc;
  assign seg_slot_o = wseg.slot;
  assign seg_signal_o = wseg.signal;
  assign seg_bursts_o = seg_bursts;

  always_comb begin
    stream_new.skip = skip_load;
    stream_new.ring_addr = ring_ptr_q;
    stream_new.beats_m1 = skip_load ? (seg_beats - 1'b1) : SegBeatsW'(burst_beats_m1);
    stream_new.first = !write_started_q;
    stream_new.last = burst_last;
    stream_new.first_lane = wseg.first_lane;
    stream_new.last_lane = wseg.last_lane;
  end

  always_comb begin
    write_started_d = write_started_q;
    write_beat_d = write_beat_q;
    write_page_d = write_page_q;
    write_step_d = 1'b0;
    write_seg_d = write_seg_q;
    ring_ptr_d = ring_ptr_q;

    // Step to the next page in a cycle of its own, as the locks do
    if (write_step_q) begin
      write_page_d = next_page(write_page_q);
    end
    if (burst_load) begin
      write_started_d = !burst_last;
      write_beat_d = burst_end + 1'b1;
      write_page_d = burst_page;
      write_step_d = !burst_last && (burst_block == '1);
      ring_ptr_d = ring_ptr_q + BufIdxW'(burst_beats_m1) + 1'b1;
      if (seg_alloc) begin
        write_seg_d = free_seg_i;
      end
    end else if (skip_load) begin
      ring_ptr_d = ring_ptr_q + BufIdxW'(seg_beats);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_started_q <= 1'b0;
      write_beat_q <= '0;
      write_page_q <= '0;
      write_step_q <= 1'b0;
      write_seg_q <= '0;
      ring_ptr_q <= '0;
    end else begin
      write_started_q <= write_started_d;
      write_beat_q <= write_beat_d;
      write_page_q <= write_page_d;
      write_step_q <= write_step_d;
      write_seg_q <= write_seg_d;
      ring_ptr_q <= ring_ptr_d;
    end
  end

  // Request and its stream work load together
  trm_tm_wr_tag_t burst_tag;
  assign burst_tag.unused = '0;
  assign burst_tag.seg = seg_alloc ? free_seg_i : write_seg_q;
  assign burst_tag.lock = gnt_id_i;

  always_comb begin
    burst_new.req.addr = {burst_page, burst_beat, LaneW'(0)};
    burst_new.req.beats = BurstBeatsW'(burst_beats_m1) + 1'b1;
    burst_new.req.tag = burst_tag;
    burst_new.stream = stream_new;
  end

  trm_fifo #(
      .Width($bits(burst_t)),
      .Depth(ReqFifoDepth)
  ) u_req_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (burst_load),
      .in_ready_o (req_fifo_ready),
      .in_data_i  (burst_new),
      .out_valid_o(burst_pending),
      .out_ready_i(wr_req_fire),
      .out_data_o (burst_head),
      .count_o    (req_count)
  );

  assign wr_req_valid_o = clk_en_i && burst_pending;
  assign wr_req_o = burst_head.req;

  // Stream work leaves in request order, and a skip only with no request waiting
  assign stream_push = wr_req_fire || skip_load;
  assign stream_in = skip_load ? stream_new : burst_head.stream;

  trm_fifo #(
      .Width($bits(trm_tm_stream_t)),
      .Depth(StreamFifoDepth)
  ) u_stream_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (stream_push),
      .in_ready_o (stream_fifo_ready),
      .in_data_i  (stream_in),
      .out_valid_o(stream_valid_o),
      .out_ready_i(stream_pop_i),
      .out_data_o (stream_o),
      .count_o    (stream_count)
  );

  always_comb begin
    // A format fault outranks poison, as the format check comes first
    refused_new.slot   = wseg.slot;
    refused_new.status = wseg.malformed ? ST_BAD_REQUEST : ST_POISON;
  end

  trm_fifo #(
      .Width($bits(trm_tm_done_t)),
      .Depth(DoneFifoDepth)
  ) u_refused_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (skip_load),
      .in_ready_o (refused_fifo_ready),
      .in_data_i  (refused_new),
      .out_valid_o(refused_valid_o),
      .out_ready_i(refused_ready_i),
      .out_data_o (refused_o),
      .count_o    (refused_count)
  );

  logic unused_counts;
  assign unused_counts = ^{write_seg_count, refused_count};

  assign busy_o = wseg_valid || burst_pending || stream_valid_o || refused_valid_o;

  // Checks
  `TRM_ASSERT_STABLE_VALID(WrReqHeld_A, wr_req_valid_o, wr_req_ready_i, wr_req_o)
  `TRM_ASSERT_STABLE_VALID(RefusedHeld_A, refused_valid_o, refused_ready_i, refused_o)
  `TRM_ASSERT(StreamNeverOverflows_A, stream_push |-> stream_fifo_ready)
  `TRM_ASSERT(SkipOnlyAlone_A, skip_load |-> !(burst_load || wr_req_fire))
  `TRM_ASSERT(WriteStepMidSegment_A, write_step_q |-> (write_started_q && wseg_valid))

endmodule
