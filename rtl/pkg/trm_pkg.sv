// Tahiti-RMA shared definitions

package trm_pkg;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

`ifdef TRM_SMALL
  // reduced configuration for layout and fast tests
  localparam int unsigned NumQueues = 16;
  localparam int unsigned CmdSlots = 64;
  localparam int unsigned NumTags = 64;
  localparam int unsigned DestEntries = 4;
  localparam int unsigned NumParking = 4;
  localparam int unsigned NumRegions = 64;
  localparam int unsigned RspSlots = 32;
  localparam int unsigned CacheLines = 8;
  localparam int unsigned NumCounters = 64;
  localparam int unsigned NumTriggered = 64;
  localparam int unsigned NumEventQueues = 16;
  localparam int unsigned RobBeats = 256;
  localparam int unsigned RdIds = 64;
  localparam int unsigned WrIds = 63;
`else
  localparam int unsigned NumQueues = 256;
  localparam int unsigned CmdSlots = 256;
  localparam int unsigned NumTags = 1024;
  localparam int unsigned DestEntries = 16;
  localparam int unsigned NumParking = 16;
  localparam int unsigned NumRegions = 4096;
  localparam int unsigned RspSlots = 256;
  localparam int unsigned CacheLines = 64;
  localparam int unsigned NumCounters = 2048;
  localparam int unsigned NumTriggered = 1024;
  localparam int unsigned NumEventQueues = 256;
  localparam int unsigned RobBeats = 1024;
  localparam int unsigned RdIds = 256;
  localparam int unsigned WrIds = 255;
