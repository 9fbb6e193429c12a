// Target memory engine types

package trm_target_memory_pkg;

  import trm_pkg::*;

  // Put and get data buffers, each in rows of two beats. The four 256 x 256
  // macros that one read and one write a cycle need hold 512 beats.
`ifdef TRM_SMALL
  localparam int unsigned BufBeats = 64;
  localparam int unsigned GetBufBeats = 128;
`else
  localparam int unsigned BufBeats = 512;
  localparam int unsigned GetBufBeats = 512;
`endif
  localparam int unsigned BufIdxW = $clog2(BufBeats);
  localparam int unsigned GetBufIdxW = $clog2(GetBufBeats);

  // Address split of a segment, which crosses a 4 KB page only as an inline put
  localparam int unsigned PageLsb = $clog2(MaxSegBytes);
  localparam int unsigned LaneW = $clog2(BeatBytes);
  localparam int unsigned BlockLsb = $clog2(MaxBurstBytes);
  localparam int unsigned BeatIdxW = PageLsb - LaneW;
  localparam int unsigned BlockIdxW = PageLsb - BlockLsb;
  localparam int unsigned BeatInBlockW = BlockLsb - LaneW;
  localparam int unsigned SegBeatsW = BeatIdxW + 1;
  localparam int unsigned SegBurstsW = BlockIdxW + 1;
  localparam int unsigned PageW = AddrW - PageLsb;

  // Add one to a page number four bits at a time, each group taking its carry
  // from the groups below, because a carry rippling through every bit misses
  // the clock
  localparam int unsigned PageGroupW = 4;

  function automatic logic [PageW-1:0] next_page(logic [PageW-1:0] page);
    logic [PageW-1:0] next;
    logic             carry;
    carry = 1'b1;
    for (int unsigned lsb = 0; lsb < PageW; lsb += PageGroupW) begin
      next[lsb+:PageGroupW] = carry ? (page[lsb+:PageGroupW] + 1'b1) : page[lsb+:PageGroupW];
      carry = carry && (&page[lsb+:PageGroupW]);
    end
    return next;
  endfunction

  // Segments with writes outstanding, and locks per writer
  localparam int unsigned WriteSegs = 128;
  localparam int unsigned WriteSegW = $clog2(WriteSegs);
  localparam int unsigned MaxLocks = 2 ** LockIdW;
  localparam int unsigned LockCountW = LockIdW + 1;

  typedef enum logic [1:0] {
    RSP_ACK    = 2'd0,
    RSP_GET    = 2'd1,
    RSP_ATOMIC = 2'd2
  } trm_tm_rsp_kind_e;

  // What a response copies from its request, kept per slot
  typedef struct packed {
    trm_tm_rsp_kind_e kind;
    logic [NodeW-1:0] node;
    trm_pkt_tag_t     tag;
    logic [63:0]      remote_addr;
    logic [15:0]      length;
    trm_atomic_op_t   atomic_op;
    logic [63:0]      local_addr;
  } trm_tm_rsp_hdr_t;

  // Put segment as it leaves the request stage
  typedef struct packed {
    logic [RspSlotW-1:0]      slot;
    logic [AddrW-1:PageLsb]   page;
    logic [BeatIdxW-1:0]      first_beat;
    logic [BeatIdxW-1:0]      last_beat;
    logic [LaneW-1:0]         first_lane;
    logic [LaneW-1:0]         last_lane;
    logic                     inline_data;
    logic                     signal;
    logic [InlineBytes*8-1:0] inline_bytes;
  } trm_tm_put_t;

  // Put segment whose data is buffered
  typedef struct packed {
    logic [RspSlotW-1:0]    slot;
    logic [AddrW-1:PageLsb] page;
    logic [BeatIdxW-1:0]    first_beat;
    logic [BeatIdxW-1:0]    last_beat;
    logic [LaneW-1:0]       first_lane;
    logic [LaneW-1:0]       last_lane;
    logic                   signal;
    logic                   poisoned;
    logic                   malformed;
  } trm_tm_seg_t;

  // Blocks that a buffered segment must lock
  typedef struct packed {
    logic [AddrW-1:PageLsb] page;
    logic [BlockIdxW-1:0]   first_block;
    logic [BlockIdxW-1:0]   last_block;
  } trm_tm_lock_seg_t;

  // Get segment as it leaves the request stage. Output beat j takes the
  // source bytes from shift onwards of source beats j - lead and j - lead + 1.
  typedef struct packed {
    logic [RspSlotW-1:0]    slot;
    logic [AddrW-1:PageLsb] page;
    logic [BeatIdxW-1:0]    first_beat;
    logic [BeatIdxW-1:0]    last_beat;
    logic [LaneW-1:0]       shift;
    logic                   lead;
    logic [SegBeatsW-1:0]   out_beats;
    logic [LaneW-1:0]       first_lane;
    logic [LaneW-1:0]       last_lane;
  } trm_tm_get_t;

  // Get segment whose data is buffered
  typedef struct packed {
    logic [SegBeatsW-1:0] out_beats;
    logic [LaneW-1:0]     first_lane;
    logic [LaneW-1:0]     last_lane;
  } trm_tm_get_seg_t;

  // Work for the data streamer: one burst, or buffer beats to drop
  typedef struct packed {
    logic                 skip;
    logic [BufIdxW-1:0]   ring_addr;
    logic [SegBeatsW-1:0] beats_m1;
    logic                 first;
    logic                 last;
    logic [LaneW-1:0]     first_lane;
    logic [LaneW-1:0]     last_lane;
  } trm_tm_stream_t;

  // Write client tag of a burst
  typedef struct packed {
    logic [ClientTagW-WriteSegW-LockIdW-1:0] unused;
    logic [WriteSegW-1:0]                    seg;
    logic [LockIdW-1:0]                      lock;
  } trm_tm_wr_tag_t;

  // Signal of a put with signal, kept by slot until its data is written
  typedef struct packed {
    logic        add;
    logic [63:0] value;
    logic [63:0] addr;
  } trm_tm_signal_t;

  // Response ready to send
  typedef struct packed {
    logic [RspSlotW-1:0] slot;
    trm_status_e         status;
  } trm_tm_done_t;

endpackage
