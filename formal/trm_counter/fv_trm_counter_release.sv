// Counter trigger slot proof harness

module fv_trm_counter_release
  import trm_pkg::*;
  import trm_counter_pkg::*;
#(
    parameter int unsigned Slots = 4
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic         alloc_take_i,
    input logic         store_i,
    input slot_t        store_slot_i,
    input trm_release_t store_data_i,
    input logic         pipeline_valid_i,
    input slot_t        pipeline_slot_i,
    input logic         engine_valid_i,
    input slot_t        engine_slot_i,
    input logic         release_ready_i
);

  logic alloc_valid;
  slot_t alloc_slot;
  logic release_valid;
  trm_release_t release_command;
  logic answer_valid;
  trm_release_t answer_command;
  logic active;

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

  trm_counter_release #(
      .Slots(Slots)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .alloc_valid_o   (alloc_valid),
      .alloc_slot_o    (alloc_slot),
      .alloc_take_i    (alloc_take_i),
      .store_i         (store_i),
      .store_slot_i    (store_slot_i),
      .store_data_i    (store_data_i),
      .pipeline_valid_i(pipeline_valid_i),
      .pipeline_slot_i (pipeline_slot_i),
      .engine_valid_i  (engine_valid_i),
      .engine_slot_i   (engine_slot_i),
      .release_valid_o (release_valid),
      .release_ready_i (release_ready_i),
      .release_o       (release_command),
      .answer_valid_o  (answer_valid),
      .answer_o        (answer_command),
      .active_o        (active)
  );

  // Take only offered slots, and name only slots that exist. The unit's own
  // checks on its inputs become assumptions in the proof script.
  always_comb begin
    if (!init_q) begin
      TakeOffered_M : assume (!alloc_take_i || alloc_valid);
      StoreInRange_M : assume (32'(store_slot_i) < Slots);
      PipelineInRange_M : assume (32'(pipeline_slot_i) < Slots);
      EngineInRange_M : assume (32'(engine_slot_i) < Slots);
    end
  end

  // Reach a release of a recycled slot
  logic [3:0] released_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_q <= '0;
    end else if (release_valid && release_ready_i && (released_q != '1)) begin
      released_q <= released_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_ni && !init_q) begin
      RecycledRelease_C : cover (32'(released_q) > Slots);
    end
  end

endmodule
