// Ordering unit types

package trm_ordering_pkg;

  import trm_pkg::*;

  // how a parked operation waits
  typedef enum logic [2:0] {
    ParkEntry,  // counted, for its destination entry to drain
    ParkQueue,  // quiet, for the old count of its queue to drain
    ParkFence,  // fence on an overflowed table, for the old count to drain
    ParkDrain   // list release behind such a fence, uncounted, for the old count
  } park_kind_e;

  // what the decision stage does with an operation
  typedef enum logic [3:0] {
    DecideDrop,
    DecideBlock,
    DecideAnswerWait,
    DecideRoomWait,
    DecideIssue,
    DecideParkEntry,
    DecideParkQueue,
    DecideParkFence,
    DecideParkDrain,
    DecideHandback,
    DecideCounter,
    DecideComplete
  } decide_e;

  // parking slots kept for released operations
  localparam int unsigned KeptSlots = NumParking / 4;
  localparam int unsigned SlotW = (NumParking > 1) ? $clog2(NumParking) : 1;

  // Counter commands toward the counter unit. Adds and sets have one place
  // more than a stream needs, so that one enters the decision stage only with
  // room kept for it. Posts have their own places, and a kept post-room
  // credit holds one of them.
  localparam int unsigned AddDepth = 3;
  localparam int unsigned PostPlaces = 3;
  localparam int unsigned CtrDepth = AddDepth + PostPlaces;

  // unanswered posts that one queue may hold
  localparam int unsigned PostCap = PostRoom / 2;
  localparam int unsigned CtrCountW = $clog2(CtrDepth + 1);

  // retirements taken ahead of their tracker records, at most
  localparam int unsigned RetireAhead = 3;
  localparam int unsigned PendingW = $clog2(RetireAhead + 1);

  typedef logic [PendingW-1:0] pending_t;

  // count of incomplete operations, modulo 2^11
  localparam int unsigned CountW = 11;

  typedef logic [CountW-1:0] count_t;

  // outstanding counts of a queue, named by the select an operation joins
  localparam int unsigned QueueCounts = 2;

  // issued or retired numbers of one queue
  typedef struct packed {
    count_t [QueueCounts-1:0] total;
    count_t [DestEntries-1:0] entry;
  } numbers_t;

  // destination table of one queue, with its issued numbers
  typedef struct packed {
    logic [DestEntries-1:0][NodeW-1:0] node;
    numbers_t issued;
  } table_t;

endpackage
