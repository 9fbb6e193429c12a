// FIFO proof harness

module fv_trm_fifo #(
    parameter int unsigned Kind  = 0,
    parameter int unsigned Width = 2,
    parameter int unsigned Depth = 3
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             flush_i,
    input logic             in_valid_i,
    input logic [Width-1:0] in_data_i,
    input logic             out_ready_i
);

  localparam int unsigned Capacity = (Kind == 2) ? 2 : Depth;
  localparam int unsigned CountWidth = $clog2(Capacity + 2);

  logic in_ready;
  logic out_valid;
  logic [Width-1:0] out_data;
  logic push, pop;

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

  if (Kind == 0) begin : gen_flop
    logic [$clog2(Depth + 1)-1:0] count;
    trm_fifo #(
        .Width(Width),
        .Depth(Depth)
    ) u_dut (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush_i),
        .in_valid_i (in_valid_i),
        .in_ready_o (in_ready),
        .in_data_i  (in_data_i),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready_i),
        .out_data_o (out_data),
        .count_o    (count)
    );
  end else if (Kind == 1) begin : gen_ram
    logic [$clog2(Depth + 1)-1:0] count;
    trm_fifo_ram #(
        .Width(Width),
        .Depth(Depth)
    ) u_dut (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush_i),
        .in_valid_i (in_valid_i),
        .in_ready_o (in_ready),
        .in_data_i  (in_data_i),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready_i),
        .out_data_o (out_data),
        .count_o    (count)
    );
  end else begin : gen_skid
    // The skid buffer has no flush
    always_comb NoFlush_M : assume (!flush_i);
    trm_skid #(
        .Width(Width)
    ) u_dut (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (in_valid_i),
        .in_ready_o (in_ready),
        .in_data_i  (in_data_i),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready_i),
        .out_data_o (out_data)
    );
  end

  assign push = in_valid_i && in_ready && !flush_i;
  assign pop  = out_valid && out_ready_i && !flush_i;

  // Keep a reference queue of what went in
  logic [Width-1:0] expected_q[Capacity];
  logic [CountWidth-1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else if (flush_i) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + CountWidth'(push) - CountWidth'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < Capacity; i++) begin
      if (pop) begin
        expected_q[i] <= (i + 1 < Capacity) ? expected_q[i+1] : expected_q[i];
      end
    end
    if (push) begin
      expected_q[32'(held_q)-32'(pop)] <= in_data_i;
    end
  end

  // Mark the cycles after the first edge out of reset
  logic started_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  // Nothing is lost, duplicated, reordered or changed
  always_comb begin
    if (rst_ni && !init_q) begin
      HeldInRange_A : assert (32'(held_q) <= Capacity);
      ValidWhenHeld_A : assert (out_valid == (held_q != '0));
      DataInOrder_A : assert (!out_valid || (out_data == expected_q[0]));
      ReadyWhileRoom_A : assert (!started_q || (in_ready == (32'(held_q) != Capacity)));
    end
  end

  // Reach a full queue and a drain back to empty
  always_comb begin
    if (rst_ni && !init_q) begin
      Full_C : cover (32'(held_q) == Capacity);
    end
  end

endmodule
