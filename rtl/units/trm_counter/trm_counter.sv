// Counter unit

`include "trm_assert.svh"

module trm_counter
  import trm_pkg::*;
  import trm_counter_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     clk_en_i,
    output logic     idle_o,
    output trm_err_t err_o,

    // Register bus
    input  logic         reg_req_valid_i,
    output logic         reg_req_ready_o,
    // The control unit selects the window, and every register is written as
    // a whole word, so the window and strobes are not used
    // verilator lint_off UNUSEDSIGNAL
    input  trm_reg_req_t reg_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic         reg_rsp_valid_o,
    output trm_reg_rsp_t reg_rsp_o,

    // Completions with a counter
    input  logic     cpl_valid_i,
    output logic     cpl_ready_o,
    input  trm_cpl_t cpl_i,

    // Counter commands and triggered posts
    input  logic         ctr_cmd_valid_i,
    output logic         ctr_cmd_ready_o,
    input  trm_ctr_cmd_t ctr_cmd_i,

    // Answers to posts, with no ready
    output logic             post_answer_valid_o,
    output trm_post_answer_t post_answer_o,

    // Released triggered commands, and the queues that can take one
    output logic                 release_valid_o,
    input  logic                 release_ready_i,
    output trm_release_t         release_o,
    input  logic [NumQueues-1:0] rel_open_i,

    // Trigger slots coming back, with no ready
    input logic             slot_return_valid_i,
    input trm_slot_return_t slot_return_i,

    // Disable sweep of a queue's trigger slots
    input  logic              sweep_valid_i,
    output logic              sweep_ready_o,
    input  logic [QueueW-1:0] sweep_queue_i,
    output logic              sweep_done_valid_o,
    output logic [QueueW-1:0] sweep_done_queue_o
);

  localparam int unsigned HalfW = 32;
  localparam int unsigned RegOffsetW = 4;
  localparam int unsigned CounterIndexW = $bits(cpl_i.counter.index);

  // Count fields of an access, as the count stages keep them
  typedef struct packed {
    logic     add;
    logic     write;
    logic     upper_only;
    logic     reg_read;
    logic     high;
    logic     read;        // the old count is needed
    field_e   field;
    counter_t index;
    count_t   value;
  } update_t;

  typedef struct packed {
    field_e   index_field;
    counter_t index;
  } address_t;

  logic active_q;

  // Register requests
  logic reg_take;
  logic reg_in_range;
  logic reg_aligned;
  logic reg_hi;
  logic reg_write_lo;
  logic reg_immediate;
  logic reg_pending_q;
  access_t reg_update_q;
  logic held_valid_q;
  address_t held_address_q;
  logic [HalfW-1:0] held_low_q;
  logic capture_valid_q;
  address_t capture_address_q;
  logic [HalfW-1:0] capture_high_q;
  logic capture_match;
  address_t reg_address;
  logic rsp_valid_q;
  trm_reg_rsp_t rsp_q;
  trm_reg_rsp_t rsp_d;
  logic rsp_load;

  // Pipeline entry
  logic cpl_counted;
  logic cmd_update;
  logic cmd_post;
  counter_t post_index;
  logic alloc_valid;
  slot_t alloc_slot;
  logic engine_valid;
  logic engine_ready;
  access_t engine_access;
  logic [2:0] engine_request;
  logic [2:0] engine_grant;
  logic [1:0] engine_index;
  logic engine_any;
  access_t run_access;
  access_t walker_access;
  access_t sweep_access;
  logic [1:0] source_request;
  logic [1:0] source_grant;
  logic source_index;
  logic source_any;
  logic issue;
  logic issue_post;
  access_t issue_access;
  access_t cpl_access;
  access_t cmd_access;
  logic s0_valid_q;
  logic s0_reg_q;
  access_t s0_q;
  update_t s0_update;
  trm_release_t post_command_q;
  logic store;

  // Read stage
  logic s1_valid_q;
  update_t s1_q;
  count_t success_rdata;
  count_t failure_rdata;
  count_t s1_old;

  // Update stage
  logic s2_valid_q;
  // The read flag is used a stage earlier
  // verilator lint_off UNUSEDSIGNAL
  update_t s2_q;
  // verilator lint_on UNUSEDSIGNAL
  count_t s2_old_q;
  count_t s2_new;
  logic s2_write;
  logic s1_reg_q;
  logic s2_reg_q;
  logic last_valid_q;
  address_t last_address_q;
  count_t last_value_q;
  logic prev_valid_q;
  address_t prev_address_q;
  count_t prev_value_q;

  // List state
  logic list_active;
  counter_t decide_index;
  logic [NumCounters-1:0] busy;
  logic walker_hold;
  logic retry_reached;
  logic retry_due;
  count_t retry_count;
  logic sweep_hold;
  logic run_push;
  counter_t run_index;
  logic post_done;
  logic post_retry;
  place_e post_place;
  walk_t post_walk;
  link_write_t list_next;
  link_write_t list_prev;
  logic listed;
  slot_t listed_slot;
  append_t list_append;
  logic check_done;
  logic lock_done;
  logic lock_ok;
  logic sweep_step_done;
  list_t last_list;
  logic start;
  counter_t start_index;
  logic update;
  counter_t update_index;
  count_t update_count;
  logic raise;
  counter_t raise_index;
  count_t raise_count;

  // Runs, walks and the sweep
  logic run_valid;
  logic run_ready;
  logic run_active;
  append_t run_append;
  logic walker_valid;
  logic walker_ready;
  logic walker_active;
  link_write_t walk_next;
  link_write_t walk_prev;
  slot_t walk_link_prev;
  slot_t walk_link_next;
  logic sweep_valid;
  logic sweep_ready;
  logic sweep_active;
  logic sweep_hold_valid;
  logic sweep_idle;
  counter_t sweep_hold_index;
  logic sweep_unlink;
  slot_t sweep_unlink_prev;
  slot_t sweep_unlink_next;
  count_t sweep_tail_threshold;
  logic [QueueW-1:0] sweep_queue;
  logic sweep_queue_clear;

  // Slots
  logic [2:0] word_request;
  slot_t [2:0] word_address;
  logic [2:0] word_grant;
  slot_word_t word_rdata;
  slot_t [NumTriggered-1:0] next_links;
  slot_t [NumTriggered-1:0] prev_links;
  slot_state_e [NumTriggered-1:0] slot_state;
  logic [NumTriggered-1:0][QueueW-1:0] slot_queue;
  logic release_valid;
  logic slots_active;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Register accesses
  // ---------------------------------------------------------------------------

  // Decode a register access
  assign reg_req_ready_o = !reg_pending_q && !s0_reg_q && !s1_reg_q && !s2_reg_q && !rsp_valid_q
                           && active_q && clk_en_i;
  assign reg_take = reg_req_valid_i && reg_req_ready_o;
  assign reg_in_range = (32'(reg_req_i.addr) < NumCounters * CounterStride);
  assign reg_aligned = (reg_req_i.addr[1:0] == 2'b00);
  assign reg_hi = reg_req_i.addr[2];
  assign reg_address.index_field = field_e'(reg_req_i.addr[3]);
  assign reg_address.index = counter_t'(reg_req_i.addr >> RegOffsetW);
  assign reg_write_lo = reg_req_i.write && !reg_hi;
  assign reg_immediate = !reg_in_range || !reg_aligned || reg_write_lo;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_pending_q <= 1'b0;
    end else if (reg_take && !reg_immediate) begin
      reg_pending_q <= 1'b1;
    end else if (reg_pending_q && issue) begin
      reg_pending_q <= 1'b0;
    end
  end

  // A _HI write that follows the _LO write of the same counter stores both
  // halves, otherwise only the high half. A register write releases nothing.
  always_ff @(posedge clk_i) begin
    if (reg_take && !reg_immediate) begin
      reg_update_q <= '0;
      reg_update_q.kind <= ACCESS_COUNT;
      reg_update_q.write <= reg_req_i.write;
      reg_update_q.upper_only <= !(held_valid_q && (held_address_q == reg_address));
      reg_update_q.reg_read <= !reg_req_i.write;
      reg_update_q.high <= reg_hi;
      reg_update_q.field <= reg_address.index_field;
      reg_update_q.index <= reg_address.index;
      reg_update_q.value <= {reg_req_i.wdata, held_low_q};
    end
  end

  // Hold the low half of a register write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
      held_address_q <= '0;
      held_low_q <= '0;
    end else if (reg_take && reg_in_range && reg_aligned && reg_write_lo) begin
      held_valid_q <= 1'b1;
      held_address_q <= reg_address;
      held_low_q <= reg_req_i.wdata;
    end else if (reg_take && !reg_immediate && reg_req_i.write) begin
      held_valid_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline entry
  // ---------------------------------------------------------------------------

  // Sort the inputs: unused completions need no counter access. The reduced
  // configuration keeps the low bits of a post's trigger counter.
  assign cpl_counted = cpl_i.counter.enable && (32'(cpl_i.counter.index) < NumCounters);
  assign cmd_post = (ctr_cmd_i.kind == CTR_CMD_POST);
  assign cmd_update = ((ctr_cmd_i.kind == CTR_CMD_ADD) || (ctr_cmd_i.kind == CTR_CMD_SET))
                      && (32'(ctr_cmd_i.cmd.counter.index) < NumCounters);
  assign post_index = counter_t'(ctr_cmd_i.cmd.payload[PayTriggerCounterLsb+:CounterIndexW]);

  // The clock enable qualifies only the ports. The unit clock stops whenever
  // the enable is low, and the enable arrives late in the cycle.
  assign source_request[0] = cpl_valid_i && cpl_counted && !reg_pending_q && !engine_valid
                             && active_q;
  assign source_request[1] = ctr_cmd_valid_i && (cmd_update || (cmd_post && alloc_valid))
                             && !reg_pending_q && !engine_valid && active_q;

  trm_rr_arb #(
      .N(2)
  ) u_source_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (source_request),
      .advance_i  (source_any),
      .gnt_o      (source_grant),
      .gnt_idx_o  (source_index),
      .gnt_valid_o(source_any)
  );

  // Keep the readies off the payloads while nothing is offered
  assign cpl_ready_o = active_q && clk_en_i && (!cpl_valid_i || !cpl_counted || source_grant[0]);
  assign ctr_cmd_ready_o = active_q && clk_en_i
                           && (!ctr_cmd_valid_i || (!cmd_update && !cmd_post) || source_grant[1]);

  // Build the access of each source
  always_comb begin
    cpl_access = '0;
    cpl_access.kind = ACCESS_COUNT;
    cpl_access.add = 1'b1;
    cpl_access.write = 1'b1;
    cpl_access.releases = (cpl_i.status == ST_OK);
    cpl_access.field = (cpl_i.status == ST_OK) ? FIELD_SUCCESS : FIELD_FAILURE;
    cpl_access.index = counter_t'(cpl_i.counter.index);
    cpl_access.value = CountW'(1);

    cmd_access = '0;
    cmd_access.field = FIELD_SUCCESS;
    if (cmd_post) begin
      cmd_access.kind  = ACCESS_POST;
      cmd_access.index = post_index;
      cmd_access.value = ctr_cmd_i.cmd.payload[PayThresholdLsb+:CountW];
      cmd_access.slot  = alloc_slot;
      cmd_access.queue = ctr_cmd_i.queue;
    end else begin
      cmd_access.kind = ACCESS_COUNT;
      cmd_access.add = (ctr_cmd_i.kind == CTR_CMD_ADD);
      cmd_access.write = 1'b1;
      cmd_access.releases = 1'b1;
      cmd_access.index = counter_t'(ctr_cmd_i.cmd.counter.index);
      cmd_access.value = ctr_cmd_i.cmd.payload[PayOperandLsb+:CountW];
    end
  end

  // Take runs, walks and the sweep in turn
  assign engine_request = {sweep_valid, walker_valid, run_valid};

  trm_rr_arb #(
      .N(3)
  ) u_engine_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (engine_request),
      .advance_i  (engine_valid && engine_ready),
      .gnt_o      (engine_grant),
      .gnt_idx_o  (engine_index),
      .gnt_valid_o(engine_any)
  );

  assign engine_valid = engine_any;
  assign run_ready = engine_grant[0] && engine_ready;
  assign walker_ready = engine_grant[1] && engine_ready;
  assign sweep_ready = engine_grant[2] && engine_ready;

  always_comb begin
    unique case (engine_index)
      2'd0: engine_access = run_access;
      2'd1: engine_access = walker_access;
      default: engine_access = sweep_access;
    endcase
  end

  // Register accesses come first, then those of runs, walks and the sweep,
  // so that none of them waits behind a stream of updates
  assign engine_ready = !reg_pending_q && active_q;
  assign issue = (reg_pending_q && active_q) || (engine_valid && engine_ready) || source_any;
  assign issue_post = source_any && source_index && cmd_post;

  always_comb begin
    if (reg_pending_q) begin
      issue_access = reg_update_q;
    end else if (engine_valid) begin
      issue_access = engine_access;
    end else if (source_index) begin
      issue_access = cmd_access;
    end else begin
      issue_access = cpl_access;
    end
  end

  // Register the access before the RAM, so that no input reaches its address
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q <= 1'b0;
      s0_reg_q   <= 1'b0;
    end else begin
      s0_valid_q <= issue;
      s0_reg_q   <= reg_pending_q && issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      s0_q <= issue_access;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_post) begin
      post_command_q <= '{
          cmd: ctr_cmd_i.cmd,
          queue: ctr_cmd_i.queue,
          ring_index: ctr_cmd_i.ring_index,
          slot: alloc_slot,
          at_once: 1'b0,
          count_select: ctr_cmd_i.count_select,
          cancelled: 1'b0
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Count stages
  // ---------------------------------------------------------------------------

  always_comb begin
    s0_update.add = s0_q.add;
    s0_update.write = s0_q.write;
    s0_update.upper_only = s0_q.upper_only;
    s0_update.reg_read = s0_q.reg_read;
    s0_update.high = s0_q.high;
    s0_update.read = s0_q.add || s0_q.reg_read || s0_q.upper_only || (s0_q.kind == ACCESS_POST);
    s0_update.field = s0_q.field;
    s0_update.index = s0_q.index;
    s0_update.value = s0_q.value;
  end

  // Read the counter half that the access touches
  trm_ram_1r1w #(
      .Width(CountW),
      .Depth(NumCounters)
  ) u_success (
      .clk_i  (clk_i),
      .we_i   (last_valid_q && (last_address_q.index_field == FIELD_SUCCESS)),
      .waddr_i(last_address_q.index),
      .wdata_i(last_value_q),
      .re_i   (s0_valid_q && s0_update.read && (s0_q.field == FIELD_SUCCESS)),
      .raddr_i(s0_q.index),
      .rdata_o(success_rdata)
  );

  trm_ram_1r1w #(
      .Width(CountW),
      .Depth(NumCounters)
  ) u_failure (
      .clk_i  (clk_i),
      .we_i   (last_valid_q && (last_address_q.index_field == FIELD_FAILURE)),
      .waddr_i(last_address_q.index),
      .wdata_i(last_value_q),
      .re_i   (s0_valid_q && s0_update.read && (s0_q.field == FIELD_FAILURE)),
      .raddr_i(s0_q.index),
      .rdata_o(failure_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s1_reg_q   <= 1'b0;
      s2_reg_q   <= 1'b0;
    end else begin
      s1_valid_q <= s0_valid_q;
      s2_valid_q <= s1_valid_q;
      s1_reg_q   <= s0_valid_q && s0_reg_q;
      s2_reg_q   <= s1_valid_q && s1_reg_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s0_valid_q) begin
      s1_q <= s0_update;
    end
  end

  // Forward the update in the last stage, the one being written and the one
  // written a cycle ago, because the RAM returns old data for a read in the
  // cycle of the write
  always_comb begin
    if (s2_write && (s2_q.field == s1_q.field) && (s2_q.index == s1_q.index)) begin
      s1_old = s2_new;
    end else if (last_valid_q && (last_address_q == {s1_q.field, s1_q.index})) begin
      s1_old = last_value_q;
    end else if (prev_valid_q && (prev_address_q == {s1_q.field, s1_q.index})) begin
      s1_old = prev_value_q;
    end else if (s1_q.field == FIELD_FAILURE) begin
      s1_old = failure_rdata;
    end else begin
      s1_old = success_rdata;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_q <= s1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q && s1_q.read) begin
      s2_old_q <= s1_old;
    end
  end

  // Apply the update
  always_comb begin
    if (s2_q.add) begin
      s2_new = count_add(s2_old_q, s2_q.value);
    end else if (s2_q.upper_only) begin
      s2_new = {s2_q.value[CountW-1:HalfW], s2_old_q[HalfW-1:0]};
    end else begin
      s2_new = s2_q.value;
    end
  end

  assign s2_write = s2_valid_q && s2_q.write;

  // Write the RAM from a register, one cycle after the update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      prev_valid_q <= 1'b0;
    end else begin
      last_valid_q <= s2_write;
      prev_valid_q <= last_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_write) begin
      last_address_q <= {s2_q.field, s2_q.index};
      last_value_q   <= s2_new;
    end
  end

  always_ff @(posedge clk_i) begin
    if (last_valid_q) begin
      prev_address_q <= last_address_q;
      prev_value_q   <= last_value_q;
    end
  end

  // Capture the high half on a _LO read for the next _HI read
  assign capture_match = capture_valid_q && (capture_address_q == {s2_q.field, s2_q.index});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_valid_q <= 1'b0;
      capture_address_q <= '0;
      capture_high_q <= '0;
    end else if (s2_valid_q && s2_q.reg_read && !s2_q.high) begin
      capture_valid_q <= 1'b1;
      capture_address_q <= {s2_q.field, s2_q.index};
      capture_high_q <= s2_old_q[CountW-1:HalfW];
    end else if (s2_valid_q && s2_q.reg_read && capture_match) begin
      capture_valid_q <= 1'b0;
    end
  end

  always_comb begin
    rsp_d = '0;
    if (!s2_q.reg_read) begin
      rsp_d.rdata = '0;
    end else if (!s2_q.high) begin
      rsp_d.rdata = s2_old_q[HalfW-1:0];
    end else if (capture_match) begin
      rsp_d.rdata = capture_high_q;
    end else begin
      rsp_d.rdata = s2_old_q[CountW-1:HalfW];
    end
  end

  // Answer register accesses
  assign rsp_load = (reg_take && reg_immediate) || (s2_valid_q && s2_reg_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= rsp_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (reg_take && reg_immediate) begin
      rsp_q <= '{rdata: '0, error: !(reg_in_range && reg_aligned)};
    end else if (rsp_load) begin
      rsp_q <= rsp_d;
    end
  end

  assign reg_rsp_valid_o = rsp_valid_q && clk_en_i;
  assign reg_rsp_o = rsp_q;

  // ---------------------------------------------------------------------------
  // Triggered lists
  // ---------------------------------------------------------------------------

  // Keep list state beside the counts, a stage longer
  trm_counter_list u_list (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .s0_valid_i            (s0_valid_q),
      .s0_i                  (s0_q),
      .s2_count_i            (s2_old_q),
      .s3_count_i            (last_value_q),
      .decide_index_o        (decide_index),
      .walker_hold_i         (walker_hold),
      .sweep_hold_i          (sweep_hold),
      .retry_reached_i       (retry_reached),
      .retry_due_i           (retry_due),
      .retry_count_i         (retry_count),
      .walk_prev_i           (walk_link_prev),
      .walk_next_i           (walk_link_next),
      .sweep_unlink_i        (sweep_unlink),
      .sweep_prev_i          (sweep_unlink_prev),
      .sweep_next_i          (sweep_unlink_next),
      .sweep_tail_threshold_i(sweep_tail_threshold),
      .busy_o                (busy),
      .run_push_o            (run_push),
      .run_index_o           (run_index),
      .post_done_o           (post_done),
      .post_retry_o          (post_retry),
      .post_place_o          (post_place),
      .walk_o                (post_walk),
      .next_write_o          (list_next),
      .prev_write_o          (list_prev),
      .listed_o              (listed),
      .listed_slot_o         (listed_slot),
      .append_o              (list_append),
      .answer_valid_o        (post_answer_valid_o),
      .answer_o              (post_answer_o),
      .check_done_o          (check_done),
      .lock_done_o           (lock_done),
      .lock_ok_o             (lock_ok),
      .sweep_done_o          (sweep_step_done),
      .list_o                (last_list),
      .start_o               (start),
      .start_index_o         (start_index),
      .update_o              (update),
      .update_index_o        (update_index),
      .update_count_o        (update_count),
      .raise_o               (raise),
      .raise_index_o         (raise_index),
      .raise_count_o         (raise_count),
      .active_o              (list_active)
  );

  assign sweep_hold = sweep_hold_valid && (sweep_hold_index == decide_index);

  // Release due lists
  trm_counter_engine u_engine (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .run_push_i    (run_push),
      .run_index_i   (run_index),
      .start_i       (start),
      .start_index_i (start_index),
      .start_list_i  (last_list),
      .raise_i       (raise),
      .raise_index_i (raise_index),
      .raise_count_i (raise_count),
      .next_i        (next_links),
      .queue_i       (slot_queue),
      .word_request_o(word_request[1]),
      .word_address_o(word_address[1]),
      .word_grant_i  (word_grant[1]),
      .word_rdata_i  (word_rdata),
      .append_o      (run_append),
      .access_valid_o(run_valid),
      .access_ready_i(run_ready),
      .access_o      (run_access),
      .active_o      (run_active)
  );

  // Walk posts into place and take deferred posts again
  trm_counter_walker u_walker (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .post_done_i       (post_done),
      .post_retry_i      (post_retry),
      .post_place_i      (post_place),
      .post_i            (post_walk),
      .check_done_i      (check_done),
      .update_i          (update),
      .update_index_i    (update_index),
      .update_count_i    (update_count),
      .decide_index_i    (decide_index),
      .hold_o            (walker_hold),
      .retry_reached_o   (retry_reached),
      .retry_due_o       (retry_due),
      .retry_count_o     (retry_count),
      .busy_i            (busy),
      .sweep_hold_valid_i(sweep_hold_valid),
      .sweep_hold_index_i(sweep_hold_index),
      .next_i            (next_links),
      .next_write_o      (walk_next),
      .prev_write_o      (walk_prev),
      .link_prev_o       (walk_link_prev),
      .link_next_o       (walk_link_next),
      .word_request_o    (word_request[0]),
      .word_address_o    (word_address[0]),
      .word_grant_i      (word_grant[0]),
      .word_rdata_i      (word_rdata),
      .access_valid_o    (walker_valid),
      .access_ready_i    (walker_ready),
      .access_o          (walker_access),
      .active_o          (walker_active)
  );

  // Sweep the slots of a disabled queue
  trm_counter_sweep u_sweep (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .sweep_valid_i   (sweep_valid_i && active_q && clk_en_i),
      .sweep_ready_o   (sweep_idle),
      .sweep_queue_i   (sweep_queue_i),
      .done_valid_o    (sweep_done_valid_o),
      .done_queue_o    (sweep_done_queue_o),
      .state_i         (slot_state),
      .queue_i         (slot_queue),
      .next_i          (next_links),
      .prev_i          (prev_links),
      .queue_o         (sweep_queue),
      .queue_clear_i   (sweep_queue_clear),
      .word_request_o  (word_request[2]),
      .word_address_o  (word_address[2]),
      .word_grant_i    (word_grant[2]),
      .word_rdata_i    (word_rdata),
      .busy_i          (busy),
      .hold_valid_o    (sweep_hold_valid),
      .hold_index_o    (sweep_hold_index),
      .access_valid_o  (sweep_valid),
      .access_ready_i  (sweep_ready),
      .access_o        (sweep_access),
      .lock_done_i     (lock_done),
      .lock_ok_i       (lock_ok),
      .list_i          (last_list),
      .sweep_done_i    (sweep_step_done),
      .unlink_o        (sweep_unlink),
      .unlink_prev_o   (sweep_unlink_prev),
      .unlink_next_o   (sweep_unlink_next),
      .tail_threshold_o(sweep_tail_threshold),
      .active_o        (sweep_active)
  );

  assign sweep_ready_o = sweep_idle && active_q && clk_en_i;

  // Hold posted commands, their links and the released lists
  assign store = s0_valid_q && (s0_q.kind == ACCESS_POST) && !s0_q.retry;

  trm_counter_slots u_slots (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .alloc_valid_o      (alloc_valid),
      .alloc_slot_o       (alloc_slot),
      .alloc_take_i       (issue_post),
      .store_i            (store),
      .store_slot_i       (s0_q.slot),
      .store_data_i       (post_command_q),
      .store_word_i       ('{index: s0_q.index, threshold: s0_q.value}),
      .word_request_i     (word_request),
      .word_address_i     (word_address),
      .word_grant_o       (word_grant),
      .word_rdata_o       (word_rdata),
      .next_o             (next_links),
      .prev_o             (prev_links),
      .list_next_i        (list_next),
      .list_prev_i        (list_prev),
      .walk_next_i        (walk_next),
      .walk_prev_i        (walk_prev),
      .listed_i           (listed),
      .listed_slot_i      (listed_slot),
      .append_list_i      (list_append),
      .append_run_i       (run_append),
      .state_o            (slot_state),
      .queue_o            (slot_queue),
      .sweep_queue_i      (sweep_queue),
      .sweep_queue_clear_o(sweep_queue_clear),
      .rel_open_i         (rel_open_i),
      .release_valid_o    (release_valid),
      .release_ready_i    (release_ready_i && clk_en_i),
      .release_o          (release_o),
      .return_valid_i     (slot_return_valid_i),
      .return_i           (slot_return_i),
      .active_o           (slots_active)
  );

  assign release_valid_o = release_valid && clk_en_i;

  assign err_o = '0;

  assign idle_o = !reg_pending_q && !rsp_valid_q && !s0_valid_q && !s1_valid_q && !s2_valid_q
                  && !last_valid_q && !list_active && !run_active && !walker_active && !sweep_active
                  && !slots_active;

  // Checks
`ifndef SYNTHESIS
  // Count the slots in counters' lists from the events that move them
  int unsigned listed_q;
  int unsigned listed_slots;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      listed_q <= 0;
    end else begin
      listed_q <= listed_q + 32'(listed) - 32'(run_append.enable)
                  - 32'(list_append.enable && list_append.cancelled);
    end
  end

  always_comb begin
    listed_slots = 0;
    for (int unsigned slot = 0; slot < NumTriggered; slot++) begin
      if (slot_state[slot] == SLOT_LISTED) listed_slots++;
    end
  end
