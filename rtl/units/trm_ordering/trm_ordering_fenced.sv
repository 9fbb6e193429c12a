// Ordering unit fenced bits

`include "trm_assert.svh"

module trm_ordering_fenced
  import trm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // decision stage: its queue and entry, and what it did
    input  logic [     QueueW-1:0] queue_i,
    input  logic [  DestSlotW-1:0] entry_i,
    input  logic [DestEntries-1:0] busy_i,
    input  logic [DestEntries-1:0] free_pick_i,
    input  logic                   park_entry_i,
    input  logic                   fence_i,
    input  logic                   count_new_i,
    input  logic                   any_free_i,
    output logic [DestEntries-1:0] fenced_o,
    output logic                   overflow_o,

    // release whose fence cleared, and whether another operation waits on it
    input logic                 release_i,
    input logic [   QueueW-1:0] release_queue_i,
    input logic [DestSlotW-1:0] release_entry_i,
    input logic                 release_waited_i,

    output logic idle_o
);

  logic [NumQueues-1:0][DestEntries-1:0] fenced_q;
  logic [NumQueues-1:0] overflow_q;
  logic unfence_q;
  logic clear_q;
  logic [QueueW-1:0] clear_queue_q;
  logic [DestSlotW-1:0] clear_entry_q;

  // Clear the fenced bit of a released entry two cycles later, to keep the
  // completion that released it and the slot contents off the fenced bits. A
  // decision in between sees the entry still fenced and at worst parks or
  // blocks behind the released one, and the bit stays while such an operation
  // waits. A fence of the queue in the release cycle or the next cancels the
  // clear, because it has set the bit again for the released operation. A
  // fence in the cycle of the clear sets the bit after it.
  logic fence_prev_q;
  logic [QueueW-1:0] fence_prev_queue_q;
  logic fence_since;

  assign fence_since = (fence_prev_q && (fence_prev_queue_q == release_queue_i))
                       || (fence_i && (queue_i == release_queue_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unfence_q <= 1'b0;
      clear_q <= 1'b0;
      fence_prev_q <= 1'b0;
      fence_prev_queue_q <= '0;
    end else begin
      unfence_q <= release_i;
      clear_q <= unfence_q && !release_waited_i && !fence_since
                 && !(park_entry_i && (queue_i == release_queue_i)
                      && (entry_i == release_entry_i));
      fence_prev_q <= fence_i;
      if (fence_i) begin
        fence_prev_queue_q <= queue_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (unfence_q) begin
      clear_queue_q <= release_queue_i;
      clear_entry_q <= release_entry_i;
    end
  end

  // Apply the decision stage's changes to its queue's bits one cycle late, to
  // keep the table read off the 4,096 fenced bits. A decision makes at most
  // one change: a park sets its entry, a fence sets every busy entry, and an
  // operation on a new destination clears the entry it takes. The next
  // decision sees the change forwarded.
  logic late_q;
  logic [QueueW-1:0] late_queue_q;
  logic [DestEntries-1:0] late_set_q;
  logic [DestEntries-1:0] late_clear_q;
  logic late;
  logic [DestEntries-1:0] late_set;
  logic [DestEntries-1:0] late_clear;

  assign late = park_entry_i || fence_i || (count_new_i && any_free_i);
  always_comb begin
    late_set = '0;
    if (park_entry_i) begin
      late_set[entry_i] = 1'b1;
    end
    if (fence_i) begin
      late_set = busy_i;
    end
  end
  assign late_clear = (count_new_i && any_free_i) ? free_pick_i : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_q <= 1'b0;
    end else begin
      late_q <= late;
    end
  end

  always_ff @(posedge clk_i) begin
    if (late) begin
      late_queue_q <= queue_i;
      late_set_q   <= late_set;
      late_clear_q <= late_clear;
    end
  end

  // Fenced bits and overflow marks. The late change goes before the clear of
  // a released entry, as it was decided a cycle earlier.
  logic [NumQueues-1:0][DestEntries-1:0] fenced_d;
  logic [NumQueues-1:0] overflow_d;

  always_comb begin
    fenced_d   = fenced_q;
    overflow_d = overflow_q;
    if (late_q) begin
      fenced_d[late_queue_q] = (fenced_d[late_queue_q] | late_set_q) & ~late_clear_q;
    end
    if (clear_q) begin
      fenced_d[clear_queue_q][clear_entry_q] = 1'b0;
    end
    if (fence_i) begin
      overflow_d[queue_i] = 1'b0;
    end
    if (count_new_i && !any_free_i) begin
      overflow_d[queue_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fenced_q   <= '0;
      overflow_q <= '0;
    end else begin
      fenced_q   <= fenced_d;
      overflow_q <= overflow_d;
    end
  end

  logic late_here;

  assign late_here = late_q && (late_queue_q == queue_i);
  assign fenced_o = (fenced_q[queue_i] | (late_here ? late_set_q : '0))
                    & ~(late_here ? late_clear_q : '0);
  assign overflow_o = overflow_q[queue_i];
  assign idle_o = !unfence_q && !clear_q && !late_q;

  `TRM_COVER(FenceCancelsClear_C, unfence_q && fence_since)

endmodule
