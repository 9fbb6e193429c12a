// Event unit cover points

`include "trm_assert.svh"

module tb_trm_event_cover (
    input logic clk_i,
    input logic rst_ni,

    input logic        event_write,
    input logic        event_drop,
    input logic        hit,
    input logic [15:0] threshold,
    input logic [15:0] holdoff
);

  // Ring writes, overflow and interrupt moderation
  `TRM_COVER(EventWritten_C, event_write)
  `TRM_COVER(RingOverflow_C, event_drop)
  `TRM_COVER(ModerationCount_C, hit && (threshold > 16'd1))
  `TRM_COVER(ModerationHoldoff_C, hit && (holdoff != '0))

endmodule

bind trm_event tb_trm_event_cover u_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .event_write(event_write),
    .event_drop (event_drop),
    .hit        (r1_valid_q && r1_ok_q && irq_enable_q[r1_queue_q] && enable_q[r1_queue_q]),
    .threshold  (r1_moderation.threshold),
    .holdoff    (r1_moderation.holdoff)
);
