// Skid buffer

`include "trm_assert.svh"

module trm_skid #(
    parameter int unsigned Width = 8
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [Width-1:0] in_data_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [Width-1:0] out_data_o
);

  logic main_valid_q, main_valid_d;
  logic skid_valid_q, skid_valid_d;
  logic [Width-1:0] main_data_q;
  logic [Width-1:0] skid_data_q;
  logic push, main_free, main_load, skid_load;
  logic ready_q;

  // Accept while the skid register is empty, from the first edge after reset
  assign in_ready_o = ready_q;
  assign push = in_valid_i && ready_q;
  assign main_free = !main_valid_q || out_ready_i;

  // Refill the output from the skid register first
  assign main_load = main_free && (skid_valid_q || push);
  assign skid_load = push && !main_free;

  always_comb begin
    main_valid_d = main_valid_q;
    skid_valid_d = skid_valid_q;
    if (main_free) begin
      main_valid_d = skid_valid_q || push;
      skid_valid_d = 1'b0;
    end
    if (skid_load) begin
      skid_valid_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
      ready_q <= 1'b0;
    end else begin
      main_valid_q <= main_valid_d;
      skid_valid_q <= skid_valid_d;
      ready_q <= !skid_valid_d;
    end
  end

  // Load data registers on transfers only
  always_ff @(posedge clk_i) begin
    if (main_load) begin
      main_data_q <= skid_valid_q ? skid_data_q : in_data_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (skid_load) begin
      skid_data_q <= in_data_i;
    end
  end

  assign out_valid_o = main_valid_q;
  assign out_data_o  = main_data_q;

  // Checks
  `TRM_ASSERT(SkidOnlyBehindMain_A, skid_valid_q |-> main_valid_q)
  `TRM_ASSERT(OutputHeld_A, (out_valid_o && !out_ready_i) |=> (out_valid_o && $stable(out_data_o)))
  `TRM_ASSERT(NoPushWhenFull_A, push |-> !skid_valid_q)
  `TRM_ASSERT_KNOWN(InValidKnown_A, in_valid_i)
  `TRM_ASSERT_KNOWN(OutReadyKnown_A, out_ready_i)

endmodule
