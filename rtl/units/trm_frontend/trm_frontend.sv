// Command front end

`include "trm_assert.svh"

module trm_frontend
  import trm_pkg::*;
  import trm_frontend_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     clk_en_i,
    output logic     idle_o,
    output trm_err_t err_o,

    input  logic         reg_req_valid_i,
    output logic         reg_req_ready_o,
    input  trm_reg_req_t reg_req_i,
    output logic         reg_rsp_valid_o,
    output trm_reg_rsp_t reg_rsp_o,

    output logic        fetch_req_valid_o,
    input  logic        fetch_req_ready_i,
    output trm_rd_req_t fetch_req_o,

    input  logic         fetch_data_valid_i,
    output logic         fetch_data_ready_o,
    input  trm_rd_data_t fetch_data_i,

    output logic    op_valid_o,
    input  logic    op_ready_i,
    output trm_op_t op_o,

    output logic    rel_valid_o,
    input  logic    rel_ready_i,
    output trm_op_t rel_o,

    input logic                                         report_valid_i,
    input trm_ord_report_t                              report_i,
    input logic            [ResumeWays-1:0]             resume_valid_i,
    input logic            [ResumeWays-1:0][QueueW-1:0] resume_queue_i,

    input  logic         release_valid_i,
    output logic         release_ready_o,
    input  trm_release_t release_i
);

  localparam logic [CreditW-1:0] AllCredits = CreditW'(CmdSlots);
  localparam logic [CreditW-1:0] ReclaimCredits = CreditW'(CmdsPerFetch);
  localparam logic [CmdCountW-1:0] MaxHeld = CmdCountW'(CmdPerQueue);
  localparam int unsigned DoorbellShift = 12;
  localparam int unsigned QueueRegShift = 6;
  // commands between the issue pick and the ordering unit's decision, two
  // cycles of give-back for each, and the hold register
  localparam int unsigned ControlWaitBound = 24;

  typedef enum logic [2:0] {
    RegIdle,
    RegExecute,
    RegBaseRead,
    RegBaseData,
    RegRespond
  } reg_state_e;

  // Readies and valids stay low in reset and in the cycle it ends
  logic running_q;
  logic enable;

  // Per-queue state
  trm_queue_state_e state_q[NumQueues];
  logic [7:0] event_queue_q[NumQueues];
  logic [NumQueues-1:0] discard_q;
  logic [NumQueues-1:0] error_pending_q;
  logic [CmdCountW-1:0] held_q[NumQueues];
  logic [CmdCountW-1:0] refetch_q[NumQueues];
  logic [RingIndexW-1:0] consumer_q[NumQueues];
  logic [CreditW-1:0] credits_q;

  // Per-queue views for the pipelines
  logic [NumQueues-1:0] queue_active;
  logic [NumQueues-1:0] queue_fetch;
  logic [NumQueues-1:0] refetch_open;
  logic [NumQueues-1:0] queue_refetch;
  logic [NumQueues-1:0] queue_draining;
  logic [NumQueues-1:0] event_ready;
  logic [NumQueues-1:0][CmdCountW-1:0] queue_held;
  logic [NumQueues-1:0] queue_waiting;
  logic [NumQueues-1:0] queue_blocked;
  logic [NumQueues-1:0] disable_sent;
  logic disabled_valid;
  logic [QueueW-1:0] disabled_queue;
  logic [NumQueues-1:0][7:0] queue_event_queue;
  logic [NumQueues-1:0][RingIndexW-1:0] queue_consumer;

  // Fetch
  logic commit_valid;
  logic [QueueW-1:0] commit_queue;
  logic [FetchCountW-1:0] commit_count;
  logic read_valid;
  logic read_pop;
  trm_fe_read_t read_head;
  logic read_stale;
  logic fetch_idle;

  // Give-back and kept heads
  logic keep_head;
  logic giveback_valid;
  logic [QueueW-1:0] giveback_queue;
  logic giveback_keep;
  logic [CmdCountW-1:0] giveback_count;
  logic [RingIndexW-1:0] giveback_index;
  logic giveback_busy;
  logic drop_valid;
  logic [QueueW-1:0] drop_queue;
  logic drop_pending_q;
  logic disable_drop;
  logic [NumQueues-1:0] reclaim_request;
  logic reclaim_valid;
  logic [QueueW-1:0] reclaim_queue;
  logic reclaim_fire;
  // The reclaim picker uses the grant index only
  // verilator lint_off UNUSEDSIGNAL
  logic [NumQueues-1:0] reclaim_onehot;
  // verilator lint_on UNUSEDSIGNAL
  logic [NumQueues-1:0] kept_q;
  logic [KeptCountW-1:0] kept_count_q;
  logic freed_valid_q;
  logic [QueueW-1:0] freed_queue_q;
  logic kept_release;
  logic giveback_had;

  // Landing
  logic [1:0] beat_q;
  logic land_accept;
  logic land_stale;
  logic l1_valid_q;
  logic [DataW-1:0] l1_data_q;
  logic l1_error_q;
  logic l1_stale_q;
  logic l1_gone;
  logic [QueueW-1:0] l1_queue_q;
  logic [RingIndexW-1:0] l1_index_q;
  logic l1_drop;
  logic l1_fail;
  logic append_valid;
  trm_fe_entry_t append_entry;
  logic append_refetch;
  trm_cmd_t l1_cmd;

  // Issue
  logic pop_valid;
  logic [QueueW-1:0] pop_queue;
  logic issue_idle;

  // Register bus
  reg_state_e reg_state_q, reg_state_d;
  // Byte strobes are ignored, which the register map allows
  // verilator lint_off UNUSEDSIGNAL
  trm_reg_req_t reg_q;
  // verilator lint_on UNUSEDSIGNAL
  trm_reg_rsp_t rsp_q, rsp_d;
  logic rsp_load;
  logic [QueueW-1:0] reg_queue;
  logic reg_queue_ok;
  logic [5:0] reg_offset;
  logic reg_doorbell;
  logic reg_queue_window;
  logic cfg_enable;
  logic cfg_disable;
  logic cfg_doorbell;
  logic cfg_base_lo_we;
  logic cfg_base_hi_we;
  logic cfg_size_we;
  logic cfg_control_we;
  logic [RingIndexW-1:0] cfg_producer;
  logic [3:0] cfg_size;
  logic cfg_busy;
  logic control_waits;
  logic hold_issue_q;
  logic base_read;
  logic base_read_grant;
  logic [AddrW-1:0] base_value;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  assign enable = clk_en_i && running_q;

  // ---------------------------------------------------------------------------
  // Queue views
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int queue = 0; queue < NumQueues; queue++) begin
      queue_active[queue] = (state_q[queue] == QST_ACTIVE);
      queue_draining[queue] = (state_q[queue] == QST_DRAINING);
      // A queue in the error state reads again what it gave back, up to the
      // command whose read failed, and drops beats once that is done. The
      // count goes on when the queue is disabled, so that beats past the
      // failed command are still dropped.
      refetch_open[queue] = error_pending_q[queue] && !discard_q[queue];
      queue_refetch[queue] = (state_q[queue] == QST_ERROR) && refetch_open[queue];
      queue_fetch[queue] = queue_active[queue] || queue_refetch[queue];
      queue_held[queue] = held_q[queue];
      queue_event_queue[queue] = event_queue_q[queue];
      queue_consumer[queue] = consumer_q[queue];
      // A queue reports its error, then its disable, once nothing of it is left
      event_ready[queue] = (held_q[queue] == '0) && !queue_refetch[queue] &&
          (error_pending_q[queue] || state_q[queue] == QST_DRAINING);
    end
  end

  // ---------------------------------------------------------------------------
  // Ring fetch
  // ---------------------------------------------------------------------------

  trm_frontend_fetch u_fetch (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clk_en_i         (enable),
      .queue_fetch_i    (queue_fetch),
      .queue_held_i     (queue_held),
      .queue_waiting_i  (queue_waiting),
      .free_credits_i   (credits_q),
      .commit_valid_o   (commit_valid),
      .commit_queue_o   (commit_queue),
      .commit_count_o   (commit_count),
      .read_done_valid_i(read_pop),
      .read_done_queue_i(read_head.queue),
      .giveback_valid_i (giveback_valid),
      .giveback_queue_i (giveback_queue),
      .giveback_index_i (giveback_index),
      .cfg_enable_i     (cfg_enable),
      .cfg_doorbell_i   (cfg_doorbell),
      .cfg_base_lo_we_i (cfg_base_lo_we),
      .cfg_base_hi_we_i (cfg_base_hi_we),
      .cfg_size_we_i    (cfg_size_we),
      .cfg_queue_i      (reg_queue),
      .cfg_wdata_i      (reg_q.wdata),
      .cfg_producer_o   (cfg_producer),
      .cfg_size_o       (cfg_size),
      .cfg_busy_o       (cfg_busy),
      .base_read_i      (base_read),
      .base_read_grant_o(base_read_grant),
      .base_o           (base_value),
      .fetch_req_valid_o(fetch_req_valid_o),
      .fetch_req_ready_i(fetch_req_ready_i),
      .fetch_req_o      (fetch_req_o),
      .read_valid_o     (read_valid),
      .read_pop_i       (read_pop),
      .read_o           (read_head),
      .read_stale_o     (read_stale),
      .idle_o           (fetch_idle)
  );

  // ---------------------------------------------------------------------------
  // Landing
  // ---------------------------------------------------------------------------

  // Every beat has a slot reserved, so landing never stalls
  assign fetch_data_ready_o = enable;
  assign land_accept = fetch_data_valid_i && enable;
  assign read_pop = land_accept && (beat_q == 2'(read_head.count - 1'b1));

  // Beats of a read sent before its queue gave back its commands are dropped
  assign land_stale = read_stale || (giveback_valid && (giveback_queue == read_head.queue));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
      l1_valid_q <= 1'b0;
      l1_error_q <= 1'b0;
      l1_stale_q <= 1'b0;
      l1_queue_q <= '0;
      l1_index_q <= '0;
    end else begin
      l1_valid_q <= land_accept;
      if (land_accept) begin
        beat_q <= read_pop ? '0 : beat_q + 1'b1;
        l1_error_q <= fetch_data_i.resp[1];
        l1_stale_q <= land_stale;
        l1_queue_q <= read_head.queue;
        l1_index_q <= read_head.index + RingIndexW'(beat_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (land_accept) begin
      l1_data_q <= fetch_data_i.data;
    end
  end

  assign l1_cmd = trm_cmd_t'(l1_data_q);

  trm_frontend_decode u_decode (
      .cmd_i      (l1_cmd),
      .malformed_o(append_entry.malformed)
  );

  // A failed beat stops its queue, and later beats of the queue are dropped.
  // A stale beat is dropped with its error, because its command is read again.
  assign l1_gone = l1_stale_q || (giveback_valid && (giveback_queue == l1_queue_q));
  assign l1_fail = l1_valid_q && l1_error_q && !discard_q[l1_queue_q] && !l1_gone;
  assign l1_drop = l1_valid_q && (l1_error_q || discard_q[l1_queue_q] || l1_gone);
  assign append_valid = l1_valid_q && !l1_drop;
  assign append_entry.cmd = l1_cmd;
  assign append_entry.ring_index = l1_index_q;
  assign append_refetch = append_valid && refetch_open[l1_queue_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_o <= '0;
    end else begin
      err_o.valid <= l1_fail;
      if (l1_fail) begin
        err_o.unit <= UNIT_FRONTEND;
        err_o.code <= ST_FETCH;
        err_o.info <= 32'(l1_queue_q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Command buffer and issue
  // ---------------------------------------------------------------------------

  trm_frontend_issue u_issue (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clk_en_i           (enable),
      .append_valid_i     (append_valid),
      .append_queue_i     (l1_queue_q),
      .append_entry_i     (append_entry),
      .queue_draining_i   (queue_draining),
      .event_ready_i      (event_ready),
      .event_error_i      (error_pending_q),
      .queue_event_queue_i(queue_event_queue),
      .queue_consumer_i   (queue_consumer),
      .pop_valid_o        (pop_valid),
      .pop_queue_o        (pop_queue),
      .keep_head_i        (keep_head),
      .hold_issue_i       (hold_issue_q),
      .drop_valid_i       (drop_valid),
      .drop_queue_i       (drop_queue),
      .giveback_busy_o    (giveback_busy),
      .giveback_valid_o   (giveback_valid),
      .giveback_queue_o   (giveback_queue),
      .giveback_keep_o    (giveback_keep),
      .giveback_count_o   (giveback_count),
      .giveback_index_o   (giveback_index),
      .queue_waiting_o    (queue_waiting),
      .queue_blocked_o    (queue_blocked),
      .disable_sent_o     (disable_sent),
      .disabled_valid_o   (disabled_valid),
      .disabled_queue_o   (disabled_queue),
      .release_valid_i    (release_valid_i),
      .release_ready_o    (release_ready_o),
      .release_i          (release_i),
      .op_valid_o         (op_valid_o),
      .op_ready_i         (op_ready_i),
      .op_o               (op_o),
      .rel_valid_o        (rel_valid_o),
      .rel_ready_i        (rel_ready_i),
      .rel_o              (rel_o),
      .report_valid_i     (report_valid_i),
      .report_i           (report_i),
      .resume_valid_i     (resume_valid_i),
      .resume_queue_i     (resume_queue_i),
      .idle_o             (issue_idle)
  );

  // ---------------------------------------------------------------------------
  // Queue state
  // ---------------------------------------------------------------------------

  // Slots are reserved when a read is sent and returned when the ordering
  // unit takes a command, a counter command or post leaves, a beat is
  // dropped or a waiting queue gives them back
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= AllCredits;
    end else if (commit_valid || pop_valid || l1_drop || giveback_valid) begin
      credits_q <= credits_q - (commit_valid ? CreditW'(commit_count) : '0) + CreditW'(pop_valid) +
          CreditW'(l1_drop) + CreditW'(giveback_count);
    end
  end

  // ---------------------------------------------------------------------------
  // Kept heads
  // ---------------------------------------------------------------------------

  // Register the freed queue, to keep the allowance off the per-queue updates
  // of stage B. A flag freed last cycle is treated as clear.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freed_valid_q <= 1'b0;
      freed_queue_q <= '0;
    end else begin
      freed_valid_q <= pop_valid;
      if (pop_valid) begin
        freed_queue_q <= pop_queue;
      end
    end
  end

  assign kept_release = freed_valid_q && kept_q[freed_queue_q];
  assign giveback_had = kept_q[giveback_queue] &&
      !(kept_release && (freed_queue_q == giveback_queue));

  // An active queue keeps its head with the unit it holds, or with a new one
  // while the allowance has room. A give-back that drops a kept head keeps
  // nothing.
  assign keep_head = !drop_pending_q && (state_q[giveback_queue] == QST_ACTIVE) &&
      (giveback_had || (kept_count_q < KeptCountW'(KeptSlots)));

  // A disable gives back a blocked queue's kept head, which would otherwise
  // wait for the resume. A parked queue's kept head is cancelled at once.
  assign disable_drop = cfg_disable && kept_q[reg_queue] && queue_blocked[reg_queue] &&
      !(kept_release && (freed_queue_q == reg_queue));

  // Give back kept heads one at a time while fewer slots are free than one
  // read needs, so that waiting queues hold slots only while moving queues
  // can spare them. A draining queue is left out, because its parked head is
  // read again to be cancelled.
  assign reclaim_request = kept_q & queue_waiting & queue_active;

  trm_frontend_arb #(
      .N        (NumQueues),
      .GroupSize(16)
  ) u_reclaim_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (reclaim_request),
      .take_i     (reclaim_fire),
      .gnt_valid_o(reclaim_valid),
      .gnt_o      (reclaim_onehot),
      .gnt_idx_o  (reclaim_queue)
  );

  assign reclaim_fire = enable && reclaim_valid && (credits_q < ReclaimCredits) &&
      !giveback_busy && !disable_drop && !drop_pending_q && !kept_release && !hold_issue_q;

  assign drop_valid = disable_drop || reclaim_fire;
  assign drop_queue = disable_drop ? reg_queue : reclaim_queue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_pending_q <= 1'b0;
    end else if (drop_valid || giveback_valid) begin
      drop_pending_q <= drop_valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_q <= '0;
      kept_count_q <= '0;
    end else begin
      if (kept_release) begin
        kept_q[freed_queue_q] <= 1'b0;
      end
      if (giveback_valid) begin
        kept_q[giveback_queue] <= giveback_keep;
      end
      if (kept_release || (giveback_valid && (giveback_keep != giveback_had))) begin
        kept_count_q <= kept_count_q - KeptCountW'(kept_release) +
            KeptCountW'(giveback_valid && giveback_keep && !giveback_had) -
            KeptCountW'(giveback_valid && !giveback_keep && giveback_had);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int queue = 0; queue < NumQueues; queue++) begin
        state_q[queue] <= QST_DISABLED;
        event_queue_q[queue] <= '0;
        held_q[queue] <= '0;
        refetch_q[queue] <= '0;
        consumer_q[queue] <= '0;
      end
      discard_q <= '0;
      error_pending_q <= '0;
    end else begin
      for (int queue = 0; queue < NumQueues; queue++) begin
        logic selected;
        logic landed;
        logic fetched;
        logic issued;
        logic given;
        selected = (reg_queue == QueueW'(queue));
        landed   = l1_valid_q && (l1_queue_q == QueueW'(queue));
        fetched  = commit_valid && (commit_queue == QueueW'(queue));
        issued   = pop_valid && (pop_queue == QueueW'(queue));
        given    = giveback_valid && (giveback_queue == QueueW'(queue));

        // Commands requested or buffered
        if (fetched || issued || (landed && l1_drop) || given) begin
          held_q[queue] <= held_q[queue] + (fetched ? CmdCountW'(commit_count) : '0) -
              CmdCountW'(issued) - CmdCountW'(landed && l1_drop) -
              (given ? giveback_count : '0);
        end

        // Count taken commands
        if (issued) begin
          consumer_q[queue] <= consumer_q[queue] + 1'b1;
        end

        // Refetch of a queue in the error state, counted from its give-back
        if (given && (state_q[queue] == QST_ERROR)) begin
          refetch_q[queue] <= refetch_q[queue] + giveback_count;
          discard_q[queue] <= (refetch_q[queue] + giveback_count == '0);
        end
        if (landed && append_valid && refetch_open[queue]) begin
          refetch_q[queue] <= refetch_q[queue] - 1'b1;
          discard_q[queue] <= (refetch_q[queue] == CmdCountW'(1));
        end

        // Landing
        if (landed && l1_fail) begin
          discard_q[queue] <= 1'b1;
          refetch_q[queue] <= '0;
          error_pending_q[queue] <= 1'b1;
          if (state_q[queue] == QST_ACTIVE) begin
            state_q[queue] <= QST_ERROR;
          end
        end

        // Both queue events wait in the ordering unit for the queue's whole
        // count. The error event goes first, and a drained queue is disabled
        // once its disabled event is taken.
        if (disabled_valid && disabled_queue == QueueW'(queue)) begin
          if (error_pending_q[queue]) begin
            error_pending_q[queue] <= 1'b0;
          end else begin
            state_q[queue] <= QST_DISABLED;
          end
        end

        // Register writes
        if (selected && cfg_control_we) begin
          event_queue_q[queue] <= reg_q.wdata[15:8];
        end
        if (selected && cfg_enable) begin
          state_q[queue] <= QST_ACTIVE;
          consumer_q[queue] <= '0;
          refetch_q[queue] <= '0;
          discard_q[queue] <= 1'b0;
          error_pending_q[queue] <= 1'b0;
        end
        if (selected && cfg_disable) begin
          state_q[queue] <= QST_DRAINING;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Register bus
  // ---------------------------------------------------------------------------

  assign reg_req_ready_o = enable && (reg_state_q == RegIdle);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_q <= '0;
    end else if (reg_req_valid_i && reg_req_ready_o) begin
      reg_q <= reg_req_i;
    end
  end

  // Doorbells at Q x 4 KB, queue registers at Q x 64 bytes
  assign reg_doorbell = (reg_q.window == WIN_DOORBELL);
  assign reg_queue_window = (reg_q.window == WIN_QUEUE);
  assign reg_offset = reg_q.addr[5:0];
  always_comb begin
    if (reg_doorbell) begin
      reg_queue = reg_q.addr[DoorbellShift+:QueueW];
      reg_queue_ok = (reg_q.addr[DoorbellShift-1:0] == '0) &&
          (32'(reg_q.addr >> DoorbellShift) < NumQueues);
    end else begin
      reg_queue = reg_q.addr[QueueRegShift+:QueueW];
      reg_queue_ok = reg_queue_window && (32'(reg_q.addr >> QueueRegShift) < NumQueues);
    end
  end

  always_comb begin
    reg_state_d = reg_state_q;
    rsp_load = 1'b0;
    rsp_d = '0;
    base_read = 1'b0;
    cfg_doorbell = 1'b0;
    cfg_base_lo_we = 1'b0;
    cfg_base_hi_we = 1'b0;
    cfg_size_we = 1'b0;
    cfg_control_we = 1'b0;
    control_waits = 1'b0;
    cfg_enable = 1'b0;
    cfg_disable = 1'b0;

    unique case (reg_state_q)
      RegIdle: begin
        if (reg_req_valid_i && reg_req_ready_o) begin
          reg_state_d = RegExecute;
        end
      end

      RegExecute: begin
        reg_state_d = RegRespond;
        rsp_load = 1'b1;
        if (!reg_queue_ok || (reg_doorbell && !reg_q.write)) begin
          // Doorbells read as zero
          rsp_d.error = !reg_queue_ok;
        end else if (reg_doorbell) begin
          cfg_doorbell = (state_q[reg_queue] == QST_ACTIVE);
        end else begin
          unique case (reg_offset)
            QRegRingBaseLo, QRegRingBaseHi: begin
              if (reg_q.write) begin
                cfg_base_lo_we = (reg_offset == QRegRingBaseLo) &&
                    (state_q[reg_queue] == QST_DISABLED);
                cfg_base_hi_we = (reg_offset == QRegRingBaseHi) &&
                    (state_q[reg_queue] == QST_DISABLED);
              end else begin
                rsp_load = 1'b0;
                reg_state_d = RegBaseRead;
              end
            end
            QRegRingSize: begin
              cfg_size_we = reg_q.write && (state_q[reg_queue] == QST_DISABLED);
              rsp_d.rdata = RegDataW'(cfg_size);
            end
            QRegControl: begin
              // Wait until the fetch pipeline has let go of the queue, and
              // until no give-back is pending that a disable could meet
              if (reg_q.write && (cfg_busy || giveback_busy)) begin
                rsp_load = 1'b0;
                control_waits = 1'b1;
                reg_state_d = RegExecute;
              end else if (reg_q.write) begin
                cfg_control_we = 1'b1;
                cfg_enable = reg_q.wdata[0] && (state_q[reg_queue] == QST_DISABLED);
                cfg_disable = !reg_q.wdata[0] &&
                    (state_q[reg_queue] == QST_ACTIVE || state_q[reg_queue] == QST_ERROR);
              end
              rsp_d.rdata[15:8] = event_queue_q[reg_queue];
              rsp_d.rdata[0] = (state_q[reg_queue] == QST_ACTIVE) ||
                  (state_q[reg_queue] == QST_ERROR);
            end
            QRegProducer: rsp_d.rdata = RegDataW'(cfg_producer);
            QRegConsumer: rsp_d.rdata = RegDataW'(consumer_q[reg_queue]);
            QRegStatus: begin
              rsp_d.rdata[1:0] = state_q[reg_queue];
              // Set bit 8 in the whole draining state, because its disabled
              // event can wait in the issue stages or the ordering unit
              rsp_d.rdata[8] = (state_q[reg_queue] == QST_DRAINING) ||
                  (held_q[reg_queue] != '0) || queue_waiting[reg_queue] ||
                  disable_sent[reg_queue];
            end
            default: rsp_d.error = 1'b1;
          endcase
        end
        if (reg_q.write || rsp_d.error) begin
          rsp_d.rdata = '0;
        end
      end

      RegBaseRead: begin
        base_read = 1'b1;
        if (base_read_grant) begin
          reg_state_d = RegBaseData;
        end
      end

      RegBaseData: begin
        rsp_load = 1'b1;
        rsp_d.rdata = (reg_offset == QRegRingBaseLo) ? base_value[31:0] : base_value[63:32];
        reg_state_d = RegRespond;
      end

      RegRespond: begin
        if (enable) begin
          reg_state_d = RegIdle;
        end
      end

      default: reg_state_d = RegIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_state_q <= RegIdle;
      rsp_q <= '0;
    end else begin
      reg_state_q <= reg_state_d;
      if (rsp_load) begin
        rsp_q <= rsp_d;
      end
    end
  end

  assign reg_rsp_valid_o = enable && (reg_state_q == RegRespond);

  assign reg_rsp_o = rsp_q;

  // Stop issuing new commands while a queue control write waits. The rewinds
  // of the commands already on their way to the ordering unit then end, so
  // the write is taken within ControlWaitBound cycles of its first try, not
  // counting the cycles in which the fetch pipeline holds the queue.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_issue_q <= 1'b0;
    end else if (enable) begin
      hold_issue_q <= control_waits;
    end
  end

  // ---------------------------------------------------------------------------
  // Idle
  // ---------------------------------------------------------------------------

  assign idle_o = (credits_q == AllCredits) && fetch_idle && issue_idle && !l1_valid_q &&
      (reg_state_q == RegIdle) && !err_o.valid;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `TRM_ASSERT(RegRspOnce_A, reg_rsp_valid_o |=> !reg_rsp_valid_o)
  `TRM_ASSERT(BeatExpected_A, land_accept |-> read_valid)
  `TRM_ASSERT(BeatLastMatches_A, land_accept |-> (fetch_data_i.last == read_pop))
  `TRM_ASSERT(CreditsInRange_A, credits_q <= AllCredits)
  `TRM_ASSERT(CommitHasCredits_A, commit_valid |-> (credits_q >= CreditW'(commit_count)))
  `TRM_ASSERT(ErrorOnePulse_A, err_o.valid |=> !err_o.valid || $past(l1_fail))
  `TRM_ASSERT(KeptWithinAllowance_A, kept_count_q <= KeptCountW'(KeptSlots))
  `TRM_ASSERT(KeptCounted_A, 32'(kept_count_q) == $countones(kept_q))
  `TRM_ASSERT(KeptOnlyActive_A, giveback_valid && giveback_keep |-> queue_active[giveback_queue])
  `TRM_COVER(ControlWriteHeld_C, control_waits && hold_issue_q && giveback_busy)

`ifndef SYNTHESIS
  // Count the cycles that a control write waits for give-backs and rewinds
  int unsigned control_wait_cycles;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      control_wait_cycles <= 0;
    end else if (!control_waits) begin
      control_wait_cycles <= 0;
    end else if (enable && !cfg_busy) begin
      control_wait_cycles <= control_wait_cycles + 1;
    end
  end

  `TRM_ASSERT(ControlWriteBounded_A, control_wait_cycles < ControlWaitBound)
`endif

  `TRM_COVER(
      KeptAllowanceFull_C,
      giveback_valid && !giveback_keep && (giveback_count != '0) && queue_active[giveback_queue])
  `TRM_COVER(KeptDropped_C, disable_drop)
  `TRM_COVER(KeptReclaimed_C, reclaim_fire)
  `TRM_ASSERT(DropKeepsNothing_A, giveback_valid && drop_pending_q |-> !giveback_keep)
  `TRM_COVER(Refetching_C, append_refetch)
  for (genvar queue = 0; queue < NumQueues; queue++) begin : g_check
    `TRM_ASSERT(HeldInRange_A, held_q[queue] <= MaxHeld)
    `TRM_ASSERT(RefetchWithinHeld_A, refetch_q[queue] <= MaxHeld)
    `TRM_ASSERT(RefetchOnlyInError_A, (refetch_q[queue] != '0) |-> (state_q[queue] != QST_ACTIVE))
    `TRM_ASSERT(DisabledKeepsNothing_A, (state_q[queue] == QST_DISABLED) |-> !kept_q[queue])
    `TRM_ASSERT(DisabledHoldsNothing_A, (state_q[queue] == QST_DISABLED) |-> (held_q[queue] == '0))
  end

endmodule
