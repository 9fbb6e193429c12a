// Counter unit types

package trm_counter_pkg;

  import trm_pkg::*;

  localparam int unsigned CountW = 64;

  // Posts taken and not yet answered, which the ordering unit bounds
  localparam int unsigned PostCredits = PostRoom;
  localparam int unsigned EntryW = $clog2(PostCredits);

  localparam int unsigned CompareBlockW = 8;
  localparam int unsigned CompareBlocks = CountW / CompareBlockW;

  typedef logic [CounterW-1:0] counter_t;
  typedef logic [TrigSlotW-1:0] slot_t;
  typedef logic [CountW-1:0] count_t;

  typedef enum logic {
    FIELD_SUCCESS = 1'b0,
    FIELD_FAILURE = 1'b1
  } field_e;

  typedef enum logic [2:0] {
    ACCESS_COUNT  = 3'd0,  // count update or register access
    ACCESS_POST   = 3'd1,  // store or release a triggered command
    ACCESS_START  = 3'd2,  // hand a due list to the release run
    ACCESS_RESUME = 3'd3,  // take a list back after a release run
    ACCESS_CHECK  = 3'd4,  // link a walked post and look for due operations
    ACCESS_LOCK   = 3'd5,  // hold an idle counter for the sweep
    ACCESS_SWEEP  = 3'd6   // unlink a swept slot and free the counter
  } access_e;

  // Where the decision stage puts a post
  typedef enum logic [2:0] {
    PLACE_AT_ONCE = 3'd0,
    PLACE_FIRST   = 3'd1,
    PLACE_APPEND  = 3'd2,
    PLACE_PREPEND = 3'd3,
    PLACE_WALK    = 3'd4,
    PLACE_DEFER   = 3'd5
  } place_e;

  // Where a trigger slot is
  typedef enum logic [2:0] {
    SLOT_FREE     = 3'd0,
    SLOT_POSTED   = 3'd1,  // in the pipeline or the walker, not answered
    SLOT_LISTED   = 3'd2,  // in a counter's list
    SLOT_RELEASED = 3'd3,  // in its queue's released list
    SLOT_SENT     = 3'd4   // sent on the release stream, not returned
  } slot_state_e;

  // Add in bytes whose incoming carry selects between two precomputed sums,
  // because synthesis builds a 64-bit add as a ripple chain that misses the
  // clock with the forwarding behind it
  function automatic count_t count_add(count_t a, count_t b);
    count_t sum;
    logic carry;
    logic [CompareBlockW:0] plain;
    logic [CompareBlockW:0] carried;
    carry = 1'b0;
    for (int unsigned i = 0; i < CompareBlocks; i++) begin
      plain = {1'b0, a[i*CompareBlockW+:CompareBlockW]} + {1'b0, b[i*CompareBlockW+:CompareBlockW]};
      carried = {1'b0, a[i*CompareBlockW+:CompareBlockW]} + {1'b0, b[i*CompareBlockW+:CompareBlockW]}
                + 1'b1;
      sum[i*CompareBlockW+:CompareBlockW] = carry ? carried[CompareBlockW-1:0] : plain[CompareBlockW-1:0];
      carry = carry ? carried[CompareBlockW] : plain[CompareBlockW];
    end
    return sum;
  endfunction

  // Compare a < b from byte compares joined in a tree, because synthesis builds
  // a 64-bit compare as a ripple chain that misses the clock
  function automatic logic count_less(count_t a, count_t b);
    logic [CompareBlocks-1:0] less;
    logic [CompareBlocks-1:0] equal;
    for (int unsigned i = 0; i < CompareBlocks; i++) begin
      less[i]  = (a[i*CompareBlockW+:CompareBlockW] < b[i*CompareBlockW+:CompareBlockW]);
      equal[i] = (a[i*CompareBlockW+:CompareBlockW] == b[i*CompareBlockW+:CompareBlockW]);
    end

    // Join adjacent groups, the upper one deciding unless it is equal
    for (int unsigned span = 1; span < CompareBlocks; span = span * 2) begin
      for (int unsigned i = 0; i + span < CompareBlocks; i = i + 2 * span) begin
        less[i]  = less[i+span] || (equal[i+span] && less[i]);
        equal[i] = equal[i+span] && equal[i];
      end
    end
    return less[0];
  endfunction

  // One access of the counter pipeline
  typedef struct packed {
    access_e           kind;
    logic              add;         // new = old + value
    logic              write;       // store the new value
    logic              upper_only;  // store only bits 63:32 of value
    logic              reg_read;    // answer a register read
    logic              high;        // the _HI half is read
    logic              releases;    // a success update that releases due operations
    field_e            field;
    counter_t          index;
    count_t            value;       // count operand, or threshold of a post or new head
    slot_t             slot;        // slot of a post, or new head after a run
    logic              listed;      // the list still holds operations after a run
    logic [QueueW-1:0] queue;       // queue of a post
    logic              retry;       // post taken again from the walker
  } access_t;

  // List state of one counter, valid while the counter's listed flag is set.
  // The due count is the highest success count written by an update since the
  // counter became busy, and it is valid while the due flag is set.
  typedef struct packed {
    slot_t  head;
    slot_t  tail;
    count_t head_threshold;
    count_t tail_threshold;
    logic   due;
    count_t due_count;
    logic   walking;
  } list_t;

  // Stored word of a trigger slot beside its command
  typedef struct packed {
    counter_t index;
    count_t   threshold;
  } slot_word_t;

  // Post that the decision stage hands to the walker
  typedef struct packed {
    slot_t             slot;
    counter_t          index;
    count_t            threshold;
    slot_t             head;
    slot_t             tail;
    logic [QueueW-1:0] queue;
    logic              walk;     // walk from the head, else take it again later
    logic              reached;  // its threshold reached at its decision
    count_t            count;    // the count at its decision
  } walk_t;

  // One write of a link array
  typedef struct packed {
    logic  enable;
    slot_t address;
    slot_t data;
  } link_write_t;

  // Append of a slot to its queue's released list
  typedef struct packed {
    logic              enable;
    slot_t             slot;
    logic [QueueW-1:0] queue;
    logic              cancelled;
    logic              at_once;
  } append_t;

  // Due list handed to the release run
  typedef struct packed {
    counter_t index;
    slot_t    head;
    slot_t    tail;
    count_t   due_count;
  } run_t;

endpackage
