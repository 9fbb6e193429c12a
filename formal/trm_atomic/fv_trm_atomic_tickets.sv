// Write ticket count proof harness

`include "trm_assert.svh"

module fv_trm_atomic_tickets
  import trm_pkg::*;
  import trm_atomic_pkg::*;
#(
    parameter int unsigned Buckets = 4,
    parameter int unsigned CountW = 3,
    parameter int unsigned NumWaits = 2,
    localparam int unsigned BucketIdxW = $clog2(Buckets)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [BucketIdxW-1:0] head_bucket_i  [NumWriters],
    input logic [NumWriters-1:0] take_i,
    input logic [NumWriters-1:0] return_i,
    input logic [BucketIdxW-1:0] return_bucket_i[NumWriters],
    input logic [  NumWaits-1:0] wait_valid_i,
    input logic [BucketIdxW-1:0] wait_bucket_i  [NumWaits],
    input logic [BucketIdxW-1:0] fill_bucket_i
);

  localparam int unsigned HeldW = CountW + 1;

  logic [NumWriters-1:0] head_closed;
  logic [NumWriters-1:0] head_room;
  logic                  fill_clear;
  logic [    CountW-1:0] count     [Buckets];
  logic                  busy;

  // Hold reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb begin
    if (init_q) begin
      InitReset_M : assume (!rst_ni);
    end else begin
      NoLaterReset_M : assume (rst_ni);
    end
  end

  trm_atomic_tickets #(
      .Buckets (Buckets),
      .CountW  (CountW),
      .NumWaits(NumWaits)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .head_bucket_i  (head_bucket_i),
      .head_closed_o  (head_closed),
      .head_room_o    (head_room),
      .take_i         (take_i),
      .return_i       (return_i),
      .return_bucket_i(return_bucket_i),
      .wait_valid_i   (wait_valid_i),
      .wait_bucket_i  (wait_bucket_i),
      .fill_bucket_i  (fill_bucket_i),
      .fill_clear_o   (fill_clear),
      .count_o        (count),
      .busy_o         (busy)
  );

  // Tickets each writer holds per bucket
  logic [HeldW-1:0] held_q[NumWriters][Buckets];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned w = 0; w < NumWriters; w++) begin
        for (int unsigned b = 0; b < Buckets; b++) begin
          held_q[w][b] <= '0;
        end
      end
    end else begin
      for (int unsigned w = 0; w < NumWriters; w++) begin
        for (int unsigned b = 0; b < Buckets; b++) begin
          held_q[w][b] <= held_q[w][b]
                          + HeldW'(take_i[w] && head_bucket_i[w] == BucketIdxW'(b))
                          - HeldW'(return_i[w] && return_bucket_i[w] == BucketIdxW'(b));
        end
      end
    end
  end

  // Writers take a ticket only from an open bucket with room, and return
  // only tickets they hold
  for (genvar w = 0; w < NumWriters; w++) begin : g_writer_input
    always_comb begin
      if (!init_q) begin
        TakeOpen_M : assume (!take_i[w] || (head_room[w] && !head_closed[w]));
        ReturnHeld_M : assume (!return_i[w] || held_q[w][return_bucket_i[w]] != '0);
      end
    end
  end

  // Counts equal the tickets held, a fill is clear only on an empty bucket,
  // and the bucket of every waiting fill is closed to every writer
  logic [HeldW:0] total[Buckets];

  always_comb begin
    for (int unsigned b = 0; b < Buckets; b++) begin
      total[b] = '0;
      for (int unsigned w = 0; w < NumWriters; w++) begin
        total[b] = total[b] + (HeldW + 1)'(held_q[w][b]);
      end
    end
  end

  for (genvar b = 0; b < Buckets; b++) begin : g_bucket
    `TRM_PROVE(CountIsHeld_A, (HeldW + 1)'(count[b]) == total[b])
  end
  `TRM_PROVE(FillClearOnlyEmpty_A, fill_clear == (total[fill_bucket_i] == '0))
  for (genvar w = 0; w < NumWriters; w++) begin : g_writer
    for (genvar i = 0; i < NumWaits; i++) begin : g_wait
      `TRM_PROVE(ClosedWhileWaiting_A,
                 !(wait_valid_i[i] && wait_bucket_i[i] == head_bucket_i[w]) || head_closed[w])
    end
  end
  `TRM_PROVE_COVER(BucketFull_C, !head_room[0])
  `TRM_PROVE_COVER(BucketClosed_C, head_closed[1] && head_room[1])

endmodule
