// Tracker local writes of get data and fetched values

`include "trm_assert.svh"

module trm_tracker_write
  import trm_pkg::*;
  import trm_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clk_en_i,

    // outcome of each get response and fetched value, in packet order
    input logic                    verdict_valid_i,
    input trm_trk_verdict_t        verdict_i,
    input logic             [63:0] value_i,

    // payload beats of get responses, taken only while room is high
    input  logic             beat_valid_i,
    input  logic [DataW-1:0] beat_data_i,
    input  logic             beat_poison_i,
    input  logic             beat_last_i,
    output logic             room_o,

    // entries failed by a sweep, which drop the bursts not yet written
    output logic [TagW-1:0] drop_tag_o,
    input  logic            drop_i,

    // bytes written or dropped, for the response pipeline
    output logic            retire_valid_o,
    input  logic            retire_ready_i,
    output trm_trk_retire_t retire_o,

    // host write client
    output logic         lw_req_valid_o,
    input  logic         lw_req_ready_i,
    output trm_wr_req_t  lw_req_o,
    output logic         lw_data_valid_o,
    input  logic         lw_data_ready_i,
    output trm_wr_data_t lw_data_o,
    input  logic         lw_rsp_valid_i,
    output logic         lw_rsp_ready_o,
    input  trm_wr_rsp_t  lw_rsp_i,

    // coherence interlock
    output logic                        lock_req_valid_o,
    input  logic                        lock_req_ready_i,
    output trm_lock_req_t               lock_req_o,
    input  logic                        lock_gnt_valid_i,
    output logic                        lock_gnt_ready_o,
    input  logic          [LockIdW-1:0] lock_gnt_id_i,
    output logic                        lock_rel_valid_o,
    input  logic                        lock_rel_ready_i,
    output logic          [LockIdW-1:0] lock_rel_id_o,

    output logic busy_o
);

  localparam int unsigned GrantDepth = 2;
  localparam int unsigned StreamDepth = 4;
  localparam int unsigned OutDepth = 3;
  // Every grant the tracker can hold has a retire entry and a release entry,
  // so that a write response is taken in the cycle it arrives
  localparam int unsigned RetireDepth = NumLocks;
  localparam int unsigned ReleaseDepth = NumLocks;
  localparam int unsigned RecordFlopBits = 16 * 1024;
  localparam int unsigned OwedW = $clog2(RetireDepth + 1);
  localparam int unsigned BufUsedW = WriteBufIdxW + 1;
  localparam int unsigned SlotCountW = $clog2(BurstSlots + 1);
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned BeatBytesW = LaneW + 1;
  localparam int unsigned PageBeatW = PageW - LaneW;
  localparam int unsigned ValueRepeat = DataW / 64;
  localparam int unsigned NarrowRepeat = DataW / 32;
  localparam logic [LaneW-1:0] LastLane = '1;
  localparam logic [BeatInBlockW-1:0] LastBeatInBlock = '1;
  // One beat may sit in the input stage and one more may be on its way
  localparam int unsigned RoomMargin = 2;

  typedef struct packed {
    logic                   skip;
    logic [BurstBeatsW-1:0] beats;
    logic [LaneW-1:0]       first_lane;
    logic [LaneW-1:0]       end_lane;
  } stream_t;

  typedef struct packed {
    logic [DataW-1:0] data;
    logic [KeepW-1:0] strb;
    logic             last;
  } out_beat_t;

  typedef enum logic [1:0] {
    OutcomeOk,
    OutcomeWriteError,
    OutcomePoison,
    OutcomeDropped
  } outcome_e;

  // A retire entry as queued, with its status in two bits
  typedef struct packed {
    trm_tag_t               tag;
    logic [BurstBytesW-1:0] bytes;
    outcome_e               outcome;
  } retire_entry_t;

  // ---------------------------------------------------------------------------
  // Input stage
  // ---------------------------------------------------------------------------

  logic                     inject;
  logic                     w1_valid_q;
  logic     [    DataW-1:0] w1_data_q;
  logic                     w1_poison_q;
  logic                     w1_last_q;

  logic                     ctx_keep_q;
  trm_tag_t                 ctx_tag_q;
  logic     [AddrW-1:PageW] ctx_page_q;
  logic     [PageBeatW-1:0] ctx_index_q;
  logic     [BeatAddrW-1:0] ctx_beat;
  logic                     ctx_first_q;
  logic     [    LaneW-1:0] ctx_first_lane_q;
  logic     [    LaneW-1:0] ctx_end_lane_q;
  logic     [SegBeatsW-1:0] ctx_left_q;
  logic     [PageW+LaneW:0] verdict_span;

  // A fetched value enters as a beat of its own, repeated in every lane
  // group so that the strobes pick it at its aligned address
  assign inject = verdict_valid_i && verdict_i.fetch && verdict_i.keep;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w1_valid_q <= 1'b0;
    end else begin
      w1_valid_q <= beat_valid_i || inject;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_i) begin
      w1_data_q   <= beat_data_i;
      w1_poison_q <= beat_poison_i;
      w1_last_q   <= beat_last_i;
    end else if (inject) begin
      w1_data_q   <= (verdict_i.length == 16'd8) ? {ValueRepeat{value_i}}
                                                 : {NarrowRepeat{value_i[31:0]}};
      w1_poison_q <= 1'b0;
      w1_last_q <= 1'b1;
    end
  end

  // Take the segment's place from its verdict
  assign verdict_span = (PageW + LaneW + 1)'(verdict_i.local_addr[LaneW-1:0])
                        + (PageW + LaneW + 1)'(verdict_i.length) - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_keep_q  <= 1'b0;
      ctx_first_q <= 1'b0;
      ctx_left_q  <= '0;
    end else if (verdict_valid_i) begin
      ctx_keep_q  <= verdict_i.keep;
      ctx_first_q <= 1'b1;
      ctx_left_q  <= SegBeatsW'(verdict_span[PageW+LaneW:LaneW]) + 1'b1;
    end else if (w1_valid_q) begin
      ctx_first_q <= 1'b0;
      ctx_left_q  <= ctx_left_q - 1'b1;
    end
  end

  // A segment never crosses a 4 KB page of its local address, so only the
  // beat within the page counts up
  always_ff @(posedge clk_i) begin
    if (verdict_valid_i) begin
      ctx_tag_q <= verdict_i.tag;
      ctx_page_q <= verdict_i.local_addr[AddrW-1:PageW];
      ctx_index_q <= verdict_i.local_addr[PageW-1:LaneW];
      ctx_first_lane_q <= verdict_i.local_addr[LaneW-1:0];
      ctx_end_lane_q <= verdict_span[LaneW-1:0];
    end else if (w1_valid_q) begin
      ctx_index_q <= ctx_index_q + 1'b1;
    end
  end

  assign ctx_beat = {ctx_page_q, ctx_index_q};

  // ---------------------------------------------------------------------------
  // Burst assembly
  // ---------------------------------------------------------------------------

  logic                             beat_first;
  logic                             beat_last;
  logic           [      LaneW-1:0] low_lane;
  logic           [      LaneW-1:0] high_lane;
  logic           [ BeatBytesW-1:0] beat_bytes;
  logic                             store;
  logic                             burst_end;

  logic                             burst_open_q;
  logic           [  BeatAddrW-1:0] burst_beat_q;
  logic           [BurstBeatsW-1:0] burst_beats_q;
  logic           [BurstBytesW-1:0] burst_bytes_q;
  logic                             burst_poison_q;
  logic           [      LaneW-1:0] burst_first_lane_q;
  trm_trk_burst_t                   burst_new;

  logic           [   BufUsedW-1:0] alloc_ptr_q;
  logic [BufUsedW-1:0] free_ptr_q, free_ptr_d;
  logic [     BufUsedW-1:0] buf_used;
  logic                     ram_read;
  logic [        DataW-1:0] ram_rdata;
  logic [WriteBufBeats-1:0] beat_poison_q;

  logic                     slot_push_ready;
  logic                     lock_push_ready;
  logic [   SlotCountW-1:0] slot_count;
  logic [   SlotCountW-1:0] lock_count;

  // Select the segment's bytes of the beat
  assign beat_first = ctx_first_q;
  assign beat_last = (ctx_left_q == SegBeatsW'(1));
  assign low_lane = beat_first ? ctx_first_lane_q : '0;
  assign high_lane = beat_last ? ctx_end_lane_q : LastLane;
  assign beat_bytes = BeatBytesW'(high_lane) - BeatBytesW'(low_lane) + 1'b1;

  // Close the burst at the end of the segment or of the 256-byte block
  assign store = w1_valid_q && ctx_keep_q;
  assign burst_end = beat_last || (ctx_index_q[BeatInBlockW-1:0] == LastBeatInBlock);

  always_comb begin
    burst_new.tag = ctx_tag_q;
    burst_new.beat = burst_open_q ? burst_beat_q : ctx_beat;
    burst_new.beats = (burst_open_q ? burst_beats_q : '0) + 1'b1;
    burst_new.bytes = (burst_open_q ? burst_bytes_q : '0) + BurstBytesW'(beat_bytes);
    burst_new.poison = (burst_open_q && burst_poison_q) || w1_poison_q;
    burst_new.first_lane = burst_open_q ? burst_first_lane_q : low_lane;
    burst_new.end_lane = high_lane;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_open_q <= 1'b0;
      alloc_ptr_q  <= '0;
    end else if (store) begin
      burst_open_q <= !burst_end;
      alloc_ptr_q  <= alloc_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (store && !burst_end) begin
      burst_beat_q <= burst_new.beat;
      burst_beats_q <= burst_new.beats;
      burst_bytes_q <= burst_new.bytes;
      burst_poison_q <= burst_new.poison;
      burst_first_lane_q <= burst_new.first_lane;
    end
  end

  // Keep the beats' data in flops, and form their strobes from the burst's
  // first and last byte when they leave. A poisoned beat leaves with no
  // strobes.
  trm_ram_1r1w #(
      .Width   (DataW),
      .Depth   (WriteBufBeats),
      .FlopBits(WriteBufFlopBits)
  ) u_buffer (
      .clk_i  (clk_i),
      .we_i   (store),
      .waddr_i(alloc_ptr_q[WriteBufIdxW-1:0]),
      .wdata_i(w1_data_q),
      .re_i   (ram_read),
      .raddr_i(free_ptr_q[WriteBufIdxW-1:0]),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_poison_q <= '0;
    end else if (store) begin
      beat_poison_q[alloc_ptr_q[WriteBufIdxW-1:0]] <= w1_poison_q;
    end
  end

  // Take a beat only while the buffer and burst queues have room for it and
  // for one still in flight
  assign buf_used = alloc_ptr_q - free_ptr_q;
  assign room_o = ((32'(buf_used) + 32'(w1_valid_q) + RoomMargin) <= WriteBufBeats)
                  && ((32'(slot_count) + 32'(w1_valid_q) + RoomMargin) <= BurstSlots);

  // ---------------------------------------------------------------------------
  // Locks, requested ahead of the writes
  // ---------------------------------------------------------------------------

  logic          lock_valid;
  trm_lock_req_t lock_new;
  logic          lock_pop;

  assign lock_new.block = burst_new.beat[BeatAddrW-1:BeatInBlockW];

  trm_fifo #(
      .Width($bits(trm_lock_req_t)),
      .Depth(BurstSlots)
  ) u_lock_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (store && burst_end),
      .in_ready_o (lock_push_ready),
      .in_data_i  (lock_new),
      .out_valid_o(lock_valid),
      .out_ready_i(lock_pop),
      .out_data_o (lock_req_o),
      .count_o    (lock_count)
  );

  assign lock_req_valid_o = clk_en_i && lock_valid;
  assign lock_pop = lock_req_valid_o && lock_req_ready_i;

  // Grants return in request order
  logic                            gnt_push_ready;
  logic                            gnt_valid;
  logic [             LockIdW-1:0] gnt_id;
  logic                            gnt_pop;
  logic [$clog2(GrantDepth+1)-1:0] gnt_count;

  assign lock_gnt_ready_o = clk_en_i && gnt_push_ready;

  trm_fifo #(
      .Width(LockIdW),
      .Depth(GrantDepth)
  ) u_gnt_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (lock_gnt_valid_i && lock_gnt_ready_o),
      .in_ready_o (gnt_push_ready),
      .in_data_i  (lock_gnt_id_i),
      .out_valid_o(gnt_valid),
      .out_ready_i(gnt_pop),
      .out_data_o (gnt_id),
      .count_o    (gnt_count)
  );

  // ---------------------------------------------------------------------------
  // Burst requests
  // ---------------------------------------------------------------------------

  logic           slot_valid;
  trm_trk_burst_t slot;
  logic           slot_pop;

  trm_fifo #(
      .Width($bits(trm_trk_burst_t)),
      .Depth(BurstSlots)
  ) u_burst_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (store && burst_end),
      .in_ready_o (slot_push_ready),
      .in_data_i  (burst_new),
      .out_valid_o(slot_valid),
      .out_ready_i(slot_pop),
      .out_data_o (slot),
      .count_o    (slot_count)
  );

  logic            head_checked_q;
  logic            head_drop_q;
  logic            req_valid_q;
  trm_wr_req_t     req_q;
  logic            req_fire;
  logic            req_free;
  logic            issue;
  logic            drop;
  logic            stream_push_ready;
  stream_t         stream_new;
  trm_trk_wr_tag_t req_tag;

  logic            rsp_valid_q;
  logic            retire_push_ready;
  logic            release_push_ready;
  logic            retire_room;

  logic [NumLocks-1:0] flight_valid_q, flight_valid_d;
  trm_trk_flight_t flight_q[NumLocks];

  // Look up whether the head's entry was swept one cycle ahead, because the
  // lookup behind the head select is too long for the issue decision. A burst
  // of an entry swept in that cycle is still written and retired as usual.
  assign drop_tag_o = slot.tag.tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_checked_q <= 1'b0;
      head_drop_q <= 1'b0;
    end else begin
      head_checked_q <= slot_valid && !slot_pop;
      head_drop_q <= drop_i;
    end
  end

  // Write a burst once its lock is granted, or drop it for a failed entry
  assign req_fire = lw_req_valid_o && lw_req_ready_i;
  assign req_free = !req_valid_q || req_fire;
  assign issue = slot_valid && head_checked_q && !head_drop_q && gnt_valid && req_free
                 && stream_push_ready && retire_room;
  assign drop = slot_valid && head_checked_q && head_drop_q && gnt_valid && stream_push_ready
                && !rsp_valid_q && retire_room;
  assign slot_pop = issue || drop;
  assign gnt_pop = issue || drop;

  assign req_tag.unused = '0;
  assign req_tag.lock = gnt_id;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (issue) begin
      req_valid_q <= 1'b1;
    end else if (req_fire) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      req_q.addr  <= {slot.beat, LaneW'(0)};
      req_q.beats <= slot.beats;
      req_q.tag   <= req_tag;
    end
  end

  assign lw_req_valid_o = clk_en_i && req_valid_q;
  assign lw_req_o = req_q;

  // Remember what each burst retires under the lock it holds
  always_ff @(posedge clk_i) begin
    if (issue) begin
      flight_q[gnt_id] <= '{tag: slot.tag, bytes: slot.bytes, poison: slot.poison};
    end
  end

  // ---------------------------------------------------------------------------
  // Data streamer
  // ---------------------------------------------------------------------------

  logic                                  stream_valid;
  stream_t                               stream;
  logic                                  stream_pop;
  logic      [          BurstBeatsW-1:0] stream_beat_q;
  logic                                  stream_last;
  logic                                  read_pending_q;
  logic                                  read_last_q;
  logic      [                LaneW-1:0] read_low_lane;
  logic      [                LaneW-1:0] read_high_lane;
  logic      [                KeepW-1:0] read_mask;
  logic      [                KeepW-1:0] read_strb_q;
  logic      [            OutCountW-1:0] out_count;
  logic                                  out_credit;
  logic                                  out_push_ready;
  logic                                  out_valid;
  out_beat_t                             out_in;
  out_beat_t                             out_head;
  logic      [$clog2(StreamDepth+1)-1:0] stream_count;

  assign stream_new.skip = drop;
  assign stream_new.beats = slot.beats;
  assign stream_new.first_lane = slot.first_lane;
  assign stream_new.end_lane = slot.end_lane;

  trm_fifo #(
      .Width($bits(stream_t)),
      .Depth(StreamDepth)
  ) u_stream_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (issue || drop),
      .in_ready_o (stream_push_ready),
      .in_data_i  (stream_new),
      .out_valid_o(stream_valid),
      .out_ready_i(stream_pop),
      .out_data_o (stream),
      .count_o    (stream_count)
  );

  // Read one buffered beat a cycle while the output has room for it
  assign out_credit = (32'(out_count) + 32'(read_pending_q)) < OutDepth;
  assign ram_read = stream_valid && !stream.skip && out_credit;
  assign stream_last = ((stream_beat_q + 1'b1) == stream.beats);
  assign stream_pop = (stream_valid && stream.skip) || (ram_read && stream_last);

  always_comb begin
    free_ptr_d = free_ptr_q;
    if (ram_read) begin
      free_ptr_d = free_ptr_q + 1'b1;
    end else if (stream_valid && stream.skip) begin
      free_ptr_d = free_ptr_q + BufUsedW'(stream.beats);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_beat_q <= '0;
      free_ptr_q <= '0;
      read_pending_q <= 1'b0;
    end else begin
      free_ptr_q <= free_ptr_d;
      read_pending_q <= ram_read;
      if (ram_read) begin
        stream_beat_q <= stream_last ? '0 : stream_beat_q + 1'b1;
      end
    end
  end

  // Select the burst's bytes of the beat
  assign read_low_lane = (stream_beat_q == '0) ? stream.first_lane : '0;
  assign read_high_lane = stream_last ? stream.end_lane : LastLane;
  assign read_mask = ({KeepW{1'b1}} << read_low_lane)
                     & ({KeepW{1'b1}} >> (LastLane - read_high_lane));

  always_ff @(posedge clk_i) begin
    if (ram_read) begin
      read_last_q <= stream_last;
      read_strb_q <= beat_poison_q[free_ptr_q[WriteBufIdxW-1:0]] ? '0 : read_mask;
    end
  end

  assign out_in.data = ram_rdata;
  assign out_in.strb = read_strb_q;
  assign out_in.last = read_last_q;

  trm_fifo #(
      .Width($bits(out_beat_t)),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (read_pending_q),
      .in_ready_o (out_push_ready),
      .in_data_i  (out_in),
      .out_valid_o(out_valid),
      .out_ready_i(lw_data_valid_o && lw_data_ready_i),
      .out_data_o (out_head),
      .count_o    (out_count)
  );

  assign lw_data_valid_o = clk_en_i && out_valid;
  assign lw_data_o.data  = out_head.data;
  assign lw_data_o.strb  = out_head.strb;
  assign lw_data_o.last  = out_head.last;

  // ---------------------------------------------------------------------------
  // Write responses
  // ---------------------------------------------------------------------------

  trm_wr_rsp_t                                  rsp_q;
  trm_trk_wr_tag_t                              rsp_tag;
  trm_trk_flight_t                              rsp_flight;
  logic                                         rsp_fire;
  logic                                         rsp_take;
  retire_entry_t                                retire_new;
  retire_entry_t                                retire_head;
  logic                                         retire_valid;
  logic                                         retire_pop;
  logic            [ $clog2(RetireDepth+1)-1:0] retire_count;
  logic            [                 OwedW-1:0] owed_q;
  logic                                         release_valid;
  logic            [               LockIdW-1:0] release_new;
  logic            [$clog2(ReleaseDepth+1)-1:0] release_count;

  // Register each response before the lookup. Its retire and release
  // entries were set aside at issue, so the intake never waits.
  assign lw_rsp_ready_o = clk_en_i;
  assign rsp_take = lw_rsp_valid_i && lw_rsp_ready_o;
  assign rsp_fire = rsp_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= rsp_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_take) begin
      rsp_q <= lw_rsp_i;
    end
  end

  assign rsp_tag = trm_trk_wr_tag_t'(rsp_q.tag);
  assign rsp_flight = flight_q[rsp_tag.lock];

  // A write error fails the entry, a poisoned beat fails it unless the write did
  always_comb begin
    if (drop) begin
      retire_new.tag = slot.tag;
      retire_new.bytes = slot.bytes;
      retire_new.outcome = OutcomeDropped;
      release_new = gnt_id;
    end else begin
      retire_new.tag   = rsp_flight.tag;
      retire_new.bytes = rsp_flight.bytes;
      if (rsp_q.resp[1]) begin
        retire_new.outcome = OutcomeWriteError;
      end else if (rsp_flight.poison) begin
        retire_new.outcome = OutcomePoison;
      end else begin
        retire_new.outcome = OutcomeOk;
      end
      release_new = rsp_tag.lock;
    end
  end

  always_comb begin
    flight_valid_d = flight_valid_q;
    if (issue) begin
      flight_valid_d[gnt_id] = 1'b1;
    end
    if (rsp_fire) begin
      flight_valid_d[rsp_tag.lock] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_valid_q <= '0;
    end else begin
      flight_valid_q <= flight_valid_d;
    end
  end

  // Count the retire entries that bursts issued or dropped still hold
  assign retire_room = (owed_q != OwedW'(RetireDepth));
  assign retire_pop  = retire_valid && retire_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else if ((issue || drop) != retire_pop) begin
      owed_q <= retire_pop ? owed_q - 1'b1 : owed_q + 1'b1;
    end
  end

  trm_fifo_ram #(
      .Width   ($bits(retire_entry_t)),
      .Depth   (RetireDepth),
      .FlopBits(RecordFlopBits)
  ) u_retire_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rsp_fire || drop),
      .in_ready_o (retire_push_ready),
      .in_data_i  (retire_new),
      .out_valid_o(retire_valid),
      .out_ready_i(retire_ready_i),
      .out_data_o (retire_head),
      .count_o    (retire_count)
  );

  // Expand the status of the retire entry
  assign retire_valid_o = retire_valid;
  assign retire_o.tag   = retire_head.tag;
  assign retire_o.bytes = retire_head.bytes;

  always_comb begin
    unique case (retire_head.outcome)
      OutcomeWriteError: retire_o.status = ST_LOCAL_WRITE;
      OutcomePoison: retire_o.status = ST_POISON;
      OutcomeDropped: retire_o.status = ST_DEST_FAILED;
      default: retire_o.status = ST_OK;
    endcase
  end

  trm_fifo_ram #(
      .Width   (LockIdW),
      .Depth   (ReleaseDepth),
      .FlopBits(RecordFlopBits)
  ) u_release_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rsp_fire || drop),
      .in_ready_o (release_push_ready),
      .in_data_i  (release_new),
      .out_valid_o(release_valid),
      .out_ready_i(lock_rel_valid_o && lock_rel_ready_i),
      .out_data_o (lock_rel_id_o),
      .count_o    (release_count)
  );

  assign lock_rel_valid_o = clk_en_i && release_valid;

  // ---------------------------------------------------------------------------
  // Activity
  // ---------------------------------------------------------------------------

  // Counts are kept only where a credit needs them, and the output FIFO is
  // sized by its credit
  // verilator lint_off UNUSEDSIGNAL
  logic unused_bits;
  assign unused_bits = ^{lock_count, gnt_count, stream_count, retire_count, release_count,
                         out_push_ready, rsp_tag.unused, w1_last_q};
  // verilator lint_on UNUSEDSIGNAL

  assign busy_o = w1_valid_q || (buf_used != '0) || lock_valid || gnt_valid || slot_valid
                  || req_valid_q || stream_valid || read_pending_q || out_valid
                  || (flight_valid_q != '0) || rsp_valid_q || retire_valid || release_valid;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `TRM_ASSERT_STABLE_VALID(LockReqHeld_A, lock_req_valid_o, lock_req_ready_i, lock_req_o)
  `TRM_ASSERT_STABLE_VALID(LockRelHeld_A, lock_rel_valid_o, lock_rel_ready_i, lock_rel_id_o)
  `TRM_ASSERT_STABLE_VALID(ReqHeld_A, lw_req_valid_o, lw_req_ready_i, lw_req_o)
  `TRM_ASSERT_STABLE_VALID(DataHeld_A, lw_data_valid_o, lw_data_ready_i, lw_data_o)
  `TRM_ASSERT(OneInputAtATime_A, !(beat_valid_i && inject))
  `TRM_ASSERT(VerdictBetweenPackets_A,
              (verdict_valid_i && w1_valid_q) |-> (ctx_left_q == SegBeatsW'(1)))
  `TRM_ASSERT(BeatWithinSegment_A, store |-> (ctx_left_q != '0))
  `TRM_ASSERT(SegmentInPage_A, (store && !beat_last) |-> (ctx_index_q != '1))
  `TRM_ASSERT(LastBeatMatches_A, store |-> (w1_last_q == beat_last))
  `TRM_ASSERT(BufferNeverOverflows_A, buf_used <= BufUsedW'(WriteBufBeats))
  `TRM_ASSERT(BurstQueuesNeverOverflow_A,
              (store && burst_end) |-> (slot_push_ready && lock_push_ready))
  `TRM_ASSERT(BurstInBlock_A, (store && burst_end) |-> (32'(burst_new.bytes) <= MaxBurstBytes))
  `TRM_ASSERT(ReadWithinBuffered_A, ram_read |-> (buf_used != '0))
  `TRM_ASSERT(OutputNeverOverflows_A, read_pending_q |-> out_push_ready)
  `TRM_ASSERT(GrantedLockFree_A, issue |-> !flight_valid_q[gnt_id])
  `TRM_ASSERT(ResponseOfBurstInFlight_A, rsp_fire |-> flight_valid_q[rsp_tag.lock])
  `TRM_ASSERT(RetireEntrySetAside_A, (rsp_fire || drop) |-> retire_push_ready)
  `TRM_ASSERT(ReleaseEntrySetAside_A, (rsp_fire || drop) |-> release_push_ready)
  `TRM_ASSERT_KNOWN(BeatValidKnown_A, beat_valid_i)
  `TRM_ASSERT_KNOWN(VerdictValidKnown_A, verdict_valid_i)
  `TRM_ASSERT_KNOWN(RspValidKnown_A, lw_rsp_valid_i)
  `TRM_ASSERT_KNOWN(GntValidKnown_A, lock_gnt_valid_i)

`ifndef SYNTHESIS
  // Every grant held is waiting for its burst, carried by exactly one burst
  // in flight, or being returned after its write response or its drop
  logic [NumLocks-1:0] grant_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_held_q <= '0;
    end else begin
      if (lock_gnt_valid_i && lock_gnt_ready_o) begin
        grant_held_q[lock_gnt_id_i] <= 1'b1;
      end
      if (lock_rel_valid_o && lock_rel_ready_i) begin
        grant_held_q[lock_rel_id_o] <= 1'b0;
      end
    end
  end

  `TRM_PROVE(GrantsMatchBursts_A, 32'($countones(grant_held_q)) == 32'(gnt_count) + 32'($countones
             (flight_valid_q)) + 32'(release_count))
  `TRM_PROVE(OwedMatchesEntries_A, 32'(owed_q) == 32'(retire_count) + 32'($countones
             (flight_valid_q)))
  `TRM_PROVE(GrantNewlyHeld_A,
             !(lock_gnt_valid_i && lock_gnt_ready_o) || !grant_held_q[lock_gnt_id_i])
  `TRM_PROVE(ReleaseOfHeldGrant_A,
             !(lock_rel_valid_o && lock_rel_ready_i) || grant_held_q[lock_rel_id_o])
`endif

endmodule
