// Interlock grants of one writer

`include "trm_assert.svh"

module trm_atomic_lock_writer
  import trm_pkg::*;
  import trm_atomic_pkg::*;
#(
    parameter  int unsigned NumLines  = CacheLines,
    localparam int unsigned NumGrants = GrantsPerWriter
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
    output logic                        gnt_ticket_o,
    input  logic                        rel_valid_i,
    output logic                        rel_ready_o,
    input  logic          [LockIdW-1:0] rel_id_i,

    input  logic [   NumLines-1:0] line_valid_i,
    input  logic [AddrW-1:LineLsb] line_addr_i [NumLines],
    input  logic [   NumLines-1:0] line_busy_i,
    output logic [   NumLines-1:0] line_inval_o,

    // Ticket counts
    output logic [BucketW-1:0] head_bucket_o,
    input  logic               head_closed_i,
    input  logic               head_room_i,
    output logic               ticket_take_o,
    output logic               ticket_return_o,
    output logic [BucketW-1:0] ticket_return_bucket_o,

    output logic [LocksPerWriter-1:0] lock_active_o,
    output logic [LocksPerWriter-1:0] lock_granted_o,
    output logic [  AddrW-1:BlockLsb] lock_block_o  [LocksPerWriter],

    // Grants held as tickets, for the count checks
    output logic [NumGrants-1:0] ticket_held_o,

    output logic busy_o
);

  localparam int unsigned ReqDepth = 2;
  localparam int unsigned IndexW = (BucketW > LockSlotW) ? BucketW : LockSlotW;

  typedef logic [AddrW-1:BlockLsb] block_t;

  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Requests, decided and granted in order
  // ---------------------------------------------------------------------------

  logic                            fifo_ready;
  logic                            fifo_valid;
  block_t                          fifo_block;
  logic                            fifo_pop;
  logic   [$clog2(ReqDepth+1)-1:0] fifo_count;

  trm_fifo #(
      .Width($bits(block_t)),
      .Depth(ReqDepth)
  ) u_req_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (req_valid_i && req_ready_o),
      .in_ready_o (fifo_ready),
      .in_data_i  (req_i.block),
      .out_valid_o(fifo_valid),
      .out_ready_i(fifo_pop),
      .out_data_o (fifo_block),
      .count_o    (fifo_count)
  );

  assign req_ready_o = clk_en_i && running_q && fifo_ready;

  // Keep the oldest request in registers, so that the line compare starts
  // from a flop
  logic                   head_valid_q;
  block_t                 head_block_q;
  logic   [  BucketW-1:0] head_bucket_q;
  logic                   head_lock_q;
  logic   [LockSlotW-1:0] head_slot_q;
  logic                   head_leave;
  logic                   head_load;

  logic   [ NumLines-1:0] head_match;
  logic                   head_cached;
  logic                   head_clear;

  logic                   gnt_valid_q;
  logic   [  LockIdW-1:0] gnt_id_q;
  logic                   gnt_ticket_q;
  logic                   gnt_fire;
  logic                   gnt_free;

  logic   [NumGrants-1:0] held_q;
  logic   [NumGrants-1:0] held_d;
  logic   [NumGrants-1:0] ticket_q;
  logic   [   IndexW-1:0] index_q       [NumGrants];
  logic                   free_id_valid;
  logic   [  LockIdW-1:0] free_id;

  logic [LocksPerWriter-1:0] slot_active_q, slot_active_d;
  logic   [LocksPerWriter-1:0] slot_granted_q;
  block_t                      slot_block_q    [LocksPerWriter];
  logic                        free_slot_valid;
  logic   [     LockSlotW-1:0] free_slot;

  logic                        take_ticket;
  logic                        take_lock;
  logic                        grant_ticket;
  logic                        grant_lock;
  logic                        grant;

  assign head_load = fifo_valid && (!head_valid_q || head_leave);
  assign fifo_pop  = head_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      head_lock_q  <= 1'b0;
    end else begin
      if (head_load) begin
        head_valid_q <= 1'b1;
        head_lock_q  <= 1'b0;
      end else if (head_leave) begin
        head_valid_q <= 1'b0;
        head_lock_q  <= 1'b0;
      end else if (take_lock) begin
        head_lock_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_load) begin
      head_block_q  <= fifo_block;
      head_bucket_q <= block_bucket(fifo_block);
    end
    if (take_lock) begin
      head_slot_q <= free_slot;
    end
  end

  // Lines of the block: allocated ones stop a ticket, busy ones a lock grant
  always_comb begin
    for (int unsigned i = 0; i < NumLines; i++) begin
      head_match[i] = line_valid_i[i] && (line_addr_i[i][AddrW-1:BlockLsb] == head_block_q);
    end
  end

  assign head_cached = (head_match != '0);
  assign head_clear  = ((head_match & line_busy_i) == '0);

  // Take the lowest free lock
  always_comb begin
    free_slot = '0;
    free_slot_valid = 1'b0;
    for (int unsigned i = LocksPerWriter; i > 0; i--) begin
      if (!slot_active_q[i-1]) begin
        free_slot = LockSlotW'(i - 1);
        free_slot_valid = 1'b1;
      end
    end
  end

  // A block with no line takes a ticket from an open bucket with room. A
  // cached block or a closed bucket takes a lock, and a full bucket waits.
  assign gnt_fire = gnt_valid_o && gnt_ready_i;
  assign gnt_free = !gnt_valid_q || gnt_fire;

  assign take_ticket = head_valid_q && !head_lock_q && !head_cached && !head_closed_i
                       && head_room_i && gnt_free && free_id_valid;
  assign take_lock = head_valid_q && !head_lock_q && (head_cached || head_closed_i)
                     && free_slot_valid;
  assign grant_ticket = take_ticket;
  assign grant_lock = head_valid_q && head_lock_q && head_clear && gnt_free && free_id_valid;
  assign grant = grant_ticket || grant_lock;
  assign head_leave = grant;

  assign head_bucket_o = head_bucket_q;
  assign ticket_take_o = take_ticket;

  // Drop the block's lines from the cache as the lock is granted
  assign line_inval_o = grant_lock ? head_match : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gnt_valid_q  <= 1'b0;
      gnt_id_q     <= '0;
      gnt_ticket_q <= 1'b0;
    end else if (grant) begin
      gnt_valid_q  <= 1'b1;
      gnt_id_q     <= free_id;
      gnt_ticket_q <= grant_ticket;
    end else if (gnt_fire) begin
      gnt_valid_q <= 1'b0;
    end
  end

  assign gnt_valid_o  = clk_en_i && gnt_valid_q;
  assign gnt_id_o     = gnt_id_q;
  assign gnt_ticket_o = gnt_ticket_q;

  // ---------------------------------------------------------------------------
  // Grant numbers and returns
  // ---------------------------------------------------------------------------

  logic                 rel_fire;
  logic                 return_valid_q;
  logic                 return_ticket_q;
  logic [   IndexW-1:0] return_index_q;
  logic [LockSlotW-1:0] return_slot;

  assign rel_ready_o = clk_en_i && running_q;
  assign rel_fire = rel_valid_i && rel_ready_o;

  always_comb begin
    held_d = held_q;
    if (grant) begin
      held_d[free_id] = 1'b1;
    end
    if (rel_fire) begin
      held_d[rel_id_i] = 1'b0;
    end
  end

  // Hand out numbers never used since reset first, then returned ones in
  // the order they came back, so that no search follows the grant decision
  logic [  LockIdW:0] fresh_q;
  logic               fresh_left;
  logic               returned_valid;
  logic [LockIdW-1:0] returned_id;
  logic               returned_ready;
  logic [  LockIdW:0] returned_count;

  assign fresh_left = (fresh_q != (LockIdW + 1)'(NumGrants));

  trm_fifo #(
      .Width(LockIdW),
      .Depth(NumGrants)
  ) u_free_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rel_fire),
      .in_ready_o (returned_ready),
      .in_data_i  (rel_id_i),
      .out_valid_o(returned_valid),
      .out_ready_i(grant && !fresh_left),
      .out_data_o (returned_id),
      .count_o    (returned_count)
  );

  assign free_id_valid = fresh_left || returned_valid;
  assign free_id = fresh_left ? fresh_q[LockIdW-1:0] : returned_id;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q  <= '0;
      fresh_q <= '0;
    end else begin
      held_q <= held_d;
      if (grant && fresh_left) begin
        fresh_q <= fresh_q + 1'b1;
      end
    end
  end

  // Remember what each grant holds: a ticket's bucket or a lock
  always_ff @(posedge clk_i) begin
    if (grant) begin
      ticket_q[free_id] <= grant_ticket;
      index_q[free_id]  <= grant_ticket ? IndexW'(head_bucket_q) : IndexW'(head_slot_q);
    end
  end

  // Return a ticket or free a lock one cycle after its release
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      return_valid_q <= 1'b0;
    end else begin
      return_valid_q <= rel_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rel_fire) begin
      return_ticket_q <= ticket_q[rel_id_i];
      return_index_q  <= index_q[rel_id_i];
    end
  end

  assign ticket_return_o = return_valid_q && return_ticket_q;
  assign ticket_return_bucket_o = BucketW'(return_index_q);
  assign return_slot = LockSlotW'(return_index_q);

  // ---------------------------------------------------------------------------
  // Locks
  // ---------------------------------------------------------------------------

  always_comb begin
    slot_active_d = slot_active_q;
    if (take_lock) begin
      slot_active_d[free_slot] = 1'b1;
    end
    if (return_valid_q && !return_ticket_q) begin
      slot_active_d[return_slot] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_active_q  <= '0;
      slot_granted_q <= '0;
    end else begin
      slot_active_q <= slot_active_d;
      if (grant_lock) begin
        slot_granted_q[head_slot_q] <= 1'b1;
      end
      if (return_valid_q && !return_ticket_q) begin
        slot_granted_q[return_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_lock) begin
      slot_block_q[free_slot] <= head_block_q;
    end
  end

  assign lock_active_o = slot_active_q;
  assign lock_granted_o = slot_granted_q;
  assign lock_block_o = slot_block_q;
  assign ticket_held_o = held_q & ticket_q;

  assign busy_o = fifo_valid || head_valid_q || gnt_valid_q || (held_q != '0) || return_valid_q
                  || (slot_active_q != '0);

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  // Every active lock has exactly one owner: the oldest request, a grant
  // held, or a release on its way
  logic [LocksPerWriter-1:0] slot_owned;
  logic [LocksPerWriter-1:0] slot_shared;

  always_comb begin
    slot_owned  = '0;
    slot_shared = '0;
    if (head_valid_q && head_lock_q) begin
      slot_owned[head_slot_q] = 1'b1;
    end
    if (return_valid_q && !return_ticket_q) begin
      slot_shared[return_slot] = slot_owned[return_slot];
      slot_owned[return_slot]  = 1'b1;
    end
    for (int unsigned i = 0; i < NumGrants; i++) begin
      if (held_q[i] && !ticket_q[i]) begin
        slot_shared[LockSlotW'(index_q[i])] = slot_shared[LockSlotW'(index_q[i])]
                                              || slot_owned[LockSlotW'(index_q[i])];
        slot_owned[LockSlotW'(index_q[i])] = 1'b1;
      end
    end
  end

  `TRM_PROVE(LockOwnedOnce_A, (slot_shared == '0) && (slot_owned == slot_active_q))
  `TRM_ASSERT(GrantedLocksHeld_A, (slot_granted_q & ~slot_active_q) == '0)
  `TRM_ASSERT_STABLE_VALID(GrantHeld_A, gnt_valid_o, gnt_ready_i, {gnt_id_o, gnt_ticket_o})
  `TRM_ASSERT(GrantOfFreeNumber_A, grant |-> !held_q[free_id])
  `TRM_ASSERT(ReleaseOfHeld_A,
              rel_fire |-> (held_q[rel_id_i] && !(gnt_valid_q && gnt_id_q == rel_id_i)))
  `TRM_PROVE(TicketOnlyUncached_A, !grant_ticket || !head_cached)
  `TRM_ASSERT(OneDecision_A, !(take_ticket && take_lock))
  `TRM_ASSERT(InvalidateOnlyIdleLines_A, (line_inval_o & line_busy_i) == '0)
  `TRM_ASSERT_KNOWN(ReqValidKnown_A, req_valid_i)
  `TRM_ASSERT_KNOWN(RelValidKnown_A, rel_valid_i)
  `TRM_ASSERT_KNOWN(GntReadyKnown_A, gnt_ready_i)
  `TRM_PROVE(ReturnsFitFreeList_A, !rel_fire || returned_ready)
  `TRM_PROVE(FreeNumbersCounted_A, 32'($countones(held_q)) + 32'(returned_count) == 32'(fresh_q))

  // Grant progress of the oldest request. It is counted only in cycles in
  // which its lines are idle, a grant number and the grant output are free,
  // and a lock or an open bucket with room is there for it.
`ifndef SYNTHESIS
  localparam int unsigned GrantBound = 1;

  logic head_free_to_go;
  logic [1:0] grant_wait_q;

  assign head_free_to_go = head_valid_q && head_clear && gnt_free && free_id_valid
                           && (head_lock_q || ((head_cached || head_closed_i) && free_slot_valid)
                               || (!head_cached && !head_closed_i && head_room_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_wait_q <= '0;
    end else if (!head_free_to_go || grant) begin
      grant_wait_q <= '0;
    end else if (grant_wait_q != '1) begin
      grant_wait_q <= grant_wait_q + 1'b1;
    end
  end
`endif

  `TRM_PROVE(GrantWithinBound_A, 32'(grant_wait_q) <= GrantBound)

  // FIFO counts only size the FIFOs
  logic unused_count;
  assign unused_count = ^{fifo_count, returned_count};

endmodule
