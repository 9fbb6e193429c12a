// Interlock lock proof harness

module fv_trm_atomic_lock_writer
  import trm_pkg::*;
#(
    parameter  int unsigned NumLines = 2,
    localparam int unsigned LineLsb  = $clog2(BeatBytes),
    localparam int unsigned BlockLsb = $clog2(MaxBurstBytes),
    localparam int unsigned NumLocks = 2 ** LockIdW
) (
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input logic                                          clk_en_i,
    input logic                                          req_valid_i,
    input trm_lock_req_t                                 req_i,
    input logic                                          gnt_ready_i,
    input logic                                          rel_valid_i,
    input logic          [ LockIdW-1:0]                  rel_id_i,
    input logic          [NumLines-1:0]                  line_valid_i,
    input logic          [NumLines-1:0][AddrW-1:LineLsb] line_addr_i,
    input logic          [NumLines-1:0]                  line_busy_i
);

  logic req_ready;
  logic gnt_valid;
  logic [LockIdW-1:0] gnt_id;
  logic rel_ready;
  logic [NumLines-1:0] line_inval;
  logic [NumLocks-1:0] lock_active;
  logic [AddrW-1:BlockLsb] lock_block[NumLocks];
  logic busy;
  logic [AddrW-1:LineLsb] line_addr[NumLines];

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

  for (genvar i = 0; i < NumLines; i++) begin : g_line
    assign line_addr[i] = line_addr_i[i];
  end

  trm_atomic_lock_writer #(
      .NumLines(NumLines)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clk_en_i     (clk_en_i),
      .req_valid_i  (req_valid_i),
      .req_ready_o  (req_ready),
      .req_i        (req_i),
      .gnt_valid_o  (gnt_valid),
      .gnt_ready_i  (gnt_ready_i),
      .gnt_id_o     (gnt_id),
      .rel_valid_i  (rel_valid_i),
      .rel_ready_o  (rel_ready),
      .rel_id_i     (rel_id_i),
      .line_valid_i (line_valid_i),
      .line_addr_i  (line_addr),
      .line_busy_i  (line_busy_i),
      .line_inval_o (line_inval),
      .lock_active_o(lock_active),
      .lock_block_o (lock_block),
      .busy_o       (busy)
  );

endmodule
