// Counter release runs and walks

`include "trm_assert.svh"

module trm_counter_engine
  import trm_pkg::*;
  import trm_counter_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Work and link writes from the last stage of the counter pipeline
    input logic     run_push_i,
    input counter_t run_index_i,
    input logic     walk_push_i,
    input walk_t    walk_i,
    input logic     link_write_i,
    input slot_t    link_addr_i,
    input link_t    link_data_i,
    input logic     start_i,
    input run_t     start_run_i,
    input logic     raise_i,
    input counter_t raise_index_i,
    input count_t   raise_count_i,

    // The last stage also pushes a release or a post report in this cycle
    input logic pipeline_release_i,
    input logic pipeline_post_done_i,

    // Accesses for the counter pipeline
    output logic    access_valid_o,
    input  logic    access_ready_i,
    output access_t access_o,

    // Released slots and linked posts, taken when the pipeline is not pushing
    output logic               release_valid_o,
    output slot_t              release_slot_o,
    output logic               post_done_valid_o,
    output logic  [QueueW-1:0] post_done_queue_o,

    output logic hold_posts_o,
    output logic active_o
);

  localparam int unsigned RunCountW = $clog2(NumTriggered + 1);
  localparam int unsigned WalkCountW = $clog2(PostCredits + 1);

  typedef enum logic [2:0] {
    RUN_IDLE,
    RUN_HANDOFF,
    RUN_READ,
    RUN_DATA,
    RUN_DECIDE,
    RUN_RESUME
  } run_state_e;

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_READ,
    WALK_DATA,
    WALK_DECIDE,
    WALK_LINK_NEW,
    WALK_LINK_PREV,
    WALK_REPORT,
    WALK_CHECK
  } walk_state_e;

  // Queues
  logic run_queue_ready;
  logic run_queue_valid;
  logic run_queue_pop;
  counter_t run_queue_index;
  logic [RunCountW-1:0] run_queue_count;
  logic run_ram_valid;
  logic run_next_ready;
  counter_t run_ram_index;
  logic [1:0] run_next_count;
  logic walk_queue_ready;
  logic walk_queue_valid;
  logic walk_queue_pop;
  walk_t walk_queue_job;
  logic [WalkCountW-1:0] walk_queue_count;

  // Link RAM ports
  logic read_turn_q;
  logic run_read;
  logic walk_read;
  logic run_read_granted;
  logic walk_read_granted;
  logic link_read;
  slot_t link_read_addr;
  link_t link_rdata;
  logic walk_write;
  logic link_we;
  slot_t link_waddr;
  link_t link_wdata;

  // Release run
  run_state_e run_state_q;
  run_state_e run_state_d;
  counter_t run_index_q;
  slot_t run_tail_q;
  count_t run_due_count_q;
  slot_t run_node_q;
  link_t run_link_q;
  logic run_due;
  logic run_more;
  logic hold_valid_q;
  slot_t hold_slot_q;
  logic hold_waited_q;
  logic resume_listed_q;
  link_t resume_head_q;
  logic run_request;

  // Walk
  walk_state_e walk_state_q;
  walk_state_e walk_state_d;
  slot_t walk_slot_q;
  counter_t walk_index_q;
  count_t walk_threshold_q;
  logic [QueueW-1:0] walk_queue_q;
  slot_t walk_node_q;
  link_t walk_link_q;
  logic walk_stop;
  logic walk_waited_q;
  logic walk_request;

  // Access requests
  logic access_turn_q;
  logic run_access;
  logic walk_access;

  // ---------------------------------------------------------------------------
  // Queues of due counters and of walks
  // ---------------------------------------------------------------------------

  // Every queued counter holds a listed operation, so the queue never fills
  trm_fifo_ram #(
      .Width(CounterW),
      .Depth(NumTriggered)
  ) u_run_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (run_push_i),
      .in_ready_o (run_queue_ready),
      .in_data_i  (run_index_i),
      .out_valid_o(run_ram_valid),
      .out_ready_i(run_next_ready),
      .out_data_o (run_ram_index),
      .count_o    (run_queue_count)
  );

  // Take the head through two registered entries, so that the pop, which
  // waits for the pipeline's port, stays off the long count of the RAM queue
  trm_fifo #(
      .Width(CounterW),
      .Depth(2)
  ) u_run_next (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (run_ram_valid),
      .in_ready_o (run_next_ready),
      .in_data_i  (run_ram_index),
      .out_valid_o(run_queue_valid),
      .out_ready_i(run_queue_pop),
      .out_data_o (run_queue_index),
      .count_o    (run_next_count)
  );

  // Post credits bound the walks in flight
  trm_fifo #(
      .Width($bits(walk_t)),
      .Depth(PostCredits)
  ) u_walk_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (walk_push_i),
      .in_ready_o (walk_queue_ready),
      .in_data_i  (walk_i),
      .out_valid_o(walk_queue_valid),
      .out_ready_i(walk_queue_pop),
      .out_data_o (walk_queue_job),
      .count_o    (walk_queue_count)
  );

  // ---------------------------------------------------------------------------
  // Link RAM
  // ---------------------------------------------------------------------------

  // Alternate reads when both ask, so that each keeps two cycles a node
  assign run_read_granted = run_read && (!walk_read || read_turn_q);
  assign walk_read_granted = walk_read && !run_read_granted;
  assign link_read = run_read_granted || walk_read_granted;

  always_comb begin
    if (run_read_granted) begin
      link_read_addr = (run_state_q == RUN_DECIDE) ? run_link_q.next : run_node_q;
    end else begin
      link_read_addr = (walk_state_q == WALK_DECIDE) ? walk_link_q.next : walk_node_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_turn_q <= 1'b0;
    end else if (run_read && walk_read) begin
      read_turn_q <= !run_read_granted;
    end
  end

  // Writes of the pipeline come first
  assign walk_write = !link_write_i
                      && ((walk_state_q == WALK_LINK_NEW) || (walk_state_q == WALK_LINK_PREV));
  assign link_we = link_write_i || walk_write;

  always_comb begin
    if (link_write_i) begin
      link_waddr = link_addr_i;
      link_wdata = link_data_i;
    end else if (walk_state_q == WALK_LINK_NEW) begin
      link_waddr = walk_slot_q;
      link_wdata = walk_link_q;
    end else begin
      link_waddr = walk_node_q;
      link_wdata = '{next: walk_slot_q, threshold: walk_threshold_q};
    end
  end

  trm_ram_1r1w #(
      .Width($bits(link_t)),
      .Depth(NumTriggered)
  ) u_links (
      .clk_i  (clk_i),
      .we_i   (link_we),
      .waddr_i(link_waddr),
      .wdata_i(link_wdata),
      .re_i   (link_read),
      .raddr_i(link_read_addr),
      .rdata_o(link_rdata)
  );

  // ---------------------------------------------------------------------------
  // Release run
  // ---------------------------------------------------------------------------

  // A run releases the due head, then follows the links while the next
  // threshold is within the due count. The next node is read before its
  // compare is known, and the read is dropped when the run stops.
  assign run_due = !count_less(run_due_count_q, run_link_q.threshold);
  assign run_more = (run_link_q.next != run_tail_q);
  assign run_read = ((run_state_q == RUN_READ) || ((run_state_q == RUN_DECIDE) && !hold_valid_q
                                                   && run_more));
  assign run_request = ((run_state_q == RUN_IDLE) && run_queue_valid)
                       || ((run_state_q == RUN_RESUME) && !hold_valid_q);

  always_comb begin
    run_state_d = run_state_q;
    unique case (run_state_q)
      RUN_IDLE: begin
        if (run_access && access_ready_i) run_state_d = RUN_HANDOFF;
      end
      RUN_HANDOFF: begin
        if (start_i) begin
          run_state_d = (start_run_i.head == start_run_i.tail) ? RUN_RESUME : RUN_READ;
        end
      end
      RUN_READ: begin
        if (run_read_granted) run_state_d = RUN_DATA;
      end
      RUN_DATA: begin
        run_state_d = RUN_DECIDE;
      end
      RUN_DECIDE: begin
        if (!hold_valid_q) begin
          if (!run_due || !run_more) begin
            run_state_d = RUN_RESUME;
          end else begin
            run_state_d = run_read_granted ? RUN_DATA : RUN_READ;
          end
        end
      end
      default: begin
        if (run_access && access_ready_i) run_state_d = RUN_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_state_q <= RUN_IDLE;
    end else begin
      run_state_q <= run_state_d;
    end
  end

  // Take the run and raise its due count while it runs
  always_ff @(posedge clk_i) begin
    if ((run_state_q == RUN_IDLE) && run_access && access_ready_i) begin
      run_index_q <= run_queue_index;
    end
  end

  always_ff @(posedge clk_i) begin
    if ((run_state_q == RUN_HANDOFF) && start_i) begin
      run_tail_q <= start_run_i.tail;
      run_due_count_q <= start_run_i.due_count;
    end else if (raise_i && (raise_index_i == run_index_q)
                 && (run_state_q inside {RUN_READ, RUN_DATA, RUN_DECIDE})) begin
      run_due_count_q <= raise_count_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if ((run_state_q == RUN_HANDOFF) && start_i) begin
      run_node_q <= start_run_i.head;
    end else if ((run_state_q == RUN_DECIDE) && !hold_valid_q && run_due) begin
      run_node_q <= run_link_q.next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (run_state_q == RUN_DATA) begin
      run_link_q <= link_rdata;
    end
  end

  // Note how the list is left
  always_ff @(posedge clk_i) begin
    if ((run_state_q == RUN_HANDOFF) && start_i) begin
      resume_listed_q <= 1'b0;
    end else if ((run_state_q == RUN_DECIDE) && !hold_valid_q) begin
      resume_listed_q <= !run_due;
      resume_head_q   <= run_link_q;
    end
  end

  // Hold one released slot until the release queue takes it. The resume waits
  // for it, so that every release of a run is queued before the counter can
  // release again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q  <= 1'b0;
      hold_waited_q <= 1'b0;
    end else begin
      hold_waited_q <= hold_valid_q && pipeline_release_i;
      if ((run_state_q == RUN_HANDOFF) && start_i) begin
        hold_valid_q <= 1'b1;
      end else if ((run_state_q == RUN_DECIDE) && !hold_valid_q && run_due) begin
        hold_valid_q <= 1'b1;
      end else if (!pipeline_release_i) begin
        hold_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if ((run_state_q == RUN_HANDOFF) && start_i) begin
      hold_slot_q <= start_run_i.head;
    end else if ((run_state_q == RUN_DECIDE) && !hold_valid_q && run_due) begin
      hold_slot_q <= run_link_q.next;
    end
  end

  assign release_valid_o = hold_valid_q;
  assign release_slot_o = hold_slot_q;

  // ---------------------------------------------------------------------------
  // Walk
  // ---------------------------------------------------------------------------

  // A walk passes every node whose next threshold is at or below the post's,
  // so equal thresholds stay in posting order. It never reaches the tail,
  // whose threshold is above the post's.
  assign walk_stop = count_less(walk_threshold_q, walk_link_q.threshold);
  assign walk_read = (walk_state_q == WALK_READ) || (walk_state_q == WALK_DECIDE);
  assign walk_request = (walk_state_q == WALK_CHECK);
  assign walk_queue_pop = (walk_state_q == WALK_IDLE) && walk_queue_valid;

  always_comb begin
    walk_state_d = walk_state_q;
    unique case (walk_state_q)
      WALK_IDLE: begin
        if (walk_queue_valid) walk_state_d = WALK_READ;
      end
      WALK_READ: begin
        if (walk_read_granted) walk_state_d = WALK_DATA;
      end
      WALK_DATA: begin
        walk_state_d = WALK_DECIDE;
      end
      WALK_DECIDE: begin
        if (walk_stop) begin
          walk_state_d = WALK_LINK_NEW;
        end else begin
          walk_state_d = walk_read_granted ? WALK_DATA : WALK_READ;
        end
      end
      WALK_LINK_NEW: begin
        if (!link_write_i) walk_state_d = WALK_LINK_PREV;
      end
      WALK_LINK_PREV: begin
        if (!link_write_i) walk_state_d = WALK_REPORT;
      end
      WALK_REPORT: begin
        if (!pipeline_post_done_i) walk_state_d = WALK_CHECK;
      end
      default: begin
        if (walk_access && access_ready_i) walk_state_d = WALK_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_state_q  <= WALK_IDLE;
      walk_waited_q <= 1'b0;
    end else begin
      walk_state_q <= walk_state_d;
      walk_waited_q <= (walk_state_q inside {WALK_LINK_NEW, WALK_LINK_PREV}) && link_write_i
                       || (walk_state_q == WALK_REPORT) && pipeline_post_done_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_queue_pop) begin
      walk_slot_q <= walk_queue_job.slot;
      walk_index_q <= walk_queue_job.index;
      walk_threshold_q <= walk_queue_job.threshold;
      walk_queue_q <= walk_queue_job.queue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_queue_pop) begin
      walk_node_q <= walk_queue_job.head;
    end else if ((walk_state_q == WALK_DECIDE) && !walk_stop) begin
      walk_node_q <= walk_link_q.next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_state_q == WALK_DATA) begin
      walk_link_q <= link_rdata;
    end
  end

  assign post_done_valid_o = (walk_state_q == WALK_REPORT);
  assign post_done_queue_o = walk_queue_q;

  // ---------------------------------------------------------------------------
  // Accesses for the pipeline
  // ---------------------------------------------------------------------------

  assign run_access = run_request && (!walk_request || access_turn_q);
  assign walk_access = walk_request && !run_access;
  assign run_queue_pop = (run_state_q == RUN_IDLE) && run_access && access_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_turn_q <= 1'b0;
    end else if (run_request && walk_request && access_ready_i) begin
      access_turn_q <= !run_access;
    end
  end

  always_comb begin
    access_o = '0;
    access_o.kind = ACCESS_CHECK;
    access_o.field = FIELD_SUCCESS;
    access_o.index = walk_index_q;
    if (run_access && (run_state_q == RUN_IDLE)) begin
      access_o.kind  = ACCESS_START;
      access_o.index = run_queue_index;
    end else if (run_access) begin
      access_o.kind   = ACCESS_RESUME;
      access_o.index  = run_index_q;
      access_o.slot   = resume_head_q.next;
      access_o.value  = resume_head_q.threshold;
      access_o.listed = resume_listed_q;
    end
  end

  assign access_valid_o = run_request || walk_request;

  // Hold new posts after the pipeline has taken a port that the engine waits
  // for, so that the engine gets it within the pipeline's length
  assign hold_posts_o = hold_waited_q || walk_waited_q;

  assign active_o = (run_state_q != RUN_IDLE) || (walk_state_q != WALK_IDLE) || run_queue_valid
                    || run_ram_valid || walk_queue_valid || hold_valid_q;

  // Checks
  `TRM_ASSERT(RunQueueRoom_A, run_push_i |-> run_queue_ready)
  `TRM_ASSERT(WalkQueueRoom_A, walk_push_i |-> walk_queue_ready)
  `TRM_ASSERT(StartWhenWaiting_A,
              start_i |-> (run_state_q == RUN_HANDOFF) && (start_run_i.index == run_index_q))
  `TRM_ASSERT(OneLinkRead_A, !(run_read_granted && walk_read_granted))
  `TRM_ASSERT(OneLinkWrite_A, !(link_write_i && walk_write))
  `TRM_ASSERT(HandoffWithEmptyHold_A, start_i |-> !hold_valid_q)
  `TRM_ASSERT(ResumeAfterReleases_A, run_access && (run_state_q == RUN_RESUME) |-> !hold_valid_q)
  `TRM_ASSERT(RunQueueCountMatches_A, run_ram_valid == (run_queue_count != '0))
  `TRM_ASSERT(RunNextCountMatches_A, run_queue_valid == (run_next_count != '0))
  `TRM_ASSERT(WalkQueueCountMatches_A, walk_queue_valid == (walk_queue_count != '0))
  `TRM_ASSERT_KNOWN(AccessValidKnown_A, access_valid_o)
  `TRM_ASSERT_KNOWN(LinkReadKnown_A, link_read)
  `TRM_ASSERT_KNOWN(LinkReadAddrKnown_A, link_read ? link_read_addr : '0)
  `TRM_ASSERT_KNOWN(LinkWriteKnown_A, link_we)

endmodule
