// Target memory engine put writes

`include "trm_assert.svh"

module trm_target_memory_put
  import trm_pkg::*;
  import trm_target_memory_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clk_en_i,

    // Put segments in arrival order
    input  logic        put_valid_i,
    output logic        put_ready_o,
    input  trm_tm_put_t put_i,

    // Payload beats
    input  logic      beat_valid_i,
    output logic      beat_ready_o,
    input  trm_beat_t beat_i,

    // Coherence interlock
    output logic                        lock_req_valid_o,
    input  logic                        lock_req_ready_i,
    output trm_lock_req_t               lock_req_o,
    input  logic                        lock_gnt_valid_i,
    output logic                        lock_gnt_ready_o,
    input  logic          [LockIdW-1:0] lock_gnt_id_i,
    output logic                        lock_rel_valid_o,
    input  logic                        lock_rel_ready_i,
    output logic          [LockIdW-1:0] lock_rel_id_o,

    // Host write client
    output logic         wr_req_valid_o,
    input  logic         wr_req_ready_i,
    output trm_wr_req_t  wr_req_o,
    output logic         wr_data_valid_o,
    input  logic         wr_data_ready_i,
    output trm_wr_data_t wr_data_o,
    input  logic         wr_rsp_valid_i,
    output logic         wr_rsp_ready_o,
    input  trm_wr_rsp_t  wr_rsp_i,

    // Segments written, and poisoned or malformed segments dropped
    output logic         done_valid_o,
    input  logic         done_ready_i,
    output trm_tm_done_t done_o,
    output logic         done_signal_o,
    output logic         refused_valid_o,
    input  logic         refused_ready_i,
    output trm_tm_done_t refused_o,

    output logic busy_o
);

  localparam int unsigned PutFifoDepth = 2;
  localparam int unsigned SegFifoDepth = 8;
  localparam int unsigned GntFifoDepth = 2;
  localparam int unsigned StreamFifoDepth = 4;
  localparam int unsigned OutFifoDepth = 3;
  localparam int unsigned RelFifoDepth = 2;
  localparam int unsigned DoneFifoDepth = 2;
  localparam int unsigned StreamCountW = $clog2(StreamFifoDepth + 1);
  localparam int unsigned OutCountW = $clog2(OutFifoDepth + 1);
  localparam logic [BufIdxW:0] BufFull = (BufIdxW + 1)'(BufBeats);
  localparam logic [LockCountW-1:0] LockLimit = LockCountW'(MaxLocks);
  localparam logic [BeatInBlockW-1:0] LastBeatInBlock = '1;

  if (PageW % PageGroupW != 0) begin : g_page_groups
    $error("page number of %0d bits is not whole groups of %0d", PageW, PageGroupW);
  end

  typedef struct packed {
    logic [DataW-1:0] data;
    logic [KeepW-1:0] strb;
    logic             last;
  } out_beat_t;

  // ---------------------------------------------------------------------------
  // Assembly of buffered segments
  // ---------------------------------------------------------------------------

  logic                                      put_push;
  logic                                      put_fifo_ready;
  logic        [ $clog2(PutFifoDepth+1)-1:0] put_count;
  logic        [ $clog2(SegFifoDepth+1)-1:0] lock_seg_count;
  logic        [ $clog2(SegFifoDepth+1)-1:0] write_seg_count;
  logic        [ $clog2(GntFifoDepth+1)-1:0] gnt_count;
  logic        [$clog2(DoneFifoDepth+1)-1:0] refused_count;
  logic        [$clog2(DoneFifoDepth+1)-1:0] done_count;
  logic        [ $clog2(RelFifoDepth+1)-1:0] rel_count;
  logic                                      out_fifo_ready;
  logic                                      cur_valid;
  trm_tm_put_t                               cur;
  logic                                      cur_pop;

  logic [SegBeatsW-1:0] beat_count_q, beat_count_d;
  logic poison_q, poison_d;
  logic malformed_q, malformed_d;
  logic [BeatIdxW-1:0] cur_last_index;
  logic                cur_last_beat;
  logic                seg_room;
  logic                take_ok;
  logic                beat_take;
  logic                inline_take;
  logic                store;
  logic                seg_end;
  logic                seg_poisoned;
  logic                seg_malformed;

  logic [BufIdxW:0] alloc_ptr_q, alloc_ptr_d;
  logic [BufIdxW:0] free_ptr_q, free_ptr_d;
  logic             [  BufIdxW:0] buf_used;
  logic                           buf_room;

  trm_tm_seg_t                    seg_new;
  trm_tm_lock_seg_t               lock_seg_new;
  logic                           wseg_fifo_ready;
  logic                           lseg_fifo_ready;
  logic                           lseg_push;

  logic             [  DataW-1:0] ram_wdata;
  logic                           ram_read;
  logic             [BufIdxW-1:0] ram_raddr;
  logic             [  DataW-1:0] ram_rdata;

  assign put_ready_o = put_fifo_ready;
  assign put_push = put_valid_i && put_fifo_ready;

  trm_fifo #(
      .Width($bits(trm_tm_put_t)),
      .Depth(PutFifoDepth)
  ) u_put_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (put_push),
      .in_ready_o (put_fifo_ready),
      .in_data_i  (put_i),
      .out_valid_o(cur_valid),
      .out_ready_i(cur_pop),
      .out_data_o (cur),
      .count_o    (put_count)
  );

  // Take a beat while the buffer has room and the segment queues can take the last one
  assign buf_used = alloc_ptr_q - free_ptr_q;
  assign buf_room = (buf_used != BufFull);
  assign cur_last_index = cur.last_beat - cur.first_beat;
  assign cur_last_beat = (beat_count_q == {1'b0, cur_last_index});
  assign seg_room = wseg_fifo_ready && lseg_fifo_ready;
  assign take_ok = cur_valid && buf_room && (!cur_last_beat || seg_room);
  assign beat_ready_o = clk_en_i && take_ok && !cur.inline_data;
  assign beat_take = beat_valid_i && beat_ready_o;
  assign inline_take = take_ok && cur.inline_data;
  assign store = beat_take || inline_take;
  assign seg_end = store && cur_last_beat;
  assign cur_pop = seg_end;
  assign seg_poisoned = poison_q || (beat_take && beat_i.poison);
  assign seg_malformed = malformed_q || (beat_take && beat_i.malformed);

  // Inline bytes sit in both halves, so every lane holds the byte of its address
  assign ram_wdata = cur.inline_data ? {cur.inline_bytes, cur.inline_bytes} : beat_i.data;

  always_comb begin
    beat_count_d = beat_count_q;
    poison_d = poison_q;
    malformed_d = malformed_q;
    alloc_ptr_d = alloc_ptr_q;
    if (store) begin
      alloc_ptr_d = alloc_ptr_q + 1'b1;
      if (seg_end) begin
        beat_count_d = '0;
        poison_d = 1'b0;
        malformed_d = 1'b0;
      end else begin
        beat_count_d = beat_count_q + 1'b1;
        poison_d = seg_poisoned;
        malformed_d = seg_malformed;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_count_q <= '0;
      poison_q <= 1'b0;
      malformed_q <= 1'b0;
      alloc_ptr_q <= '0;
    end else begin
      beat_count_q <= beat_count_d;
      poison_q <= poison_d;
      malformed_q <= malformed_d;
      alloc_ptr_q <= alloc_ptr_d;
    end
  end

  trm_ram_1r1w #(
      .Width(DataW),
      .Depth(BufBeats)
  ) u_buffer (
      .clk_i  (clk_i),
      .we_i   (store),
      .waddr_i(alloc_ptr_q[BufIdxW-1:0]),
      .wdata_i(ram_wdata),
      .re_i   (ram_read),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  // Queue the buffered segment for locking and writing
  always_comb begin
    seg_new.slot = cur.slot;
    seg_new.page = cur.page;
    seg_new.first_beat = cur.first_beat;
    seg_new.last_beat = cur.last_beat;
    seg_new.first_lane = cur.first_lane;
    seg_new.last_lane = cur.last_lane;
    seg_new.poisoned = seg_poisoned;
    seg_new.malformed = seg_malformed;
    seg_new.signal = cur.signal;
    lock_seg_new.page = cur.page;
    lock_seg_new.first_block = cur.first_beat[BeatIdxW-1-:BlockIdxW];
    lock_seg_new.last_block = cur.last_beat[BeatIdxW-1-:BlockIdxW];
  end

  // Lock only segments that will be written
  assign lseg_push = seg_end && !seg_poisoned && !seg_malformed;

  // ---------------------------------------------------------------------------
  // Lock requests, one per burst, running ahead of the writes
  // ---------------------------------------------------------------------------

  logic             lseg_valid;
  trm_tm_lock_seg_t lseg;
  logic             lseg_pop;
  logic lock_started_q, lock_started_d;
  logic [BlockIdxW-1:0] lock_block_q, lock_block_d;
  logic [BlockIdxW-1:0] lock_block;
  logic [AddrW-1:PageLsb] lock_page_q, lock_page_d;
  logic [AddrW-1:PageLsb] lock_page;
  logic lock_step_q, lock_step_d;
  logic [LockCountW-1:0] locks_out_q, locks_out_d;
  logic lock_req_fire;
  logic lock_rel_fire;

  trm_fifo #(
      .Width($bits(trm_tm_lock_seg_t)),
      .Depth(SegFifoDepth)
  ) u_lock_seg_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (lseg_push),
      .in_ready_o (lseg_fifo_ready),
      .in_data_i  (lock_seg_new),
      .out_valid_o(lseg_valid),
      .out_ready_i(lseg_pop),
      .out_data_o (lseg),
      .count_o    (lock_seg_count)
  );

  assign lock_block = lock_started_q ? lock_block_q : lseg.first_block;
  assign lock_page = lock_started_q ? lock_page_q : lseg.page;
  assign lock_req_valid_o = clk_en_i && lseg_valid && !lock_step_q && (locks_out_q != LockLimit);
  assign lock_req_o.block = {lock_page, lock_block};
  assign lock_req_fire = lock_req_valid_o && lock_req_ready_i;
  assign lseg_pop = lock_req_fire && (lock_block == lseg.last_block);

  always_comb begin
    lock_started_d = lock_started_q;
    lock_block_d = lock_block_q;
    lock_page_d = lock_page_q;
    lock_step_d = 1'b0;
    locks_out_d = locks_out_q;

    // Step to the next page in a cycle of its own, because an increment behind
    // the queue's read is too slow. Only an inline put continues past the last
    // block of a page.
    if (lock_step_q) begin
      lock_page_d = next_page(lock_page_q);
    end
    if (lock_req_fire) begin
      lock_started_d = !lseg_pop;
      lock_block_d   = lock_block + 1'b1;
      lock_page_d    = lock_page;
      lock_step_d    = !lseg_pop && (lock_block == '1);
    end
    if (lock_req_fire && !lock_rel_fire) begin
      locks_out_d = locks_out_q + 1'b1;
    end else if (lock_rel_fire && !lock_req_fire) begin
      locks_out_d = locks_out_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_started_q <= 1'b0;
      lock_block_q <= '0;
      lock_page_q <= '0;
      lock_step_q <= 1'b0;
      locks_out_q <= '0;
    end else begin
      lock_started_q <= lock_started_d;
      lock_block_q <= lock_block_d;
      lock_page_q <= lock_page_d;
      lock_step_q <= lock_step_d;
      locks_out_q <= locks_out_d;
    end
  end

  // Grants arrive in request order
  logic               gnt_push;
  logic               gnt_fifo_ready;
  logic               gnt_valid;
  logic [LockIdW-1:0] gnt_id;
  logic               gnt_pop;

  assign lock_gnt_ready_o = clk_en_i && gnt_fifo_ready;
  assign gnt_push = lock_gnt_valid_i && lock_gnt_ready_o;

  trm_fifo #(
      .Width(LockIdW),
      .Depth(GntFifoDepth)
  ) u_gnt_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (gnt_push),
      .in_ready_o (gnt_fifo_ready),
      .in_data_i  (lock_gnt_id_i),
      .out_valid_o(gnt_valid),
      .out_ready_i(gnt_pop),
      .out_data_o (gnt_id),
      .count_o    (gnt_count)
  );

  // ---------------------------------------------------------------------------
  // Burst requests
  // ---------------------------------------------------------------------------

  logic        wseg_valid;
  trm_tm_seg_t wseg;
  logic        wseg_pop;
  logic        wseg_refused;

  trm_fifo #(
      .Width($bits(trm_tm_seg_t)),
      .Depth(SegFifoDepth)
  ) u_write_seg_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (seg_end),
      .in_ready_o (wseg_fifo_ready),
      .in_data_i  (seg_new),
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

  logic wr_req_valid_q, wr_req_valid_d;
  trm_wr_req_t                       wr_req_q;
  trm_tm_stream_t                    stream_pend_q;
  logic                              wr_req_fire;
  logic                              req_free;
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

  logic           [   WriteSegs-1:0] seg_busy_q;
  logic           [   WriteSegW-1:0] free_seg;
  logic                              free_seg_valid;
  logic                              seg_alloc;
  logic                              seg_free;
  logic           [   WriteSegW-1:0] seg_free_idx;

  assign burst_beat = write_started_q ? write_beat_q : wseg.first_beat;
  assign burst_page = write_started_q ? write_page_q : wseg.page;
  assign burst_block = burst_beat[BeatIdxW-1-:BlockIdxW];
  assign burst_last = (burst_block == wseg.last_beat[BeatIdxW-1-:BlockIdxW]);
  assign burst_end = burst_last ? wseg.last_beat : {burst_block, LastBeatInBlock};
  assign burst_beats_m1 = burst_end[BeatInBlockW-1:0] - burst_beat[BeatInBlockW-1:0];
  assign seg_beats = {1'b0, wseg.last_beat - wseg.first_beat} + 1'b1;
  assign seg_bursts = {1'b0, wseg.last_beat[BeatIdxW-1-:BlockIdxW]
                      - wseg.first_beat[BeatIdxW-1-:BlockIdxW]} + 1'b1;

  // Take entries never used since reset first, then freed ones in the order
  // they were freed, because a search of 128 entries is too slow here
  logic [  WriteSegW:0] fresh_seg_q;
  logic                 fresh_seg_left;
  logic                 freed_valid;
  logic [WriteSegW-1:0] freed_seg;
  logic                 freed_ready;
  logic [  WriteSegW:0] freed_count;

  assign fresh_seg_left = (fresh_seg_q != (WriteSegW + 1)'(WriteSegs));

  // Return a freed entry a cycle later, off the response lookup's path
  logic                 seg_freed_q;
  logic [WriteSegW-1:0] seg_freed_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_freed_q <= 1'b0;
    end else begin
      seg_freed_q <= seg_free;
    end
  end

  always_ff @(posedge clk_i) begin
    if (seg_free) begin
      seg_freed_idx_q <= seg_free_idx;
    end
  end

  trm_fifo #(
      .Width(WriteSegW),
      .Depth(WriteSegs)
  ) u_free_seg_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (seg_freed_q),
      .in_ready_o (freed_ready),
      .in_data_i  (seg_freed_idx_q),
      .out_valid_o(freed_valid),
      .out_ready_i(seg_alloc && !fresh_seg_left),
      .out_data_o (freed_seg),
      .count_o    (freed_count)
  );

  assign free_seg_valid = fresh_seg_left || freed_valid;
  assign free_seg = fresh_seg_left ? fresh_seg_q[WriteSegW-1:0] : freed_seg;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_seg_q <= '0;
    end else if (seg_alloc && fresh_seg_left) begin
      fresh_seg_q <= fresh_seg_q + 1'b1;
    end
  end

  // Load a burst once its lock is granted, with a stream slot reserved for its data
  assign wr_req_fire = wr_req_valid_o && wr_req_ready_i;
  assign req_free = !wr_req_valid_q || wr_req_fire;
  assign stream_room = (32'(stream_count) + 32'(wr_req_valid_q)) < StreamFifoDepth;
  assign wseg_refused = wseg.poisoned || wseg.malformed;
  assign burst_load = wseg_valid && !wseg_refused && gnt_valid && req_free && stream_room
                      && !write_step_q && (write_started_q || free_seg_valid);
  assign skip_load = wseg_valid && wseg_refused && !wr_req_valid_q && stream_room
                     && refused_fifo_ready;
  assign gnt_pop = burst_load;
  assign wseg_pop = skip_load || (burst_load && burst_last);
  assign seg_alloc = burst_load && !write_started_q;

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
    wr_req_valid_d = wr_req_valid_q;
    if (wr_req_fire) begin
      wr_req_valid_d = 1'b0;
    end

    // Step to the next page in a cycle of its own, as the locks do
    if (write_step_q) begin
      write_page_d = next_page(write_page_q);
    end
    if (burst_load) begin
      wr_req_valid_d = 1'b1;
      write_started_d = !burst_last;
      write_beat_d = burst_end + 1'b1;
      write_page_d = burst_page;
      write_step_d = !burst_last && (burst_block == '1);
      ring_ptr_d = ring_ptr_q + BufIdxW'(burst_beats_m1) + 1'b1;
      if (seg_alloc) begin
        write_seg_d = free_seg;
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
      wr_req_valid_q <= 1'b0;
    end else begin
      write_started_q <= write_started_d;
      write_beat_q <= write_beat_d;
      write_page_q <= write_page_d;
      write_step_q <= write_step_d;
      write_seg_q <= write_seg_d;
      ring_ptr_q <= ring_ptr_d;
      wr_req_valid_q <= wr_req_valid_d;
    end
  end

  // Request and its stream work load together
  trm_tm_wr_tag_t burst_tag;
  assign burst_tag.unused = '0;
  assign burst_tag.seg = seg_alloc ? free_seg : write_seg_q;
  assign burst_tag.lock = gnt_id;

  always_ff @(posedge clk_i) begin
    if (burst_load) begin
      wr_req_q.addr  <= {burst_page, burst_beat, LaneW'(0)};
      wr_req_q.beats <= BurstBeatsW'(burst_beats_m1) + 1'b1;
      wr_req_q.tag   <= burst_tag;
      stream_pend_q  <= stream_new;
    end
  end

  assign wr_req_valid_o = clk_en_i && wr_req_valid_q;
  assign wr_req_o = wr_req_q;

  // Stream work leaves in request order, and a skip only with no request waiting
  assign stream_push = wr_req_fire || skip_load;
  assign stream_in = skip_load ? stream_new : stream_pend_q;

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

  // ---------------------------------------------------------------------------
  // Data streamer
  // ---------------------------------------------------------------------------

  logic           stream_valid;
  trm_tm_stream_t stream;
  logic           stream_pop;
  logic [BeatInBlockW-1:0] stream_beat_q, stream_beat_d;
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
  logic                      out_valid;
  out_beat_t                 out_in;
  out_beat_t                 out_head;
  logic                      out_pop;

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
      .out_valid_o(stream_valid),
      .out_ready_i(stream_pop),
      .out_data_o (stream),
      .count_o    (stream_count)
  );

  // Read one buffered beat a cycle while the output has room for it
  assign out_credit = (32'(out_count) + 32'(read_pending_q)) < OutFifoDepth;
  assign stream_skip = stream_valid && stream.skip;
  assign ram_read = stream_valid && !stream.skip && out_credit;
  assign ram_raddr = stream.ring_addr + BufIdxW'(stream_beat_q);
  assign stream_last_beat = (SegBeatsW'(stream_beat_q) == stream.beats_m1);
  assign stream_pop = stream_skip || (ram_read && stream_last_beat);

  // Select the segment's bytes of the beat
  assign low_lane = (stream.first && (stream_beat_q == '0)) ? stream.first_lane : '0;
  assign high_lane = (stream.last && stream_last_beat) ? stream.last_lane : '1;
  assign beat_strb = ({KeepW{1'b1}} << low_lane) & ({KeepW{1'b1}} >> (LaneW'(KeepW - 1) - high_lane));

  always_comb begin
    stream_beat_d = stream_beat_q;
    free_ptr_d = free_ptr_q;
    if (ram_read) begin
      stream_beat_d = stream_last_beat ? '0 : stream_beat_q + 1'b1;
      free_ptr_d = free_ptr_q + 1'b1;
    end else if (stream_skip) begin
      free_ptr_d = free_ptr_q + (BufIdxW + 1)'(stream.beats_m1) + 1'b1;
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

  always_ff @(posedge clk_i) begin
    if (ram_read) begin
      read_strb_q <= beat_strb;
      read_last_q <= stream_last_beat;
    end
  end

  assign out_in.data = ram_rdata;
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

  // ---------------------------------------------------------------------------
  // Write responses
  // ---------------------------------------------------------------------------

  logic           [  RspSlotW-1:0] seg_slot_q      [WriteSegs];
  logic                            seg_signal_q    [WriteSegs];
  logic           [SegBurstsW-1:0] seg_total_q     [WriteSegs];
  logic           [SegBurstsW-1:0] seg_done_q      [WriteSegs];
  logic                            seg_error_q     [WriteSegs];
  logic           [ WriteSegs-1:0] seg_busy_d;

  trm_tm_wr_tag_t                  rsp_tag;
  logic                            rsp_fire;
  logic                            rsp_error;
  logic                            rsp_complete;
  logic           [SegBurstsW-1:0] rsp_done;
  logic                            rel_fifo_ready;
  logic                            done_fifo_ready;
  trm_tm_done_t                    done_new;
  logic                            rel_valid;

  // Register each response before the table update, which is too long a path
  // behind the port
  logic                            rsp_valid_q;
  trm_wr_rsp_t                     rsp_q;
  logic                            rsp_take;

  assign rsp_fire = rsp_valid_q && rel_fifo_ready && done_fifo_ready;
  assign wr_rsp_ready_o = clk_en_i && rel_fifo_ready && (!rsp_valid_q || done_fifo_ready);
  assign rsp_take = wr_rsp_valid_i && wr_rsp_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else if (rsp_take) begin
      rsp_valid_q <= 1'b1;
    end else if (rsp_fire) begin
      rsp_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_take) begin
      rsp_q <= wr_rsp_i;
    end
  end

  assign rsp_tag = trm_tm_wr_tag_t'(rsp_q.tag);
  assign rsp_error = rsp_q.resp[1];
  assign rsp_done = seg_done_q[rsp_tag.seg] + 1'b1;
  assign rsp_complete = (rsp_done == seg_total_q[rsp_tag.seg]);
  assign seg_free = rsp_fire && rsp_complete;
  assign seg_free_idx = rsp_tag.seg;

  always_comb begin
    done_new.slot   = seg_slot_q[rsp_tag.seg];
    done_new.status = (seg_error_q[rsp_tag.seg] || rsp_error) ? ST_TARGET_WRITE : ST_OK;
  end

  always_comb begin
    seg_busy_d = seg_busy_q;
    if (seg_alloc) begin
      seg_busy_d[free_seg] = 1'b1;
    end
    if (seg_free) begin
      seg_busy_d[seg_free_idx] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_busy_q <= '0;
    end else begin
      seg_busy_q <= seg_busy_d;
    end
  end

  // Each field has one writer: allocation or the response of one of its bursts
  for (genvar s = 0; s < WriteSegs; s++) begin : g_seg
    logic alloc_here;
    logic rsp_here;
    assign alloc_here = seg_alloc && (free_seg == WriteSegW'(s));
    assign rsp_here   = rsp_fire && (rsp_tag.seg == WriteSegW'(s));

    always_ff @(posedge clk_i) begin
      if (alloc_here) begin
        seg_slot_q[s]   <= wseg.slot;
        seg_signal_q[s] <= wseg.signal;
        seg_total_q[s]  <= seg_bursts;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        seg_done_q[s]  <= '0;
        seg_error_q[s] <= 1'b0;
      end else if (alloc_here) begin
        seg_done_q[s]  <= '0;
        seg_error_q[s] <= 1'b0;
      end else if (rsp_here) begin
        seg_done_q[s]  <= rsp_done;
        seg_error_q[s] <= seg_error_q[s] || rsp_error;
      end
    end
  end

  trm_fifo #(
      .Width(LockIdW),
      .Depth(RelFifoDepth)
  ) u_rel_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rsp_fire),
      .in_ready_o (rel_fifo_ready),
      .in_data_i  (rsp_tag.lock),
      .out_valid_o(rel_valid),
      .out_ready_i(lock_rel_fire),
      .out_data_o (lock_rel_id_o),
      .count_o    (rel_count)
  );

  assign lock_rel_valid_o = clk_en_i && rel_valid;
  assign lock_rel_fire = lock_rel_valid_o && lock_rel_ready_i;

  trm_fifo #(
      .Width($bits(trm_tm_done_t) + 1),
      .Depth(DoneFifoDepth)
  ) u_done_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (seg_free),
      .in_ready_o (done_fifo_ready),
      .in_data_i  ({seg_signal_q[rsp_tag.seg], done_new}),
      .out_valid_o(done_valid_o),
      .out_ready_i(done_ready_i),
      .out_data_o ({done_signal_o, done_o}),
      .count_o    (done_count)
  );

  // ---------------------------------------------------------------------------
  // Activity
  // ---------------------------------------------------------------------------

  // Strobes come from the segment's address and length, not from the beat's
  // keep, and FIFO counts are kept only where a credit needs them
  logic unused_inputs;
  assign unused_inputs = ^{beat_i.keep, rsp_tag.unused, put_count, lock_seg_count, freed_count,
                           gnt_count, write_seg_count, refused_count, rel_count, done_count,
                           out_fifo_ready};

  assign busy_o = cur_valid || lseg_valid || wseg_valid || gnt_valid || wr_req_valid_q
                  || stream_valid || read_pending_q || out_valid || (seg_busy_q != '0)
                  || rel_valid || done_valid_o || refused_valid_o || (locks_out_q != '0) || rsp_valid_q
                  || (buf_used != '0) || seg_freed_q;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `TRM_ASSERT_STABLE_VALID(LockReqHeld_A, lock_req_valid_o, lock_req_ready_i, lock_req_o)
  `TRM_ASSERT_STABLE_VALID(LockRelHeld_A, lock_rel_valid_o, lock_rel_ready_i, lock_rel_id_o)
  `TRM_ASSERT_STABLE_VALID(WrReqHeld_A, wr_req_valid_o, wr_req_ready_i, wr_req_o)
  `TRM_ASSERT_STABLE_VALID(WrDataHeld_A, wr_data_valid_o, wr_data_ready_i, wr_data_o)
  `TRM_ASSERT_STABLE_VALID(DoneHeld_A, done_valid_o, done_ready_i, done_o)
  `TRM_ASSERT_STABLE_VALID(RefusedHeld_A, refused_valid_o, refused_ready_i, refused_o)
  `TRM_ASSERT(BufferInRange_A, buf_used <= BufFull)
  `TRM_ASSERT(LocksInRange_A, locks_out_q <= LockLimit)
  `TRM_ASSERT(BeatLastMatches_A, beat_take |-> (beat_i.last == cur_last_beat))
  `TRM_ASSERT(InlineAtMostTwoBeats_A, (cur_valid && cur.inline_data) |-> (cur_last_index <= 1))
  `TRM_ASSERT(SegmentInPage_A, cur_valid |-> (cur.inline_data || (cur.last_beat >= cur.first_beat)))
  `TRM_ASSERT(OutputNeverOverflows_A, read_pending_q |-> (32'(out_count) < OutFifoDepth))
  `TRM_ASSERT(StreamNeverOverflows_A, stream_push |-> stream_fifo_ready)
  `TRM_ASSERT(ResponseTakenWhenFree_A, rsp_take |-> (!rsp_valid_q || rsp_fire))
  `TRM_ASSERT(ResponseForBusySegment_A, rsp_fire |-> seg_busy_q[rsp_tag.seg])
  `TRM_ASSERT(ResponseWithinBursts_A,
              rsp_fire |-> (seg_done_q[rsp_tag.seg] < seg_total_q[rsp_tag.seg]))
  `TRM_ASSERT(ReadWithinBuffered_A, ram_read |-> ((alloc_ptr_q - free_ptr_q) != '0))
  `TRM_ASSERT(ReleaseNeedsLock_A, lock_rel_fire |-> (locks_out_q != '0))
  `TRM_ASSERT(LockStepMidSegment_A, lock_step_q |-> (lock_started_q && lseg_valid))
  `TRM_ASSERT(WriteStepMidSegment_A, write_step_q |-> (write_started_q && wseg_valid))
  `TRM_ASSERT_KNOWN(BeatValidKnown_A, beat_valid_i)
  `TRM_ASSERT_KNOWN(WrRspValidKnown_A, wr_rsp_valid_i)
  `TRM_ASSERT_KNOWN(LockGntValidKnown_A, lock_gnt_valid_i)
  `TRM_PROVE(FreedSegmentsFit_A, !seg_freed_q || freed_ready)
  `TRM_PROVE(SegmentsCounted_A, 32'($countones(seg_busy_q)
             ) + 32'(freed_count) + 32'(seg_freed_q) == 32'(fresh_seg_q))
  `TRM_PROVE(AllocOfFreeSegment_A, !seg_alloc || !seg_busy_q[free_seg])

`ifndef SYNTHESIS
  // Every grant held is waiting for its burst, carried by exactly one burst
  // in flight, or being returned
  logic [MaxLocks-1:0] grant_held_q;
  logic [MaxLocks-1:0] grant_burst_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_held_q  <= '0;
      grant_burst_q <= '0;
    end else begin
      if (gnt_push) begin
        grant_held_q[lock_gnt_id_i] <= 1'b1;
      end
      if (lock_rel_fire) begin
        grant_held_q[lock_rel_id_o] <= 1'b0;
      end
      if (burst_load) begin
        grant_burst_q[gnt_id] <= 1'b1;
      end
      if (rsp_fire) begin
        grant_burst_q[rsp_tag.lock] <= 1'b0;
      end
    end
  end

  `TRM_PROVE(GrantsMatchBursts_A, 32'($countones(grant_held_q)) == 32'(gnt_count) + 32'($countones
             (grant_burst_q)) + 32'(rel_count))
  `TRM_PROVE(GrantsMatchRequests_A, 32'(locks_out_q) >= 32'($countones(grant_held_q)))
  `TRM_PROVE(GrantNewlyHeld_A, !gnt_push || !grant_held_q[lock_gnt_id_i])
  `TRM_PROVE(GrantUsedOnce_A, !burst_load || !grant_burst_q[gnt_id])
  `TRM_PROVE(ResponseOfGrantedBurst_A, !rsp_fire || grant_burst_q[rsp_tag.lock])
  `TRM_PROVE(ReleaseOfHeldGrant_A, !lock_rel_fire || grant_held_q[lock_rel_id_o])
`endif

endmodule
