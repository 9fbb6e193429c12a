// Front end routing to the output streams

`include "trm_assert.svh"

module trm_frontend_route
  import trm_pkg::*;
  import trm_frontend_pkg::*;
#(
    parameter int unsigned OutFifoDepth = 4,
    localparam int unsigned OutCountW = $clog2(OutFifoDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clk_en_i,

    // stage C: a command read from the buffer, or a queue event
    input logic                           valid_i,
    input logic                           event_i,
    input logic          [    QueueW-1:0] queue_i,
    input logic          [    EpochW-1:0] epoch_i,
    input logic                           cancel_i,
    input trm_fe_entry_t                  entry_i,
    input logic                           event_error_i,
    input logic          [           7:0] event_queue_i,
    input logic          [RingIndexW-1:0] event_index_i,

    output logic    op_valid_o,
    input  logic    op_ready_i,
    output trm_op_t op_o,

    input  logic         release_valid_i,
    output logic         release_ready_o,
    input  trm_release_t release_i,
    output logic         rel_valid_o,
    input  logic         rel_ready_i,
    output trm_op_t      rel_o,

    output logic [OutCountW-1:0] op_count_o,
    output logic [OutCountW-1:0] rel_count_o
);

  logic op_push;
  trm_op_t op_in;
  logic op_out_valid;
  logic op_in_ready;
  logic rel_push;
  logic rel_in_ready;
  logic rel_out_valid;
  trm_op_t rel_in;

  // ---------------------------------------------------------------------------
  // Stage C: route to the output streams
  // ---------------------------------------------------------------------------

  // Counter commands and posts go to the ordering unit like every ring
  // command, which passes them on to the counter unit
  always_comb begin
    op_push = 1'b0;
    op_in = '0;
    op_in.queue = queue_i;
    op_in.event_type = EV_COMPLETION;
    op_in.status = ST_OK;
    op_in.epoch = epoch_i;
    if (valid_i) begin
      unique case (event_i)
        1'b0: begin
          op_push = 1'b1;
          op_in.cmd = entry_i.cmd;
          op_in.ring_index = entry_i.ring_index;
          if (cancel_i) begin
            op_in.status = ST_CANCELLED;
          end else if (entry_i.malformed) begin
            op_in.status = ST_MALFORMED;
          end
        end
        default: begin
          op_push = 1'b1;
          op_in.cmd.event_queue = event_queue_i;
          op_in.ring_index = event_index_i;
          op_in.status = event_error_i ? ST_FETCH : ST_OK;
          op_in.event_type = event_error_i ? EV_QUEUE_ERROR : EV_QUEUE_DISABLED;
        end
      endcase
    end
  end

  trm_fifo #(
      .Width($bits(trm_op_t)),
      .Depth(OutFifoDepth)
  ) u_op_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (op_push),
      .in_ready_o (op_in_ready),
      .in_data_i  (op_in),
      .out_valid_o(op_out_valid),
      .out_ready_i(op_ready_i && clk_en_i),
      .out_data_o (op_o),
      .count_o    (op_count_o)
  );

  assign op_valid_o = op_out_valid && clk_en_i;

  // ---------------------------------------------------------------------------
  // Released operations
  // ---------------------------------------------------------------------------

  // Released operations go to the ordering unit on a stream of their own, so
  // that one waiting for a kept parking slot never holds up ring commands
  always_comb begin
    rel_in = '0;
    rel_in.cmd = release_i.cmd;
    rel_in.queue = release_i.queue;
    rel_in.ring_index = release_i.ring_index;
    rel_in.released = 1'b1;
    rel_in.rel_info.slot = release_i.slot;
    rel_in.rel_info.at_once = release_i.at_once;
    rel_in.rel_info.count_select = release_i.count_select;
    rel_in.rel_info.cancelled = release_i.cancelled;
    rel_in.status = ST_OK;
    rel_in.event_type = EV_COMPLETION;
  end

  assign release_ready_o = rel_in_ready && clk_en_i;
  assign rel_push = release_valid_i && release_ready_o;

  trm_fifo #(
      .Width($bits(trm_op_t)),
      .Depth(OutFifoDepth)
  ) u_rel_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rel_push),
      .in_ready_o (rel_in_ready),
      .in_data_i  (rel_in),
      .out_valid_o(rel_out_valid),
      .out_ready_i(rel_ready_i && clk_en_i),
      .out_data_o (rel_o),
      .count_o    (rel_count_o)
  );

  assign rel_valid_o = rel_out_valid && clk_en_i;

  `TRM_ASSERT(OpFifoNoOverflow_A, op_push |-> op_in_ready)
  `TRM_ASSERT_STABLE_VALID(OpHeld_A, op_valid_o, op_ready_i, op_o)
  `TRM_ASSERT_STABLE_VALID(RelHeld_A, rel_valid_o, rel_ready_i, rel_o)

endmodule
