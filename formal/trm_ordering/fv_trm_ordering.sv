// Ordering unit proof harness

module fv_trm_ordering
  import trm_pkg::*;
#(
    parameter bit Fair = 1'b0,
    parameter bit Failures = 1'b1,
    parameter bit PutsAndFences = 1'b0,
    parameter bit OneQueue = 1'b0,
    parameter bit AlwaysReady = 1'b0,
    parameter int unsigned Nodes = 6,
    parameter int unsigned IdW = 4,
    parameter int unsigned OfferBound = 1,
    parameter int unsigned IssueBound = 3,
    parameter int unsigned QuietBound = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // front end choices
    input logic       send_i,
    input logic       send_queue_i,
    input logic [2:0] send_kind_i,
    input logic [2:0] send_node_i,
    input logic       send_failed_i,

    // counter unit choices
    input logic       rel_send_i,
    input logic       rel_queue_i,
    input logic [2:0] rel_kind_i,
    input logic [2:0] rel_node_i,

    // tracker and sink choices
    input logic               tag_valid_i,
    input trm_tag_t           tag_i,
    input logic               issue_ready_i,
    input logic               retire_send_i,
    input logic     [IdW-1:0] retire_id_i,
    input logic               cpl_send_i,
    input logic               ctr_cpl_ready_i,
    input logic               evt_cpl_ready_i,
    input logic               prefetch_ready_i,

    // the operation whose progress is watched
    input logic [IdW-1:0] watch_id_i
);

  localparam int unsigned Ids = 2 ** IdW;
  localparam int unsigned FifoDepth = 4;
  localparam int unsigned SeqW = 7;
  localparam int unsigned FenceW = 5;
  localparam int unsigned WaitW = 6;
  localparam int unsigned RetireAhead = 3;
  localparam int unsigned OwedW = $clog2(RetireAhead + 1);

  typedef enum logic [2:0] {
    KindPut,
    KindInline,
    KindAtomic,
    KindGet,
    KindFence,
    KindQuiet,
    KindFailed
  } kind_e;

  typedef enum logic [2:0] {
    IdFree,
    IdSent,
    IdTaken,
    IdIssued,
    IdRetiring,
    IdRetired
  } id_state_e;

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

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------

  logic op_valid;
  logic op_ready;
  trm_op_t op;
  logic rel_valid;
  logic rel_ready;
  trm_op_t rel;
  logic report_valid;
  trm_ord_report_t report;
  logic [ResumeWays-1:0] resume_valid;
  logic [ResumeWays-1:0][QueueW-1:0] resume_queue;
  logic tag_ready;
  logic issue_valid;
  trm_issue_t issue;
  logic retire_valid;
  logic retire_ready;
  trm_retire_t retire;
  logic cpl_valid;
  logic cpl_ready;
  trm_cpl_t cpl;
  logic ctr_cpl_valid;
  trm_cpl_t ctr_cpl;
  logic evt_cpl_valid;
  trm_cpl_t evt_cpl;
  logic prefetch_valid;
  trm_issue_t prefetch;
  logic reg_req_ready;
  logic reg_rsp_valid;
  trm_reg_rsp_t reg_rsp;
  logic idle;
  trm_err_t err;
  logic park_busy;
  logic [NumQueues-1:0] rel_open;
  logic slot_return_valid;
  trm_slot_return_t slot_return;
  logic sweep_valid;
  logic [QueueW-1:0] sweep_queue;
  logic ctr_cmd_valid;
  trm_ctr_cmd_t ctr_cmd;

  trm_ordering u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clk_en_i           (1'b1),
      .idle_o             (idle),
      .err_o              (err),
      .reg_req_valid_i    (1'b0),
      .reg_req_ready_o    (reg_req_ready),
      .reg_req_i          ('0),
      .reg_rsp_valid_o    (reg_rsp_valid),
      .reg_rsp_o          (reg_rsp),
      .op_valid_i         (op_valid),
      .op_ready_o         (op_ready),
      .op_i               (op),
      .rel_valid_i        (rel_valid),
      .rel_ready_o        (rel_ready),
      .rel_i              (rel),
      .report_valid_o     (report_valid),
      .report_o           (report),
      .resume_valid_o     (resume_valid),
      .resume_queue_o     (resume_queue),
      .tag_valid_i        (tag_valid_i),
      .tag_ready_o        (tag_ready),
      .tag_i              (tag_i),
      .issue_valid_o      (issue_valid),
      .issue_ready_i      (issue_ready_i),
      .issue_o            (issue),
      .trk_retire_valid_i (retire_valid),
      .trk_retire_ready_o (retire_ready),
      .trk_retire_i       (retire),
      .trk_cpl_valid_i    (cpl_valid),
      .trk_cpl_ready_o    (cpl_ready),
      .trk_cpl_i          (cpl),
      .ctr_cpl_valid_o    (ctr_cpl_valid),
      .ctr_cpl_ready_i    (ctr_cpl_ready_i),
      .ctr_cpl_o          (ctr_cpl),
      .evt_cpl_valid_o    (evt_cpl_valid),
      .evt_cpl_ready_i    (evt_cpl_ready_i),
      .evt_cpl_o          (evt_cpl),
      .prefetch_valid_o   (prefetch_valid),
      .prefetch_ready_i   (prefetch_ready_i),
      .prefetch_o         (prefetch),
      .ctr_cmd_valid_o    (ctr_cmd_valid),
      .ctr_cmd_ready_i    (1'b1),
      .ctr_cmd_o          (ctr_cmd),
      .post_answer_valid_i(1'b0),
      .post_answer_i      ('0),
      .rel_open_o         (rel_open),
      .slot_return_valid_o(slot_return_valid),
      .slot_return_o      (slot_return),
      .sweep_valid_o      (sweep_valid),
      .sweep_ready_i      (1'b1),
      .sweep_queue_o      (sweep_queue),
      .sweep_done_valid_i (1'b0),
      .sweep_done_queue_i ('0),
      .park_busy_o        (park_busy)
  );

  // ---------------------------------------------------------------------------
  // Operation records, one per id carried in the ring index
  // ---------------------------------------------------------------------------

  id_state_e [Ids-1:0] state_q;
  kind_e [Ids-1:0] kind_q;
  logic [Ids-1:0] queue_q;
  logic [Ids-1:0][2:0] node_q;
  logic [Ids-1:0][EpochW-1:0] epoch_of_q;
  logic [Ids-1:0][SeqW-1:0] seq_q;
  logic [Ids-1:0][FenceW-1:0] fences_q;
  logic [Ids-1:0][DestSlotW-1:0] slot_q;
  logic [Ids-1:0] tracked_q;
  logic [Ids-1:0] select_q;

  function automatic logic is_counted(kind_e kind);
    return (kind == KindPut) || (kind == KindInline) || (kind == KindAtomic);
  endfunction

  function automatic logic is_issued(kind_e kind);
    return is_counted(kind) || (kind == KindGet);
  endfunction

  function automatic trm_opcode_e opcode_of(kind_e kind);
    case (kind)
      KindPut: return OP_PUT;
      KindInline: return OP_PUT_INLINE;
      KindAtomic: return OP_ATOMIC;
      KindGet: return OP_GET;
      KindFence: return OP_FENCE;
      KindQuiet: return OP_QUIET;
      default: return OP_PUT_INLINE;
    endcase
  endfunction

  function automatic trm_op_t build_op(logic [IdW-1:0] id, kind_e kind, logic queue,
                                       logic [2:0] node, logic released, logic [EpochW-1:0] epoch);
    trm_op_t result;
    result = '0;
    result.cmd.opcode = opcode_of(kind);
    result.cmd.dest = NodeW'(node);
    result.cmd.length = 32'd8;
    result.cmd.counter.enable = 1'b1;
    result.queue = QueueW'(queue);
    result.ring_index = RingIndexW'(id);
    result.released = released;
    result.rel_info.slot = TrigSlotW'(id);
    result.status = (kind == KindFailed) ? ST_KEY : ST_OK;
    result.event_type = EV_COMPLETION;
    result.epoch = epoch;
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Front end: ring commands of queues 0 and 1
  // ---------------------------------------------------------------------------

  logic [1:0][EpochW-1:0] epoch_q;
  logic [1:0] stopped_q;
  logic [1:0][FifoDepth-1:0][IdW-1:0] fifo_q;
  logic [1:0][$clog2(FifoDepth):0] fifo_count_q;
  logic [IdW-2:0] ring_next_q;
  logic [IdW-2:0] rel_next_q;
  logic op_held_q;
  kind_e op_kind_q;
  logic op_queue_q;
  logic [2:0] op_node_q;
  logic [EpochW-1:0] op_epoch_q;
  logic rel_held_q;
  kind_e rel_kind_q;
  logic rel_queue_q;
  logic [2:0] rel_node_q;
  logic offered_q;
  logic rel_offered_q;

  logic [IdW-1:0] ring_id;
  logic [IdW-1:0] rel_id;
  kind_e send_kind;
  kind_e rel_kind;
  logic send_ok;
  logic rel_ok;
  logic op_take;
  logic rel_take;
  kind_e op_kind;
  logic op_queue;
  logic [2:0] op_node;
  logic [EpochW-1:0] op_epoch;
  kind_e rel_kind_now;
  logic rel_queue;
  logic [2:0] rel_node;

  assign ring_id = {1'b0, ring_next_q};
  assign rel_id = {1'b1, rel_next_q};
  assign send_kind = send_failed_i ? KindFailed : kind_e'(send_kind_i);
  assign rel_kind = kind_e'(rel_kind_i);

  // Limit the choices to the modelled commands
  always_comb begin
    if (!init_q) begin
      SendKind_M : assume (send_kind_i <= 3'(KindQuiet));
      SendNode_M : assume (32'(send_node_i) < Nodes);
      SendFailed_M : assume (Failures || !send_failed_i);
      SendOrdered_M :
      assume (!PutsAndFences || (send_kind_i == 3'(KindPut))
                              || (send_kind_i == 3'(KindInline)) || (send_kind_i == 3'(KindFence)));
      RelOrdered_M :
      assume (!PutsAndFences || (rel_kind_i == 3'(KindPut)) || (rel_kind_i == 3'(KindInline)));
      RelKind_M : assume (rel_kind_i <= 3'(KindGet));
      SendQueue_M : assume (!OneQueue || !send_queue_i);
      RelQueue_M : assume (!OneQueue || !rel_queue_i);
      IssueAlwaysReady_M : assume (!AlwaysReady || (issue_ready_i && tag_valid_i));
      OutputsAlwaysReady_M :
      assume (!AlwaysReady || (ctr_cpl_ready_i && evt_cpl_ready_i && prefetch_ready_i));
      RelNode_M : assume (32'(rel_node_i) < Nodes);
    end
  end

  // Offer a new command only on a queue that goes on, with room to track it.
  // Under fairness a new offer skips a cycle after each offer, so that
  // released operations and tracker completions cannot hold off the others
  // for ever.
  assign send_ok = send_i && !stopped_q[send_queue_i] && (fifo_count_q[send_queue_i] < FifoDepth)
                   && (state_q[ring_id] == IdFree) && !(Fair && offered_q);
  assign rel_ok = rel_send_i && (state_q[rel_id] == IdFree) && !(Fair && rel_offered_q);

  assign op_valid = op_held_q || send_ok;
  assign op_kind = op_held_q ? op_kind_q : send_kind;
  assign op_queue = op_held_q ? op_queue_q : send_queue_i;
  assign op_node = op_held_q ? op_node_q : send_node_i;
  assign op_epoch = op_held_q ? op_epoch_q : epoch_q[send_queue_i];
  assign op = build_op(ring_id, op_kind, op_queue, op_node, 1'b0, op_epoch);
  assign rel_valid = rel_held_q || rel_ok;
  assign rel_kind_now = rel_held_q ? rel_kind_q : rel_kind;
  assign rel_queue = rel_held_q ? rel_queue_q : rel_queue_i;
  assign rel_node = rel_held_q ? rel_node_q : rel_node_i;
  assign rel = build_op(rel_id, rel_kind_now, rel_queue, rel_node, 1'b1, '0);
  assign op_take = op_valid && op_ready;
  assign rel_take = rel_valid && rel_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_held_q <= 1'b0;
      rel_held_q <= 1'b0;
      offered_q <= 1'b0;
      rel_offered_q <= 1'b0;
    end else begin
      op_held_q <= op_valid && !op_ready;
      rel_held_q <= rel_valid && !rel_ready;
      offered_q <= op_valid;
      rel_offered_q <= rel_valid;
    end
  end

  // Hold an offer that was not taken
  always_ff @(posedge clk_i) begin
    if (!op_held_q) begin
      op_kind_q  <= send_kind;
      op_queue_q <= send_queue_i;
      op_node_q  <= send_node_i;
      op_epoch_q <= epoch_q[send_queue_i];
    end
    if (!rel_held_q) begin
      rel_kind_q  <= rel_kind;
      rel_queue_q <= rel_queue_i;
      rel_node_q  <= rel_node_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Reports: which command each one is for, and which were dropped as stale
  // ---------------------------------------------------------------------------

  // A ring command in flight is stale when its epoch differs from the front
  // end's copy, which follows every rewind reported before this cycle. A
  // report is for the oldest command of its queue that is not stale, and the
  // stale ones ahead of it were dropped without a report.
  logic [1:0][$clog2(FifoDepth):0] first_live;
  logic [1:0][$clog2(FifoDepth):0] pop_count;
  logic [1:0] report_here;
  logic report_queue;
  logic [IdW-1:0] report_id;
  logic report_lost;

  assign report_queue = report.queue[0];

  always_comb begin
    for (int q = 0; q < 2; q++) begin
      first_live[q] = fifo_count_q[q];
      for (int i = FifoDepth - 1; i >= 0; i--) begin
        if ((i < fifo_count_q[q]) && (epoch_of_q[fifo_q[q][i]] == epoch_q[q])) begin
          first_live[q] = ($clog2(FifoDepth) + 1)'(i);
        end
      end
      report_here[q] = report_valid && (report_queue == 1'(q));
      pop_count[q]   = first_live[q] + (report_here[q] && (first_live[q] < fifo_count_q[q]));
    end
  end

  assign report_id   = fifo_q[report_queue][first_live[report_queue][$clog2(FifoDepth)-1:0]];
  assign report_lost = report_valid && (first_live[report_queue] >= fifo_count_q[report_queue]);

  logic reported_taken;
  logic fence_taken;
  logic [SeqW-1:0] seq_count_q;
  logic [1:0][FenceW-1:0] fence_count_q;
  logic rel_placed;
  logic [IdW-1:0] rel_placed_id;
  logic [SeqW-1:0] rel_seq;
  logic [FenceW-1:0] rel_fences;

  assign reported_taken = report_valid && !report_lost && report.taken;
  assign fence_taken = reported_taken && (kind_q[report_id] == KindFence);

  // A release takes its place in the cycle the decision stage counts it,
  // after the ring command reported in that cycle and before every later
  // one. It may have been handed back or parked before, which the ports do
  // not show, so the harness reads that decision from the unit.
  assign rel_placed = u_dut.counts_op && u_dut.b_op.released;
  assign rel_placed_id = u_dut.b_op.ring_index[IdW-1:0];
  assign rel_seq = seq_count_q + SeqW'(reported_taken);
  assign rel_fences = fence_count_q[queue_q[rel_placed_id]]
                      + FenceW'(fence_taken && (queue_q[report_id] == queue_q[rel_placed_id]));

  // ---------------------------------------------------------------------------
  // Tracker: retires issued operations in any order, and sends their records
  // in the same order, in the cycle of the retirement or later, with at most
  // three records owed
  // ---------------------------------------------------------------------------

  logic cpl_held_q;
  logic cpl_offered_q;
  logic [RetireAhead-1:0][IdW-1:0] owed_q;
  logic [OwedW-1:0] owed_count_q;
  logic [IdW-1:0] cpl_id;
  logic cpl_offer;
  logic cpl_take;
  logic retire_room;
  logic issue_take;
  logic [IdW-1:0] issue_id;
  logic ctr_take;
  logic [IdW-1:0] ctr_id;

  // A record offered while three are owed is the oldest of them, so the
  // room for a retirement does not depend on the retirement itself
  assign cpl_offer = cpl_send_i && !(Fair && cpl_offered_q);
  assign retire_room = (owed_count_q < OwedW'(RetireAhead))
                       || (cpl_ready && (cpl_held_q || cpl_offer));
  assign retire_valid = retire_send_i && (state_q[retire_id_i] == IdIssued) && retire_room;

  always_comb begin
    retire = '0;
    retire.queue = QueueW'(queue_q[retire_id_i]);
    retire.dest_slot = slot_q[retire_id_i];
    retire.tracked = tracked_q[retire_id_i];
    retire.count_select = select_q[retire_id_i];
  end

  assign cpl_id = (owed_count_q != '0) ? owed_q[0] : retire_id_i;
  assign cpl_valid = cpl_held_q || (cpl_offer && ((owed_count_q != '0) || retire_valid));
  assign cpl_take = cpl_valid && cpl_ready;

  always_comb begin
    cpl = '0;
    cpl.event_type = EV_COMPLETION;
    cpl.opcode = opcode_of(kind_q[cpl_id]);
    cpl.status = ST_OK;
    cpl.queue = QueueW'(queue_q[cpl_id]);
    cpl.ring_index = RingIndexW'(cpl_id);
    cpl.dest_slot = slot_q[cpl_id];
    cpl.tracked = tracked_q[cpl_id];
    cpl.count_select = select_q[cpl_id];
    cpl.counter.enable = 1'b1;
    cpl.dest = NodeW'(node_q[cpl_id]);
    cpl.length = 32'd8;
  end

  // Keep the records owed in retirement order
  logic [RetireAhead-1:0][IdW-1:0] owed_d;
  logic [OwedW-1:0] owed_count_d;

  always_comb begin
    owed_d = owed_q;
    owed_count_d = owed_count_q;
    if (cpl_take && (owed_count_q != '0)) begin
      for (int i = 0; i < RetireAhead - 1; i++) begin
        owed_d[i] = owed_q[i+1];
      end
      owed_count_d = owed_count_q - 1'b1;
    end
    if (retire_valid && !(cpl_take && (owed_count_q == '0))) begin
      owed_d[owed_count_d] = retire_id_i;
      owed_count_d = owed_count_d + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_held_q <= 1'b0;
      cpl_offered_q <= 1'b0;
      owed_count_q <= '0;
    end else begin
      cpl_held_q <= cpl_valid && !cpl_ready;
      cpl_offered_q <= cpl_valid;
      owed_count_q <= owed_count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    owed_q <= owed_d;
  end

  assign issue_take = issue_valid && issue_ready_i;
  assign issue_id = issue.op.ring_index[IdW-1:0];
  assign ctr_take = ctr_cpl_valid && ctr_cpl_ready_i;
  assign ctr_id = ctr_cpl.ring_index[IdW-1:0];

  // ---------------------------------------------------------------------------
  // Record updates
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {Ids{IdFree}};
      epoch_q <= '0;
      stopped_q <= '0;
      fifo_count_q <= '0;
      ring_next_q <= '0;
      rel_next_q <= '0;
      seq_count_q <= '0;
      fence_count_q <= '0;
    end else begin
      // Free the stale commands and settle the reported one
      for (int q = 0; q < 2; q++) begin
        for (int i = 0; i < FifoDepth; i++) begin
          if (i < pop_count[q]) begin
            state_q[fifo_q[q][i]] <= IdFree;
          end
        end
      end
      if (reported_taken) begin
        state_q[report_id] <= IdTaken;
      end
      if (report_valid && !report_lost && report.rewind) begin
        epoch_q[report_queue] <= epoch_q[report_queue] + 1'b1;
      end

      // Stop a queue at a rewind until the unit lets it go on
      for (int q = 0; q < 2; q++) begin
        for (int w = 0; w < ResumeWays; w++) begin
          if (resume_valid[w] && (resume_queue[w] == QueueW'(q))) begin
            stopped_q[q] <= 1'b0;
          end
        end
        if (report_here[q] && report.rewind) begin
          stopped_q[q] <= 1'b1;
        end
      end

      // Take a release in its place, and forget one handed back, which the
      // release model offers again as a new one
      if (rel_placed) begin
        state_q[rel_placed_id] <= IdTaken;
      end
      if (slot_return_valid && slot_return.handback) begin
        state_q[slot_return.slot[IdW-1:0]] <= IdFree;
      end
      seq_count_q <= seq_count_q + SeqW'(reported_taken) + SeqW'(rel_placed);
      if (fence_taken) begin
        fence_count_q[queue_q[report_id]] <= fence_count_q[queue_q[report_id]] + 1'b1;
      end

      // Record what was sent
      for (int q = 0; q < 2; q++) begin
        fifo_count_q[q] <= fifo_count_q[q] - pop_count[q] +
            ($clog2(FifoDepth) + 1)'(op_take && (op.queue[0] == 1'(q)));
      end
      if (op_take) begin
        state_q[ring_id] <= IdSent;
        ring_next_q <= ring_next_q + 1'b1;
      end
      if (rel_take) begin
        state_q[rel_id] <= IdSent;
        rel_next_q <= rel_next_q + 1'b1;
      end

      // Follow each operation to the tracker and back
      if (issue_take) begin
        state_q[issue_id] <= IdIssued;
      end
      if (retire_valid) begin
        state_q[retire_id_i] <= IdRetiring;
      end
      if (cpl_take) begin
        state_q[cpl_id] <= IdRetired;
      end
      if (ctr_take) begin
        state_q[ctr_id] <= IdFree;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int q = 0; q < 2; q++) begin
      for (int i = 0; i < FifoDepth; i++) begin
        if (32'(i) + 32'(pop_count[q]) < FifoDepth) begin
          fifo_q[q][i] <= fifo_q[q][32'(i)+32'(pop_count[q])];
        end
      end
    end
    if (op_take) begin
      fifo_q[op.queue[0]][fifo_count_q[op.queue[0]]-pop_count[op.queue[0]]] <= ring_id;
      kind_q[ring_id] <= op_kind;
      queue_q[ring_id] <= op.queue[0];
      node_q[ring_id] <= op.cmd.dest[2:0];
      epoch_of_q[ring_id] <= op.epoch;
    end
    if (reported_taken) begin
      seq_q[report_id] <= seq_count_q;
      fences_q[report_id] <= fence_count_q[queue_q[report_id]];
    end
    if (rel_placed) begin
      seq_q[rel_placed_id] <= rel_seq;
      fences_q[rel_placed_id] <= rel_fences;
    end
    if (rel_take) begin
      kind_q[rel_id] <= rel_kind_now;
      queue_q[rel_id] <= rel.queue[0];
      node_q[rel_id] <= rel.cmd.dest[2:0];
      epoch_of_q[rel_id] <= '0;
    end
    if (issue_take) begin
      slot_q[issue_id] <= issue.dest_slot;
      tracked_q[issue_id] <= issue.tracked;
      select_q[issue_id] <= issue.count_select;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // The issued operation as the reference sees it, counting a report of this
  // cycle
  logic issue_known;
  logic [SeqW-1:0] issue_seq;
  logic [FenceW-1:0] issue_fences;
  logic fence_passed;
  logic quiet_early;
  logic quiet_failed_early;
  logic ctr_known;

  assign issue_known = (state_q[issue_id] == IdTaken)
                       || (reported_taken && (report_id == issue_id));
  assign issue_fences = (state_q[issue_id] == IdTaken) ? fences_q[issue_id]
                                                       : fence_count_q[queue_q[issue_id]];

  // Operations taken or issued and not yet acknowledged
  logic [Ids-1:0] in_flight;
  logic [Ids-1:0] counted;
  logic [Ids-1:0] issued_kind;

  always_comb begin
    for (int y = 0; y < Ids; y++) begin
      in_flight[y] = (state_q[y] == IdTaken) || (state_q[y] == IdIssued);
      counted[y] = is_counted(kind_q[y]);
      issued_kind[y] = is_issued(kind_q[y]);
    end
  end

  // An operation before a fence of the queue, to the same node, that is not
  // yet acknowledged
  always_comb begin
    fence_passed = 1'b0;
    for (int y = 0; y < Ids; y++) begin
      if (in_flight[y] && counted[y] && (queue_q[y] == queue_q[issue_id])
          && (node_q[y] == node_q[issue_id]) && (fences_q[y] < issue_fences)
          && (y != 32'(issue_id))) begin
        fence_passed = 1'b1;
      end
    end
  end

  // An earlier operation of the quiet's queue whose completion is not yet out
  always_comb begin
    quiet_early = 1'b0;
    quiet_failed_early = 1'b0;
    for (int y = 0; y < Ids; y++) begin
      if ((state_q[y] != IdFree) && (state_q[y] != IdSent) && (queue_q[y] == queue_q[ctr_id])
          && (seq_q[y] < seq_q[ctr_id])) begin
        if (issued_kind[y]) begin
          quiet_early = 1'b1;
        end
        if (kind_q[y] == KindFailed) begin
          quiet_failed_early = 1'b1;
        end
      end
    end
  end

  // What the reference expects of the issue and the completion output
  trm_opcode_e issue_opcode;
  trm_opcode_e ctr_opcode;
  logic issue_matches;
  logic ctr_matches;

  assign issue_opcode = opcode_of(kind_q[issue_id]);
  assign ctr_opcode = opcode_of(kind_q[ctr_id]);
  assign issue_matches = (issue.op.ring_index == RingIndexW'(issue_id))
                         && (issue.op.queue == QueueW'(queue_q[issue_id]))
                         && (issue.op.cmd.dest == NodeW'(node_q[issue_id]))
                         && (issue.op.cmd.opcode == issue_opcode);
  assign ctr_matches = (ctr_cpl.queue == QueueW'(queue_q[ctr_id])) && (ctr_cpl.opcode == ctr_opcode);
  assign ctr_known = issued_kind[ctr_id] ? (state_q[ctr_id] == IdRetired)
                                         : (state_q[ctr_id] == IdTaken);

  always_comb begin
    if (rst_ni && !init_q && !Fair) begin
      // Reports only for commands in flight
      ReportOfSent_A : assert (!report_valid || !report_lost);

      // NothingPassesFence_A at the ports
      FenceHolds_A : assert (!issue_take || !counted[issue_id] || !fence_passed);

      // RetireOnlyIssued_A at the ports: each taken operation is issued once
      // and each completion comes out once
      IssueOfTaken_A : assert (!issue_take || (issue_known && issued_kind[issue_id]));
      IssueMatches_A : assert (!issue_take || issue_matches);
      CompletionOnce_A : assert (!ctr_cpl_valid || ctr_known);
      CompletionMatches_A : assert (!ctr_cpl_valid || ctr_matches);

      // CountMatchesIssued_A at the ports: a quiet completes after every
      // earlier operation of its queue
      QuietAfterEarlier_A :
      assert (!ctr_cpl_valid || (kind_q[ctr_id] != KindQuiet) || !quiet_early);

      // A failed operation completes at once, and its completion still goes
      // out ahead of a later quiet of its queue
      QuietAfterFailed_A :
      assert (!ctr_cpl_valid || (kind_q[ctr_id] != KindQuiet) || !quiet_failed_early);

      // The unit's count of retirements ahead of their records
      PendingMatches_A : assert (32'(u_dut.pending) == 32'(owed_count_q));
    end
  end

  // ---------------------------------------------------------------------------
  // Progress under fair inputs
  // ---------------------------------------------------------------------------

  logic [IdW-1:0] watch_q;
  logic [WaitW-1:0] offer_wait_q;
  logic [WaitW-1:0] issue_wait_q;
  logic [WaitW-1:0] quiet_wait_q;
  logic watch_ready;
  logic watch_drained;

  always_ff @(posedge clk_i) begin
    watch_q <= watch_id_i;
  end

  // The watched operation is free of every earlier one to its node
  always_comb begin
    watch_ready = (state_q[watch_id_i] == IdTaken) && issued_kind[watch_id_i];
    for (int y = 0; y < Ids; y++) begin
      if (in_flight[y] && counted[y] && counted[watch_id_i]
          && (queue_q[y] == queue_q[watch_id_i]) && (node_q[y] == node_q[watch_id_i])
          && (seq_q[y] < seq_q[watch_id_i])) begin
        watch_ready = 1'b0;
      end
    end
  end

  // The watched quiet's queue has nothing in flight, and no record owed
  always_comb begin
    watch_drained = (state_q[watch_id_i] == IdTaken) && (kind_q[watch_id_i] == KindQuiet);
    for (int y = 0; y < Ids; y++) begin
      if ((in_flight[y] || (state_q[y] == IdRetiring)) && issued_kind[y]
          && (queue_q[y] == queue_q[watch_id_i])) begin
        watch_drained = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_wait_q <= '0;
      issue_wait_q <= '0;
      quiet_wait_q <= '0;
    end else begin
      offer_wait_q <= (op_valid && !op_ready) ? offer_wait_q + 1'b1 : '0;
      issue_wait_q <= watch_ready ? issue_wait_q + 1'b1 : '0;
      quiet_wait_q <= watch_drained ? quiet_wait_q + 1'b1 : '0;
    end
  end

  if (Fair) begin : g_fair
    always_comb begin
      if (!init_q) begin
        WatchFixed_M : assume (watch_id_i == watch_q);
        TagsOffered_M : assume (tag_valid_i);
        IssueReady_M : assume (issue_ready_i);
        RecordsOffered_M : assume (cpl_send_i);
        CtrReady_M : assume (ctr_cpl_ready_i);
        EvtReady_M : assume (evt_cpl_ready_i);
        PrefetchReady_M : assume (prefetch_ready_i);
      end
      if (rst_ni && !init_q) begin
        OfferTaken_A : assert (offer_wait_q <= WaitW'(OfferBound));
        IssueAfterEarlier_A : assert (issue_wait_q <= WaitW'(IssueBound));
        QuietAfterDrain_A : assert (quiet_wait_q <= WaitW'(QuietBound));
      end
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  logic unused_bits;
  assign unused_bits = ^{tag_ready, retire_ready, evt_cpl_valid, evt_cpl, prefetch_valid, prefetch, reg_req_ready,
                         reg_rsp_valid, reg_rsp, idle, err, park_busy, rel_open, sweep_valid,
                         sweep_queue, slot_return.queue};
  // verilator lint_on UNUSEDSIGNAL

endmodule
