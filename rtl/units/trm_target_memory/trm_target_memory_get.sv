// Target memory engine get reads

`include "trm_assert.svh"

module trm_target_memory_get
  import trm_pkg::*;
  import trm_target_memory_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clk_en_i,

    // Get segments in arrival order
    input  logic        get_valid_i,
    output logic        get_ready_o,
    input  trm_tm_get_t get_i,

    // Host read client
    output logic         rd_req_valid_o,
    input  logic         rd_req_ready_i,
    output trm_rd_req_t  rd_req_o,
    input  logic         rd_data_valid_i,
    output logic         rd_data_ready_o,
    input  trm_rd_data_t rd_data_i,

    // Segments read, then their payload in the same order
    output logic         done_valid_o,
    input  logic         done_ready_i,
    output trm_tm_done_t done_o,
    output logic         payload_valid_o,
    input  logic         payload_ready_i,
    output trm_beat_t    payload_o,

    output logic busy_o
);

  localparam int unsigned GetFifoDepth = 2;
  localparam int unsigned SegFifoDepth = 8;
  localparam int unsigned DoneFifoDepth = 2;
  localparam int unsigned OutFifoDepth = 3;
  localparam int unsigned OutCountW = $clog2(OutFifoDepth + 1);
  localparam logic [BeatInBlockW-1:0] LastBeatInBlock = '1;

  // ---------------------------------------------------------------------------
  // Read requests
  // ---------------------------------------------------------------------------

  logic                                     get_push;
  logic                                     head_valid;
  trm_tm_get_t                              head;
  logic                                     head_pop;
  logic        [$clog2(GetFifoDepth+1)-1:0] get_count;

  assign get_push = get_valid_i && get_ready_o;

  trm_fifo #(
      .Width($bits(trm_tm_get_t)),
      .Depth(GetFifoDepth)
  ) u_get_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (get_push),
      .in_ready_o (get_ready_o),
      .in_data_i  (get_i),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      .count_o    (get_count)
  );

  logic issue_started_q, issue_started_d;
  logic [BeatIdxW-1:0] issue_beat_q, issue_beat_d;
  logic        [    BeatIdxW-1:0] burst_beat;
  logic        [   BlockIdxW-1:0] burst_block;
  logic                           burst_last;
  logic        [    BeatIdxW-1:0] burst_end;
  logic        [BeatInBlockW-1:0] burst_beats_m1;
  logic                           rd_req_valid_q;
  trm_rd_req_t                    rd_req_q;
  logic                           rd_req_fire;
  logic                           burst_load;
  logic                           seg_start;
  logic                           rseg_fifo_ready;

  assign burst_beat = issue_started_q ? issue_beat_q : head.first_beat;
  assign burst_block = burst_beat[BeatIdxW-1-:BlockIdxW];
  assign burst_last = (burst_block == head.last_beat[BeatIdxW-1-:BlockIdxW]);
  assign burst_end = burst_last ? head.last_beat : {burst_block, LastBeatInBlock};
  assign burst_beats_m1 = burst_end[BeatInBlockW-1:0] - burst_beat[BeatInBlockW-1:0];

  assign rd_req_fire = rd_req_valid_o && rd_req_ready_i;

  // Read as far ahead as the segment queue and the read tags allow. The host
  // port holds the data of a segment until the buffer has room for it.
  assign burst_load = head_valid && (!rd_req_valid_q || rd_req_fire)
                      && (issue_started_q || rseg_fifo_ready);
  assign seg_start = burst_load && !issue_started_q;
  assign head_pop = burst_load && burst_last;

  always_comb begin
    issue_started_d = issue_started_q;
    issue_beat_d = issue_beat_q;
    if (burst_load) begin
      issue_started_d = !burst_last;
      issue_beat_d = burst_end + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_started_q <= 1'b0;
      issue_beat_q <= '0;
      rd_req_valid_q <= 1'b0;
    end else begin
      issue_started_q <= issue_started_d;
      issue_beat_q <= issue_beat_d;
      if (burst_load) begin
        rd_req_valid_q <= 1'b1;
      end else if (rd_req_fire) begin
        rd_req_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (burst_load) begin
      rd_req_q.addr  <= {head.page, burst_beat, LaneW'(0)};
      rd_req_q.beats <= BurstBeatsW'(burst_beats_m1) + 1'b1;
    end
  end

  assign rd_req_valid_o = clk_en_i && rd_req_valid_q;
  assign rd_req_o = rd_req_q;

  // ---------------------------------------------------------------------------
  // Rotation of read data into the initiator's lanes
  // ---------------------------------------------------------------------------

  logic                                     rseg_valid;
  trm_tm_get_t                              rseg;
  logic                                     rseg_pop;
  logic        [$clog2(SegFifoDepth+1)-1:0] rseg_count;
  logic        [              GetBufIdxW:0] reserve_ptr_q;
  logic        [              GetBufIdxW:0] free_ptr_q;
  logic        [              GetBufIdxW:0] free_ptr_d;
  logic        [              GetBufIdxW:0] reserved;
  logic                                     room;
  logic                                     reserve;
  logic                                     rseg_reserved_q;

  trm_fifo #(
      .Width($bits(trm_tm_get_t)),
      .Depth(SegFifoDepth)
  ) u_read_seg_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (seg_start),
      .in_ready_o (rseg_fifo_ready),
      .in_data_i  (head),
      .out_valid_o(rseg_valid),
      .out_ready_i(rseg_pop),
      .out_data_o (rseg),
      .count_o    (rseg_count)
  );

  logic [SegBeatsW-1:0] step_q, step_d;
  logic [SegBeatsW-1:0] in_beats;
  logic                 flush_step;
  logic                 finish_room;
  logic                 data_fire;
  logic                 step;
  logic [    DataW-1:0] prev_data_q;
  logic                 prev_error_q;
  logic seg_error_q, seg_error_d;
  logic            [                  DataW-1:0] hi_data;
  logic                                          hi_error;
  logic            [                2*DataW-1:0] window;
  logic            [                  DataW-1:0] rotated;
  logic                                          out_write;
  logic                                          out_poison;
  logic            [                SegBeatsW:0] out_index;
  logic            [             GetBufIdxW-1:0] write_ptr_q;
  logic                                          done_fifo_ready;
  logic                                          pseg_fifo_ready;
  trm_tm_done_t                                  done_new;
  trm_tm_get_seg_t                               pseg_new;
  logic            [$clog2(DoneFifoDepth+1)-1:0] done_count;

  // Reserve the segment's output beats before taking its data
  assign reserved = reserve_ptr_q - free_ptr_q;
  assign room = (32'(reserved) + 32'(rseg.out_beats)) <= GetBufBeats;
  assign reserve = rseg_valid && !rseg_reserved_q && room;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserve_ptr_q   <= '0;
      rseg_reserved_q <= 1'b0;
    end else begin
      if (reserve) begin
        reserve_ptr_q   <= reserve_ptr_q + (GetBufIdxW + 1)'(rseg.out_beats);
        rseg_reserved_q <= 1'b1;
      end else if (rseg_pop) begin
        rseg_reserved_q <= 1'b0;
      end
    end
  end

  // One step per source beat, then one more to flush the last output beat
  assign in_beats = {1'b0, rseg.last_beat - rseg.first_beat} + 1'b1;
  assign flush_step = rseg_valid && rseg_reserved_q && (step_q == in_beats);
  assign finish_room = done_fifo_ready && pseg_fifo_ready;
  assign rd_data_ready_o = clk_en_i && rseg_valid && rseg_reserved_q && (step_q != in_beats);
  assign data_fire = rd_data_valid_i && rd_data_ready_o;
  assign step = data_fire || (flush_step && finish_room);
  assign rseg_pop = flush_step && finish_room;

  assign hi_data = data_fire ? rd_data_i.data : '0;
  assign hi_error = data_fire && rd_data_i.resp[1];
  assign window = {hi_data, prev_data_q};
  assign rotated = window[8*rseg.shift+:DataW];

  // Step s writes output beat s - 1 + lead when it exists
  assign out_index = {1'b0, step_q} + SegBeatsW'(rseg.lead);
  assign out_write = step && (out_index != '0) && (out_index <= {1'b0, rseg.out_beats});
  assign out_poison = prev_error_q || (hi_error && (rseg.shift != '0));
  assign seg_error_d = seg_error_q || hi_error;

  always_comb begin
    step_d = step_q;
    if (step) begin
      step_d = rseg_pop ? '0 : step_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
      prev_error_q <= 1'b0;
      seg_error_q <= 1'b0;
      write_ptr_q <= '0;
    end else begin
      step_q <= step_d;
      if (step) begin
        prev_error_q <= rseg_pop ? 1'b0 : hi_error;
        seg_error_q  <= rseg_pop ? 1'b0 : seg_error_d;
      end
      if (out_write) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
    end
  end

  // The previous beat is zero at the start of every segment
  always_ff @(posedge clk_i) begin
    if (step) begin
      prev_data_q <= hi_data;
    end
  end

  logic                   ram_read;
  logic                   ram_ready;
  logic [ GetBufIdxW-1:0] ram_raddr;
  logic [      DataW-1:0] ram_rdata;
  logic [GetBufBeats-1:0] poison_q;

  trm_target_memory_beat_ram #(
      .Beats(GetBufBeats)
  ) u_buffer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_i     (out_write),
      .write_addr_i(write_ptr_q),
      .write_data_i(rotated),
      .read_i      (ram_read),
      .read_addr_i (ram_raddr),
      .read_ready_o(ram_ready),
      .read_data_o (ram_rdata)
  );

  always_ff @(posedge clk_i) begin
    if (out_write) begin
      poison_q[write_ptr_q] <= out_poison;
    end
  end

  // Report the segment and queue its payload
  assign done_new.slot = rseg.slot;
  assign done_new.status = seg_error_q ? ST_TARGET_READ : ST_OK;
  assign pseg_new.out_beats = rseg.out_beats;
  assign pseg_new.first_lane = rseg.first_lane;
  assign pseg_new.last_lane = rseg.last_lane;

  trm_fifo #(
      .Width($bits(trm_tm_done_t)),
      .Depth(DoneFifoDepth)
  ) u_done_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rseg_pop),
      .in_ready_o (done_fifo_ready),
      .in_data_i  (done_new),
      .out_valid_o(done_valid_o),
      .out_ready_i(done_ready_i),
      .out_data_o (done_o),
      .count_o    (done_count)
  );

  // ---------------------------------------------------------------------------
  // Payload streamer
  // ---------------------------------------------------------------------------

  logic                                         pseg_valid;
  trm_tm_get_seg_t                              pseg;
  logic                                         pseg_pop;
  logic            [$clog2(SegFifoDepth+1)-1:0] pseg_count;
  logic            [             SegBeatsW-1:0] send_beat_q;
  logic                                         send_last;
  logic                                         read_pending_q;
  logic            [                 KeepW-1:0] read_keep_q;
  logic                                         read_poison_q;
  logic                                         read_last_q;
  logic            [                 LaneW-1:0] low_lane;
  logic            [                 LaneW-1:0] high_lane;
  logic            [             OutCountW-1:0] out_count;
  logic                                         out_fifo_ready;
  trm_beat_t                                    out_in;

  trm_fifo #(
      .Width($bits(trm_tm_get_seg_t)),
      .Depth(SegFifoDepth)
  ) u_payload_seg_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rseg_pop),
      .in_ready_o (pseg_fifo_ready),
      .in_data_i  (pseg_new),
      .out_valid_o(pseg_valid),
      .out_ready_i(pseg_pop),
      .out_data_o (pseg),
      .count_o    (pseg_count)
  );

  assign ram_read  = pseg_valid && ((32'(out_count) + 32'(read_pending_q)) < OutFifoDepth)
                     && ram_ready;
  assign ram_raddr = free_ptr_q[GetBufIdxW-1:0];
  assign send_last = (send_beat_q == pseg.out_beats - 1'b1);
  assign pseg_pop = ram_read && send_last;

  // Mark the segment's bytes in the initiator's lanes
  assign low_lane = (send_beat_q == '0) ? pseg.first_lane : '0;
  assign high_lane = send_last ? pseg.last_lane : '1;

  always_comb begin
    free_ptr_d = free_ptr_q;
    if (ram_read) begin
      free_ptr_d = free_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_beat_q <= '0;
      free_ptr_q <= '0;
      read_pending_q <= 1'b0;
    end else begin
      free_ptr_q <= free_ptr_d;
      read_pending_q <= ram_read;
      if (ram_read) begin
        send_beat_q <= send_last ? '0 : send_beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ram_read) begin
      read_keep_q <= ({KeepW{1'b1}} << low_lane) & ({KeepW{1'b1}} >> (LaneW'(KeepW - 1) - high_lane));
      read_poison_q <= poison_q[ram_raddr];
      read_last_q <= send_last;
    end
  end

  // Lanes outside the segment carry zero, never neighboring host memory
  for (genvar lane = 0; lane < KeepW; lane++) begin : g_lane
    assign out_in.data[8*lane+:8] = read_keep_q[lane] ? ram_rdata[8*lane+:8] : 8'h00;
  end
  assign out_in.keep = read_keep_q;
  assign out_in.poison = read_poison_q;
  assign out_in.malformed = 1'b0;
  assign out_in.last = read_last_q;

  trm_fifo #(
      .Width($bits(trm_beat_t)),
      .Depth(OutFifoDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (read_pending_q),
      .in_ready_o (out_fifo_ready),
      .in_data_i  (out_in),
      .out_valid_o(payload_valid_o),
      .out_ready_i(payload_ready_i),
      .out_data_o (payload_o),
      .count_o    (out_count)
  );

  // ---------------------------------------------------------------------------
  // Activity and checks
  // ---------------------------------------------------------------------------

  assign busy_o = head_valid || rd_req_valid_q || rseg_valid || pseg_valid || read_pending_q
                  || payload_valid_o || done_valid_o || (reserved != '0);

  logic unused_counts;
  assign unused_counts = ^{get_count, rseg_count, pseg_count, done_count, rd_data_i.last, rseg.page};

  `TRM_ASSERT_STABLE_VALID(RdReqHeld_A, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `TRM_ASSERT_STABLE_VALID(DoneHeld_A, done_valid_o, done_ready_i, done_o)
  `TRM_ASSERT_STABLE_VALID(PayloadHeld_A, payload_valid_o, payload_ready_i, payload_o)
  `TRM_ASSERT(ReservedInRange_A, 32'(reserved) <= GetBufBeats)
  `TRM_ASSERT(WriteWithinReserved_A, out_write |-> (reserved != '0))
  `TRM_ASSERT(OutputNeverOverflows_A, read_pending_q |-> out_fifo_ready)
  `TRM_ASSERT(SegmentNeverOverflows_A, seg_start |-> rseg_fifo_ready)
  `TRM_ASSERT(OutBeatsFit_A, rseg_valid |-> (32'(rseg.out_beats) <= GetBufBeats))
  `TRM_ASSERT(ReservedOnlyWithSegment_A, rseg_reserved_q |-> rseg_valid)
  `TRM_ASSERT(
      EveryOutputBeatWritten_A,
      rseg_pop |-> (out_index == {1'b0, rseg.out_beats} || out_index == {1'b0, rseg.out_beats} + 1'b1))
  `TRM_ASSERT_KNOWN(RdDataValidKnown_A, rd_data_valid_i)

endmodule
