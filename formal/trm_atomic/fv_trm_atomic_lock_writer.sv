// Interlock writer proof harness

module fv_trm_atomic_lock_writer
  import trm_pkg::*;
  import trm_atomic_pkg::*;
#(
    parameter  int unsigned NumLines  = 2,
    localparam int unsigned NumGrants = GrantsPerWriter
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   clk_en_i,
    input logic                                   req_valid_i,
    input trm_lock_req_t                          req_i,
    input logic                                   gnt_ready_i,
    input logic                                   rel_valid_i,
    input logic          [       LockIdW-1:0]     rel_id_i,
    input logic          [      NumLines-1:0]     line_valid_i,
    input logic          [NumLines-1:0][AddrW-1:LineLsb] line_addr_i,
    input logic          [      NumLines-1:0]     line_busy_i,
    input logic                                   head_closed_i,
    input logic                                   head_room_i
);

  logic req_ready;
  logic gnt_valid;
  logic [LockIdW-1:0] gnt_id;
  logic gnt_ticket;
  logic rel_ready;
  logic [NumLines-1:0] line_inval;
  logic [BucketW-1:0] head_bucket;
  logic ticket_take;
  logic ticket_return;
  logic [BucketW-1:0] ticket_return_bucket;
  logic [LocksPerWriter-1:0] lock_active;
  logic [LocksPerWriter-1:0] lock_granted;
  logic [AddrW-1:BlockLsb] lock_block[LocksPerWriter];
  logic [NumGrants-1:0] ticket_held;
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

  // Track the grants the writer holds, and release only those
  logic [NumGrants-1:0] held_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      if (gnt_valid && gnt_ready_i) held_q[gnt_id] <= 1'b1;
      if (rel_valid_i && rel_ready) held_q[rel_id_i] <= 1'b0;
    end
  end

  always_comb begin
    if (rst_ni && rel_valid_i) begin
      ReleaseOnlyHeld_M : assume (held_q[rel_id_i]);
    end
  end

  trm_atomic_lock_writer #(
      .NumLines(NumLines)
  ) u_dut (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .clk_en_i              (clk_en_i),
      .req_valid_i           (req_valid_i),
      .req_ready_o           (req_ready),
      .req_i                 (req_i),
      .gnt_valid_o           (gnt_valid),
      .gnt_ready_i           (gnt_ready_i),
      .gnt_id_o              (gnt_id),
      .gnt_ticket_o          (gnt_ticket),
      .rel_valid_i           (rel_valid_i),
      .rel_ready_o           (rel_ready),
      .rel_id_i              (rel_id_i),
      .line_valid_i          (line_valid_i),
      .line_addr_i           (line_addr),
      .line_busy_i           (line_busy_i),
      .line_inval_o          (line_inval),
      .head_bucket_o         (head_bucket),
      .head_closed_i         (head_closed_i),
      .head_room_i           (head_room_i),
      .ticket_take_o         (ticket_take),
      .ticket_return_o       (ticket_return),
      .ticket_return_bucket_o(ticket_return_bucket),
      .lock_active_o         (lock_active),
      .lock_granted_o        (lock_granted),
      .lock_block_o          (lock_block),
      .ticket_held_o         (ticket_held),
      .busy_o                (busy)
  );

  logic unused_outputs;
  assign unused_outputs = ^{req_ready, gnt_ticket, line_inval, head_bucket, ticket_take, ticket_return,
                            ticket_return_bucket, lock_active, lock_granted, ticket_held, busy};

endmodule
