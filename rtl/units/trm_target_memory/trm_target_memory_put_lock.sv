// Put interlock requests, grants and releases

`include "trm_assert.svh"

module trm_target_memory_put_lock
  import trm_pkg::*;
  import trm_target_memory_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clk_en_i,

    // Segments to lock
    input  logic             seg_valid_i,
    output logic             seg_ready_o,
    input  trm_tm_lock_seg_t seg_i,

    // Coherence interlock
    output logic                        lock_req_valid_o,
    input  logic                        lock_req_ready_i,
    output trm_lock_req_t               lock_req_o,
    input  logic                        lock_gnt_valid_i,
    output logic                        lock_gnt_ready_o,
    input  logic          [LockIdW-1:0] lock_gnt_id_i,
    output logic                        lock_rel_valid_o,
    input  logic                        lock_rel_ready_i,
    output logic          [LockIdW-1:0] lock_rel_id_o,

    // Grants in request order, each taken by one burst
    output logic               gnt_valid_o,
    input  logic               gnt_pop_i,
    output logic [LockIdW-1:0] gnt_id_o,

    // Grants to return once their burst is written
    input  logic               rel_valid_i,
    output logic               rel_ready_o,
    input  logic [LockIdW-1:0] rel_id_i,

    output logic busy_o
);

  localparam int unsigned SegFifoDepth = 8;
  localparam int unsigned GntFifoDepth = 2;
  localparam int unsigned RelFifoDepth = 2;
  localparam logic [LockCountW-1:0] LockLimit = LockCountW'(MaxLocks);

  logic             [$clog2(SegFifoDepth+1)-1:0] lock_seg_count;
  logic             [$clog2(GntFifoDepth+1)-1:0] gnt_count;
  logic             [$clog2(RelFifoDepth+1)-1:0] rel_count;
  logic                                          lseg_valid;
  trm_tm_lock_seg_t                              lseg;
  logic                                          lseg_pop;
  logic lock_started_q, lock_started_d;
  logic [BlockIdxW-1:0] lock_block_q, lock_block_d;
  logic [BlockIdxW-1:0] lock_block;
  logic [AddrW-1:PageLsb] lock_page_q, lock_page_d;
  logic [AddrW-1:PageLsb] lock_page;
  logic lock_step_q, lock_step_d;
  logic [LockCountW-1:0] locks_out_q, locks_out_d;
  logic lock_req_fire;
  logic lock_rel_fire;

  trm_fifo #(
      .Width($bits(trm_tm_lock_seg_t)),
      .Depth(SegFifoDepth)
  ) u_lock_seg_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (seg_valid_i),
      .in_ready_o (seg_ready_o),
      .in_data_i  (seg_i),
      .out_valid_o(lseg_valid),
      .out_ready_i(lseg_pop),
      .out_data_o (lseg),
      .count_o    (lock_seg_count)
  );

  // Ask for one block per burst, running ahead of the writes
  assign lock_block = lock_started_q ? lock_block_q : lseg.first_block;
  assign lock_page = lock_started_q ? lock_page_q : lseg.page;
  assign lock_req_valid_o = clk_en_i && lseg_valid && !lock_step_q && (locks_out_q != LockLimit);
  assign lock_req_o.block = {lock_page, lock_block};
  assign lock_req_fire = lock_req_valid_o && lock_req_ready_i;
  assign lseg_pop = lock_req_fire && (lock_block == lseg.last_block);

  always_comb begin
    lock_started_d = lock_started_q;
    lock_block_d = lock_block_q;
    lock_page_d = lock_page_q;
    lock_step_d = 1'b0;
    locks_out_d = locks_out_q;

    // Step to the next page in a cycle of its own, because an increment behind
    // the queue's read is too slow. Only an inline put continues past the last
    // block of a page.
    if (lock_step_q) begin
      lock_page_d = next_page(lock_page_q);
    end
    if (lock_req_fire) begin
      lock_started_d = !lseg_pop;
      lock_block_d   = lock_block + 1'b1;
      lock_page_d    = lock_page;
      lock_step_d    = !lseg_pop && (lock_block == '1);
    end
    if (lock_req_fire && !lock_rel_fire) begin
      locks_out_d = locks_out_q + 1'b1;
    end else if (lock_rel_fire && !lock_req_fire) begin
      locks_out_d = locks_out_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_started_q <= 1'b0;
      lock_block_q <= '0;
      lock_page_q <= '0;
      lock_step_q <= 1'b0;
      locks_out_q <= '0;
    end else begin
      lock_started_q <= lock_started_d;
      lock_block_q <= lock_block_d;
      lock_page_q <= lock_page_d;
      lock_step_q <= lock_step_d;
      locks_out_q <= locks_out_d;
    end
  end

  // Keep grants in request order
  logic gnt_push;
  logic gnt_fifo_ready;

  assign lock_gnt_ready_o = clk_en_i && gnt_fifo_ready;
  assign gnt_push = lock_gnt_valid_i && lock_gnt_ready_o;

  trm_fifo #(
      .Width(LockIdW),
      .Depth(GntFifoDepth)
  ) u_gnt_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (gnt_push),
      .in_ready_o (gnt_fifo_ready),
      .in_data_i  (lock_gnt_id_i),
      .out_valid_o(gnt_valid_o),
      .out_ready_i(gnt_pop_i),
      .out_data_o (gnt_id_o),
      .count_o    (gnt_count)
  );

  // Return grants
  logic rel_valid;

  trm_fifo #(
      .Width(LockIdW),
      .Depth(RelFifoDepth)
  ) u_rel_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rel_valid_i),
      .in_ready_o (rel_ready_o),
      .in_data_i  (rel_id_i),
      .out_valid_o(rel_valid),
      .out_ready_i(lock_rel_fire),
      .out_data_o (lock_rel_id_o),
      .count_o    (rel_count)
  );

  assign lock_rel_valid_o = clk_en_i && rel_valid;
  assign lock_rel_fire = lock_rel_valid_o && lock_rel_ready_i;

  logic unused_counts;
  assign unused_counts = ^{lock_seg_count, gnt_count, rel_count};

  assign busy_o = lseg_valid || gnt_valid_o || rel_valid || (locks_out_q != '0);

  // Checks
  `TRM_ASSERT_STABLE_VALID(LockReqHeld_A, lock_req_valid_o, lock_req_ready_i, lock_req_o)
  `TRM_ASSERT_STABLE_VALID(LockRelHeld_A, lock_rel_valid_o, lock_rel_ready_i, lock_rel_id_o)
  `TRM_ASSERT(LocksInRange_A, locks_out_q <= LockLimit)
  `TRM_ASSERT(ReleaseNeedsLock_A, lock_rel_fire |-> (locks_out_q != '0))
  `TRM_ASSERT(LockStepMidSegment_A, lock_step_q |-> (lock_started_q && lseg_valid))
  `TRM_ASSERT(GrantPopValid_A, gnt_pop_i |-> gnt_valid_o)
  `TRM_ASSERT(ReleaseTaken_A, rel_valid_i |-> rel_ready_o)
  `TRM_ASSERT_KNOWN(LockGntValidKnown_A, lock_gnt_valid_i)

`ifndef SYNTHESIS
  // Every grant held is waiting for its burst, carried by exactly one burst
  // in flight, or being returned
  logic [MaxLocks-1:0] grant_held_q;
  logic [MaxLocks-1:0] grant_burst_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_held_q  <= '0;
      grant_burst_q <= '0;
    end else begin
      if (gnt_push) begin
        grant_held_q[lock_gnt_id_i] <= 1'b1;
      end
      if (lock_rel_fire) begin
        grant_held_q[lock_rel_id_o] <= 1'b0;
      end
      if (gnt_pop_i) begin
        grant_burst_q[gnt_id_o] <= 1'b1;
      end
      if (rel_valid_i) begin
        grant_burst_q[rel_id_i] <= 1'b0;
      end
    end
  end

  `TRM_PROVE(GrantsMatchBursts_A, 32'($countones(grant_held_q)) == 32'(gnt_count) + 32'($countones
             (grant_burst_q)) + 32'(rel_count))
  `TRM_PROVE(GrantsMatchRequests_A, 32'(locks_out_q) >= 32'($countones(grant_held_q)))
  `TRM_PROVE(GrantNewlyHeld_A, !gnt_push || !grant_held_q[lock_gnt_id_i])
  `TRM_PROVE(GrantUsedOnce_A, !gnt_pop_i || !grant_burst_q[gnt_id_o])
  `TRM_PROVE(ResponseOfGrantedBurst_A, !rel_valid_i || grant_burst_q[rel_id_i])
  `TRM_PROVE(ReleaseOfHeldGrant_A, !lock_rel_fire || grant_held_q[lock_rel_id_o])
`endif

endmodule
