// Put segment assembly

`include "trm_assert.svh"

module trm_target_memory_put_fill
  import trm_pkg::*;
  import trm_target_memory_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clk_en_i,

    input  logic        put_valid_i,
    output logic        put_ready_o,
    input  trm_tm_put_t put_i,

    input  logic      beat_valid_i,
    output logic      beat_ready_o,
    input  trm_beat_t beat_i,

    // Buffer writes and the read side's free pointer
    output logic               store_o,
    output logic [BufIdxW-1:0] store_addr_o,
    output logic [  DataW-1:0] store_data_o,
    output logic [  BufIdxW:0] alloc_ptr_o,
    input  logic [  BufIdxW:0] free_ptr_i,

    // Buffered segments, to the writer and to the lock requester
    output logic             seg_valid_o,
    input  logic             seg_ready_i,
    output trm_tm_seg_t      seg_o,
    output logic             lock_seg_valid_o,
    input  logic             lock_seg_ready_i,
    output trm_tm_lock_seg_t lock_seg_o,

    output logic busy_o
);

  localparam int unsigned PutFifoDepth = 2;
  localparam logic [BufIdxW:0] BufFull = (BufIdxW + 1)'(BufBeats);

  logic                                     put_push;
  logic                                     put_fifo_ready;
  logic        [$clog2(PutFifoDepth+1)-1:0] put_count;
  logic                                     cur_valid;
  trm_tm_put_t                              cur;
  logic                                     cur_pop;

  logic first_q, first_d;
  logic [BeatIdxW-1:0] beat_pos_q, beat_pos_d;
  logic [BeatIdxW-1:0] beat_pos;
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
  logic             [BufIdxW:0] buf_used;
  logic                         buf_room;

  logic                         pend_valid_q;
  logic                         pend_lock_q;
  trm_tm_seg_t                  pend_seg_q;
  trm_tm_lock_seg_t             pend_lock_seg_q;
  logic                         pend_push;
  trm_tm_seg_t                  seg_new;
  trm_tm_lock_seg_t             lock_seg_new;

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
  assign buf_used = alloc_ptr_q - free_ptr_i;
  assign buf_room = (buf_used != BufFull);
  assign cur_last_index = cur.last_beat - cur.first_beat;

  // Track the beat's place in the page rather than a count from the first
  // beat, so that the last beat is found without a subtraction
  assign beat_pos = first_q ? cur.first_beat : beat_pos_q;
  assign cur_last_beat = (beat_pos == cur.last_beat);

  assign pend_push = pend_valid_q && seg_ready_i && lock_seg_ready_i;
  assign seg_room = !pend_valid_q || pend_push;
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
  assign store_o = store;
  assign store_addr_o = alloc_ptr_q[BufIdxW-1:0];
  assign store_data_o = cur.inline_data ? {cur.inline_bytes, cur.inline_bytes} : beat_i.data;
  assign alloc_ptr_o = alloc_ptr_q;

  always_comb begin
    first_d = first_q;
    beat_pos_d = beat_pos_q;
    poison_d = poison_q;
    malformed_d = malformed_q;
    alloc_ptr_d = alloc_ptr_q;
    if (store) begin
      alloc_ptr_d = alloc_ptr_q + 1'b1;
      if (seg_end) begin
        first_d = 1'b1;
        poison_d = 1'b0;
        malformed_d = 1'b0;
      end else begin
        first_d = 1'b0;
        beat_pos_d = beat_pos + 1'b1;
        poison_d = seg_poisoned;
        malformed_d = seg_malformed;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b1;
      beat_pos_q <= '0;
      poison_q <= 1'b0;
      malformed_q <= 1'b0;
      alloc_ptr_q <= '0;
    end else begin
      first_q <= first_d;
      beat_pos_q <= beat_pos_d;
      poison_q <= poison_d;
      malformed_q <= malformed_d;
      alloc_ptr_q <= alloc_ptr_d;
    end
  end

  // Describe the buffered segment for locking and writing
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

  // Hold the segment a cycle before it enters both queues
  // The register cuts the path from the put queue's head through the last
  // beat test into the wide selects of the segment queues.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= 1'b0;
    end else if (seg_end) begin
      pend_valid_q <= 1'b1;
    end else if (pend_push) begin
      pend_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (seg_end) begin
      pend_seg_q <= seg_new;
      pend_lock_seg_q <= lock_seg_new;
      pend_lock_q <= !seg_poisoned && !seg_malformed;
    end
  end

  // Lock only segments that will be written
  assign seg_valid_o = pend_push;
  assign seg_o = pend_seg_q;
  assign lock_seg_valid_o = pend_push && pend_lock_q;
  assign lock_seg_o = pend_lock_seg_q;

  // Strobes come from the segment's address and length, not from the beat's keep
  logic unused_inputs;
  assign unused_inputs = ^{beat_i.keep, put_count};

  assign busy_o = cur_valid || pend_valid_q || (buf_used != '0);

  // Checks
  `TRM_ASSERT(BufferInRange_A, buf_used <= BufFull)
  `TRM_ASSERT(BeatLastMatches_A, beat_take |-> (beat_i.last == cur_last_beat))
  `TRM_ASSERT(InlineAtMostTwoBeats_A, (cur_valid && cur.inline_data) |-> (cur_last_index <= 1))
  `TRM_ASSERT(SegmentInPage_A, cur_valid |-> (cur.inline_data || (cur.last_beat >= cur.first_beat)))
  `TRM_ASSERT(SegmentTaken_A, seg_end |-> seg_room)
  `TRM_ASSERT(PendingHeld_A, (pend_valid_q && !pend_push) |=> (pend_valid_q && $stable(pend_seg_q)))
  `TRM_ASSERT_KNOWN(BeatValidKnown_A, beat_valid_i)

endmodule
