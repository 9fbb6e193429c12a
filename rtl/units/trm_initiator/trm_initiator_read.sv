// Initiator source read issue

`include "trm_assert.svh"

module trm_initiator_read
  import trm_pkg::*;
  import trm_initiator_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic         seg_valid_i,
    output logic         seg_ready_o,
    input  trm_ini_seg_t seg_i,

    output logic        src_req_valid_o,
    input  logic        src_req_ready_i,
    output trm_rd_req_t src_req_o,

    output logic         desc_valid_o,
    input  logic         desc_ready_i,
    output trm_ini_put_t desc_o,

    output logic busy_o
);

  localparam int unsigned BlockBeatsW = $clog2(MaxBurstBeats);
  localparam int unsigned PageLsb = $clog2(MaxSegBytes);
  localparam int unsigned PageBeatsW = PageLsb - LaneW;

  logic seg_valid_q;
  trm_ini_seg_t seg_q;
  logic pushed_q;
  logic [SegBeatsW-1:0] issued_q;
  logic req_valid_q;
  trm_rd_req_t req_q;
  logic fresh_q;
  logic [AddrW-1:PageLsb] page_next_q;
  logic [AddrW-1:PageLsb] page, page_next;
  logic [PageBeatsW:0] page_beat;

  logic [LaneW-1:0] remote_lane, local_lane;
  logic [SegLenW-1:0] out_span;
  logic [SegBeatsW-1:0] src_beats, out_beats, beats_left;
  logic [BlockW-1:0] block;
  logic [BurstBeatsW-1:0] block_room, chunk;
  logic reads_left, generate_read, push, accept, done;

  // Plan the beats of the segment
  assign remote_lane = seg_q.remote_addr[LaneW-1:0];
  assign local_lane = seg_q.local_addr[LaneW-1:0];
  assign out_span = SegLenW'(remote_lane) + seg_q.length - 1'b1;
  assign src_beats = SegBeatsW'((SegLenW'(local_lane) + seg_q.length - 1'b1) >> LaneW) + 1'b1;
  assign out_beats = SegBeatsW'(out_span[SegLenW-1:LaneW]) + 1'b1;

  always_comb begin
    desc_o.dest = seg_q.dest;
    desc_o.tag = seg_q.tag;
    desc_o.rkey = seg_q.rkey;
    desc_o.remote_addr = seg_q.remote_addr;
    desc_o.length = seg_q.length;
    desc_o.last_segment = seg_q.last_segment;
    desc_o.signal = seg_q.signal;
    desc_o.signal_add = seg_q.signal_add;
    desc_o.signal_word = seg_q.signal_word;
    desc_o.shift = local_lane - remote_lane;
    desc_o.skip_first = (local_lane >= remote_lane);
    desc_o.src_beats = src_beats;
    desc_o.out_beats = out_beats;
    desc_o.end_lane = out_span[LaneW-1:0];
    desc_o.ahead = seg_q.ahead;
    desc_o.slot = seg_q.slot;
  end

  // Hand the plan to packet build once per segment
  assign desc_valid_o = seg_valid_q && !pushed_q;
  assign push = desc_valid_o && desc_ready_i;

  // Add the beats issued within the local page, and take the next page from
  // its register on a carry, because a ripple through the whole address
  // misses the clock. A segment reads at most 65 beats, so the sum carries
  // at most once, and never before the second read.
  assign page_beat = {1'b0, seg_q.local_addr[PageLsb-1:LaneW]} + (PageBeatsW + 1)'(issued_q);
  assign block = {
    page_beat[PageBeatsW] ? page_next_q : seg_q.local_addr[AddrW-1:PageLsb],
    page_beat[PageBeatsW-1:0]
  };

  // Read whole beats, never across a 256-byte block
  assign beats_left = src_beats - issued_q;
  assign block_room = BurstBeatsW'(MaxBurstBeats) - BurstBeatsW'(block[BlockBeatsW-1:0]);
  assign chunk = (beats_left < SegBeatsW'(block_room)) ? BurstBeatsW'(beats_left) : block_room;
  assign reads_left = seg_valid_q && (issued_q != src_beats);
  assign generate_read = reads_left && (!req_valid_q || src_req_ready_i);

  // Increment the page number in two halves with a carry select, because
  // synthesis builds each half as a ripple and one through 52 bits leaves too
  // little margin
  localparam int unsigned PageHalfW = (AddrW - PageLsb) / 2;

  assign page = seg_q.local_addr[AddrW-1:PageLsb];
  assign page_next[PageLsb+PageHalfW-1:PageLsb] = page[PageLsb+PageHalfW-1:PageLsb] + 1'b1;
  assign page_next[AddrW-1:PageLsb+PageHalfW] = (&page[PageLsb+PageHalfW-1:PageLsb])
      ? page[AddrW-1:PageLsb+PageHalfW] + 1'b1 : page[AddrW-1:PageLsb+PageHalfW];

  // Take the next segment once this one has all its reads and its plan out
  assign done = seg_valid_q && pushed_q && !reads_left;
  assign seg_ready_o = !seg_valid_q || done;
  assign accept = seg_valid_i && seg_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_valid_q <= 1'b0;
      pushed_q <= 1'b0;
      issued_q <= '0;
      req_valid_q <= 1'b0;
      fresh_q <= 1'b0;
    end else begin
      fresh_q <= accept;
      if (accept) begin
        seg_valid_q <= 1'b1;
        pushed_q <= 1'b0;
        issued_q <= '0;
      end else begin
        if (done) begin
          seg_valid_q <= 1'b0;
        end
        if (push) begin
          pushed_q <= 1'b1;
        end
        if (generate_read) begin
          issued_q <= issued_q + SegBeatsW'(chunk);
        end
      end
      if (generate_read) begin
        req_valid_q <= 1'b1;
      end else if (src_req_ready_i) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      seg_q <= seg_i;
    end
    if (fresh_q) begin
      page_next_q <= page_next;
    end
    if (generate_read) begin
      req_q.addr  <= {block, LaneW'(0)};
      req_q.beats <= chunk;
    end
  end

  assign src_req_valid_o = req_valid_q;
  assign src_req_o = req_q;
  assign busy_o = seg_valid_q || req_valid_q;

  // Checks
  `TRM_ASSERT_STABLE_VALID(ReadHeld_A, src_req_valid_o, src_req_ready_i, src_req_o)
  `TRM_ASSERT_STABLE_VALID(PlanHeld_A, desc_valid_o, desc_ready_i, desc_o)
  `TRM_ASSERT(ReadSize_A,
              generate_read |-> ((chunk != '0) && (chunk <= BurstBeatsW'(MaxBurstBeats))))
  `TRM_ASSERT(ReadsInSegment_A, seg_valid_q |-> (issued_q <= src_beats))
  `TRM_ASSERT(PageReady_A, (reads_left && page_beat[PageBeatsW]) |-> !fresh_q)
  `TRM_ASSERT(BlockAddress_A,
              reads_left |-> (block == (seg_q.local_addr[AddrW-1:LaneW] + BlockW'(issued_q))))
  `TRM_ASSERT(BeatCounts_A,
              seg_valid_q |-> ((src_beats <= out_beats + 1'b1) && (out_beats <= src_beats + 1'b1)))
  `TRM_ASSERT_KNOWN(ReadReadyKnown_A, src_req_ready_i)

endmodule
