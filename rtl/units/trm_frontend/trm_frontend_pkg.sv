// Front end types

package trm_frontend_pkg;
  import trm_pkg::*;

  // counter widths
  localparam int unsigned CmdCountW = $clog2(CmdPerQueue + 1);
  localparam int unsigned ReadCountW = $clog2(FetchReadsPerQueue + 1);
  localparam int unsigned CreditW = $clog2(CmdSlots + 1);
  localparam int unsigned FetchCountW = $clog2(CmdsPerFetch + 1);

  // heads that waiting queues may keep, one each
  localparam int unsigned KeptSlots = CmdSlots / 4;
  localparam int unsigned KeptCountW = $clog2(KeptSlots + 1);

  // fetch reads in flight over all queues
  localparam int unsigned OutstandingReads = 64;

  // command buffer entry, decoded as it lands
  typedef struct packed {
    trm_cmd_t              cmd;
    logic [RingIndexW-1:0] ring_index;
    logic                  malformed;
  } trm_fe_entry_t;

  // outstanding fetch read
  typedef struct packed {
    logic [QueueW-1:0]      queue;
    logic [RingIndexW-1:0]  index;
    logic [FetchCountW-1:0] count;
  } trm_fe_read_t;

endpackage
