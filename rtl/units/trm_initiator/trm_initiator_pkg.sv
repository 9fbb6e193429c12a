// Initiator engine internal types

package trm_initiator_pkg;

  import trm_pkg::*;

  localparam int unsigned LaneW = $clog2(BeatBytes);
  localparam int unsigned SegBeatsW = 7;
  localparam int unsigned BlockW = AddrW - LaneW;
  localparam int unsigned SignalW = 128;
  localparam int unsigned HalfW = DataW / 2;
  localparam int unsigned StepBytes = 8;
  localparam int unsigned StepW = $clog2(StepBytes);
  localparam int unsigned StagedW = DataW + (StepBytes - 1) * 8;

  // read-ahead buffer, one whole first packet of a parked put per slot
  localparam int unsigned AheadSlots = 2;
  localparam int unsigned AheadSlotW = (AheadSlots > 1) ? $clog2(AheadSlots) : 1;
  localparam int unsigned AheadBeats = MaxSegBytes / BeatBytes;
  localparam int unsigned AheadBeatW = $clog2(AheadBeats);

  // one put segment, segmentation to read issue
  typedef struct packed {
    logic [NodeW-1:0]      dest;
    trm_pkt_tag_t          tag;
    trm_rkey_t             rkey;
    logic [AddrW-1:0]      remote_addr;
    logic [AddrW-1:0]      local_addr;
    logic [SegLenW-1:0]    length;
    logic                  last_segment;
    logic                  signal;
    logic                  signal_add;
    logic [SignalW-1:0]    signal_word;
    logic                  ahead;         // built into the read-ahead buffer
    logic [AheadSlotW-1:0] slot;
  } trm_ini_seg_t;

  // one put segment with its beat plan, read issue to packet build
  typedef struct packed {
    logic [NodeW-1:0]      dest;
    trm_pkt_tag_t          tag;
    trm_rkey_t             rkey;
    logic [AddrW-1:0]      remote_addr;
    logic [SegLenW-1:0]    length;
    logic                  last_segment;
    logic                  signal;
    logic                  signal_add;
    logic [SignalW-1:0]    signal_word;
    logic [LaneW-1:0]      shift;         // (local - remote) mod 64
    logic                  skip_first;    // first source beat only primes the rotator
    logic [SegBeatsW-1:0]  src_beats;
    logic [SegBeatsW-1:0]  out_beats;
    logic [LaneW-1:0]      end_lane;
    logic                  ahead;
    logic [AheadSlotW-1:0] slot;
  } trm_ini_put_t;

  // a whole single-beat packet, segmentation to packet build
  typedef struct packed {
    logic [NodeW-1:0] dest;
    logic [DataW-1:0] data;
  } trm_ini_short_t;

endpackage
