// Atomic unit coherence interlock

`include "trm_assert.svh"

module trm_atomic_lock
  import trm_pkg::*;
  import trm_atomic_pkg::*;
#(
    parameter int unsigned NumLines = CacheLines
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clk_en_i,

    // Requests, grants and releases of every writer
    input  logic          [NumWriters-1:0] req_valid_i,
    output logic          [NumWriters-1:0] req_ready_o,
    input  trm_lock_req_t                  req_i       [NumWriters],
    output logic          [NumWriters-1:0] gnt_valid_o,
    input  logic          [NumWriters-1:0] gnt_ready_i,
    output logic          [   LockIdW-1:0] gnt_id_o    [NumWriters],
    output logic          [NumWriters-1:0] gnt_ticket_o,
    input  logic          [NumWriters-1:0] rel_valid_i,
    output logic          [NumWriters-1:0] rel_ready_o,
    input  logic          [   LockIdW-1:0] rel_id_i    [NumWriters],

    // Cache lines: a line with a fill, operation or write-through outstanding is busy
    input  logic [   NumLines-1:0] line_valid_i,
    input  logic [AddrW-1:LineLsb] line_addr_i [NumLines],
    input  logic [   NumLines-1:0] line_busy_i,
    output logic [   NumLines-1:0] line_inval_o,

    // Fills not yet issued, whose buckets are closed, and the oldest of them,
    // which waits for its bucket to empty
    input  logic [    NumLines-1:0] fill_wait_i,
    input  logic [     BucketW-1:0] fill_wait_bucket_i[NumLines],
    input  logic [AddrW-1:BlockLsb] fill_block_i,
    output logic                    fill_clear_o,

    // Blocks locked or waiting for a lock, which operations and fills must not enter
    output logic [    NumLocks-1:0] lock_active_o,
    output logic [    NumLocks-1:0] lock_granted_o,
    output logic [AddrW-1:BlockLsb] lock_block_o  [NumLocks],

    output logic busy_o
);

  logic [NumLines-1:0] inval_by[NumWriters];
  logic [NumWriters-1:0] writer_busy;
  logic [BucketW-1:0] head_bucket[NumWriters];
  logic [NumWriters-1:0] head_closed;
  logic [NumWriters-1:0] head_room;
  logic [NumWriters-1:0] ticket_take;
  logic [NumWriters-1:0] ticket_return;
  logic [BucketW-1:0] ticket_return_bucket[NumWriters];
  logic [GrantsPerWriter-1:0] ticket_held[NumWriters];
  logic [TicketCountW-1:0] bucket_count[TicketBuckets];
  logic tickets_busy;

  for (genvar w = 0; w < NumWriters; w++) begin : g_writer
    logic [LocksPerWriter-1:0] active;
    logic [LocksPerWriter-1:0] granted;
    logic [AddrW-1:BlockLsb] block[LocksPerWriter];

    trm_atomic_lock_writer #(
        .NumLines(NumLines)
    ) u_writer (
        .clk_i                 (clk_i),
        .rst_ni                (rst_ni),
        .clk_en_i              (clk_en_i),
        .req_valid_i           (req_valid_i[w]),
        .req_ready_o           (req_ready_o[w]),
        .req_i                 (req_i[w]),
        .gnt_valid_o           (gnt_valid_o[w]),
        .gnt_ready_i           (gnt_ready_i[w]),
        .gnt_id_o              (gnt_id_o[w]),
        .gnt_ticket_o          (gnt_ticket_o[w]),
        .rel_valid_i           (rel_valid_i[w]),
        .rel_ready_o           (rel_ready_o[w]),
        .rel_id_i              (rel_id_i[w]),
        .line_valid_i          (line_valid_i),
        .line_addr_i           (line_addr_i),
        .line_busy_i           (line_busy_i),
        .line_inval_o          (inval_by[w]),
        .head_bucket_o         (head_bucket[w]),
        .head_closed_i         (head_closed[w]),
        .head_room_i           (head_room[w]),
        .ticket_take_o         (ticket_take[w]),
        .ticket_return_o       (ticket_return[w]),
        .ticket_return_bucket_o(ticket_return_bucket[w]),
        .lock_active_o         (active),
        .lock_granted_o        (granted),
        .lock_block_o          (block),
        .ticket_held_o         (ticket_held[w]),
        .busy_o                (writer_busy[w])
    );

    for (genvar i = 0; i < LocksPerWriter; i++) begin : g_export
      assign lock_active_o[w*LocksPerWriter+i]  = active[i];
      assign lock_granted_o[w*LocksPerWriter+i] = granted[i];
      assign lock_block_o[w*LocksPerWriter+i]   = block[i];
    end
  end

  trm_atomic_tickets #(
      .NumWaits(NumLines)
  ) u_tickets (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .head_bucket_i  (head_bucket),
      .head_closed_o  (head_closed),
      .head_room_o    (head_room),
      .take_i         (ticket_take),
      .return_i       (ticket_return),
      .return_bucket_i(ticket_return_bucket),
      .wait_valid_i   (fill_wait_i),
      .wait_bucket_i  (fill_wait_bucket_i),
      .fill_bucket_i  (block_bucket(fill_block_i)),
      .fill_clear_o   (fill_clear_o),
      .count_o        (bucket_count),
      .busy_o         (tickets_busy)
  );

  always_comb begin
    line_inval_o = '0;
    for (int unsigned w = 0; w < NumWriters; w++) begin
      line_inval_o = line_inval_o | inval_by[w];
    end
  end

  assign busy_o = (writer_busy != '0) || tickets_busy;

  // Checks

`ifndef SYNTHESIS
  // Tickets counted equal tickets held, counting returns on their way
  int unsigned tickets_counted;
  int unsigned tickets_held;

  always_comb begin
    tickets_counted = 0;
    tickets_held = 0;
    for (int unsigned b = 0; b < TicketBuckets; b++) begin
      tickets_counted += 32'(bucket_count[b]);
    end
    for (int unsigned w = 0; w < NumWriters; w++) begin
      tickets_held += 32'($countones(ticket_held[w])) + 32'(ticket_return[w]);
    end
  end

  `TRM_PROVE(TicketsCountedOnce_A, tickets_counted == tickets_held)
`endif

  `TRM_ASSERT_KNOWN(FillWaitKnown_A, fill_wait_i)

endmodule
