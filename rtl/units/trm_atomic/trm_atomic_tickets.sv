// Write ticket counts

`include "trm_assert.svh"

module trm_atomic_tickets
  import trm_pkg::*;
  import trm_atomic_pkg::*;
#(
    parameter int unsigned Buckets = TicketBuckets,
    parameter int unsigned CountW = TicketCountW,
    parameter int unsigned NumWaits = CacheLines,
    localparam int unsigned BucketIdxW = $clog2(Buckets)
) (
    input logic clk_i,
    input logic rst_ni,

    // Bucket of each writer's oldest request, and the tickets taken and returned
    input  logic [BucketIdxW-1:0] head_bucket_i  [NumWriters],
    output logic [NumWriters-1:0] head_closed_o,
    output logic [NumWriters-1:0] head_room_o,
    input  logic [NumWriters-1:0] take_i,
    input  logic [NumWriters-1:0] return_i,
    input  logic [BucketIdxW-1:0] return_bucket_i[NumWriters],

    // Fills allocated and not yet issued, which close their buckets, and the
    // oldest of them, which issues once its bucket is empty
    input  logic [  NumWaits-1:0] wait_valid_i,
    input  logic [BucketIdxW-1:0] wait_bucket_i[NumWaits],
    input  logic [BucketIdxW-1:0] fill_bucket_i,
    output logic                  fill_clear_o,

    output logic [CountW-1:0] count_o[Buckets],
    output logic              busy_o
);

  localparam int unsigned DeltaW = $clog2(NumWriters + 1) + 1;

  // Writers are held once two cycles of tickets from every writer could
  // overflow a count
  localparam logic [CountW-1:0] RoomLimit = CountW'((2 ** CountW) - 2 * NumWriters);

  logic [ CountW-1:0] count_q     [Buckets];
  logic [Buckets-1:0] nonzero;
  logic [Buckets-1:0] near_full;
  logic               near_full_q;

  // Count every bucket, several writers at once
  for (genvar b = 0; b < Buckets; b++) begin : g_bucket
    logic signed [DeltaW-1:0] delta;

    always_comb begin
      delta = '0;
      for (int unsigned w = 0; w < NumWriters; w++) begin
        if (take_i[w] && head_bucket_i[w] == BucketIdxW'(b)) begin
          delta = delta + 1'b1;
        end
        if (return_i[w] && return_bucket_i[w] == BucketIdxW'(b)) begin
          delta = delta - 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[b] <= '0;
      end else if (delta != '0) begin
        count_q[b] <= count_q[b] + CountW'(delta);
      end
    end

    assign nonzero[b]   = (count_q[b] != '0);
    assign near_full[b] = (count_q[b] >= RoomLimit);
  end

  // Hold every writer while any bucket is near full. The flag is registered,
  // which keeps the select of the head's count off the path from the take to
  // the counts, and it looks at all buckets because the head may change.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      near_full_q <= 1'b0;
    end else begin
      near_full_q <= (near_full != '0);
    end
  end

  // Every fill that waits closes its bucket from its allocation until it
  // issues, so the buckets of all waiting fills drain at once
  assign fill_clear_o = !nonzero[fill_bucket_i];

  for (genvar w = 0; w < NumWriters; w++) begin : g_head
    logic [NumWaits-1:0] closing;

    for (genvar i = 0; i < NumWaits; i++) begin : g_wait
      assign closing[i] = wait_valid_i[i] && (wait_bucket_i[i] == head_bucket_i[w]);
    end

    assign head_closed_o[w] = (closing != '0);
    assign head_room_o[w]   = !near_full_q;
  end

  assign count_o = count_q;
  assign busy_o  = (nonzero != '0);

  // Checks
  for (genvar b = 0; b < Buckets; b++) begin : g_check
    `TRM_PROVE(NoUnderflow_A,
               (g_bucket[b].delta >= 0) || (32'(count_q[b]) >= 32'(-g_bucket[b].delta)))
    `TRM_PROVE(NoOverflow_A,
               (g_bucket[b].delta <= 0) || (32'(count_q[b]) + 32'(g_bucket[b].delta) < 2 ** CountW))
  end
  for (genvar w = 0; w < NumWriters; w++) begin : g_take_check
    `TRM_PROVE(TakeOnlyOpen_A, !take_i[w] || (head_room_o[w] && !head_closed_o[w]))
  end
  for (genvar w = 0; w < NumWriters; w++) begin : g_room_check
    `TRM_PROVE(TakeHasRoom_A,
               !take_i[w] || (32'(count_q[head_bucket_i[w]]) + NumWriters < 2 ** CountW))
  end
  `TRM_ASSERT_KNOWN(TakeKnown_A, take_i)
  `TRM_ASSERT_KNOWN(ReturnKnown_A, return_i)

endmodule
