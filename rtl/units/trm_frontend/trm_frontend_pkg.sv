// Front end types

package trm_frontend_pkg;
  import trm_pkg::*;

  // counter widths
  localparam int unsigned CmdCountW = $clog2(CmdPerQueue + 1);
  localparam int unsigned ReadCountW = $clog2(FetchReadsPerQueue + 1);
  localparam int unsigned PostCountW = $clog2(NumTriggered + 1);
  localparam int unsigned CreditW = $clog2(CmdSlots + 1);
  localparam int unsigned FetchCountW = $clog2(CmdsPerFetch + 1);

  // heads that waiting queues may keep, one each
  localparam int unsigned KeptSlots = CmdSlots / 4;
  localparam int unsigned KeptCountW = $clog2(KeptSlots + 1);

  // fetch reads in flight over all queues
  localparam int unsigned OutstandingReads = 64;

  // where a buffered command goes when it issues
  typedef enum logic [1:0] {
    KIND_OP      = 2'd0,
    KIND_CTR_ADD = 2'd1,
    KIND_CTR_SET = 2'd2,
    KIND_POST    = 2'd3
  } trm_fe_kind_e;

  // command buffer entry, decoded as it lands
  typedef struct packed {
    trm_cmd_t              cmd;
    logic [RingIndexW-1:0] ring_index;
    trm_fe_kind_e          kind;
    logic                  malformed;
  } trm_fe_entry_t;

  // outstanding fetch read
  typedef struct packed {
    logic [QueueW-1:0]      queue;
    logic [RingIndexW-1:0]  index;
    logic [FetchCountW-1:0] count;
  } trm_fe_read_t;

endpackage