`endif

  localparam int unsigned CmdPerQueue = 16;
  localparam int unsigned FetchReadsPerQueue = 4;
  localparam int unsigned CmdsPerFetch = 4;
  localparam int unsigned MaxFills = 8;

  // index widths derived from the sizes
  localparam int unsigned QueueW = $clog2(NumQueues);
  localparam int unsigned CmdSlotW = $clog2(CmdSlots);
  localparam int unsigned TagW = $clog2(NumTags);
  localparam int unsigned DestSlotW = $clog2(DestEntries);
  localparam int unsigned RegionW = $clog2(NumRegions);
  localparam int unsigned RspSlotW = $clog2(RspSlots);
  localparam int unsigned CounterW = $clog2(NumCounters);
  localparam int unsigned TrigSlotW = $clog2(NumTriggered);
  localparam int unsigned EventQueueW = $clog2(NumEventQueues);

  // fixed widths of the formats
  localparam int unsigned NodeW = 16;
  // failed-node map, one bit per node number in every configuration
  localparam int unsigned FailMapBits = 2 ** NodeW;
  localparam int unsigned AddrW = 64;
  localparam int unsigned DataW = 512;
  localparam int unsigned KeepW = DataW / 8;
  localparam int unsigned BeatBytes = 64;
  localparam int unsigned GenW = 6;
  localparam int unsigned PktTagW = 10;
  localparam int unsigned SegLenW = 13;
  localparam int unsigned MaxSegBytes = 4096;
  localparam int unsigned MaxBurstBytes = 256;
  localparam int unsigned MaxBurstBeats = MaxBurstBytes / BeatBytes;
  localparam int unsigned BurstBeatsW = 3;
  localparam int unsigned InlineBytes = 32;
  localparam int unsigned RingIndexW = 16;
  localparam int unsigned RegAddrW = 24;
  localparam int unsigned RegDataW = 32;
  localparam int unsigned UnitRegAddrW = 20;
  localparam int unsigned AxiIdW = 8;
  localparam int unsigned ClientTagW = 16;
  localparam int unsigned IdleCountW = 7;
  localparam int unsigned MaxIdleCycles = 64;
  localparam int unsigned DefaultIdleCycles = 32;

  // ---------------------------------------------------------------------------
  // Command (64 bytes in a host ring, byte 0 in bits 7:0)
  // ---------------------------------------------------------------------------

  typedef enum logic [7:0] {
    OP_NOP        = 8'h00,
    OP_PUT        = 8'h01,
    OP_PUT_INLINE = 8'h02,
    OP_PUT_SIGNAL = 8'h03,
    OP_GET        = 8'h04,
    OP_ATOMIC     = 8'h05,
    OP_FENCE      = 8'h06,
    OP_QUIET      = 8'h07,
    OP_CTR_ADD    = 8'h08,
    OP_CTR_SET    = 8'h09
  } trm_opcode_e;

  typedef struct packed {
    logic [4:0] reserved;
    logic       signal_add;  // put-with-signal adds the value instead of storing it
    logic       triggered;   // post to the trigger counter instead of issuing
    logic       event_on_success;
  } trm_cmd_flags_t;

  typedef enum logic [3:0] {
    AOP_ADD   = 4'd0,
    AOP_AND   = 4'd1,
    AOP_OR    = 4'd2,
    AOP_XOR   = 4'd3,
    AOP_SWAP  = 4'd4,
    AOP_CSWAP = 4'd5,
    AOP_MIN_S = 4'd6,
    AOP_MAX_S = 4'd7,
    AOP_MIN_U = 4'd8,
    AOP_MAX_U = 4'd9,
    AOP_FADD  = 4'd10,
    // signal forms, used only between the target memory engine and the atomic unit
    AOP_SIGNAL_SET = 4'd14,
    AOP_SIGNAL_ADD = 4'd15
  } trm_aop_e;

  typedef struct packed {
    logic [1:0] reserved;
    logic       fetch;  // fetched value is written to the local address
    logic       wide;   // 64-bit operand, else 32-bit
    trm_aop_e   op;
  } trm_atomic_op_t;

  typedef struct packed {
    logic [19:0] check;
    logic [11:0] index;
  } trm_rkey_t;

  typedef struct packed {
    logic        enable;
    logic [3:0]  reserved;
    logic [10:0] index;
  } trm_ctr_ref_t;

  // payload bytes 32..63, by command kind
  typedef struct packed {
    logic [63:0] reserved;
    logic [63:0] reserved_threshold;
    logic [63:0] compare;
    logic [63:0] operand;
  } trm_cmd_atomic_t;

  typedef struct packed {
    logic [47:0] reserved;
    logic [15:0] trigger_counter;  // bits 10:0 used
    logic [63:0] threshold;
    logic [127:0] body;  // inline data bytes 0..15, operands or signal
  } trm_cmd_trigger_t;

  typedef struct packed {
    logic [255:0]   payload;         // bytes 32..63
    trm_atomic_op_t atomic_op;       // byte 31
    logic [7:0]     event_queue;     // byte 30
    trm_ctr_ref_t   counter;         // bytes 28..29
    trm_rkey_t      rkey;            // bytes 24..27
    logic [63:0]    remote_addr;     // bytes 16..23
    logic [63:0]    local_addr;      // bytes 8..15
    logic [31:0]    length;          // bytes 4..7
    logic [15:0]    dest;            // bytes 2..3
    trm_cmd_flags_t flags;           // byte 1
    trm_opcode_e    opcode;          // byte 0
  } trm_cmd_t;

  // payload offsets within trm_cmd_t.payload
  localparam int unsigned PayOperandLsb = 0;
  localparam int unsigned PayCompareLsb = 64;
  localparam int unsigned PaySignalAddrLsb = 0;
  localparam int unsigned PaySignalValueLsb = 64;
  localparam int unsigned PayThresholdLsb = 128;
  localparam int unsigned PayTriggerCounterLsb = 192;

  // ---------------------------------------------------------------------------
  // Status codes
  // ---------------------------------------------------------------------------

  typedef enum logic [7:0] {
    ST_OK           = 8'd0,
    ST_KEY          = 8'd1,
    ST_BOUNDS       = 8'd2,
    ST_RIGHTS       = 8'd3,
    ST_POISON       = 8'd4,
    ST_TARGET_WRITE = 8'd5,
    ST_TARGET_READ  = 8'd6,
    ST_LOCAL_WRITE  = 8'd7,
    ST_DEST_FAILED  = 8'd8,
    ST_MALFORMED    = 8'd9,
    ST_CANCELLED    = 8'd10,
    ST_FETCH        = 8'd11,
    ST_ATOMIC_HOST  = 8'd12,
    ST_SOURCE_READ  = 8'd13,
    ST_BAD_REQUEST  = 8'd14,
    ST_NO_TRIGGER_SLOT = 8'd15
  } trm_status_e;

  // ---------------------------------------------------------------------------
  // Packets on the AXI4-Stream channels
  // ---------------------------------------------------------------------------

  typedef enum logic [7:0] {
    PKT_NONE       = 8'h00,
    PKT_PUT        = 8'h01,
    PKT_GET        = 8'h02,
    PKT_ATOMIC     = 8'h03,
    PKT_ACK        = 8'h81,
    PKT_GET_RSP    = 8'h82,
    PKT_ATOMIC_RSP = 8'h83
  } trm_pkt_type_e;

  typedef struct packed {
    logic [3:0] reserved;
    logic       signal_add;  // signal kind, with signal
    logic       signal;      // last segment of a put-with-signal
    logic       inline_data; // data in the header beat, no payload beats
    logic       last_segment;
  } trm_pkt_flags_t;

  typedef struct packed {
    logic [GenW-1:0]    gen;
    logic [PktTagW-1:0] tag;
  } trm_pkt_tag_t;

  // header, bits 255:0 of the first beat
  typedef struct packed {
    logic [63:0]    local_addr;   // bytes 24..31, get: initiator address of the segment
    trm_status_e    status;       // byte 23, responses
    trm_atomic_op_t atomic_op;    // byte 22
    logic [15:0]    length;       // bytes 20..21, segment bytes (0..4096)
    trm_rkey_t      rkey;         // bytes 16..19
    logic [63:0]    remote_addr;  // bytes 8..15
    trm_pkt_tag_t   tag;          // bytes 6..7
    logic [15:0]    dst_node;     // bytes 4..5
    logic [15:0]    src_node;     // bytes 2..3
    trm_pkt_flags_t flags;        // byte 1
    trm_pkt_type_e  pkt_type;     // byte 0
  } trm_pkt_hdr_t;

  // upper half of the header beat, by packet kind
  typedef struct packed {
    logic [127:0] reserved;
    logic [63:0]  compare;
    logic [63:0]  operand;  // atomic operand, fetched value in atomic responses
  } trm_pkt_atomic_t;

  typedef struct packed {
    logic [127:0] reserved;
    logic [63:0]  value;
    logic [63:0]  addr;
  } trm_pkt_signal_t;

  localparam int unsigned HdrW = $bits(trm_pkt_hdr_t);

  typedef struct packed {
    logic [DataW-1:0] data;
    logic [KeepW-1:0] keep;
    logic             last;
    logic [NodeW-1:0] dest;
    logic             poison;  // tuser
  } trm_axis_t;

  // ---------------------------------------------------------------------------
  // Events (64 bytes in a host ring)
  // ---------------------------------------------------------------------------

  typedef enum logic [7:0] {
    EV_NONE           = 8'd0,
    EV_COMPLETION     = 8'd1,
    EV_QUEUE_ERROR    = 8'd2,
    EV_QUEUE_DISABLED = 8'd3
  } trm_event_type_e;

  typedef struct packed {
    logic         phase;        // byte 63 bit 7
    logic [254:0] reserved;
    logic [63:0]  remote_addr;  // bytes 24..31
    logic [63:0]  local_addr;   // bytes 16..23
    logic [31:0]  length;       // bytes 12..15
    logic [15:0]  counter;      // bytes 10..11
    logic [15:0]  dest;         // bytes 8..9
    logic [15:0]  ring_index;   // bytes 6..7
    logic [15:0]  queue;        // bytes 4..5
    trm_opcode_e  opcode;       // byte 3
    trm_status_e  status;       // byte 2
    logic [7:0]   reserved_lo;  // byte 1
    trm_event_type_e event_type;  // byte 0
  } trm_event_t;

  // ---------------------------------------------------------------------------
  // Register bus (control unit to every unit)
  // ---------------------------------------------------------------------------

  typedef enum logic [3:0] {
    WIN_GLOBAL   = 4'h0,
    WIN_DOORBELL = 4'h1,
    WIN_QUEUE    = 4'h2,
    WIN_REGION   = 4'h3,
    WIN_COUNTER  = 4'h4,
    WIN_EVENT    = 4'h5,
    WIN_TRACKER  = 4'h6,
    WIN_ATOMIC   = 4'h7,
    WIN_HOST     = 4'h8,
    WIN_TARGET   = 4'h9,
    WIN_ORDERING = 4'hA
  } trm_reg_window_e;

  typedef struct packed {
    logic                   write;
    trm_reg_window_e        window;
    logic [UnitRegAddrW-1:0] addr;  // byte offset in the window
    logic [RegDataW-1:0]    wdata;
    logic [3:0]             wstrb;
  } trm_reg_req_t;

  typedef struct packed {
    logic [RegDataW-1:0] rdata;
    logic                error;  // SLVERR on the AXI4-Lite response
  } trm_reg_rsp_t;

  // global registers (window 0)
  localparam logic [UnitRegAddrW-1:0] RegId = 20'h00000;
  localparam logic [UnitRegAddrW-1:0] RegVersion = 20'h00004;
  localparam logic [UnitRegAddrW-1:0] RegNodeId = 20'h00008;
  localparam logic [UnitRegAddrW-1:0] RegConfig = 20'h0000C;
  localparam logic [UnitRegAddrW-1:0] RegIdleLimit = 20'h00010;
  localparam logic [UnitRegAddrW-1:0] RegClockEnable = 20'h00014;
  localparam logic [UnitRegAddrW-1:0] RegGateControl = 20'h00018;
  localparam logic [UnitRegAddrW-1:0] RegUnitIdle = 20'h0001C;
  localparam logic [UnitRegAddrW-1:0] RegErrStatus = 20'h00020;
  localparam logic [UnitRegAddrW-1:0] RegErrInfo = 20'h00024;
  localparam logic [UnitRegAddrW-1:0] RegErrCount = 20'h00028;
  localparam logic [RegDataW-1:0] IdValue = 32'h54524d41;
  localparam logic [RegDataW-1:0] VersionValue = 32'h00010000;

  // queue configuration (window 2, 64 bytes per queue)
  localparam int unsigned QueueStride = 64;
  localparam logic [5:0] QRegRingBaseLo = 6'h00;
  localparam logic [5:0] QRegRingBaseHi = 6'h04;
  localparam logic [5:0] QRegRingSize = 6'h08;
  localparam logic [5:0] QRegControl = 6'h0C;
  localparam logic [5:0] QRegProducer = 6'h10;
  localparam logic [5:0] QRegConsumer = 6'h14;
  localparam logic [5:0] QRegStatus = 6'h18;

  typedef enum logic [1:0] {
    QST_DISABLED = 2'd0,
    QST_ACTIVE   = 2'd1,
    QST_DRAINING = 2'd2,
    QST_ERROR    = 2'd3
  } trm_queue_state_e;

  // memory-region table (window 3, 32 bytes per entry)
  localparam int unsigned RegionStride = 32;
  localparam logic [4:0] MrRegCheck = 5'h00;
  localparam logic [4:0] MrRegRights = 5'h04;
  localparam logic [4:0] MrRegBaseLo = 5'h08;
  localparam logic [4:0] MrRegBaseHi = 5'h0C;
  localparam logic [4:0] MrRegLengthLo = 5'h10;
  localparam logic [4:0] MrRegLengthHi = 5'h14;

  typedef struct packed {
    logic valid;
    logic atomic;
    logic write;
    logic read;
  } trm_rights_t;

  typedef struct packed {
    trm_rights_t  rights;
    logic [19:0]  check;
    logic [63:0]  base;
    logic [63:0]  length;
  } trm_region_t;

  // counters (window 4, 16 bytes per counter)
  localparam int unsigned CounterStride = 16;
  localparam logic [3:0] CtrRegSuccessLo = 4'h0;
  localparam logic [3:0] CtrRegSuccessHi = 4'h4;
  localparam logic [3:0] CtrRegFailureLo = 4'h8;
  localparam logic [3:0] CtrRegFailureHi = 4'hC;

  // event queues (window 5, 64 bytes per event queue)
  localparam int unsigned EventQueueStride = 64;
  localparam logic [5:0] EqRegBaseLo = 6'h00;
  localparam logic [5:0] EqRegBaseHi = 6'h04;
  localparam logic [5:0] EqRegSize = 6'h08;
  localparam logic [5:0] EqRegConsumer = 6'h0C;
  localparam logic [5:0] EqRegProducer = 6'h10;
  localparam logic [5:0] EqRegThreshold = 6'h14;
  localparam logic [5:0] EqRegHoldoff = 6'h18;
  localparam logic [5:0] EqRegControl = 6'h1C;
  localparam logic [5:0] EqRegOverflowCount = 6'h20;
  localparam logic [5:0] EqRegStatus = 6'h24;

  // tracker (window 6)
  localparam logic [UnitRegAddrW-1:0] TrkRegFailSet = 20'h00000;
  localparam logic [UnitRegAddrW-1:0] TrkRegFailClear = 20'h00004;
  localparam logic [UnitRegAddrW-1:0] TrkRegActive = 20'h00008;
  localparam logic [UnitRegAddrW-1:0] TrkRegFailMap = 20'h02000;

  // ordering unit (window 10)
  localparam logic [UnitRegAddrW-1:0] OrdRegParked = 20'h00000;
  localparam logic [UnitRegAddrW-1:0] OrdRegTriggerFree = 20'h00004;

  // atomic unit (window 7)
  localparam logic [UnitRegAddrW-1:0] AtoRegInvalidate = 20'h00000;
  localparam logic [UnitRegAddrW-1:0] AtoRegStatus = 20'h00004;

  // ---------------------------------------------------------------------------
  // Units, clock enables and errors
  // ---------------------------------------------------------------------------

  typedef enum logic [3:0] {
    UNIT_FRONTEND        = 4'd0,
    UNIT_ORDERING        = 4'd1,
    UNIT_TRACKER         = 4'd2,
    UNIT_INITIATOR       = 4'd3,
    UNIT_TARGET_FRONTEND = 4'd4,
    UNIT_TARGET_MEMORY   = 4'd5,
    UNIT_ATOMIC          = 4'd6,
    UNIT_COUNTER         = 4'd7,
    UNIT_EVENT           = 4'd8,
    UNIT_HOST_PORT       = 4'd9
  } trm_unit_e;

  localparam int unsigned NumGatedUnits = 10;

  typedef struct packed {
    logic        valid;
    trm_unit_e   unit;
    trm_status_e code;
    logic [31:0] info;
  } trm_err_t;

  // ---------------------------------------------------------------------------
  // Issue path
  // ---------------------------------------------------------------------------

  // replay epoch of a queue, and the ordering unit's reports to the front end
  localparam int unsigned EpochW = 2;
  localparam int unsigned BlockResumeWays = 3;
  localparam int unsigned ResumeWays = BlockResumeWays + 1;
  localparam int unsigned AnswerResumeWay = BlockResumeWays;

  typedef struct packed {
    logic [QueueW-1:0] queue;
    logic              taken;   // the oldest untaken command of the queue took effect
    logic              rewind;  // later commands of the queue in flight are stale
  } trm_ord_report_t;

  // release fields of a decoded operation, zero for ring commands
  typedef struct packed {
    logic [TrigSlotW-1:0] slot;          // trigger slot that holds the release
    logic                 at_once;       // post released at once, keeps its post's place
    logic                 count_select;  // count select of its post, used when at_once
    logic                 cancelled;     // moved by a disable sweep
  } trm_rel_info_t;

  // decoded operation, front end to ordering unit and on to the initiator
  typedef struct packed {
    trm_cmd_t              cmd;
    logic [QueueW-1:0]     queue;
    logic [RingIndexW-1:0] ring_index;
    logic                  released;  // triggered operation released by a counter
    trm_rel_info_t         rel_info;
    trm_status_e           status;    // not ST_OK: complete at once as failed
    trm_event_type_e       event_type;  // queue-level events carry no operation
    logic [EpochW-1:0]     epoch;       // replay epoch of the queue when it was read
  } trm_op_t;

  typedef struct packed {
    logic [GenW-1:0] gen;
    logic [TagW-1:0] tag;
  } trm_tag_t;

  // ordering unit to tracker
  typedef struct packed {
    trm_op_t              op;
    trm_tag_t             tag;
    logic [DestSlotW-1:0] dest_slot;
    logic                 tracked;  // counted in a destination table entry
    logic                 count_select;  // outstanding count of its queue it joined
  } trm_issue_t;

  // tracker to initiator; a held last segment of a put-with-signal comes back
  // with this bit of cmd.flags.reserved set
  localparam int unsigned WorkHandbackFlag = 0;

  typedef struct packed {
    trm_cmd_t          cmd;
    trm_tag_t          tag;
    logic [QueueW-1:0] queue;
  } trm_work_t;

  // retirement of a completing operation, tracker to ordering unit
  typedef struct packed {
    logic [QueueW-1:0]    queue;
    logic [DestSlotW-1:0] dest_slot;
    logic                 tracked;
    logic                 count_select;
  } trm_retire_t;

  // completion, tracker and ordering unit to counter and event units
  typedef struct packed {
    trm_event_type_e       event_type;
    trm_opcode_e           opcode;
    trm_status_e           status;
    logic [QueueW-1:0]     queue;
    logic [RingIndexW-1:0] ring_index;
    logic [DestSlotW-1:0]  dest_slot;
    logic                  tracked;
    logic                  count_select;
    logic                  event_on_success;
    trm_ctr_ref_t          counter;
    logic [7:0]            event_queue;
    logic [NodeW-1:0]      dest;
    logic [31:0]           length;
    logic [63:0]           local_addr;
    logic [63:0]           remote_addr;
  } trm_cpl_t;

  // posts taken by the ordering unit and not yet answered, over all queues
  localparam int unsigned PostRoom = 8;

  // ordering unit to counter unit: counter commands and triggered posts
  typedef enum logic [1:0] {
    CTR_CMD_ADD  = 2'd0,
    CTR_CMD_SET  = 2'd1,
    CTR_CMD_POST = 2'd2
  } trm_ctr_cmd_kind_e;

  typedef struct packed {
    trm_ctr_cmd_kind_e     kind;
    trm_cmd_t              cmd;
    logic [QueueW-1:0]     queue;
    logic [RingIndexW-1:0] ring_index;
    logic                  count_select;  // post: count of its queue current at its decision
  } trm_ctr_cmd_t;

  // counter unit to front end: a released triggered command
  typedef struct packed {
    trm_cmd_t              cmd;
    logic [QueueW-1:0]     queue;
    logic [RingIndexW-1:0] ring_index;
    logic [TrigSlotW-1:0]  slot;
    logic                  at_once;
    logic                  count_select;
    logic                  cancelled;
  } trm_release_t;

  // counter unit to ordering unit: the answer to a post
  typedef struct packed {
    logic [QueueW-1:0] queue;
    logic              at_once;  // appended to the queue's released list, else linked
  } trm_post_answer_t;

  // ordering unit to counter unit: a release's trigger slot comes back
  typedef struct packed {
    logic [TrigSlotW-1:0] slot;
    logic [QueueW-1:0]    queue;
    logic                 handback;  // back to the head of its queue's released list
  } trm_slot_return_t;

  // ---------------------------------------------------------------------------
  // Target path
  // ---------------------------------------------------------------------------

  // target front end to target memory engine: a checked request header
  typedef struct packed {
    trm_pkt_hdr_t       hdr;
    logic [255:0]       upper;  // upper half of the header beat
    logic [RspSlotW-1:0] slot;
    trm_status_e        check;  // ST_OK or the protection failure
    logic               has_payload;
  } trm_treq_t;

  // payload beat of a request, as received
  typedef struct packed {
    logic [DataW-1:0] data;
    logic [KeepW-1:0] keep;
    logic             poison;
    logic             malformed;  // breaks the packet format, requests only
    logic             last;
  } trm_beat_t;

  // atomic request, target front end or target memory engine to atomic unit
  typedef struct packed {
    logic [RspSlotW-1:0] slot;
    trm_atomic_op_t      atomic_op;
    logic [63:0]         addr;
    logic [63:0]         operand;
    logic [63:0]         compare;
  } trm_areq_t;

  // atomic unit to target memory engine: result for a response slot
  typedef struct packed {
    logic [RspSlotW-1:0] slot;
    trm_status_e         status;
    logic [63:0]         value;
  } trm_arsp_t;

  // coherence interlock: a lock or a write ticket on a 256-byte block before
  // writing it, up to 128 grants per writer
  localparam int unsigned LockIdW = 7;

  typedef struct packed {
    logic [AddrW-1:8] block;
  } trm_lock_req_t;

  // ---------------------------------------------------------------------------
  // Host memory port clients
  // ---------------------------------------------------------------------------

  localparam int unsigned NumRdClients = 4;
  localparam int unsigned RdFetch = 0;
  localparam int unsigned RdPutData = 1;
  localparam int unsigned RdGetData = 2;
  localparam int unsigned RdFill = 3;

  localparam int unsigned NumWrClients = 4;
  localparam int unsigned WrTarget = 0;
  localparam int unsigned WrLocal = 1;
  localparam int unsigned WrAtomic = 2;
  localparam int unsigned WrEvent = 3;

  // Response room per pool write client in the host port, which bounds the
  // client's bursts from grant until it takes their response
  localparam int unsigned WrClientBursts = (WrIds < 128) ? WrIds : 128;

  // reads are whole beats, 64-byte aligned, at most 256 bytes, never across 4 KB
  typedef struct packed {
    logic [AddrW-1:0]       addr;
    logic [BurstBeatsW-1:0] beats;  // 1..4
  } trm_rd_req_t;

  typedef struct packed {
    logic [DataW-1:0] data;
    logic [1:0]       resp;
    logic             last;
  } trm_rd_data_t;

  typedef struct packed {
    logic [AddrW-1:0]       addr;
    logic [BurstBeatsW-1:0] beats;  // 1..4
    logic [ClientTagW-1:0]  tag;
  } trm_wr_req_t;

  typedef struct packed {
    logic [DataW-1:0] data;
    logic [KeepW-1:0] strb;
    logic             last;
  } trm_wr_data_t;

  typedef struct packed {
    logic [ClientTagW-1:0] tag;
    logic [1:0]            resp;
  } trm_wr_rsp_t;

  localparam logic [1:0] AxiOkay = 2'b00;
  localparam logic [1:0] AxiSlvErr = 2'b10;
  localparam logic [1:0] AxiDecErr = 2'b11;

endpackage
