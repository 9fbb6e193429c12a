// Interlock locks of one writer

`include "trm_assert.svh"

module trm_atomic_lock_writer
  import trm_pkg::*;
#(
    parameter  int unsigned NumLines = CacheLines,
    localparam int unsigned LineLsb  = $clog2(BeatBytes),
    localparam int unsigned BlockLsb = $clog2(MaxBurstBytes),
    localparam int unsigned NumLocks = 2 ** LockIdW
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clk_en_i,

    input  logic                        req_valid_i,
    output logic                        req_ready_o,
    input  trm_lock_req_t               req_i,
    output logic                        gnt_valid_o,
    input  logic                        gnt_ready_i,
    output logic          [LockIdW-1:0] gnt_id_o,
    input  logic                        rel_valid_i,
    output logic                        rel_ready_o,
    input  logic          [LockIdW-1:0] rel_id_i,

    input  logic [   NumLines-1:0] line_valid_i,
    input  logic [AddrW-1:LineLsb] line_addr_i [NumLines],
    input  logic [   NumLines-1:0] line_busy_i,
    output logic [   NumLines-1:0] line_inval_o,

    output logic [    NumLocks-1:0] lock_active_o,
    output logic [AddrW-1:BlockLsb] lock_block_o [NumLocks],

    output logic busy_o
);

  localparam int unsigned OrderCountW = $clog2(NumLocks + 1);

  logic running_q;
  logic [NumLocks-1:0] active_q, active_d;
  logic [NumLocks-1:0] granted_q, granted_d;
  logic [AddrW-1:BlockLsb] block_q[NumLocks];

  logic [LockIdW-1:0] free_id;
  logic free_valid;
  logic req_fire;
  logic rel_fire;

  logic order_ready;
  logic [OrderCountW-1:0] order_write_q;
  logic [OrderCountW-1:0] order_read_q;
  logic [LockIdW-1:0] order_q[NumLocks];
  logic [LockIdW-1:0] next_id;
  logic [LockIdW-1:0] head_id_q;
  logic [AddrW-1:BlockLsb] head_block_q;
  logic order_valid;
  logic [LockIdW-1:0] head_id;
  logic order_pop;
  logic [OrderCountW-1:0] order_count;

  logic [AddrW-1:BlockLsb] head_block;
  logic [NumLines-1:0] head_match;
  logic head_clear;
  logic gnt_valid_q;
  logic [LockIdW-1:0] gnt_id_q;
  logic gnt_fire;
  logic gnt_free;
  logic grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // Take the lowest free lock number
  always_comb begin
    free_id = '0;
    free_valid = 1'b0;
    for (int unsigned i = NumLocks; i > 0; i--) begin
      if (!active_q[i-1]) begin
        free_id = LockIdW'(i - 1);
        free_valid = 1'b1;
      end
    end
  end

  assign req_ready_o = clk_en_i && running_q && free_valid;
  assign req_fire = req_valid_i && req_ready_o;
  assign rel_ready_o = clk_en_i && running_q;
  assign rel_fire = rel_valid_i && rel_ready_o;

  // Grants follow request order. The ring holds every lock number at most
  // once, so it never fills, and a grant only moves its read pointer.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_write_q <= '0;
      order_read_q  <= '0;
    end else begin
      if (req_fire) begin
        order_write_q <= order_write_q + 1'b1;
      end
      if (order_pop) begin
        order_read_q <= order_read_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_fire) begin
      order_q[order_write_q[LockIdW-1:0]] <= free_id;
    end
  end

  assign order_valid = (order_write_q != order_read_q);
  assign order_count = order_write_q - order_read_q;
  assign order_ready = (order_count != OrderCountW'(NumLocks));

  // Keep the head lock and its block in registers, so the line compare
  // starts from a flop. The lock behind the head is loaded as the head goes.
  assign next_id = order_q[LockIdW'(order_read_q+1'b1)];

  always_ff @(posedge clk_i) begin
    if (order_pop && order_count > OrderCountW'(1)) begin
      head_id_q <= next_id;
      head_block_q <= block_q[next_id];
    end else if (req_fire && (!order_valid || (order_pop && order_count == OrderCountW'(1)))) begin
      head_id_q <= free_id;
      head_block_q <= req_i.block;
    end
  end

  assign head_id = head_id_q;

  // Grant once no line of the block has anything outstanding
  assign head_block = head_block_q;

  always_comb begin
    for (int unsigned i = 0; i < NumLines; i++) begin
      head_match[i] = line_valid_i[i] && (line_addr_i[i][AddrW-1:BlockLsb] == head_block);
    end
  end

  assign head_clear = ((head_match & line_busy_i) == '0);
  assign gnt_fire = gnt_valid_o && gnt_ready_i;
  assign gnt_free = !gnt_valid_q || gnt_fire;
  assign grant = order_valid && head_clear && gnt_free;
  assign order_pop = grant;

  // Drop the block's lines from the cache as the lock is granted
  assign line_inval_o = grant ? head_match : '0;

  always_comb begin
    active_d  = active_q;
    granted_d = granted_q;
    if (req_fire) begin
      active_d[free_id] = 1'b1;
    end
    if (grant) begin
      granted_d[head_id] = 1'b1;
    end
    if (rel_fire) begin
      active_d[rel_id_i]  = 1'b0;
      granted_d[rel_id_i] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      granted_q <= '0;
      gnt_valid_q <= 1'b0;
      gnt_id_q <= '0;
    end else begin
      active_q  <= active_d;
      granted_q <= granted_d;
      if (grant) begin
        gnt_valid_q <= 1'b1;
        gnt_id_q <= head_id;
      end else if (gnt_fire) begin
        gnt_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_fire) begin
      block_q[free_id] <= req_i.block;
    end
  end

  assign gnt_valid_o = clk_en_i && gnt_valid_q;
  assign gnt_id_o = gnt_id_q;
  assign lock_active_o = active_q;
  assign lock_block_o = block_q;
  assign busy_o = (active_q != '0) || gnt_valid_q;

  // Checks
  `TRM_ASSERT_STABLE_VALID(GrantHeld_A, gnt_valid_o, gnt_ready_i, gnt_id_o)
  `TRM_PROVE(OrderNeverOverflows_A, !req_fire || order_ready)
  `TRM_PROVE(OrderMatchesPending_A, 32'(order_count) == 32'($countones(active_q & ~granted_q)))
  `TRM_PROVE(
      ReleaseOfGranted_A,
      !rel_fire || (active_q[rel_id_i] && granted_q[rel_id_i] && !(gnt_valid_q && gnt_id_q == rel_id_i)))
  `TRM_ASSERT(
      HeadMatchesOrder_A,
      order_valid |-> (head_id_q == order_q[order_read_q[LockIdW-1:0]] && head_block_q == block_q[head_id_q]))
  `TRM_PROVE(GrantOfPending_A, !grant || (active_q[head_id] && !granted_q[head_id]))
  `TRM_PROVE(GrantedOnlyActive_A, (granted_q & ~active_q) == '0)
  `TRM_PROVE(InvalidateOnlyIdleLines_A, (line_inval_o & line_busy_i) == '0)
  `TRM_ASSERT_KNOWN(ReqValidKnown_A, req_valid_i)
  `TRM_ASSERT_KNOWN(RelValidKnown_A, rel_valid_i)
  `TRM_ASSERT_KNOWN(GntReadyKnown_A, gnt_ready_i)

  // Grants taken and not yet released, one burst each
`ifndef SYNTHESIS
  logic [LockIdW:0] bursts_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bursts_q <= '0;
    end else begin
      bursts_q <= bursts_q + (LockIdW + 1)'(gnt_fire) - (LockIdW + 1)'(rel_fire);
    end
  end
`endif

  `TRM_PROVE(GrantsMatchBursts_A, 32'($countones(granted_q)) == 32'(bursts_q) + 32'(gnt_valid_q))

endmodule
