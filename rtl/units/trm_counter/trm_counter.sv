// Counter unit

`include "trm_assert.svh"

module trm_counter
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

    output logic              post_done_valid_o,
    input  logic              post_done_ready_i,
    output logic [QueueW-1:0] post_done_queue_o,

    // Released triggered commands are not produced yet, so the ready of
    // this stream is not used
    output logic         release_valid_o,
    // verilator lint_off UNUSEDSIGNAL
    input  logic         release_ready_i,
    // verilator lint_on UNUSEDSIGNAL
    output trm_release_t release_o
);

  localparam int unsigned CountW = 64;
  localparam int unsigned HalfW = 32;
  localparam int unsigned RegOffsetW = 4;
  localparam int unsigned PostDepth = 2;
  localparam int unsigned CounterIndexW = $bits(cpl_i.counter.index);

  localparam int unsigned AddBlockW = 16;
  localparam int unsigned AddBlocks = CountW / AddBlockW;

  typedef logic [CounterW-1:0] index_t;

  typedef enum logic {
    FIELD_SUCCESS = 1'b0,
    FIELD_FAILURE = 1'b1
  } field_e;

  // One access of the read-modify-write pipeline
  typedef struct packed {
    logic              add;         // new = old + value
    logic              write;       // store the new value
    logic              upper_only;  // store only bits 63:32 of value
    logic              reg_read;    // answer a register read
    logic              high;        // the _HI half is read
    field_e            field;
    index_t            index;
    logic [CountW-1:0] value;
  } update_t;

  typedef struct packed {
    field_e index_field;
    index_t index;
  } address_t;

  // Add in carry-select blocks, because a dependent update needs the sum and
  // the forwarding mux within one cycle
  function automatic logic [CountW-1:0] add_count(logic [CountW-1:0] a, logic [CountW-1:0] b);
    logic [CountW-1:0] sum;
    logic carry;
    carry = 1'b0;
    for (int unsigned i = 0; i < AddBlocks; i++) begin
      logic [AddBlockW:0] low_sum;
      logic [AddBlockW:0] high_sum;
      low_sum = {1'b0, a[i*AddBlockW+:AddBlockW]} + {1'b0, b[i*AddBlockW+:AddBlockW]};
      high_sum = {1'b0, a[i*AddBlockW+:AddBlockW]} + {1'b0, b[i*AddBlockW+:AddBlockW]}
                 + {{AddBlockW{1'b0}}, 1'b1};
      sum[i*AddBlockW+:AddBlockW] = carry ? high_sum[AddBlockW-1:0] : low_sum[AddBlockW-1:0];
      carry = carry ? high_sum[AddBlockW] : low_sum[AddBlockW];
    end
    return sum;
  endfunction

  logic active_q;

  // Register requests
  logic reg_take;
  logic reg_in_range;
  logic reg_aligned;
  logic reg_hi;
  logic reg_write_lo;
  logic reg_immediate;
  logic reg_pending_q;
  update_t reg_update_q;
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
  logic post_ready;
  logic post_valid;
  logic [$clog2(PostDepth+1)-1:0] post_count;
  logic [1:0] source_request;
  logic [1:0] source_grant;
  logic source_index;
  logic source_any;
  logic issue;
  update_t issue_update;
  update_t cpl_update;
  update_t cmd_update_word;
  logic s0_valid_q;
  logic s0_reg_q;
  update_t s0_q;
  logic s0_read;

  // Read stage
  logic s1_valid_q;
  update_t s1_q;
  logic [CountW-1:0] success_rdata;
  logic [CountW-1:0] failure_rdata;
  logic [CountW-1:0] s1_old;

  // Update stage
  logic s2_valid_q;
  update_t s2_q;
  logic [CountW-1:0] s2_old_q;
  logic [CountW-1:0] s2_new;
  logic s2_write;
  logic s1_reg_q;
  logic s2_reg_q;
  logic last_valid_q;
  address_t last_address_q;
  logic [CountW-1:0] last_value_q;
  logic prev_valid_q;
  address_t prev_address_q;
  logic [CountW-1:0] prev_value_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Decode a register access
  assign reg_req_ready_o = !reg_pending_q && !s0_reg_q && !s1_reg_q && !s2_reg_q && !rsp_valid_q
                           && active_q && clk_en_i;
  assign reg_take = reg_req_valid_i && reg_req_ready_o;
  assign reg_in_range = (32'(reg_req_i.addr) < NumCounters * CounterStride);
  assign reg_aligned = (reg_req_i.addr[1:0] == 2'b00);
  assign reg_hi = reg_req_i.addr[2];
  assign reg_address.index_field = field_e'(reg_req_i.addr[3]);
  assign reg_address.index = index_t'(reg_req_i.addr >> RegOffsetW);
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
  // halves, otherwise only the high half
  always_ff @(posedge clk_i) begin
    if (reg_take && !reg_immediate) begin
      reg_update_q.add <= 1'b0;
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

  // Sort the inputs: posts and unused completions need no counter access
  assign cpl_counted = cpl_i.counter.enable && (32'(cpl_i.counter.index) < NumCounters);
  assign cmd_post = (ctr_cmd_i.kind == CTR_CMD_POST);
  assign cmd_update = ((ctr_cmd_i.kind == CTR_CMD_ADD) || (ctr_cmd_i.kind == CTR_CMD_SET))
                      && (32'(ctr_cmd_i.cmd.counter.index) < NumCounters);

  // The clock enable qualifies only the ports. The unit clock stops whenever
  // the enable is low, and the enable arrives late in the cycle.
  assign source_request[0] = cpl_valid_i && cpl_counted && !reg_pending_q && active_q;
  assign source_request[1] = ctr_cmd_valid_i && cmd_update && !reg_pending_q && active_q;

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
                           && (!ctr_cmd_valid_i
                               || (cmd_post ? post_ready : (!cmd_update || source_grant[1])));

  // Build the access of each source
  always_comb begin
    cpl_update = '0;
    cpl_update.add = 1'b1;
    cpl_update.write = 1'b1;
    cpl_update.field = (cpl_i.status == ST_OK) ? FIELD_SUCCESS : FIELD_FAILURE;
    cpl_update.index = index_t'(cpl_i.counter.index);
    cpl_update.value = CountW'(1);

    cmd_update_word = '0;
    cmd_update_word.add = (ctr_cmd_i.kind == CTR_CMD_ADD);
    cmd_update_word.write = 1'b1;
    cmd_update_word.field = FIELD_SUCCESS;
    cmd_update_word.index = index_t'(ctr_cmd_i.cmd.counter.index);
    cmd_update_word.value = ctr_cmd_i.cmd.payload[PayOperandLsb+:CountW];
  end

  assign issue = (reg_pending_q && active_q) || source_any;
  assign issue_update = reg_pending_q ? reg_update_q : (source_index ? cmd_update_word : cpl_update);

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
      s0_q <= issue_update;
    end
  end

  assign s0_read = s0_valid_q && (s0_q.add || s0_q.reg_read || s0_q.upper_only);

  // Read the counter half that the access touches
  trm_ram_1r1w #(
      .Width(CountW),
      .Depth(NumCounters)
  ) u_success (
      .clk_i  (clk_i),
      .we_i   (last_valid_q && (last_address_q.index_field == FIELD_SUCCESS)),
      .waddr_i(last_address_q.index),
      .wdata_i(last_value_q),
      .re_i   (s0_read && (s0_q.field == FIELD_SUCCESS)),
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
      .re_i   (s0_read && (s0_q.field == FIELD_FAILURE)),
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
      s1_q <= s0_q;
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
    if (s1_valid_q && (s1_q.add || s1_q.reg_read || s1_q.upper_only)) begin
      s2_old_q <= s1_old;
    end
  end

  // Apply the update
  always_comb begin
    if (s2_q.add) begin
      s2_new = add_count(s2_old_q, s2_q.value);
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

  // Triggered operations are not built: every post is acknowledged at once
  // and nothing is released
  trm_fifo #(
      .Width(QueueW),
      .Depth(PostDepth)
  ) u_post_done (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ctr_cmd_valid_i && cmd_post && ctr_cmd_ready_o),
      .in_ready_o (post_ready),
      .in_data_i  (ctr_cmd_i.queue),
      .out_valid_o(post_valid),
      .out_ready_i(post_done_valid_o && post_done_ready_i),
      .out_data_o (post_done_queue_o),
      .count_o    (post_count)
  );

  assign post_done_valid_o = post_valid && clk_en_i;
  assign release_valid_o = 1'b0;
  assign release_o = '0;
  assign err_o = '0;

  assign idle_o = !reg_pending_q && !rsp_valid_q && !s0_valid_q && !s1_valid_q && !s2_valid_q
                  && !last_valid_q && !post_valid;

  // Checks
  `TRM_ASSERT(CounterFieldFits_A, CounterIndexW >= CounterW)
  `TRM_ASSERT(RegResponseOneCycle_A, rsp_valid_q |=> !rsp_valid_q)
  `TRM_ASSERT(PostCountMatches_A, post_valid == (post_count != '0))
  `TRM_ASSERT_STABLE_VALID(PostDoneHeld_A, post_done_valid_o, post_done_ready_i, post_done_queue_o)
  `TRM_ASSERT_STABLE_VALID(CplHeld_A, cpl_valid_i, cpl_ready_o, cpl_i)
  `TRM_ASSERT_STABLE_VALID(CmdHeld_A, ctr_cmd_valid_i, ctr_cmd_ready_o, ctr_cmd_i)
  `TRM_ASSERT_KNOWN(CplValidKnown_A, cpl_valid_i)
  `TRM_ASSERT_KNOWN(CmdValidKnown_A, ctr_cmd_valid_i)
  `TRM_ASSERT_KNOWN(RegValidKnown_A, reg_req_valid_i)

endmodule
