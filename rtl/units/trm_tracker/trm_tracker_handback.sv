// Tracker handback of held last segments

`include "trm_assert.svh"

module trm_tracker_handback
  import trm_pkg::*;
  import trm_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // tags whose earlier segments are all acknowledged
    input logic     ready_valid_i,
    input trm_tag_t ready_tag_i,

    // one tag at a time to the entry read
    output logic     pop_valid_o,
    input  logic     pop_ready_i,
    output trm_tag_t pop_tag_o,

    // the entry as read, and whether its segment may still leave
    input logic              result_valid_i,
    input logic              result_send_i,
    input trm_trk_handback_t result_i,

    // work for the initiator
    output logic      work_valid_o,
    input  logic      work_ready_i,
    output trm_work_t work_o,

    output logic busy_o
);

  localparam int unsigned ReadyCountW = $clog2(NumTags + 1);

  logic ready_push_ready;
  logic ready_valid;
  trm_tag_t ready_head;
  logic [ReadyCountW-1:0] ready_count;
  logic pop;
  logic inflight_q;
  logic work_valid_q;
  logic work_take;
  trm_trk_handback_t entry_q;
  logic entry_valid_q;
  logic earlier_valid_q;
  logic [PageW-1:0] end_lane;
  logic [PageW:0] last_bytes;
  logic [LengthW-1:0] earlier_q;
  logic [PageW:0] last_bytes_q;
  logic [AddrW-1:0] last_remote_q;
  logic [AddrW-1:0] last_local_q;

  // Every tag waits here at most once, so the queue never fills
  trm_fifo_ram #(
      .Width   ($bits(trm_tag_t)),
      .Depth   (NumTags),
      .FlopBits(TagQueueFlopBits)
  ) u_ready (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ready_valid_i),
      .in_ready_o (ready_push_ready),
      .in_data_i  (ready_tag_i),
      .out_valid_o(ready_valid),
      .out_ready_i(pop),
      .out_data_o (ready_head),
      .count_o    (ready_count)
  );

  // Read one entry at a time
  assign pop_valid_o = ready_valid && !inflight_q;
  assign pop_tag_o = ready_head;
  assign pop = pop_valid_o && pop_ready_i;

  assign work_take = work_valid_o && work_ready_i;

  // Hold the entry, then the bytes before the last segment, then its place,
  // each in a register of its own because the adds do not fit behind the
  // entry read or the work merge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= 1'b0;
      entry_valid_q <= 1'b0;
      earlier_valid_q <= 1'b0;
      work_valid_q <= 1'b0;
    end else begin
      if (pop) begin
        inflight_q <= 1'b1;
      end else if ((result_valid_i && !result_send_i) || work_take) begin
        inflight_q <= 1'b0;
      end
      entry_valid_q   <= result_valid_i && result_send_i;
      earlier_valid_q <= entry_valid_q;
      if (earlier_valid_q) begin
        work_valid_q <= 1'b1;
      end else if (work_take) begin
        work_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (result_valid_i && result_send_i) begin
      entry_q <= result_i;
    end
  end

  // Add the 32-bit offset in bytes whose incoming carry selects between two
  // precomputed sums, because synthesis builds ripple chains and even 16-bit
  // blocks missed the clock
  localparam int unsigned AddBlockW = 8;
  localparam int unsigned AddBlocks = AddrW / AddBlockW;

  function automatic logic [AddrW-1:0] add_offset(logic [AddrW-1:0] addr, logic [31:0] offset);
    logic [AddrW-1:0] sum;
    logic [AddrW-1:0] wide_offset;
    logic [AddBlockW:0] plain;
    logic [AddBlockW:0] carried;
    logic carry;
    wide_offset = AddrW'(offset);
    carry = 1'b0;
    for (int unsigned i = 0; i < AddBlocks; i++) begin
      plain = {1'b0, addr[i*AddBlockW+:AddBlockW]} + {1'b0, wide_offset[i*AddBlockW+:AddBlockW]};
      carried = {1'b0, addr[i*AddBlockW+:AddBlockW]} + {1'b0, wide_offset[i*AddBlockW+:AddBlockW]}
                + 1'b1;
      sum[i*AddBlockW+:AddBlockW] = carry ? carried[AddBlockW-1:0] : plain[AddBlockW-1:0];
      carry = carry ? carried[AddBlockW] : plain[AddBlockW];
    end
    return sum;
  endfunction

  // Find the last segment from the low bits alone, because it is at most a
  // page and ends where the operation ends
  assign end_lane   = entry_q.remote_addr[PageW-1:0] + entry_q.length[PageW-1:0] - 1'b1;
  assign last_bytes = {1'b0, end_lane} + 1'b1;

  always_ff @(posedge clk_i) begin
    if (entry_valid_q) begin
      earlier_q <= entry_q.length - LengthW'(last_bytes);
    end
  end

  always_ff @(posedge clk_i) begin
    if (earlier_valid_q) begin
      last_bytes_q  <= last_bytes;
      last_remote_q <= add_offset(entry_q.remote_addr, earlier_q);
      last_local_q  <= add_offset(entry_q.local_addr, earlier_q);
    end
  end

  // Rebuild the last segment as a put with signal of one segment
  always_comb begin
    work_o = '0;
    work_o.tag = entry_q.tag;
    work_o.queue = entry_q.queue;
    work_o.cmd.opcode = OP_PUT_SIGNAL;
    work_o.cmd.flags.reserved[WorkHandbackFlag] = 1'b1;
    work_o.cmd.flags.signal_add = entry_q.held.signal_add;
    work_o.cmd.flags.event_on_success = entry_q.event_on_success;
    work_o.cmd.dest = entry_q.dest;
    work_o.cmd.length = 32'(last_bytes_q);
    work_o.cmd.local_addr = last_local_q;
    work_o.cmd.remote_addr = last_remote_q;
    work_o.cmd.rkey = entry_q.held.rkey;
    work_o.cmd.counter = entry_q.counter;
    work_o.cmd.event_queue = entry_q.event_queue;
    work_o.cmd.payload[PaySignalAddrLsb+:64] = entry_q.held.signal_addr;
    work_o.cmd.payload[PaySignalValueLsb+:64] = entry_q.held.signal_value;
  end

  assign work_valid_o = work_valid_q;
  assign busy_o = ready_valid || inflight_q;

  // Checks
  `TRM_ASSERT(ReadyNeverFull_A, ready_valid_i |-> ready_push_ready)
  `TRM_ASSERT(ReadyBounded_A, 32'(ready_count) <= NumTags)
  `TRM_ASSERT(
      ResultOfPop_A,
      result_valid_i |-> (inflight_q && !entry_valid_q && !earlier_valid_q && !work_valid_q))
  `TRM_ASSERT(WorkOfPop_A, work_valid_q |-> inflight_q)
  `TRM_ASSERT(
      LastSegmentInPage_A,
      work_valid_q |-> ((work_o.cmd.length != '0) && (work_o.cmd.length <= MaxSegBytes) && (work_o.cmd.remote_addr[PageW-1:0] == '0)))
  `TRM_ASSERT_STABLE_VALID(WorkHeld_A, work_valid_o, work_ready_i, work_o)
  `TRM_ASSERT_KNOWN(ReadyValidKnown_A, ready_valid_i)
  `TRM_ASSERT_KNOWN(ResultValidKnown_A, result_valid_i)

endmodule
