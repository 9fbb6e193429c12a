// Counter trigger slot invariants

`include "trm_assert.svh"

module fv_trm_counter_release_inv
  import trm_pkg::*;
  import trm_counter_pkg::*;
#(
    parameter int unsigned Slots = 4
) (
    input logic                                                 clk_i,
    input logic                                                 rst_ni,
    input logic  [$clog2(Slots + 1)-1:0]                        fresh_q,
    input logic  [            Slots-1:0]                        in_use_q,
    input logic  [            Slots-1:0]                        queued_q,
    input logic                                                 read_q,
    input logic                                                 answer_read_q,
    input slot_t                                                read_slot_q,
    input logic  [            Slots-1:0][$clog2(Slots + 2)-1:0] release_wait_q
);

  localparam int unsigned TallyW = $clog2(Slots + 3) + 1;
  localparam int unsigned OutDepth = 3;
  localparam int unsigned SpareDepth = 2;
  localparam int unsigned AddrW = $clog2(Slots);

  typedef logic [TallyW-1:0] tally_t;
  typedef logic [TallyW-1:0] place_t;

  // Low in the first cycle after reset only
  logic started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  // Entries of each buffer by slot number
  tally_t fresh_has[Slots];
  tally_t spare_has[Slots];
  tally_t recycle_has[Slots];
  tally_t queue_has[Slots];

  // Place of each slot in the release queue
  place_t queue_place[Slots];

  // Entries that name no slot
  logic spare_wild;
  logic recycle_wild;
  logic queue_wild;

  // Pointer distances of the two RAM FIFOs and the two flop FIFOs
  logic [AddrW:0] recycle_ram_count;
  logic [AddrW:0] queue_ram_count;
  logic [1:0] spare_expected_write;
  logic [1:0] out_expected_write;

  assign recycle_ram_count = (AddrW + 1)'(u_recycle.ram_write_ptr_q - u_recycle.ram_read_ptr_q);
  assign queue_ram_count = (AddrW + 1)'(u_queue.ram_write_ptr_q - u_queue.ram_read_ptr_q);
  assign spare_expected_write = 2'((32'(u_spare.read_ptr_q) + 32'(u_spare.count_q)) % SpareDepth);
  assign out_expected_write = 2'((32'(u_out.read_ptr_q) + 32'(u_out.count_q)) % OutDepth);

  always_comb begin
    slot_t value;
    logic held;
    logic [AddrW-1:0] offset;

    for (int unsigned v = 0; v < Slots; v++) begin
      queue_place[v] = '0;
      fresh_has[v] = tally_t'(32'(fresh_q) <= v);
      spare_has[v] = '0;
      recycle_has[v] = '0;
      queue_has[v] = '0;
    end
    spare_wild = 1'b0;
    recycle_wild = 1'b0;
    queue_wild = 1'b0;

    // Spare slots, oldest at the read pointer
    for (int unsigned i = 0; i < SpareDepth; i++) begin
      held  = (32'(u_spare.count_q) > i);
      value = u_spare.storage_q[(32'(u_spare.read_ptr_q)+i)%SpareDepth];
      spare_wild |= held && (32'(value) >= Slots);
      for (int unsigned v = 0; v < Slots; v++) begin
        spare_has[v] += tally_t'(held && (32'(value) == v));
      end
    end

    // Output registers of the recycle queue, shown from the RAM while a read lands
    for (int unsigned s = 0; s < 2; s++) begin
      held = (u_recycle.allocated_q == 2'd2) || ((u_recycle.allocated_q == 2'd1) && (u_recycle.head_q == 1'(s)));
      value = (u_recycle.pending_q && (u_recycle.pending_slot_q == 1'(s))) ?
          u_recycle.u_ram.gen_flops.rdata_q : u_recycle.slot_q[s];
      recycle_wild |= held && (32'(value) >= Slots);
      for (int unsigned v = 0; v < Slots; v++) begin
        recycle_has[v] += tally_t'(held && (32'(value) == v));
      end
    end

    // Recycle RAM words between the read and write pointers. The words are
    // read from the flop array of the RAM wrapper, so this module does not
    // build with the RAM macros.
    for (int unsigned a = 0; a < Slots; a++) begin
      offset = AddrW'(a - 32'(u_recycle.ram_read_ptr_q));
      held   = ((AddrW + 1)'(offset) < recycle_ram_count);
      value  = u_recycle.u_ram.gen_flops.storage_q[a];
      recycle_wild |= held && (32'(value) >= Slots);
      for (int unsigned v = 0; v < Slots; v++) begin
        recycle_has[v] += tally_t'(held && (32'(value) == v));
      end
    end

    // Release queue, output registers and RAM alike
    for (int unsigned s = 0; s < 2; s++) begin
      held = (u_queue.allocated_q == 2'd2) || ((u_queue.allocated_q == 2'd1) && (u_queue.head_q == 1'(s)));
      value = (u_queue.pending_q && (u_queue.pending_slot_q == 1'(s))) ?
          u_queue.u_ram.gen_flops.rdata_q : u_queue.slot_q[s];
      queue_wild |= held && (32'(value) >= Slots);
      for (int unsigned v = 0; v < Slots; v++) begin
        queue_has[v] += tally_t'(held && (32'(value) == v));
        if (held && (32'(value) == v)) begin
          queue_place[v] = place_t'(u_queue.head_q != 1'(s));
        end
      end
    end
    for (int unsigned a = 0; a < Slots; a++) begin
      offset = AddrW'(a - 32'(u_queue.ram_read_ptr_q));
      held   = ((AddrW + 1)'(offset) < queue_ram_count);
      value  = u_queue.u_ram.gen_flops.storage_q[a];
      queue_wild |= held && (32'(value) >= Slots);
      for (int unsigned v = 0; v < Slots; v++) begin
        queue_has[v] += tally_t'(held && (32'(value) == v));
        if (held && (32'(value) == v)) begin
          queue_place[v] = place_t'(u_queue.allocated_q) + place_t'(offset);
        end
      end
    end

  end

  // Every slot is exactly one of fresh, spare, recycled or in use
  logic [Slots-1:0] slot_placed;
  logic [Slots-1:0] release_placed;

  for (genvar v = 0; v < Slots; v++) begin : g_slot
    assign slot_placed[v] = (fresh_has[v] + spare_has[v] + recycle_has[v] + tally_t'(in_use_q[v]) == tally_t'(1));
    assign release_placed[v] = (queue_has[v] == tally_t'(queued_q[v])) && (!queued_q[v] || in_use_q[v]);
  end

  `TRM_PROVE(FreshInRange_A, 32'(fresh_q) <= Slots)
  `TRM_PROVE(SlotPlacedOnce_A, slot_placed == '1)
  `TRM_PROVE(ReleasePlacedOnce_A, release_placed == '1)
  `TRM_PROVE(FreeEntriesInRange_A, !spare_wild && !recycle_wild)
  `TRM_PROVE(ReleaseEntriesInRange_A, !queue_wild)
  `TRM_PROVE(OutputOccupancy_A, 32'(u_out.count_q) + 32'(read_q) <= OutDepth)

  // A slot being read is held in use until the next cycle frees it, and it
  // has already left the queue. The two reads share one port.
  `TRM_PROVE(OneReadAtOnce_A, !(read_q && answer_read_q))
  `TRM_PROVE(
      ReadSlotInUse_A,
      !(read_q || answer_read_q) || ((32'(read_slot_q) < Slots) && in_use_q[read_slot_q] && !queued_q[read_slot_q]))

  // A queued release has waited no longer than the bound less the counted
  // cycles it still needs, one for each entry ahead of it and one for its
  // own read. A release that has left the queue is in bound.
  logic [Slots-1:0] wait_in_bound;

  for (genvar v = 0; v < Slots; v++) begin : g_wait
    assign wait_in_bound[v] = queued_q[v] ? (32'(release_wait_q[v]) + 32'(queue_place[v]) + 1 <= Slots)
                                          : (32'(release_wait_q[v]) <= Slots);
  end

  `TRM_PROVE(WaitLeavesRoom_A, wait_in_bound == '1)

  // Pointers and counts of each buffer
  `TRM_PROVE(
      SpareShape_A,
      (32'(u_spare.count_q) <= SpareDepth) && (u_spare.write_ptr_q == 1'(spare_expected_write)) && (!started_q || (u_spare.ready_q == (32'(u_spare.count_q) != SpareDepth))))
  `TRM_PROVE(
      OutShape_A,
      (32'(u_out.count_q) <= OutDepth) && (32'(u_out.read_ptr_q) < OutDepth) && (u_out.write_ptr_q == out_expected_write) && (!started_q || (u_out.ready_q == (32'(u_out.count_q) != OutDepth))))
  `TRM_PROVE(
      RecycleShape_A,
      (32'(recycle_ram_count) <= Slots) && (u_recycle.allocated_q <= 2'd2) && (32'(u_recycle.count_q) == 32'(recycle_ram_count) + 32'(u_recycle.allocated_q)) && ((recycle_ram_count == '0) || (u_recycle.allocated_q != '0)) && (u_recycle.tail_q == (u_recycle.head_q ^ u_recycle.allocated_q[0])) && (!u_recycle.pending_q || ((u_recycle.allocated_q != '0) && (u_recycle.pending_slot_q == !u_recycle.tail_q))) && (!started_q || (u_recycle.ready_q == (32'(u_recycle.count_q) != Slots))))
  `TRM_PROVE(
      QueueShape_A,
      (32'(queue_ram_count) <= Slots) && (u_queue.allocated_q <= 2'd2) && (32'(u_queue.count_q) == 32'(queue_ram_count) + 32'(u_queue.allocated_q)) && ((queue_ram_count == '0) || (u_queue.allocated_q != '0)) && (u_queue.tail_q == (u_queue.head_q ^ u_queue.allocated_q[0])) && (!u_queue.pending_q || ((u_queue.allocated_q != '0) && (u_queue.pending_slot_q == !u_queue.tail_q))) && (!started_q || (u_queue.ready_q == (32'(u_queue.count_q) != Slots))))

  // The first cycle after reset holds the reset state
  `TRM_PROVE(
      FirstCycleEmpty_A,
      started_q || ((fresh_q == '0) && (in_use_q == '0) && (queued_q == '0) && !read_q && !answer_read_q && (u_spare.count_q == '0) && (u_out.count_q == '0) && (u_recycle.count_q == '0) && (u_queue.count_q == '0) && !u_spare.ready_q && !u_out.ready_q && !u_recycle.ready_q && !u_queue.ready_q && (u_recycle.allocated_q == '0) && (u_queue.allocated_q == '0) && !u_recycle.pending_q && !u_queue.pending_q && (u_recycle.ram_write_ptr_q == u_recycle.ram_read_ptr_q) && (u_queue.ram_write_ptr_q == u_queue.ram_read_ptr_q) && (u_spare.write_ptr_q == '0) && (u_spare.read_ptr_q == '0) && (u_out.write_ptr_q == '0) && (u_out.read_ptr_q == '0) && (u_recycle.head_q == u_recycle.tail_q) && (u_queue.head_q == u_queue.tail_q)))

endmodule

bind trm_counter_release fv_trm_counter_release_inv #(
    .Slots(Slots)
) u_release_inv (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .fresh_q       (fresh_q),
    .in_use_q      (in_use_q),
    .queued_q      (queued_q),
    .read_q        (read_q),
    .answer_read_q (answer_read_q),
    .read_slot_q   (read_entry_q),
    .release_wait_q(release_wait_q)
);
