// Atomic unit definitions

package trm_atomic_pkg;

  import trm_pkg::*;

  // Lines and words
  localparam int unsigned LineLsb = $clog2(BeatBytes);
  localparam int unsigned LineAddrW = AddrW - LineLsb;
  localparam int unsigned LineW = $clog2(CacheLines);
  localparam int unsigned WordBytes = 8;
  localparam int unsigned WordW = 8 * WordBytes;
  localparam int unsigned HalfW = WordW / 2;
  localparam int unsigned WordsPerLine = BeatBytes / WordBytes;
  localparam int unsigned WordIdxW = $clog2(WordsPerLine);
  localparam int unsigned BlockLsb = $clog2(MaxBurstBytes);
  localparam int unsigned BlockW = AddrW - BlockLsb;
  localparam int unsigned LinesPerBlockW = BlockLsb - LineLsb;

  // Interlock grants and locks of both writers
  localparam int unsigned NumWriters = 2;
  localparam int unsigned GrantsPerWriter = 2 ** LockIdW;
  localparam int unsigned LocksPerWriter = 32;
  localparam int unsigned LockSlotW = $clog2(LocksPerWriter);
  localparam int unsigned NumLocks = NumWriters * LocksPerWriter;
  localparam int unsigned LockW = $clog2(NumLocks);

  // Write tickets, counted in buckets of a block hash
  localparam int unsigned TicketBuckets = 256;
  localparam int unsigned BucketW = $clog2(TicketBuckets);
  localparam int unsigned TicketCountW = 8;

  // Operations waiting for a line or a lock
  localparam int unsigned WaitEntries = (CacheLines > 8) ? 16 : 8;
  localparam int unsigned WaitW = $clog2(WaitEntries);

  // Counts
  localparam int unsigned WorkCountW = RspSlotW + 1;
  localparam int unsigned FillCountW = $clog2(MaxFills + 1);
  localparam int unsigned ValidCountW = $clog2(CacheLines + 1);

  // Execution latencies from the operand register to the result register
  localparam int unsigned IntLatency = 2;
  localparam int unsigned FloatLatency = 6;

  // Write-throughs issued but not yet sent, and results waiting for the target memory engine
  localparam int unsigned WtDepth = 16;
  localparam int unsigned ArspDepth = 4;

  typedef logic [LineAddrW-1:0] trm_ato_line_addr_t;

  // Fold the block number into a bucket, so that neighbouring blocks differ
  function automatic logic [BucketW-1:0] block_bucket(logic [BlockW-1:0] block);
    logic [BucketW-1:0] bucket;
    bucket = '0;
    for (int unsigned lsb = 0; lsb < BlockW; lsb += BucketW) begin
      for (int unsigned i = 0; i < BucketW; i++) begin
        if (lsb + i < BlockW) begin
          bucket[i] = bucket[i] ^ block[lsb+i];
        end
      end
    end
    return bucket;
  endfunction

  // Why an operation waits
  typedef enum logic [1:0] {
    WAIT_ORDER  = 2'd0,  // behind older operations on its line
    WAIT_LINE   = 2'd1,  // behind a fill, a drain or a mark of a cache line
    WAIT_LOCK   = 2'd2,  // behind an interlock lock
    WAIT_VICTIM = 2'd3   // for a line to allocate and room for its fill
  } trm_ato_wait_e;

  localparam int unsigned WaitIndexW = (LineW > LockW) ? LineW : LockW;

  typedef struct packed {
    trm_ato_wait_e         kind;
    logic [WaitIndexW-1:0] index;
  } trm_ato_reason_t;

  // Operation as stored while it waits, without its line address
  typedef struct packed {
    logic [RspSlotW-1:0] slot;
    trm_atomic_op_t      atomic_op;
    logic [LineLsb-1:0]  offset;
    logic [WordW-1:0]    operand;
    logic [WordW-1:0]    compare;
  } trm_ato_op_t;

  // State that travels with an operation through the arithmetic units
  typedef struct packed {
    logic [RspSlotW-1:0] slot;
    logic [LineW-1:0]    line;
    logic [WordIdxW-1:0] word;
    logic                upper;  // a 32-bit operation on bytes 4 to 7 of the word
    logic                wide;
    logic                fetch;
  } trm_ato_ctx_t;

  typedef struct packed {
    trm_ato_ctx_t     ctx;
    trm_atomic_op_t   atomic_op;
    logic [WordW-1:0] operand;
    logic [WordW-1:0] compare;
  } trm_ato_issue_t;

  localparam int unsigned CtxW = $bits(trm_ato_ctx_t);

endpackage
