// Target memory engine response slot proof harness

module fv_trm_target_memory
  import trm_pkg::*;
#(
    parameter int unsigned Slots = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clk_en_i,
    input logic [NodeW-1:0] node_id_i,
    input logic reg_req_valid_i,
    input trm_reg_req_t reg_req_i,
    input logic slot_ready_i,
    input logic treq_valid_i,
    input trm_treq_t treq_i,
    input logic beat_valid_i,
    input trm_beat_t beat_i,
    input logic wr_req_ready_i,
    input logic wr_data_ready_i,
    input logic wr_rsp_valid_i,
    input trm_wr_rsp_t wr_rsp_i,
    input logic rd_req_ready_i,
    input logic rd_data_valid_i,
    input trm_rd_data_t rd_data_i,
    input logic areq_ready_i,
    input logic arsp_valid_i,
    input trm_arsp_t arsp_i,
    input logic lock_req_ready_i,
    input logic lock_gnt_valid_i,
    input logic [LockIdW-1:0] lock_gnt_id_i,
    input logic lock_rel_ready_i,
    input logic rsp_tx_ready_i
);

  logic idle;
  trm_err_t err;
  logic reg_req_ready;
  logic reg_rsp_valid;
  trm_reg_rsp_t reg_rsp;
  logic slot_valid;
  logic [RspSlotW-1:0] slot;
  logic treq_ready;
  logic beat_ready;
  logic wr_req_valid;
  trm_wr_req_t wr_req;
  logic wr_data_valid;
  trm_wr_data_t wr_data;
  logic wr_rsp_ready;
  logic rd_req_valid;
  trm_rd_req_t rd_req;
  logic rd_data_ready;
  logic areq_valid;
  trm_areq_t areq;
  logic arsp_ready;
  logic lock_req_valid;
  trm_lock_req_t lock_req;
  logic lock_gnt_ready;
  logic lock_rel_valid;
  logic [LockIdW-1:0] lock_rel_id;
  logic rsp_tx_valid;
  trm_axis_t rsp_tx;
  logic [RspSlots-1:0] held_q;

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

  trm_target_memory #(
      .Slots(Slots)
  ) u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clk_en_i(clk_en_i),
      .idle_o(idle),
      .err_o(err),
      .node_id_i(node_id_i),
      .reg_req_valid_i(reg_req_valid_i),
      .reg_req_ready_o(reg_req_ready),
      .reg_req_i(reg_req_i),
      .reg_rsp_valid_o(reg_rsp_valid),
      .reg_rsp_o(reg_rsp),
      .slot_valid_o(slot_valid),
      .slot_ready_i(slot_ready_i),
      .slot_o(slot),
      .treq_valid_i(treq_valid_i),
      .treq_ready_o(treq_ready),
      .treq_i(treq_i),
      .beat_valid_i(beat_valid_i),
      .beat_ready_o(beat_ready),
      .beat_i(beat_i),
      .wr_req_valid_o(wr_req_valid),
      .wr_req_ready_i(wr_req_ready_i),
      .wr_req_o(wr_req),
      .wr_data_valid_o(wr_data_valid),
      .wr_data_ready_i(wr_data_ready_i),
      .wr_data_o(wr_data),
      .wr_rsp_valid_i(wr_rsp_valid_i),
      .wr_rsp_ready_o(wr_rsp_ready),
      .wr_rsp_i(wr_rsp_i),
      .rd_req_valid_o(rd_req_valid),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_req_o(rd_req),
      .rd_data_valid_i(rd_data_valid_i),
      .rd_data_ready_o(rd_data_ready),
      .rd_data_i(rd_data_i),
      .areq_valid_o(areq_valid),
      .areq_ready_i(areq_ready_i),
      .areq_o(areq),
      .arsp_valid_i(arsp_valid_i),
      .arsp_ready_o(arsp_ready),
      .arsp_i(arsp_i),
      .lock_req_valid_o(lock_req_valid),
      .lock_req_ready_i(lock_req_ready_i),
      .lock_req_o(lock_req),
      .lock_gnt_valid_i(lock_gnt_valid_i),
      .lock_gnt_ready_o(lock_gnt_ready),
      .lock_gnt_id_i(lock_gnt_id_i),
      .lock_rel_valid_o(lock_rel_valid),
      .lock_rel_ready_i(lock_rel_ready_i),
      .lock_rel_id_o(lock_rel_id),
      .rsp_tx_valid_o(rsp_tx_valid),
      .rsp_tx_ready_i(rsp_tx_ready_i),
      .rsp_tx_o(rsp_tx)
  );

  // Track the slots that the target front end holds
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      if (treq_valid_i && treq_ready) begin
        held_q[treq_i.slot] <= 1'b0;
      end
      if (slot_valid && slot_ready_i) begin
        held_q[slot] <= 1'b1;
      end
    end
  end

  // Send requests only on held slots
  always_comb begin
    if (!init_q) begin
      RequestOnHeldSlot_M : assume (!treq_valid_i || held_q[treq_i.slot]);
    end
  end

endmodule
