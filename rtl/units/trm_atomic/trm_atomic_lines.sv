// Atomic cache lines and fills

`include "trm_assert.svh"

module trm_atomic_lines
  import trm_pkg::*;
  import trm_atomic_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clk_en_i,

    // Allocation of a line to a missing host line
    input logic                           alloc_i,
    input logic               [LineW-1:0] alloc_line_i,
    input trm_ato_line_addr_t             alloc_addr_i,
    input logic               [WaitW-1:0] alloc_owner_i,

    // Operation issued on a line, which also makes it the most recent
    input logic             issue_i,
    input logic [LineW-1:0] issue_line_i,

    // Line that the decide stage may issue on this cycle
    input logic [CacheLines-1:0] decide_line_i,

    // Write-through responses
    input logic             done_i,
    input logic [LineW-1:0] done_line_i,
    input logic             done_error_i,

    // Invalidation by the interlock, and marks of a software invalidation
    input logic [CacheLines-1:0] lock_inval_i,
    input logic                  mark_i,

    // Blocks that the interlock covers
    input logic [BlockW-1:0] lock_block_i[NumLocks],

    // Locks granted, which hold a fill of their block
    input logic [NumLocks-1:0] lock_granted_i,

    // Fills not yet issued with their ticket buckets, the oldest one's block,
    // and whether its bucket is empty
    output logic [CacheLines-1:0] fill_wait_o,
    output logic [   BucketW-1:0] fill_wait_bucket_o[CacheLines],
    output logic [    BlockW-1:0] fill_wait_block_o,
    input  logic                  fill_clear_i,

    // Fill reads
    output logic         fill_req_valid_o,
    input  logic         fill_req_ready_i,
    output trm_rd_req_t  fill_req_o,
    input  logic         fill_data_valid_i,
    output logic         fill_data_ready_o,
    input  trm_rd_data_t fill_data_i,

    // Fill data into the line storage, which writeback owns when busy
    input  logic             writeback_busy_i,
    output logic             fill_write_o,
    output logic [LineW-1:0] fill_line_o,
    output logic [DataW-1:0] fill_data_o,
    output logic             fill_waiting_o,
    output logic             fill_error_o,
    output logic [WaitW-1:0] fill_owner_o,

    // Line state
    output trm_ato_line_addr_t                   line_addr_o   [CacheLines],
    output logic               [ CacheLines-1:0] line_alloc_o,
    output logic               [ CacheLines-1:0] line_ready_o,
    output logic               [ CacheLines-1:0] line_hold_o,
    output logic               [ CacheLines-1:0] line_busy_o,
    output logic                                 victim_valid_o,
    output logic               [      LineW-1:0] victim_line_o,
    output logic               [ FillCountW-1:0] fill_count_o,
    output logic                                 fill_room_o,
    output logic               [ValidCountW-1:0] valid_count_o,
    output logic                                 marked_o,
    output logic                                 busy_o
);

  localparam logic [FillCountW-1:0] FillLimit = FillCountW'(MaxFills);
  localparam int unsigned FillQueueW = LineW + LineAddrW;
  localparam int unsigned FillFifoCountW = $clog2(MaxFills + 1);

  logic running_q;

  trm_ato_line_addr_t line_addr_q[CacheLines];
  logic [CacheLines-1:0] alloc_q, alloc_d;
  logic [CacheLines-1:0] ready_q, ready_d;
  logic [CacheLines-1:0] drain_q, drain_d;
  logic [CacheLines-1:0] mark_q, mark_d;
  logic [CacheLines-1:0] fill_busy_q, fill_busy_d;
  logic [CacheLines-1:0] fresh_q, fresh_d;
  logic [WorkCountW-1:0] work_q[CacheLines];
  logic [WaitW-1:0] owner_q[CacheLines];
  logic [CacheLines-1:0] idle;
  logic [CacheLines-1:0] issued;
  logic issued_q;
  logic [CacheLines-1:0] issued_lines_q;
  logic touched_q;
  logic [LineW-1:0] touched_line_q;
  logic [CacheLines-1:0] evictable;
  logic [CacheLines-1:0] drained_line;
  logic [FillCountW-1:0] fill_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Fill queue and fill requests
  // ---------------------------------------------------------------------------

  logic                                    queue_valid;
  logic                                    queue_ready;
  logic                                    queue_pop;
  logic               [    FillQueueW-1:0] queue_head;
  logic               [         LineW-1:0] queue_line;
  trm_ato_line_addr_t                      queue_addr;
  logic               [FillFifoCountW-1:0] queue_count;
  logic                                    queue_locked;
  logic                                    fill_req_valid_q;
  trm_rd_req_t                             fill_req_q;
  logic                                    fill_req_fire;
  logic                                    flight_valid;
  logic                                    flight_ready;
  logic               [         LineW-1:0] flight_line;
  logic               [FillFifoCountW-1:0] flight_count;
  logic                                    fill_fire;
  logic                                    fill_ok;
  logic                                    fill_bad;

  // Queue fills in allocation order
  trm_fifo #(
      .Width(FillQueueW),
      .Depth(MaxFills)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (alloc_i),
      .in_ready_o (queue_ready),
      .in_data_i  ({alloc_line_i, alloc_addr_i}),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_pop),
      .out_data_o (queue_head),
      .count_o    (queue_count)
  );

  assign {queue_line, queue_addr} = queue_head;

  // Hold the oldest fill in a register of its own. It is allocated at least
  // a cycle before it gets here, so it sees a ticket taken in the cycle of
  // its allocation.
  logic                           cand_valid_q;
  logic               [LineW-1:0] cand_line_q;
  trm_ato_line_addr_t             cand_addr_q;
  logic                           cand_pop;

  assign queue_pop = queue_valid && (!cand_valid_q || cand_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= 1'b0;
    end else if (queue_pop) begin
      cand_valid_q <= 1'b1;
    end else if (cand_pop) begin
      cand_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (queue_pop) begin
      cand_line_q <= queue_line;
      cand_addr_q <= queue_addr;
    end
  end

  // Hold a fill while a lock is granted on its block, or while tickets of its
  // bucket are out. A lock requested later waits for the fill instead,
  // because a filling line counts as busy.
  always_comb begin
    queue_locked = 1'b0;
    for (int unsigned k = 0; k < NumLocks; k++) begin
      if (lock_granted_i[k] && lock_block_i[k] == cand_addr_q[LineAddrW-1:LinesPerBlockW]) begin
        queue_locked = 1'b1;
      end
    end
  end

  assign fill_wait_block_o = cand_addr_q[LineAddrW-1:LinesPerBlockW];

  assign fill_req_fire = fill_req_valid_o && fill_req_ready_i;
  assign cand_pop = cand_valid_q && !queue_locked && fill_clear_i
                    && (!fill_req_valid_q || fill_req_fire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_req_valid_q <= 1'b0;
    end else if (cand_pop) begin
      fill_req_valid_q <= 1'b1;
    end else if (fill_req_fire) begin
      fill_req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cand_pop) begin
      fill_req_q.addr  <= {cand_addr_q, LineLsb'(0)};
      fill_req_q.beats <= BurstBeatsW'(1);
    end
  end

  assign fill_req_valid_o = clk_en_i && fill_req_valid_q;
  assign fill_req_o = fill_req_q;

  // Fills return in request order
  trm_fifo #(
      .Width(LineW),
      .Depth(MaxFills)
  ) u_flight (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (cand_pop),
      .in_ready_o (flight_ready),
      .in_data_i  (cand_line_q),
      .out_valid_o(flight_valid),
      .out_ready_i(fill_fire),
      .out_data_o (flight_line),
      .count_o    (flight_count)
  );

  // Take fill data in a cycle with no writeback, which the decide stage makes room for
  assign fill_data_ready_o = clk_en_i && running_q && flight_valid && !writeback_busy_i;
  assign fill_fire = fill_data_valid_i && fill_data_ready_o;
  assign fill_ok = fill_fire && (fill_data_i.resp == AxiOkay);
  assign fill_bad = fill_fire && (fill_data_i.resp != AxiOkay);
  assign fill_waiting_o = fill_data_valid_i && flight_valid && writeback_busy_i;

  assign fill_write_o = fill_ok;
  assign fill_line_o = flight_line;
  assign fill_data_o = fill_data_i.data;
  assign fill_error_o = fill_bad;
  assign fill_owner_o = owner_q[flight_line];

  // One beat per fill
  logic unused_last;
  assign unused_last = fill_data_i.last;

  // ---------------------------------------------------------------------------
  // Line state
  // ---------------------------------------------------------------------------

  // Count an issue a cycle later, off the decide stage's path, and keep its
  // line busy meanwhile. The line is kept as the decide stage's one-hot hit,
  // because decoding a line number here lies on the path from the victim
  // check to the lookup stage's load.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q  <= 1'b0;
      touched_q <= 1'b0;
    end else begin
      issued_q  <= issue_i;
      touched_q <= issue_i || alloc_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_i) begin
      issued_lines_q <= decide_line_i;
    end
    if (issue_i || alloc_i) begin
      touched_line_q <= alloc_i ? alloc_line_i : issue_line_i;
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < CacheLines; l++) begin
      issued[l] = issued_q && issued_lines_q[l];
      idle[l] = (work_q[l] == '0) && !issued[l];
      drained_line[l] = (drain_q[l] || mark_q[l]) && ready_q[l] && idle[l];
    end
  end

  // Update validity, fills and drains
  always_comb begin
    alloc_d = alloc_q;
    ready_d = ready_q;
    drain_d = drain_q;
    fill_busy_d = fill_busy_q;
    fresh_d = fresh_q;

    mark_d = mark_q;

    // Drop lines that the interlock takes and drained lines
    alloc_d = alloc_d & ~((lock_inval_i & ready_q) | drained_line);
    ready_d = ready_d & ~(lock_inval_i | drained_line);
    drain_d = drain_d & ~drained_line;

    // Mark every line with data or a fill issued. A fill that has not issued
    // reads the host after the request, so its line is left alone.
    if (mark_i) begin
      mark_d = mark_d | (alloc_q & ~fill_wait_o);
    end

    // A write-through error drains its line
    if (done_i && done_error_i) begin
      drain_d[done_line_i] = 1'b1;
    end

    // Fills in flight
    if (cand_pop) begin
      fill_busy_d[cand_line_q] = 1'b1;
    end
    if (fill_fire) begin
      fill_busy_d[flight_line] = 1'b0;
    end
    if (fill_ok) begin
      ready_d[flight_line] = 1'b1;
      fresh_d[flight_line] = 1'b1;
    end

    // A filled line is kept until an operation has used it
    fresh_d = fresh_d & ~issued;
    if (fill_bad) begin
      alloc_d[flight_line] = 1'b0;
    end

    // A mark goes with its line
    mark_d = mark_d & alloc_d;

    // A new allocation takes the line whatever was dropped from it
    if (alloc_i) begin
      alloc_d[alloc_line_i] = 1'b1;
      ready_d[alloc_line_i] = 1'b0;
      drain_d[alloc_line_i] = 1'b0;
      mark_d[alloc_line_i]  = 1'b0;
      fresh_d[alloc_line_i] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q <= '0;
      ready_q <= '0;
      drain_q <= '0;
      mark_q <= '0;
      fill_busy_q <= '0;
      fresh_q <= '0;
    end else begin
      alloc_q <= alloc_d;
      ready_q <= ready_d;
      drain_q <= drain_d;
      mark_q <= mark_d;
      fill_busy_q <= fill_busy_d;
      fresh_q <= fresh_d;
    end
  end

  // Count operations and write-throughs outstanding per line
  for (genvar l = 0; l < CacheLines; l++) begin : g_work
    logic add;
    logic sub;
    assign add = issued[l];
    assign sub = done_i && (done_line_i == LineW'(l));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        work_q[l] <= '0;
      end else if (add != sub) begin
        work_q[l] <= add ? work_q[l] + 1'b1 : work_q[l] - 1'b1;
      end
    end
  end

  // Tags, owners and buckets change only on allocation
  logic [BucketW-1:0] bucket_q[CacheLines];

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      line_addr_q[alloc_line_i] <= alloc_addr_i;
      owner_q[alloc_line_i] <= alloc_owner_i;
      bucket_q[alloc_line_i] <= block_bucket(alloc_addr_i[LineAddrW-1:LinesPerBlockW]);
    end
  end

  assign fill_wait_o = alloc_q & ~ready_q & ~fill_busy_q;
  assign fill_wait_bucket_o = bucket_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_count_q <= '0;
    end else if (alloc_i != fill_fire) begin
      fill_count_q <= alloc_i ? fill_count_q + 1'b1 : fill_count_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Victim
  // ---------------------------------------------------------------------------

  logic [CacheLines-1:0] free;
  logic [CacheLines-1:0] oldest;
  logic                  victim_valid_q;
  logic [     LineW-1:0] victim_line_q;
  logic                  victim_pick;
  logic [     LineW-1:0] victim_next;
  logic [CacheLines-1:0] work_idle;
  logic [CacheLines-1:0] settled;
  logic                  victim_issued_q;

  always_comb begin
    for (int unsigned l = 0; l < CacheLines; l++) begin
      work_idle[l] = (work_q[l] == '0);
    end
  end

  assign settled = ready_q & ~drain_q & ~fill_busy_q & ~fresh_q & work_idle;
  assign evictable = settled & ~issued;
  assign free = ~alloc_q;

  trm_atomic_lru #(
      .NumLines(CacheLines)
  ) u_lru (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .first_valid_i (fill_ok),
      .first_line_i  (flight_line),
      .second_valid_i(touched_q),
      .second_line_i (touched_line_q),
      .candidate_i   (evictable),
      .oldest_o      (oldest)
  );

  // Take a free line first, else the least recently used evictable one
  always_comb begin
    victim_pick = (free != '0) || (oldest != '0);
    victim_next = '0;
    if (free != '0) begin
      for (int unsigned l = CacheLines; l > 0; l--) begin
        if (free[l-1]) begin
          victim_next = LineW'(l - 1);
        end
      end
    end else begin
      for (int unsigned l = 0; l < CacheLines; l++) begin
        if (oldest[l]) begin
          victim_next = victim_next | LineW'(l);
        end
      end
    end
  end

  // Note whether the victim is the line that issues in the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_valid_q  <= 1'b0;
      victim_line_q   <= '0;
      victim_issued_q <= 1'b0;
    end else begin
      victim_valid_q  <= victim_pick;
      victim_line_q   <= victim_next;
      victim_issued_q <= issue_i && decide_line_i[victim_next];
    end
  end

  // The victim was picked a cycle ago, so check that it is still free or
  // evictable. An issue in that cycle is taken from its own register, because
  // the issued line reaches every line's state and the check leads to the
  // lookup stage's load.
  assign victim_valid_o = victim_valid_q && !victim_issued_q
                          && (free[victim_line_q] || settled[victim_line_q]);
  assign victim_line_o = victim_line_q;

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign line_addr_o = line_addr_q;
  assign line_alloc_o = alloc_q;
  assign line_ready_o = ready_q;
  assign line_hold_o = alloc_q & (~ready_q | drain_q | mark_q);
  assign line_busy_o = ~idle | (alloc_q & ~ready_q) | decide_line_i;
  assign fill_count_o = fill_count_q;
  assign fill_room_o = (fill_count_q != FillLimit);
  assign valid_count_o = ValidCountW'($countones(ready_q));
  assign marked_o = (mark_q != '0);
  assign busy_o = (fill_count_q != '0) || (drain_q != '0) || (mark_q != '0) || fill_req_valid_q
                  || cand_valid_q;

  // Checks
  `TRM_ASSERT(QueueNeverOverflows_A, alloc_i |-> queue_ready)
  `TRM_ASSERT(FlightNeverOverflows_A, cand_pop |-> flight_ready)
  `TRM_PROVE(FillIssueOnlyUnlocked_A, !cand_pop || (fill_clear_i && !queue_locked))
  `TRM_ASSERT(AllocWithinFillLimit_A, alloc_i |-> fill_room_o)
  `TRM_ASSERT(AllocOnlyVictim_A, alloc_i |-> (victim_valid_o && alloc_line_i == victim_line_o))
  `TRM_ASSERT(FillCountMatches_A, 32'(fill_count_q) == 32'($countones(alloc_q & ~ready_q)))
  `TRM_ASSERT(FillsBounded_A,
              32'(queue_count) + 32'(cand_valid_q) + 32'(flight_count) <= 32'(fill_count_q))
  `TRM_ASSERT(IssueOnReadyLine_A, issue_i |-> (ready_q[issue_line_i] && !drain_q[issue_line_i]))
  `TRM_ASSERT(NoIssueOnMarkedLine_A, issue_i |-> !mark_q[issue_line_i])
  `TRM_ASSERT(MarkOnlyAllocated_A, (mark_q & ~alloc_q) == '0)
  `TRM_ASSERT(MarkNeverOnWaitingFill_A, (mark_q & fill_wait_o) == '0)
  `TRM_ASSERT(DoneOnBusyLine_A, done_i |-> !idle[done_line_i])
  `TRM_ASSERT(WorkOnlyOnLines_A, (~idle & ~alloc_q) == '0)
  `TRM_ASSERT(FillOnlyFilling_A, (fill_busy_q & ~(alloc_q & ~ready_q)) == '0)
  `TRM_ASSERT(ReadyOnlyAllocated_A, (ready_q & ~alloc_q) == '0)
  `TRM_ASSERT(FillRequestHeld_A,
              (fill_req_valid_o && !fill_req_ready_i) |=> fill_req_valid_o && $stable(fill_req_o))
  `TRM_ASSERT(NoFillWriteDuringWriteback_A, fill_write_o |-> !writeback_busy_i)
  `TRM_ASSERT(IssueOrAlloc_A, !(issue_i && alloc_i))
  `TRM_ASSERT(
      VictimCheck_A,
      victim_valid_o == (victim_valid_q && (free[victim_line_q] || evictable[victim_line_q])))
  `TRM_ASSERT(IssueLineOneHot_A, issue_i |-> (decide_line_i == (CacheLines'(1) << issue_line_i)))
  `TRM_ASSERT_KNOWN(FillDataValidKnown_A, fill_data_valid_i)
  `TRM_ASSERT_KNOWN(FillReqReadyKnown_A, fill_req_ready_i)

endmodule
