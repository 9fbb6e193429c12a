// Tracker issue stage

`include "trm_assert.svh"

module trm_tracker_issue
  import trm_pkg::*;
  import trm_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clk_en_i,
    input logic enabled_i,

    // operations from the ordering unit, looked up in the failed-node map
    input  logic       issue_valid_i,
    output logic       issue_ready_o,
    input  trm_issue_t issue_i,
    output logic       lookup_valid_o,
    input  logic       lookup_failed_i,
    input  logic       block_i,
    output logic       busy_o,

    // entry of a live operation
    output logic                         commit_want_o,
    input  logic                         commit_ready_i,
    output logic                         commit_o,
    output logic           [   TagW-1:0] commit_tag_o,
    output trm_trk_entry_t               entry_o,
    output logic           [LengthW-1:0] remaining_o,
    output logic                         held_o,
    output trm_trk_held_t                held_fields_o,

    // handed-back segments, which go ahead of new work
    input  logic      handback_valid_i,
    output logic      handback_ready_o,
    input  trm_work_t handback_i,

    // work for the initiator
    output logic      work_valid_o,
    input  logic      work_ready_i,
    output trm_work_t work_o,

    // operations to a failed destination
    output logic            failed_valid_o,
    input  logic            failed_ready_i,
    output trm_trk_failed_t failed_o,

    // puts that end here, for the initiator's read-ahead
    output logic     drop_valid_o,
    input  logic     drop_ready_i,
    output trm_tag_t drop_o,

    output logic pending_o
);

  localparam int unsigned SpanW = LengthW + 1;
  localparam int unsigned PagesW = SpanW - PageW;
  localparam int unsigned AtomicBytesNarrow = 4;
  localparam int unsigned AtomicBytesWide = 8;
  localparam int unsigned FailedDepth = 2;
  localparam int unsigned DropDepth = 2;

  logic s1_valid_q;
  trm_issue_t s1_q;
  logic [PageW:0] issue_low;
  logic [PagesW-1:0] issue_high;
  logic [SpanW-1:PageW] issue_pages;
  logic [SpanW-1:PageW] s1_pages_q;
  logic s1_go;
  logic s1_fail;
  logic issue_accept;
  logic [LengthW-1:0] earlier;

  logic work_in_ready;
  logic work_in_valid;
  logic work_out_valid;
  trm_work_t work_in;

  logic failed_in_ready;
  logic [$clog2(FailedDepth+1)-1:0] failed_count;
  trm_trk_failed_t failed_in;

  logic drop_in_ready;
  logic drop_in_valid;
  logic drop_out_valid;
  logic [$clog2(DropDepth+1)-1:0] drop_count;

  // Move on only when every possible outlet has room, and let a handed-back
  // segment go first
  assign commit_want_o = s1_valid_q && work_in_ready && failed_in_ready && drop_in_ready
                         && !handback_valid_i;
  assign s1_go = commit_want_o && commit_ready_i;
  assign issue_ready_o = enabled_i && !block_i && (!s1_valid_q || s1_go);
  assign issue_accept = issue_valid_i && issue_ready_o;
  assign lookup_valid_o = issue_accept;
  // An operation handed over with a failed status ends here as well
  assign commit_o = s1_go && !lookup_failed_i && (s1_q.op.status == ST_OK);
  assign s1_fail = s1_go && (lookup_failed_i || (s1_q.op.status != ST_OK));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (issue_accept || s1_go) begin
      s1_valid_q <= issue_accept;
    end
  end

  // Count the remote pages that the operation crosses on the way in
  // The low bits move the page count of the length by -1, 0 or +1, so the
  // three candidates are formed side by side, because one ripple add from
  // the input port missed the clock.
  assign issue_low = {1'b0, issue_i.op.cmd.remote_addr[PageW-1:0]}
                     + {1'b0, issue_i.op.cmd.length[PageW-1:0]};
  assign issue_high = PagesW'(issue_i.op.cmd.length[LengthW-1:PageW]);

  always_comb begin
    if (issue_low == '0) begin
      issue_pages = issue_high - 1'b1;
    end else if (issue_low > (PageW + 1)'(2 ** PageW)) begin
      issue_pages = issue_high + 1'b1;
    end else begin
      issue_pages = issue_high;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_accept) begin
      s1_q <= issue_i;
      s1_pages_q <= issue_pages;
    end
  end

  // Hold the last segment of a put with signal that spans remote pages, and
  // count only the bytes before it
  assign held_o = (s1_q.op.cmd.opcode == OP_PUT_SIGNAL) && (s1_pages_q != '0);
  assign earlier = {s1_pages_q[LengthW-1:PageW], PageW'(0)}
                   - LengthW'(s1_q.op.cmd.remote_addr[PageW-1:0]);

  always_comb begin
    entry_o.gen = s1_q.tag.gen;
    entry_o.queue = s1_q.op.queue;
    entry_o.ring_index = s1_q.op.ring_index;
    entry_o.opcode = s1_q.op.cmd.opcode;
    case (s1_q.op.cmd.opcode)
      OP_PUT, OP_PUT_INLINE, OP_PUT_SIGNAL: entry_o.reply = ReplyAck;
      OP_GET: entry_o.reply = ReplyGet;
      OP_ATOMIC: entry_o.reply = ReplyAtomic;
      default: entry_o.reply = ReplyNone;
    endcase
    entry_o.fetch = s1_q.op.cmd.atomic_op.fetch;
    entry_o.held = held_o;
    entry_o.dest = s1_q.op.cmd.dest;
    entry_o.dest_slot = s1_q.dest_slot;
    entry_o.tracked = s1_q.tracked;
    entry_o.count_select = s1_q.count_select;
    entry_o.counter = s1_q.op.cmd.counter;
    entry_o.event_on_success = s1_q.op.cmd.flags.event_on_success;
    entry_o.event_queue = s1_q.op.cmd.event_queue;
    entry_o.length = s1_q.op.cmd.length;
    entry_o.local_addr = s1_q.op.cmd.local_addr;
    entry_o.remote_addr = s1_q.op.cmd.remote_addr;
  end

  // Count the bytes that the fabric owes
  always_comb begin
    if (s1_q.op.cmd.opcode == OP_ATOMIC) begin
      remaining_o = s1_q.op.cmd.atomic_op.wide ? LengthW'(AtomicBytesWide)
                                               : LengthW'(AtomicBytesNarrow);
    end else if (held_o) begin
      remaining_o = earlier;
    end else begin
      remaining_o = s1_q.op.cmd.length;
    end
  end

  assign commit_tag_o = s1_q.tag.tag;
  assign held_fields_o.rkey = s1_q.op.cmd.rkey;
  assign held_fields_o.signal_add = s1_q.op.cmd.flags.signal_add;
  assign held_fields_o.signal_value = s1_q.op.cmd.payload[PaySignalValueLsb+:64];
  assign held_fields_o.signal_addr = s1_q.op.cmd.payload[PaySignalAddrLsb+:64];

  // Work for the initiator, handed back or issued
  assign work_in_valid = commit_o || handback_valid_i;
  assign handback_ready_o = work_in_ready;

  always_comb begin
    if (handback_valid_i) begin
      work_in = handback_i;
    end else begin
      work_in.cmd   = s1_q.op.cmd;
      work_in.tag   = s1_q.tag;
      work_in.queue = s1_q.op.queue;
    end
  end

  trm_skid #(
      .Width($bits(trm_work_t))
  ) u_work (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (work_in_valid),
      .in_ready_o (work_in_ready),
      .in_data_i  (work_in),
      .out_valid_o(work_out_valid),
      .out_ready_i(work_ready_i && clk_en_i),
      .out_data_o (work_o)
  );

  assign work_valid_o = work_out_valid && clk_en_i;

  // Failed destination completes without an entry
  always_comb begin
    failed_in.cpl.event_type = EV_COMPLETION;
    failed_in.cpl.opcode = s1_q.op.cmd.opcode;
    failed_in.cpl.status = lookup_failed_i ? ST_DEST_FAILED : s1_q.op.status;
    failed_in.cpl.queue = s1_q.op.queue;
    failed_in.cpl.ring_index = s1_q.op.ring_index;
    failed_in.cpl.dest_slot = s1_q.dest_slot;
    failed_in.cpl.tracked = s1_q.tracked;
    failed_in.cpl.count_select = s1_q.count_select;
    failed_in.cpl.event_on_success = s1_q.op.cmd.flags.event_on_success;
    failed_in.cpl.counter = s1_q.op.cmd.counter;
    failed_in.cpl.event_queue = s1_q.op.cmd.event_queue;
    failed_in.cpl.dest = s1_q.op.cmd.dest;
    failed_in.cpl.length = s1_q.op.cmd.length;
    failed_in.cpl.local_addr = s1_q.op.cmd.local_addr;
    failed_in.cpl.remote_addr = s1_q.op.cmd.remote_addr;
    failed_in.tag = s1_q.tag;
  end

  trm_fifo #(
      .Width($bits(trm_trk_failed_t)),
      .Depth(FailedDepth)
  ) u_failed (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (s1_fail),
      .in_ready_o (failed_in_ready),
      .in_data_i  (failed_in),
      .out_valid_o(failed_valid_o),
      .out_ready_i(failed_ready_i),
      .out_data_o (failed_o),
      .count_o    (failed_count)
  );

  // Tell the initiator of a put that ends without work, since it may have
  // read the put's first packet ahead
  assign drop_in_valid = s1_fail && (s1_q.op.cmd.opcode inside {OP_PUT, OP_PUT_SIGNAL});

  trm_fifo #(
      .Width($bits(trm_tag_t)),
      .Depth(DropDepth)
  ) u_drop (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (drop_in_valid),
      .in_ready_o (drop_in_ready),
      .in_data_i  (s1_q.tag),
      .out_valid_o(drop_out_valid),
      .out_ready_i(drop_ready_i && clk_en_i),
      .out_data_o (drop_o),
      .count_o    (drop_count)
  );

  assign drop_valid_o = drop_out_valid && clk_en_i;

  assign busy_o = s1_valid_q;
  assign pending_o = s1_valid_q || work_out_valid || failed_valid_o || drop_out_valid;

  // Checks
  `TRM_ASSERT_STABLE_VALID(WorkHeld_A, work_valid_o, work_ready_i, work_o)
  `TRM_ASSERT(NoIssueWhileBlocked_A, block_i |-> !issue_accept)
  `TRM_ASSERT(FailedFifoNeverFull_A, s1_fail |-> failed_in_ready)
  `TRM_ASSERT(FailedFifoBounded_A, 32'(failed_count) <= FailedDepth)
  `TRM_ASSERT(DropFifoBounded_A, 32'(drop_count) <= DropDepth)
  `TRM_ASSERT_STABLE_VALID(DropHeld_A, drop_valid_o, drop_ready_i, drop_o)
  `TRM_ASSERT(HandbackTaken_A, (handback_valid_i && work_in_ready) |-> !commit_o)
  `TRM_ASSERT_KNOWN(IssueValidKnown_A, issue_valid_i)
  `TRM_ASSERT_KNOWN(WorkReadyKnown_A, work_ready_i)

endmodule
