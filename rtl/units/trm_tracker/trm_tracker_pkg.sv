// Request tracker internal types

package trm_tracker_pkg;

  import trm_pkg::*;

  // Local write buffer, in beats, and bursts buffered ahead of their locks
  localparam int unsigned WriteBufBeats = 32;
  localparam int unsigned WriteBufIdxW = $clog2(WriteBufBeats);
  localparam int unsigned WriteBufFlopBits = 16 * 1024;
  localparam int unsigned BurstSlots = 16;

  // Tag queues of 16 Kbit or less stay in flops, which cost less than macros
  localparam int unsigned TagQueueFlopBits = 16 * 1024;

  // Address split of local writes
  localparam int unsigned LaneW = $clog2(BeatBytes);
  localparam int unsigned BeatAddrW = AddrW - LaneW;
  localparam int unsigned BlockLsb = $clog2(MaxBurstBytes);
  localparam int unsigned BeatInBlockW = BlockLsb - LaneW;
  localparam int unsigned BurstBytesW = $clog2(MaxBurstBytes + 1);
  localparam int unsigned SegBeatsW = 7;
  localparam int unsigned PageW = $clog2(MaxSegBytes);
  localparam int unsigned NumLocks = 2 ** LockIdW;

  // Entry counts of bytes, where pending bytes are those received and not
  // yet written locally
  localparam int unsigned LengthW = 32;
  localparam int unsigned PendingW = 16;
  localparam int unsigned MapIndexW = $clog2(FailMapBits);

  // Response type that an operation expects
  typedef enum logic [1:0] {
    ReplyAck,
    ReplyGet,
    ReplyAtomic,
    ReplyNone
  } trm_trk_reply_e;

  // What enters the response pipeline
  typedef enum logic [1:0] {
    KindResponse,
    KindSweep,
    KindRetire,
    KindHandback
  } trm_trk_kind_e;

  // Entry fields written at issue and never changed
  typedef struct packed {
    logic [GenW-1:0]       gen;
    logic [QueueW-1:0]     queue;
    logic [RingIndexW-1:0] ring_index;
    trm_opcode_e           opcode;
    trm_trk_reply_e        reply;
    logic                  fetch;
    logic                  held;              // last segment held until the others are acknowledged
    logic [NodeW-1:0]      dest;
    logic [DestSlotW-1:0]  dest_slot;
    logic                  tracked;
    logic                  count_select;
    trm_ctr_ref_t          counter;
    logic                  event_on_success;
    logic [7:0]            event_queue;
    logic [LengthW-1:0]    length;
    logic [AddrW-1:0]      local_addr;
    logic [AddrW-1:0]      remote_addr;
  } trm_trk_entry_t;

  // Entry fields written by the response pipeline
  typedef struct packed {
    logic [LengthW-1:0]  remaining;  // bytes the fabric still owes
    logic [PendingW-1:0] pending;    // bytes received and not yet written locally
    trm_status_e         status;
    logic                handed;     // held segment released
    logic                queued;     // waiting in the handback queue
    logic                swept;      // failed by a sweep, waiting for its writes
  } trm_trk_progress_t;

  // Completion of an operation to a failed destination, with its tag
  typedef struct packed {
    trm_cpl_t cpl;
    trm_tag_t tag;
  } trm_trk_failed_t;

  // An event as the response pipeline registers it before the entry read
  typedef struct packed {
    trm_trk_kind_e       kind;
    logic [TagW-1:0]     tag;
    logic [GenW-1:0]     gen;
    trm_pkt_tag_t        info;
    logic                check;        // tag, generation and live entry
    logic                node_check;   // source node and response type as well
    logic [NodeW-1:0]    src;
    trm_trk_reply_e      reply;
    logic                fetch_check;  // fetch bit of an atomic response as well
    logic                fetch;
    logic [15:0]         length;       // bytes the fabric retires
    logic [PendingW-1:0] delta;        // change of the bytes waiting for local writes
    logic [PendingW-1:0] neg;          // bytes that a retirement writes
    logic                grow;
    trm_status_e         status;
    logic                status_bad;
    logic                get;
    logic                fetch_write;
  } trm_trk_event_t;

  // What the decision stage makes of an event
  typedef struct packed {
    logic event_match;
    logic sweep_hit;
    logic match;
    logic complete;
    logic push;
    logic send;
    logic error;
    logic write_error;
  } trm_trk_decision_t;

  // Bytes written or dropped for an entry, back to the response pipeline
  typedef struct packed {
    trm_tag_t               tag;
    logic [BurstBytesW-1:0] bytes;
    trm_status_e            status;
  } trm_trk_retire_t;

  // Outcome of a get response header or a fetching atomic response
  typedef struct packed {
    logic             keep;        // write the data, else drop the payload
    logic             fetch;       // a fetched value, one beat from the header
    trm_tag_t         tag;
    logic [AddrW-1:0] local_addr;
    logic [15:0]      length;
  } trm_trk_verdict_t;

  // One burst buffered for writing
  typedef struct packed {
    trm_tag_t               tag;
    logic [BeatAddrW-1:0]   beat;
    logic [BurstBeatsW-1:0] beats;
    logic [BurstBytesW-1:0] bytes;
    logic                   poison;
    logic [LaneW-1:0]       first_lane;  // first byte of the burst in its first beat
    logic [LaneW-1:0]       end_lane;    // last byte of the burst in its last beat
  } trm_trk_burst_t;

  // Write client tag: the grant that the burst holds, which names its entry
  // in the table of bursts in flight
  typedef struct packed {
    logic [ClientTagW-LockIdW-1:0] unused;
    logic [LockIdW-1:0]            lock;
  } trm_trk_wr_tag_t;

  // What a burst in flight retires once its write response returns
  typedef struct packed {
    trm_tag_t               tag;
    logic [BurstBytesW-1:0] bytes;
    logic                   poison;
  } trm_trk_flight_t;

  // Command fields of a held last segment that the entry does not keep
  typedef struct packed {
    trm_rkey_t   rkey;
    logic        signal_add;
    logic [63:0] signal_value;
    logic [63:0] signal_addr;
  } trm_trk_held_t;

  // One entry as stored, in two banks by tag bit 0
  typedef struct packed {
    trm_trk_entry_t    entry;
    trm_trk_progress_t progress;
    trm_trk_held_t     held;
  } trm_trk_word_t;

  // Entry fields that a handback needs
  typedef struct packed {
    trm_tag_t           tag;
    logic [QueueW-1:0]  queue;
    logic [NodeW-1:0]   dest;
    trm_ctr_ref_t       counter;
    logic               event_on_success;
    logic [7:0]         event_queue;
    logic [LengthW-1:0] length;
    logic [AddrW-1:0]   remote_addr;
    logic [AddrW-1:0]   local_addr;
    trm_trk_held_t      held;
  } trm_trk_handback_t;

endpackage
