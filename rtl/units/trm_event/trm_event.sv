// Event unit

`include "trm_assert.svh"

module trm_event
  import trm_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     clk_en_i,
    output logic     idle_o,
    output trm_err_t err_o,

    // Register bus
    input  logic         reg_req_valid_i,
    output logic         reg_req_ready_o,
    // The control unit selects the window, and every register is written
    // as a whole word, so the window and strobes are not used
    // verilator lint_off UNUSEDSIGNAL
    input  trm_reg_req_t reg_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic         reg_rsp_valid_o,
    output trm_reg_rsp_t reg_rsp_o,

    // Completions that need an event
    input  logic     cpl_valid_i,
    output logic     cpl_ready_o,
    input  trm_cpl_t cpl_i,

    // Event writes to host memory
    output logic         ev_req_valid_o,
    input  logic         ev_req_ready_i,
    output trm_wr_req_t  ev_req_o,
    output logic         ev_data_valid_o,
    input  logic         ev_data_ready_i,
    output trm_wr_data_t ev_data_o,
    input  logic         ev_rsp_valid_i,
    output logic         ev_rsp_ready_o,
    input  trm_wr_rsp_t  ev_rsp_i,

    output logic [NumEventQueues-1:0] irq_o
);

  localparam int unsigned OutDepth = 5;
  localparam int unsigned CreditW = $clog2(OutDepth + 1);
  localparam int unsigned IndexW = RingIndexW;
  localparam int unsigned SlotW = RingIndexW - 1;
  localparam int unsigned OutstandingW = 10;
  localparam int unsigned RegOffsetW = 6;
  localparam int unsigned BaseW = AddrW - 6;

  typedef logic [EventQueueW-1:0] queue_t;

  // Ring state of one event queue
  typedef struct packed {
    logic [BaseW-1:0]  base;
    logic [3:0]        size;
    logic [IndexW-1:0] consumer;
    logic [IndexW-1:0] producer;
    logic [31:0]       overflow_count;
    logic              overflow;
  } ring_t;

  typedef struct packed {
    logic [15:0] threshold;
    logic [15:0] holdoff;
  } moderation_t;

  // What an event does to a ring
  typedef struct packed {
    logic              full;
    logic [IndexW-1:0] producer_next;
    logic [31:0]       overflow_count_next;
    logic [SlotW-1:0]  slot;
    logic              phase;
  } ring_step_t;

  function automatic ring_step_t step_ring(logic [3:0] size, logic [IndexW-1:0] producer,
                                           logic [IndexW-1:0] consumer,
                                           logic [31:0] overflow_count);
    logic [IndexW-1:0] capacity;
    ring_step_t step;
    capacity = IndexW'(1) << size;
    step.full = ((producer - consumer) >= capacity);
    step.producer_next = producer + 1'b1;
    step.overflow_count_next = (overflow_count != '1) ? overflow_count + 1'b1 : overflow_count;
    step.slot = SlotW'(producer & (capacity - 1'b1));
    step.phase = !producer[size];
    return step;
  endfunction

  // Event fields carried down the pipeline
  typedef struct packed {
    trm_event_type_e       event_type;
    trm_status_e           status;
    trm_opcode_e           opcode;
    logic [QueueW-1:0]     queue;
    logic [RingIndexW-1:0] ring_index;
    logic [NodeW-1:0]      dest;
    trm_ctr_ref_t          counter;
    logic [31:0]           length;
    logic [63:0]           local_addr;
    logic [63:0]           remote_addr;
  } fields_t;

  typedef struct packed {
    logic [BaseW-1:0] line;
    queue_t           queue;
    logic             phase;
    fields_t          fields;
  } out_t;

  typedef struct packed {
    logic                  write;
    logic [RegOffsetW-1:0] offset;
    logic [RegDataW-1:0]   wdata;
  } reg_op_t;

  // Add the slot to the ring base as a low add that selects the high part
  // or its increment. The increment is taken a stage earlier, because a
  // ripple over the 58 bits does not fit the cycle with the output write.
  localparam int unsigned LowW = 16;
  localparam int unsigned HighW = BaseW - LowW;

  function automatic logic [BaseW-1:0] add_line(logic [BaseW-1:0] base, logic [HighW-1:0] high_next,
                                                logic [SlotW-1:0] slot);
    logic [LowW:0] low_sum;
    logic [HighW-1:0] high;
    low_sum = {1'b0, base[LowW-1:0]} + (LowW + 1)'(slot);
    high = low_sum[LowW] ? high_next : base[BaseW-1:LowW];
    return {high, low_sum[LowW-1:0]};
  endfunction

  localparam moderation_t ModerationReset = '{threshold: 16'd1, holdoff: 16'd0};

  logic active_q;

  // Register requests
  logic reg_take;
  logic reg_mapped;
  logic reg_pending_q;
  reg_op_t reg_op_q;
  queue_t reg_queue_q;
  logic rsp_valid_q;
  trm_reg_rsp_t rsp_q;
  logic rsp_load;
  trm_reg_rsp_t rsp_d;

  // Pipeline entry
  logic cpl_in_range;
  logic cpl_needs_event;
  logic cpl_open;
  logic cpl_take;
  logic event_issue;
  logic reg_issue;
  logic ring_read;
  queue_t ring_raddr;
  logic [CreditW-1:0] credits_used_q;

  // Read stage
  logic s0_valid_q;
  logic s0_reg_q;
  queue_t s0_queue_q;
  fields_t s0_fields_q;
  reg_op_t s0_op_q;
  logic s0_row_known_q;
  logic s0_enabled_q;

  // Ring update stage
  logic s1_valid_q;
  ring_t s0_row;
  ring_t s1_row_q;
  ring_step_t s1_step_q;
  logic s1_reg_q;
  queue_t s1_queue_q;
  fields_t s1_fields_q;
  reg_op_t s1_op_q;
  ring_t ring_rdata;
  ring_t ring_row;
  ring_t ring_next;
  logic ring_write;
  ring_t fwd_ring_q;
  logic [NumEventQueues-1:0] word_valid_q;
  logic [NumEventQueues-1:0] enable_q;
  logic [NumEventQueues-1:0] irq_enable_q;
  logic s1_enabled_q;
  logic s1_forward_q;
  logic control_write;
  ring_step_t step_forwarded;
  ring_step_t ring_step;
  logic ring_full;
  logic event_write;
  logic event_drop;
  logic s1_event;
  logic [SlotW-1:0] slot;
  logic phase;
  moderation_t s1_moderation;
  moderation_t moderation_wdata;
  logic moderation_write;
  moderation_t moderation_q[NumEventQueues];
  logic irq_clear;

  // Address stage and output
  logic s2_valid_q;
  logic [BaseW-1:0] s2_base_q;
  logic [SlotW-1:0] s2_slot_q;
  logic [HighW-1:0] s2_high_next_q;
  queue_t s2_queue_q;
  logic s2_phase_q;
  fields_t s2_fields_q;
  out_t s2_out;
  logic out_valid;
  logic out_pop;
  out_t out_head;
  logic out_ready;
  logic out_queue_level;
  logic out_go;
  logic [CreditW-1:0] out_count;
  logic req_sent_q;
  logic data_sent_q;
  logic req_take;
  logic data_take;
  trm_event_t event_word;

  // Write responses
  logic [OutstandingW-1:0] outstanding_q;
  logic rsp_take;
  logic r1_valid_q;
  queue_t r1_queue_q;
  logic r1_ok_q;
  moderation_t r1_moderation;
  logic irq_busy;
  trm_err_t err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Accept one register request at a time
  assign reg_req_ready_o = !reg_pending_q && !rsp_valid_q && !(s0_valid_q && s0_reg_q)
                           && !(s1_valid_q && s1_reg_q) && active_q && clk_en_i;
  assign reg_take = reg_req_valid_i && reg_req_ready_o;

  always_comb begin
    reg_mapped = (32'(reg_req_i.addr) < NumEventQueues * EventQueueStride);
    unique case (reg_req_i.addr[RegOffsetW-1:0])
      EqRegBaseLo, EqRegBaseHi, EqRegSize, EqRegConsumer, EqRegProducer, EqRegThreshold,
          EqRegHoldoff, EqRegControl, EqRegOverflowCount, EqRegStatus:
      ;
      default: reg_mapped = 1'b0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_pending_q <= 1'b0;
    end else if (reg_take && reg_mapped) begin
      reg_pending_q <= 1'b1;
    end else if (reg_issue) begin
      reg_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (reg_take) begin
      reg_op_q.write <= reg_req_i.write;
      reg_queue_q <= queue_t'(reg_req_i.addr >> RegOffsetW);
      reg_op_q.offset <= reg_req_i.addr[RegOffsetW-1:0];
      reg_op_q.wdata <= reg_req_i.wdata;
    end
  end

  // Take a register operation first, else a completion within the credits
  assign cpl_in_range = (32'(cpl_i.event_queue) < NumEventQueues);
  assign cpl_needs_event = cpl_in_range && ((cpl_i.event_type != EV_COMPLETION)
                                            || (cpl_i.status != ST_OK) || cpl_i.event_on_success);
  // The clock enable qualifies only the ports. The unit clock stops whenever
  // the enable is low, and the enable arrives late in the cycle.
  // The ring words sit in a one-port RAM. An operation in the update stage
  // may write, so nothing reads in that cycle.
  assign reg_issue = reg_pending_q && active_q && !s1_valid_q;
  assign cpl_open = !reg_pending_q && (credits_used_q != CreditW'(OutDepth)) && active_q
                    && !s1_valid_q;
  assign cpl_ready_o = cpl_open && clk_en_i;
  assign cpl_take = cpl_valid_i && cpl_open;
  assign event_issue = cpl_take && cpl_needs_event;
  assign ring_read = reg_issue || event_issue;
  assign ring_raddr = reg_issue ? reg_queue_q : queue_t'(cpl_i.event_queue);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q <= 1'b0;
      s1_valid_q <= 1'b0;
    end else begin
      s0_valid_q <= ring_read;
      s1_valid_q <= s0_valid_q;
    end
  end

  // Look up the queue's flags with the read
  // The read sees every write before its own cycle, and no write shares its
  // cycle. The write of the next cycle is forwarded in the update stage, so
  // that the update starts from registers.
  assign control_write = s1_valid_q && s1_reg_q && s1_op_q.write
                         && (s1_op_q.offset == EqRegControl);

  always_ff @(posedge clk_i) begin
    if (ring_read) begin
      s0_row_known_q <= word_valid_q[ring_raddr];
      if (control_write && (s1_queue_q == ring_raddr)) begin
        s0_enabled_q <= s1_op_q.wdata[0];
      end else begin
        s0_enabled_q <= enable_q[ring_raddr];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ring_read) begin
      s0_reg_q <= reg_issue;
      s0_queue_q <= ring_raddr;
      s0_op_q <= reg_op_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (event_issue) begin
      s0_fields_q.event_type <= cpl_i.event_type;
      s0_fields_q.status <= cpl_i.status;
      s0_fields_q.opcode <= cpl_i.opcode;
      s0_fields_q.queue <= cpl_i.queue;
      s0_fields_q.ring_index <= cpl_i.ring_index;
      s0_fields_q.dest <= cpl_i.dest;
      s0_fields_q.counter <= cpl_i.counter;
      s0_fields_q.length <= cpl_i.length;
      s0_fields_q.local_addr <= cpl_i.local_addr;
      s0_fields_q.remote_addr <= cpl_i.remote_addr;
    end
  end

  // Register the row read and what an event would do to it
  // A queue whose word was never written reads as zero.
  assign s0_row = s0_row_known_q ? ring_rdata : '0;

  always_ff @(posedge clk_i) begin
    if (s0_valid_q) begin
      s1_reg_q <= s0_reg_q;
      s1_queue_q <= s0_queue_q;
      s1_op_q <= s0_op_q;
      s1_forward_q <= ring_write && (s1_queue_q == s0_queue_q);
      if (control_write && (s1_queue_q == s0_queue_q)) begin
        s1_enabled_q <= s1_op_q.wdata[0];
      end else begin
        s1_enabled_q <= s0_enabled_q;
      end
      s1_row_q  <= s0_row;
      s1_step_q <= step_ring(s0_row.size, s0_row.producer, s0_row.consumer, s0_row.overflow_count);
    end
  end

  always_ff @(posedge clk_i) begin
    if (s0_valid_q && !s0_reg_q) begin
      s1_fields_q <= s0_fields_q;
    end
  end

  trm_ram_1p #(
      .Width($bits(ring_t)),
      .Depth(NumEventQueues)
  ) u_rings (
      .clk_i  (clk_i),
      .cs_i   (ring_read || ring_write),
      .we_i   (ring_write),
      .addr_i (ring_write ? s1_queue_q : ring_raddr),
      .wdata_i(ring_next),
      .rdata_o(ring_rdata)
  );

  // Forward the ring written in the last cycle
  assign ring_row = s1_forward_q ? fwd_ring_q : s1_row_q;

  // Keep the moderation settings in flops
  // A landed event reads them under another queue than the ring pipeline,
  // so in the RAM they would take a third access per event.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned q = 0; q < NumEventQueues; q++) begin
        moderation_q[q] <= ModerationReset;
      end
    end else if (moderation_write) begin
      moderation_q[s1_queue_q] <= moderation_wdata;
    end
  end

  assign s1_moderation = moderation_q[s1_queue_q];

  // Place the event or drop it on a full ring
  assign s1_event = s1_valid_q && !s1_reg_q;
  // Step a forwarded row here, and a read row from the read stage
  assign step_forwarded = step_ring(
      fwd_ring_q.size, fwd_ring_q.producer, fwd_ring_q.consumer, fwd_ring_q.overflow_count
  );
  assign ring_step = s1_forward_q ? step_forwarded : s1_step_q;
  assign ring_full = ring_step.full;
  assign event_write = s1_event && s1_enabled_q && !ring_full;
  assign event_drop = s1_event && !event_write;
  assign slot = ring_step.slot;
  assign phase = ring_step.phase;

  always_comb begin
    ring_next = ring_row;
    ring_write = 1'b0;
    moderation_wdata = s1_moderation;
    moderation_write = 1'b0;
    irq_clear = 1'b0;
    rsp_d = '0;
    if (s1_event && s1_enabled_q) begin
      ring_write = 1'b1;
      if (ring_full) begin
        ring_next.overflow = 1'b1;
        ring_next.overflow_count = ring_step.overflow_count_next;
      end else begin
        ring_next.producer = ring_step.producer_next;
      end
    end
    if (s1_valid_q && s1_reg_q) begin
      unique case (s1_op_q.offset)
        EqRegBaseLo: rsp_d.rdata = {ring_row.base[25:0], 6'b0};
        EqRegBaseHi: rsp_d.rdata = ring_row.base[BaseW-1:26];
        EqRegSize: rsp_d.rdata = RegDataW'(ring_row.size);
        EqRegConsumer: rsp_d.rdata = RegDataW'(ring_row.consumer);
        EqRegProducer: rsp_d.rdata = RegDataW'(ring_row.producer);
        EqRegThreshold: rsp_d.rdata = RegDataW'(s1_moderation.threshold);
        EqRegHoldoff: rsp_d.rdata = RegDataW'(s1_moderation.holdoff);
        EqRegControl: rsp_d.rdata = RegDataW'({irq_enable_q[s1_queue_q], s1_enabled_q});
        EqRegOverflowCount: rsp_d.rdata = ring_row.overflow_count;
        EqRegStatus: rsp_d.rdata = RegDataW'(ring_row.overflow);
        default: ;
      endcase
      if (s1_op_q.write) begin
        rsp_d.rdata = '0;
        unique case (s1_op_q.offset)
          EqRegBaseLo: begin
            ring_next.base[25:0] = s1_op_q.wdata[31:6];
            ring_write = 1'b1;
          end
          EqRegBaseHi: begin
            ring_next.base[BaseW-1:26] = s1_op_q.wdata;
            ring_write = 1'b1;
          end
          EqRegSize: begin
            ring_next.size = s1_op_q.wdata[3:0];
            ring_write = 1'b1;
          end
          EqRegConsumer: begin
            ring_next.consumer = s1_op_q.wdata[IndexW-1:0];
            ring_write = 1'b1;
          end
          EqRegThreshold: begin
            moderation_wdata.threshold = s1_op_q.wdata[15:0];
            moderation_write = 1'b1;
          end
          EqRegHoldoff: begin
            moderation_wdata.holdoff = s1_op_q.wdata[15:0];
            moderation_write = 1'b1;
          end
          EqRegControl: begin
            // Enabling restarts the ring at index zero with phase 1
            if (s1_op_q.wdata[0] && !s1_enabled_q) begin
              ring_next.producer = '0;
              ring_write = 1'b1;
            end
            irq_clear = !(s1_op_q.wdata[0] && s1_op_q.wdata[1]);
          end
          EqRegStatus: begin
            if (s1_op_q.wdata[0]) begin
              ring_next.overflow = 1'b0;
              ring_next.overflow_count = '0;
              ring_write = 1'b1;
            end
          end
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= '0;
      enable_q <= '0;
      irq_enable_q <= '0;
    end else begin
      if (ring_write) begin
        word_valid_q[s1_queue_q] <= 1'b1;
      end
      if (control_write) begin
        enable_q[s1_queue_q] <= s1_op_q.wdata[0];
        irq_enable_q[s1_queue_q] <= s1_op_q.wdata[1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ring_write) begin
      fwd_ring_q <= ring_next;
    end
  end

  // Count events between entry and the output queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_used_q <= '0;
    end else begin
      credits_used_q <= credits_used_q + CreditW'(event_issue) - CreditW'(event_drop)
                        - CreditW'(out_pop);
    end
  end

  // Form the address of the event's line
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= event_write;
    end
  end

  always_ff @(posedge clk_i) begin
    if (event_write) begin
      s2_base_q <= ring_row.base;
      s2_slot_q <= slot;
      s2_high_next_q <= ring_row.base[BaseW-1:LowW] + 1'b1;
      s2_queue_q <= s1_queue_q;
      s2_phase_q <= phase;
      s2_fields_q <= s1_fields_q;
    end
  end

  assign s2_out.line   = add_line(s2_base_q, s2_high_next_q, s2_slot_q);
  assign s2_out.queue  = s2_queue_q;
  assign s2_out.phase  = s2_phase_q;
  assign s2_out.fields = s2_fields_q;

  trm_fifo #(
      .Width($bits(out_t)),
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (s2_valid_q),
      .in_ready_o (out_ready),
      .in_data_i  (s2_out),
      .out_valid_o(out_valid),
      .out_ready_i(out_pop),
      .out_data_o (out_head),
      .count_o    (out_count)
  );

  // Offer the request and the data beat together
  // Hold a queue error or disabled event until every earlier event write is
  // answered. Writes to different rings can land in any order, and only the
  // response shows that a completion of the queue is in host memory. Once
  // its own request is out, the count includes it, so the beat goes anyway.
  assign out_queue_level = (out_head.fields.event_type != EV_COMPLETION);
  assign out_go = out_valid && (!out_queue_level || req_sent_q || (outstanding_q == '0));
  assign ev_req_valid_o = out_go && !req_sent_q && clk_en_i;
  assign ev_data_valid_o = out_go && !data_sent_q && clk_en_i;
  assign req_take = ev_req_valid_o && ev_req_ready_i;
  assign data_take = ev_data_valid_o && ev_data_ready_i;
  assign out_pop = out_valid && (req_sent_q || req_take) && (data_sent_q || data_take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_sent_q  <= 1'b0;
      data_sent_q <= 1'b0;
    end else if (out_pop) begin
      req_sent_q  <= 1'b0;
      data_sent_q <= 1'b0;
    end else begin
      req_sent_q  <= req_sent_q || req_take;
      data_sent_q <= data_sent_q || data_take;
    end
  end

  assign ev_req_o.addr  = {out_head.line, 6'b0};
  assign ev_req_o.beats = BurstBeatsW'(1);
  assign ev_req_o.tag   = ClientTagW'(out_head.queue);

  // Queue-level events carry only type, status, queue and ring index
  always_comb begin
    event_word = '0;
    event_word.event_type = out_head.fields.event_type;
    event_word.status = out_head.fields.status;
    event_word.queue = 16'(out_head.fields.queue);
    event_word.ring_index = out_head.fields.ring_index;
    event_word.phase = out_head.phase;
    if (out_head.fields.event_type == EV_COMPLETION) begin
      event_word.opcode = out_head.fields.opcode;
      event_word.dest = out_head.fields.dest;
      event_word.counter = out_head.fields.counter;
      event_word.length = out_head.fields.length;
      event_word.local_addr = out_head.fields.local_addr;
      event_word.remote_addr = out_head.fields.remote_addr;
    end
  end

  assign ev_data_o.data = event_word;
  assign ev_data_o.strb = '1;
  assign ev_data_o.last = 1'b1;

  // Count the moderation of every event that landed
  assign ev_rsp_ready_o = active_q && clk_en_i;
  assign rsp_take = ev_rsp_valid_i && ev_rsp_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      r1_valid_q <= 1'b0;
    end else begin
      outstanding_q <= outstanding_q + OutstandingW'(req_take) - OutstandingW'(rsp_take);
      r1_valid_q <= rsp_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_take) begin
      r1_queue_q <= queue_t'(ev_rsp_i.tag);
      r1_ok_q <= !ev_rsp_i.resp[1];
    end
  end

  assign r1_moderation = moderation_q[r1_queue_q];

  trm_event_irq u_irq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clk_en_i     (clk_en_i),
      .hit_valid_i  (r1_valid_q && r1_ok_q && irq_enable_q[r1_queue_q] && enable_q[r1_queue_q]),
      .hit_queue_i  (r1_queue_q),
      .threshold_i  (r1_moderation.threshold),
      .holdoff_i    (r1_moderation.holdoff),
      .clear_valid_i(irq_clear),
      .clear_queue_i(s1_queue_q),
      .busy_o       (irq_busy),
      .irq_o        (irq_o)
  );

  // Report a failed event write with its event queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else if (rsp_take && ev_rsp_i.resp[1]) begin
      err_q <= '{valid: 1'b1, unit: UNIT_EVENT, code: ST_LOCAL_WRITE, info: 32'(ev_rsp_i.tag)};
    end else if (err_q.valid) begin
      err_q <= '0;
    end
  end

  assign err_o = err_q;

  // Answer the register access
  assign rsp_load = (reg_take && !reg_mapped) || (s1_valid_q && s1_reg_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= rsp_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (reg_take && !reg_mapped) begin
      rsp_q <= '{rdata: '0, error: 1'b1};
    end else if (s1_valid_q && s1_reg_q) begin
      rsp_q <= rsp_d;
    end
  end

  assign reg_rsp_valid_o = rsp_valid_q && clk_en_i;
  assign reg_rsp_o = rsp_q;

  assign idle_o = !reg_pending_q && !rsp_valid_q && !s0_valid_q && !s1_valid_q && !s2_valid_q
                  && !out_valid
                  && (outstanding_q == '0) && !r1_valid_q && !irq_busy && !err_q.valid;

  // Checks
  `TRM_ASSERT(OneAccessPerCycle_A, !(ring_read && ring_write))
  `TRM_ASSERT(WriteOnlyFromUpdate_A, ring_write |-> s1_valid_q)
  `TRM_ASSERT(OutNeverFull_A, s2_valid_q |-> out_ready)
  `TRM_ASSERT(CreditsCoverOutput_A, 32'(out_count) <= 32'(credits_used_q))
  `TRM_ASSERT(ResponseExpected_A, rsp_take |-> (outstanding_q != '0) || req_take)
  `TRM_ASSERT(OutstandingBounded_A, req_take |-> (outstanding_q != '1))
  `TRM_ASSERT(QueueLevelAfterResponses_A, req_take && out_queue_level |-> (outstanding_q == '0))
  `TRM_ASSERT(ResponseQueueInRange_A, ev_rsp_valid_i |-> (32'(ev_rsp_i.tag) < NumEventQueues))
  `TRM_ASSERT(RegResponseOneCycle_A, rsp_valid_q |=> !rsp_valid_q)
  `TRM_ASSERT_STABLE_VALID(ReqHeld_A, ev_req_valid_o, ev_req_ready_i, ev_req_o)
  `TRM_ASSERT_STABLE_VALID(DataHeld_A, ev_data_valid_o, ev_data_ready_i, ev_data_o)
  `TRM_ASSERT_STABLE_VALID(CplHeld_A, cpl_valid_i, cpl_ready_o, cpl_i)
  `TRM_ASSERT_KNOWN(CplValidKnown_A, cpl_valid_i)
  `TRM_ASSERT_KNOWN(RspValidKnown_A, ev_rsp_valid_i)

endmodule