`endif

  `TRM_ASSERT(ListedAddUp_A, listed_slots == listed_q)
  `TRM_ASSERT(SweptSlotWasListed_A, list_append.enable && list_append.cancelled
                                    |-> (slot_state[list_append.slot] == SLOT_LISTED))
  `TRM_ASSERT(AtOnceSlotWasPosted_A, list_append.enable && !list_append.cancelled
                                     |-> (slot_state[list_append.slot] == SLOT_POSTED))
  `TRM_ASSERT(CounterFieldFits_A, CounterIndexW >= CounterW)
  `TRM_ASSERT(RegResponseOneCycle_A, rsp_valid_q |=> !rsp_valid_q)
  `TRM_ASSERT(AnswersOnlyAwake_A, post_answer_valid_o |-> clk_en_i)
  `TRM_ASSERT(PostIssueHasSlot_A, issue_post |-> alloc_valid)
  `TRM_ASSERT(ReturnsOnlyAwake_A, slot_return_valid_i |-> clk_en_i)
  `TRM_ASSERT(PostNeverWaits_A, ctr_cmd_valid_i && cmd_post && active_q && clk_en_i |-> alloc_valid)
  `TRM_ASSERT_STABLE_VALID(ReleaseHeld_A, release_valid_o, release_ready_i, release_o)
  `TRM_ASSERT_STABLE_VALID(CplHeld_A, cpl_valid_i, cpl_ready_o, cpl_i)
  `TRM_ASSERT_STABLE_VALID(CmdHeld_A, ctr_cmd_valid_i, ctr_cmd_ready_o, ctr_cmd_i)
  `TRM_ASSERT_STABLE_VALID(SweepHeld_A, sweep_valid_i, sweep_ready_o, sweep_queue_i)
  `TRM_ASSERT_KNOWN(CplValidKnown_A, cpl_valid_i)
  `TRM_ASSERT_KNOWN(CmdValidKnown_A, ctr_cmd_valid_i)
  `TRM_ASSERT_KNOWN(RegValidKnown_A, reg_req_valid_i)
  `TRM_ASSERT_KNOWN(ReleaseReadyKnown_A, release_ready_i)
  `TRM_ASSERT_KNOWN(ReturnValidKnown_A, slot_return_valid_i)
  `TRM_ASSERT_KNOWN(SweepValidKnown_A, sweep_valid_i)

endmodule
