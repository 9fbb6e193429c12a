// Front end ring fetch

`include "trm_assert.svh"

module trm_frontend_fetch
  import trm_pkg::*;
  import trm_frontend_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clk_en_i,

    input logic [NumQueues-1:0]                queue_fetch_i,
    input logic [NumQueues-1:0][CmdCountW-1:0] queue_held_i,
    input logic [NumQueues-1:0]                queue_waiting_i,
    input logic [  CreditW-1:0]                free_credits_i,

    output logic                   commit_valid_o,
    output logic [     QueueW-1:0] commit_queue_o,
    output logic [FetchCountW-1:0] commit_count_o,

    input logic              read_done_valid_i,
    input logic [QueueW-1:0] read_done_queue_i,

    input logic                  giveback_valid_i,
    input logic [    QueueW-1:0] giveback_queue_i,
    input logic [RingIndexW-1:0] giveback_index_i,

    input  logic                  cfg_enable_i,
    input  logic                  cfg_doorbell_i,
    input  logic                  cfg_base_lo_we_i,
    input  logic                  cfg_base_hi_we_i,
    input  logic                  cfg_size_we_i,
    input  logic [    QueueW-1:0] cfg_queue_i,
    input  logic [  RegDataW-1:0] cfg_wdata_i,
    output logic [RingIndexW-1:0] cfg_producer_o,
    output logic [           3:0] cfg_size_o,
    output logic                  cfg_busy_o,
    input  logic                  base_read_i,
    output logic                  base_read_grant_o,
    output logic [     AddrW-1:0] base_o,

    output logic        fetch_req_valid_o,
    input  logic        fetch_req_ready_i,
    output trm_rd_req_t fetch_req_o,

    output logic         read_valid_o,
    input  logic         read_pop_i,
    output trm_fe_read_t read_o,
    output logic         read_stale_o,

    output logic idle_o
);

  localparam int unsigned RingSizeW = 4;
  localparam int unsigned BaseLoW = 26;
  localparam int unsigned BaseHiW = 32;
  localparam int unsigned PosW = RingIndexW;
  localparam int unsigned ReqFifoDepth = 4;
  localparam int unsigned ReqCountW = $clog2(ReqFifoDepth + 1);
  localparam int unsigned ReadFifoCountW = $clog2(OutstandingReads + 1);
  localparam logic [FetchCountW-1:0] MaxFetch = FetchCountW'(CmdsPerFetch);
  localparam logic [ReadCountW-1:0] MaxReads = ReadCountW'(FetchReadsPerQueue);
  localparam logic [CmdCountW-1:0] MaxHeld = CmdCountW'(CmdPerQueue);
  localparam int unsigned CmdsPerBlock = 4;
  localparam int unsigned BlockW = $clog2(CmdsPerBlock);
  localparam int unsigned BlockRestW = BlockW + 1;

  // Per-queue fetch state
  logic [RingIndexW-1:0] producer_q[NumQueues];
  logic [RingIndexW-1:0] fetch_index_q[NumQueues];
  logic [RingSizeW-1:0] ring_size_q[NumQueues];
  logic [1:0] base_block_q[NumQueues];

  // The ring base RAMs are not cleared, so a half never written since reset
  // reads as zero
  logic [NumQueues-1:0] base_lo_set_q;
  logic [NumQueues-1:0] base_hi_set_q;
  logic [BaseLoW-1:0] base_lo;
  logic [BaseHiW-1:0] base_hi;
  logic [QueueW-1:0] base_queue;
  logic [NumQueues-1:0] pending_q;
  logic [ReadCountW-1:0] reads_q[NumQueues];
  logic [ReadCountW-1:0] stale_q[NumQueues];

  // Pipeline
  logic [NumQueues-1:0] request;
  logic [BlockRestW-1:0] block_rest[NumQueues];
  logic [NumQueues-1:0] busy;
  logic grant_valid;
  logic [QueueW-1:0] grant_queue;
  // The fetch pipeline uses the grant index only
  // verilator lint_off UNUSEDSIGNAL
  logic [NumQueues-1:0] grant_onehot;
  // verilator lint_on UNUSEDSIGNAL
  logic take;

  logic f1_valid_q;
  logic [QueueW-1:0] f1_queue_q;
  logic [RingIndexW-1:0] f1_producer_q;
  logic [RingIndexW-1:0] f1_index_q;
  logic [RingSizeW-1:0] f1_size_q;
  logic [BlockW-1:0] f1_block_q;
  logic [CmdCountW-1:0] f1_held_q;

  logic f2_valid_q;
  logic [QueueW-1:0] f2_queue_q;
  logic [FetchCountW-1:0] f2_count_q;
  logic [RingIndexW-1:0] f2_index_q;
  logic [PosW-1:0] f2_pos_q;
  logic commit;

  logic f3_valid_q;
  logic [AddrW-1:6] f3_base_q;
  logic [PosW-1:0] f3_pos_q;
  logic [FetchCountW-1:0] f3_count_q;

  // Ring base RAMs
  logic base_re;
  logic [QueueW-1:0] base_raddr;
  logic [BaseLoW-1:0] base_lo_rdata;
  logic [BaseHiW-1:0] base_hi_rdata;

  // FIFOs
  trm_rd_req_t req_in;
  logic req_push;
  logic req_in_ready;
  logic [ReqCountW-1:0] req_count;
  logic req_out_valid;
  logic read_push;
  logic read_in_ready;
  trm_fe_read_t read_in;
  logic [ReadFifoCountW-1:0] read_count;

  // ---------------------------------------------------------------------------
  // Queue choice
  // ---------------------------------------------------------------------------

  // Offset of the next command in its 256-byte block of the host address
  function automatic logic [BlockW-1:0] block_offset(
      logic [BlockW-1:0] base_block, logic [BlockW-1:0] index, logic [RingSizeW-1:0] size);
    logic [BlockW-1:0] index_mask;
    index_mask = (size == '0) ? 2'b00 : ((size == RingSizeW'(1)) ? 2'b01 : 2'b11);
    return base_block + (index & index_mask);
  endfunction

  // Queues in flight in the pipeline wait their turn, and a waiting queue
  // fetches nothing.
  // A queue with reads in flight also waits until its cap has room for the
  // rest of its block. A read cut short by the cap would leave the later reads
  // off the block boundary, and the short reads cost fetch rate. A queue with
  // no read in flight fills its cap, because nothing else of it will land.
  always_comb begin
    for (int queue = 0; queue < NumQueues; queue++) begin
      block_rest[queue] = BlockRestW'(CmdsPerBlock) - BlockRestW'(
          block_offset(base_block_q[queue], fetch_index_q[queue][BlockW-1:0], ring_size_q[queue]));
      busy[queue] = (f1_valid_q && f1_queue_q == QueueW'(queue)) ||
          (f2_valid_q && f2_queue_q == QueueW'(queue));
      request[queue] = queue_fetch_i[queue] && pending_q[queue] && !busy[queue] &&
          (reads_q[queue] < MaxReads) && (queue_held_i[queue] < MaxHeld) &&
          ((reads_q[queue] == '0) ||
           (queue_held_i[queue] <= MaxHeld - CmdCountW'(block_rest[queue]))) &&
          !queue_waiting_i[queue];
    end
  end

  trm_frontend_arb #(
      .N        (NumQueues),
      .GroupSize(16)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (request),
      .take_i     (take),
      .gnt_valid_o(grant_valid),
      .gnt_o      (grant_onehot),
      .gnt_idx_o  (grant_queue)
  );

  // A register read of the ring base takes the RAM port for a cycle
  assign take = grant_valid && !base_read_i;

  // A give-back cancels a read of its queue that has not been sent
  logic f1_cancel;
  logic f2_cancel;

  assign f1_cancel = giveback_valid_i && (giveback_queue_i == f1_queue_q);
  assign f2_cancel = giveback_valid_i && (giveback_queue_i == f2_queue_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_valid_q <= 1'b0;
      f1_queue_q <= '0;
    end else begin
      // A give-back in the grant cycle moves the fetch index under the grant
      f1_valid_q <= take && !(giveback_valid_i && (giveback_queue_i == grant_queue));
      if (take) begin
        f1_queue_q <= grant_queue;
      end
    end
  end

  // Take the queue's fetch state with the grant, to keep every per-queue
  // selection off the size path. A doorbell in the grant cycle is missed,
  // which only shortens this read, because the queue stays pending. Nothing
  // else of a granted queue moves its fetch index before stage 2, and its
  // held count can only fall until then, because only its own commit raises
  // it, so the count taken here is safe for the cap.
  always_ff @(posedge clk_i) begin
    if (take) begin
      f1_producer_q <= producer_q[grant_queue];
      f1_index_q <= fetch_index_q[grant_queue];
      f1_size_q <= ring_size_q[grant_queue];
      f1_block_q <= base_block_q[grant_queue];
      f1_held_q <= queue_held_i[grant_queue];
    end
  end

  // ---------------------------------------------------------------------------
  // Read size
  // ---------------------------------------------------------------------------

  logic [RingIndexW-1:0] f1_producer;
  logic [RingIndexW-1:0] f1_index;
  logic [RingSizeW-1:0] f1_size;
  logic [RingIndexW:0] f1_ring_commands;
  logic [PosW-1:0] f1_pos;
  logic [RingIndexW-1:0] f1_available;
  logic [RingIndexW:0] f1_to_end;
  logic [CmdCountW-1:0] f1_room;
  logic [2:0] f1_block_used;
  logic [FetchCountW-1:0] f1_count;

  function automatic logic [FetchCountW-1:0] cap_fetch(logic [RingIndexW:0] value);
    return (value >= (RingIndexW + 1)'(CmdsPerFetch)) ? MaxFetch : FetchCountW'(value);
  endfunction

  function automatic logic [FetchCountW-1:0] min_fetch(logic [FetchCountW-1:0] a,
                                                       logic [FetchCountW-1:0] b);
    return (a < b) ? a : b;
  endfunction

  assign f1_producer = f1_producer_q;
  assign f1_index = f1_index_q;
  assign f1_size = f1_size_q;
  assign f1_ring_commands = (RingIndexW + 1)'(1) << f1_size;
  assign f1_pos = f1_index & PosW'(f1_ring_commands - 1'b1);
  assign f1_available = f1_producer - f1_index;
  assign f1_to_end = f1_ring_commands - (RingIndexW + 1)'(f1_pos);
  assign f1_room = MaxHeld - f1_held_q;

  // Stop at the next 256-byte block of the host address
  assign f1_block_used = {1'b0, f1_block_q + f1_pos[1:0]};
  assign f1_count = min_fetch(
      min_fetch(
          cap_fetch({1'b0, f1_available}), cap_fetch(f1_to_end)
      ),
      min_fetch(
          cap_fetch((RingIndexW + 1)'(f1_room)), FetchCountW'(3'd4 - f1_block_used))
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f2_valid_q <= 1'b0;
      f2_queue_q <= '0;
      f2_count_q <= '0;
      f2_index_q <= '0;
      f2_pos_q   <= '0;
    end else begin
      f2_valid_q <= f1_valid_q && !f1_cancel;
      if (f1_valid_q) begin
        f2_queue_q <= f1_queue_q;
        f2_count_q <= f1_count;
        f2_index_q <= f1_index;
        f2_pos_q   <= f1_pos;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Commit
  // ---------------------------------------------------------------------------

  logic req_room;
  logic [RingIndexW-1:0] f2_next_index;
  logic f2_more;

  assign req_room = (32'(req_count) + 32'(f3_valid_q)) < ReqFifoDepth;
  assign commit = f2_valid_q && !f2_cancel && (f2_count_q != '0) && queue_fetch_i[f2_queue_q] &&
      req_room &&
      read_in_ready && (free_credits_i >= CreditW'(f2_count_q));
  assign f2_next_index = f2_index_q + RingIndexW'(f2_count_q);
  assign f2_more = commit ? (f2_next_index != producer_q[f2_queue_q]) :
      (f2_index_q != producer_q[f2_queue_q]);

  assign commit_valid_o = commit;
  assign commit_queue_o = f2_queue_q;
  assign commit_count_o = f2_count_q;

  assign read_push = commit;
  assign read_in.queue = f2_queue_q;
  assign read_in.index = f2_index_q;
  assign read_in.count = f2_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f3_valid_q <= 1'b0;
    end else begin
      f3_valid_q <= commit;
    end
  end

  // Hold the ring base for the address add
  always_ff @(posedge clk_i) begin
    if (commit) begin
      f3_base_q  <= {base_hi, base_lo};
      f3_pos_q   <= f2_pos_q;
      f3_count_q <= f2_count_q;
    end
  end

  assign req_push = f3_valid_q;
  assign req_in.addr = {f3_base_q + (AddrW - 6)'(f3_pos_q), 6'b0};
  assign req_in.beats = BurstBeatsW'(f3_count_q);

  // ---------------------------------------------------------------------------
  // Per-queue state
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int queue = 0; queue < NumQueues; queue++) begin
        producer_q[queue] <= '0;
        fetch_index_q[queue] <= '0;
        ring_size_q[queue] <= '0;
        base_block_q[queue] <= '0;
        reads_q[queue] <= '0;
        stale_q[queue] <= '0;
      end
      pending_q <= '0;
    end else begin
      for (int queue = 0; queue < NumQueues; queue++) begin
        logic done;
        logic giveback;
        done = read_done_valid_i && (read_done_queue_i == QueueW'(queue));
        giveback = giveback_valid_i && (giveback_queue_i == QueueW'(queue));

        // Reads outstanding
        if (commit && f2_queue_q == QueueW'(queue)) begin
          if (!(read_done_valid_i && read_done_queue_i == QueueW'(queue))) begin
            reads_q[queue] <= reads_q[queue] + 1'b1;
          end
        end else if (read_done_valid_i && read_done_queue_i == QueueW'(queue)) begin
          reads_q[queue] <= reads_q[queue] - 1'b1;
        end

        // Mark every read in flight stale at a give-back. Reads of a queue
        // land in order, so the next ones of the queue to finish are these.
        if (giveback) begin
          stale_q[queue] <= reads_q[queue] - ReadCountW'(done);
        end else if (done && (stale_q[queue] != '0)) begin
          stale_q[queue] <= stale_q[queue] - 1'b1;
        end

        // Fetch index and pending flag
        if (f2_valid_q && f2_queue_q == QueueW'(queue)) begin
          if (commit) begin
            fetch_index_q[queue] <= f2_next_index;
          end
          if (commit || f2_count_q == '0) begin
            pending_q[queue] <= f2_more;
          end
        end

        // Rewind to the first command given back
        if (giveback) begin
          fetch_index_q[queue] <= giveback_index_i;
          pending_q[queue] <= 1'b1;
        end

        // Register writes, a doorbell last so that it wins over the pipeline
        if (cfg_queue_i == QueueW'(queue)) begin
          if (cfg_enable_i) begin
            producer_q[queue] <= '0;
            fetch_index_q[queue] <= '0;
            pending_q[queue] <= 1'b0;
          end
          if (cfg_doorbell_i) begin
            producer_q[queue] <= cfg_wdata_i[RingIndexW-1:0];
            pending_q[queue]  <= 1'b1;
          end
          if (cfg_size_we_i) begin
            ring_size_q[queue] <= cfg_wdata_i[RingSizeW-1:0];
          end
          if (cfg_base_lo_we_i) begin
            base_block_q[queue] <= cfg_wdata_i[7:6];
          end
        end
      end
    end
  end

  assign read_stale_o = (stale_q[read_o.queue] != '0);

  assign cfg_producer_o = producer_q[cfg_queue_i];
  assign cfg_size_o = ring_size_q[cfg_queue_i];
  assign cfg_busy_o = busy[cfg_queue_i];

  // ---------------------------------------------------------------------------
  // Ring base RAMs
  // ---------------------------------------------------------------------------

  assign base_read_grant_o = base_read_i && !f1_valid_q;
  assign base_re = f1_valid_q || base_read_grant_o;
  assign base_raddr = f1_valid_q ? f1_queue_q : cfg_queue_i;
  // The RAM data belongs to the queue of stage 2, or to the register read
  // when stage 2 is empty
  assign base_queue = f2_valid_q ? f2_queue_q : cfg_queue_i;
  assign base_lo = base_lo_set_q[base_queue] ? base_lo_rdata : '0;
  assign base_hi = base_hi_set_q[base_queue] ? base_hi_rdata : '0;
  assign base_o = {base_hi, base_lo, 6'b0};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_lo_set_q <= '0;
      base_hi_set_q <= '0;
    end else begin
      if (cfg_base_lo_we_i) begin
        base_lo_set_q[cfg_queue_i] <= 1'b1;
      end
      if (cfg_base_hi_we_i) begin
        base_hi_set_q[cfg_queue_i] <= 1'b1;
      end
    end
  end

  trm_ram_1r1w #(
      .Width(BaseLoW),
      .Depth(NumQueues)
  ) u_base_lo (
      .clk_i  (clk_i),
      .we_i   (cfg_base_lo_we_i),
      .waddr_i(cfg_queue_i),
      .wdata_i(cfg_wdata_i[31:6]),
      .re_i   (base_re),
      .raddr_i(base_raddr),
      .rdata_o(base_lo_rdata)
  );

  trm_ram_1r1w #(
      .Width(BaseHiW),
      .Depth(NumQueues)
  ) u_base_hi (
      .clk_i  (clk_i),
      .we_i   (cfg_base_hi_we_i),
      .waddr_i(cfg_queue_i),
      .wdata_i(cfg_wdata_i),
      .re_i   (base_re),
      .raddr_i(base_raddr),
      .rdata_o(base_hi_rdata)
  );

  // ---------------------------------------------------------------------------
  // Host read requests and reads in flight
  // ---------------------------------------------------------------------------

  trm_fifo #(
      .Width($bits(trm_rd_req_t)),
      .Depth(ReqFifoDepth)
  ) u_req_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (req_push),
      .in_ready_o (req_in_ready),
      .in_data_i  (req_in),
      .out_valid_o(req_out_valid),
      .out_ready_i(fetch_req_ready_i && clk_en_i),
      .out_data_o (fetch_req_o),
      .count_o    (req_count)
  );

  assign fetch_req_valid_o = req_out_valid && clk_en_i;

  trm_fifo #(
      .Width($bits(trm_fe_read_t)),
      .Depth(OutstandingReads)
  ) u_read_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (read_push),
      .in_ready_o (read_in_ready),
      .in_data_i  (read_in),
      .out_valid_o(read_valid_o),
      .out_ready_i(read_pop_i),
      .out_data_o (read_o),
      .count_o    (read_count)
  );

  assign idle_o = !f1_valid_q && !f2_valid_q && !f3_valid_q && (req_count == '0) &&
      (read_count == '0) && ((pending_q & queue_fetch_i) == '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `TRM_ASSERT_STABLE_VALID(FetchReqHeld_A, fetch_req_valid_o, fetch_req_ready_i, fetch_req_o)
  `TRM_ASSERT(FetchReqBeats_A, fetch_req_valid_o |-> (fetch_req_o.beats inside {[1 : 4]}))
  `TRM_ASSERT(FetchReqInBlock_A,
              fetch_req_valid_o |-> (32'(fetch_req_o.addr[7:6]) + 32'(fetch_req_o.beats) <= 4))
  `TRM_ASSERT(ReqFifoNoOverflow_A, req_push |-> req_in_ready)
  `TRM_ASSERT(ReadPopValid_A, read_pop_i |-> read_valid_o)
  `TRM_ASSERT(ReadDoneKnownQueue_A, read_done_valid_i |-> reads_q[read_done_queue_i] != '0)
  `TRM_ASSERT(
      CommitWithinCaps_A,
      commit |-> (reads_q[f2_queue_q] < MaxReads) && (32'(queue_held_i[f2_queue_q]) + 32'(f2_count_q) <= CmdPerQueue))
  `TRM_ASSERT(BaseReadPortFree_A, base_read_grant_o |-> !f1_valid_q)
  `TRM_ASSERT(HeldOnlyFalls_A, f1_valid_q |-> (queue_held_i[f1_queue_q] <= f1_held_q))
  `TRM_ASSERT(
      RoomForBlock_A,
      f1_valid_q && (reads_q[f1_queue_q] != '0) |-> (f1_room >= CmdCountW'(3'd4 - f1_block_used)))
  `TRM_ASSERT(GivebackNotCommitted_A,
              commit |-> !(giveback_valid_i && giveback_queue_i == f2_queue_q))
  for (genvar queue = 0; queue < NumQueues; queue++) begin : g_check
    `TRM_ASSERT(ReadsInRange_A, reads_q[queue] <= MaxReads)
    `TRM_ASSERT(StaleWithinReads_A, stale_q[queue] <= reads_q[queue])
  end

endmodule
