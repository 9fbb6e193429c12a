// Event interrupt moderation

`include "trm_assert.svh"

module trm_event_irq
  import trm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clk_en_i,

    // An event of one queue has landed
    input logic                   hit_valid_i,
    input logic [EventQueueW-1:0] hit_queue_i,
    input logic [           15:0] threshold_i,
    input logic [           15:0] holdoff_i,

    // Drop the pending count and timer of one queue
    input logic                   clear_valid_i,
    input logic [EventQueueW-1:0] clear_queue_i,

    output logic                      busy_o,
    output logic [NumEventQueues-1:0] irq_o
);

  localparam int unsigned PrescaleW = 8;
  localparam int unsigned CountW = 16;

  logic [PrescaleW-1:0] prescale_q;
  logic tick;
  logic [NumEventQueues-1:0] running;
  logic [NumEventQueues-1:0] pulse;
  logic [NumEventQueues-1:0] irq_q;

  // Tick every 256 cycles while a timer runs
  assign tick = (prescale_q == '1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prescale_q <= '0;
    end else if (running != '0) begin
      prescale_q <= prescale_q + 1'b1;
    end else if (prescale_q != '0) begin
      prescale_q <= '0;
    end
  end

  for (genvar v = 0; v < NumEventQueues; v++) begin : g_queue
    logic [CountW-1:0] count_q;
    logic [CountW-1:0] count_next;
    logic [CountW-1:0] timer_q;
    logic running_q;
    logic hit;
    logic clear;
    logic reach;
    logic expire;
    logic start;

    assign hit = hit_valid_i && (hit_queue_i == EventQueueW'(v));
    assign clear = clear_valid_i && (clear_queue_i == EventQueueW'(v));
    assign count_next = count_q + 1'b1;

    // Fire on the threshold or on an expired holdoff
    assign reach = hit && (count_next >= threshold_i);
    assign expire = running_q && tick && (timer_q == '0);
    assign pulse[v] = !clear && (reach || expire);
    assign start = hit && !reach && !expire && !running_q && (holdoff_i != '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q   <= '0;
        running_q <= 1'b0;
      end else if (clear || pulse[v]) begin
        count_q   <= '0;
        running_q <= 1'b0;
      end else begin
        if (hit) begin
          count_q <= count_next;
        end
        if (start) begin
          running_q <= 1'b1;
        end
      end
    end

    // The timer runs one tick past the holdoff, so at least the holdoff has
    // passed when it fires whatever the prescaler phase at the start.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        timer_q <= '0;
      end else if (start) begin
        timer_q <= holdoff_i;
      end else if (running_q && tick && (timer_q != '0)) begin
        timer_q <= timer_q - 1'b1;
      end
    end

    assign running[v] = running_q;

    `TRM_ASSERT(CountBelowThreshold_A, running_q |-> (count_q != '0))
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= '0;
    end else begin
      irq_q <= pulse;
    end
  end

  assign irq_o  = irq_q & {NumEventQueues{clk_en_i}};
  assign busy_o = (running != '0) || (irq_q != '0);

  // Checks
  `TRM_ASSERT(TickOnlyWhenRunning_A, tick |-> ($past(running) != '0))

endmodule
