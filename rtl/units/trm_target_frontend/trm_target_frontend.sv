// Target front end

`include "trm_assert.svh"

module trm_target_frontend
  import trm_pkg::*;
  import trm_target_frontend_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 clk_en_i,
    output logic                 idle_o,
    output trm_err_t             err_o,
    // Requests are delivered by destination, so the node number is not checked
    // verilator lint_off UNUSEDSIGNAL
    input  logic     [NodeW-1:0] node_id_i,
    // verilator lint_on UNUSEDSIGNAL

    input  logic         reg_req_valid_i,
    output logic         reg_req_ready_o,
    input  trm_reg_req_t reg_req_i,
    output logic         reg_rsp_valid_o,
    output trm_reg_rsp_t reg_rsp_o,

    input  logic      req_rx_valid_i,
    output logic      req_rx_ready_o,
    // Every request is addressed to this node, so tdest is not used
    // verilator lint_off UNUSEDSIGNAL
    input  trm_axis_t req_rx_i,
    // verilator lint_on UNUSEDSIGNAL

    input  logic                slot_valid_i,
    output logic                slot_ready_o,
    input  logic [RspSlotW-1:0] slot_i,

    output logic      treq_valid_o,
    input  logic      treq_ready_i,
    output trm_treq_t treq_o,

    output logic      beat_valid_o,
    input  logic      beat_ready_i,
    output trm_beat_t beat_o
);

  // Headers and payload beats wait here for the check, which takes four cycles
  localparam int unsigned HeaderDepth = 5;
  localparam int unsigned BeatDepth = 5;
  // A decision waits behind at most every queued header and beat and the packet
  // being received, so 16 entries never fill
  localparam int unsigned DecisionDepth = 16;
  localparam int unsigned HalfW = DataW / 2;

  typedef struct packed {
    trm_pkt_hdr_t        hdr;
    logic [HalfW-1:0]    upper;
    logic [RspSlotW-1:0] slot;
    logic                has_payload;
  } header_t;

  typedef struct packed {
    logic [DataW-1:0] data;
    logic [KeepW-1:0] keep;
    logic             poison;
    logic             last;
  } rx_beat_t;

  logic expect_header_q;
  logic header_room, beat_room, lookup_allowed;
  logic header_take, beat_take;
  header_t header_in, header_out;
  logic header_out_valid;
  logic [$clog2(HeaderDepth+1)-1:0] header_count;
  logic status_out_valid, status_room;
  logic [$bits(trm_status_e)-1:0] status_out;
  logic [$clog2(HeaderDepth+1)-1:0] status_count;
  logic treq_take;
  rx_beat_t beat_in, beat_out;
  logic beat_out_valid, beat_pop;
  logic [$clog2(BeatDepth+1)-1:0] beat_count;
  logic decision_push, decision_room, decision_out_valid, decision_pop;
  trm_tfe_decision_t decision_in, decision_out;
  trm_tfe_shape_t result_shape;
  logic header_sound;
  logic [$clog2(DecisionDepth+1)-1:0] decision_count;
  logic result_valid, result_has_payload, result_forward;
  trm_status_e result_status;
  logic [31:0] result_info;
  logic check_busy, table_busy, reg_req_ready, reg_rsp_valid;
  trm_region_t region;
  trm_err_t err_q;
  logic running_q;
  logic enabled;

  // Payload shape of the forwarded packet
  logic [TfeBeatW-1:0] beat_index_q;
  logic bad_q, pad_q, drop_q;
  logic expect_last;
  logic [KeepW-1:0] expect_keep;
  logic beat_unsound;
  logic forwarding;
  logic beat_sent;

  // Payload faults waiting to be reported
  logic header_fault;
  logic payload_fault;
  logic fault_pending_q;
  logic [31:0] fault_info_q;

  // Offer no ready before the first edge after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  assign enabled = clk_en_i && running_q;

  // Take a header only with a response slot and room behind the check
  assign header_take = enabled && expect_header_q && req_rx_valid_i && slot_valid_i
      && header_room && lookup_allowed;
  assign beat_take = enabled && !expect_header_q && req_rx_valid_i && beat_room;
  assign req_rx_ready_o = enabled && (expect_header_q ? (slot_valid_i && header_room
      && lookup_allowed) : beat_room);
  assign slot_ready_o = enabled && expect_header_q && req_rx_valid_i && header_room
      && lookup_allowed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_header_q <= 1'b1;
    end else if (header_take) begin
      expect_header_q <= req_rx_i.last;
    end else if (beat_take) begin
      expect_header_q <= req_rx_i.last;
    end
  end

  // Look the key up in the region table
  trm_target_frontend_table u_table (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .lookup_index_i  (header_in.hdr.rkey.index[RegionW-1:0]),
      .lookup_i        (header_take),
      .lookup_allowed_o(lookup_allowed),
      .region_o        (region),
      .reg_req_valid_i (reg_req_valid_i && enabled),
      .reg_req_ready_o (reg_req_ready),
      .reg_req_i       (reg_req_i),
      .reg_rsp_valid_o (reg_rsp_valid),
      .reg_rsp_o       (reg_rsp_o),
      .busy_o          (table_busy)
  );

  assign reg_req_ready_o = reg_req_ready && enabled;
  assign reg_rsp_valid_o = reg_rsp_valid && clk_en_i;

  // Check key, bounds and rights
  assign header_in.hdr = trm_pkt_hdr_t'(req_rx_i.data[HdrW-1:0]);
  assign header_in.upper = req_rx_i.data[DataW-1:HalfW];
  assign header_in.slot = slot_i;
  assign header_in.has_payload = !req_rx_i.last;
  assign header_sound = (req_rx_i.keep == '1) && !req_rx_i.poison;

  trm_target_frontend_check u_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (header_take),
      .hdr_i         (header_in.hdr),
      .signal_addr_i (header_in.upper[AddrW-1:0]),
      .has_payload_i (header_in.has_payload),
      .header_sound_i(header_sound),
      .region_i      (region),
      .result_valid_o(result_valid),
      .status_o      (result_status),
      .has_payload_o (result_has_payload),
      .forward_o     (result_forward),
      .err_info_o    (result_info),
      .shape_o       (result_shape),
      .busy_o        (check_busy)
  );

  // Queue headers until their check result is known
  trm_fifo #(
      .Width($bits(header_t)),
      .Depth(HeaderDepth)
  ) u_header_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (header_take),
      .in_ready_o (header_room),
      .in_data_i  (header_in),
      .out_valid_o(header_out_valid),
      .out_ready_i(treq_take),
      .out_data_o (header_out),
      .count_o    (header_count)
  );

  // Each header in the queue has room for its result
  trm_fifo #(
      .Width($bits(trm_status_e)),
      .Depth(HeaderDepth)
  ) u_status_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (result_valid),
      .in_ready_o (status_room),
      .in_data_i  (result_status),
      .out_valid_o(status_out_valid),
      .out_ready_i(treq_take),
      .out_data_o (status_out),
      .count_o    (status_count)
  );

  assign treq_valid_o = clk_en_i && header_out_valid && status_out_valid;
  assign treq_take = treq_valid_o && treq_ready_i;

  always_comb begin
    treq_o.hdr = header_out.hdr;
    treq_o.upper = header_out.upper;
    treq_o.slot = header_out.slot;
    treq_o.check = trm_status_e'(status_out);
    treq_o.has_payload = header_out.has_payload;
  end

  // Queue payload beats until their packet's check is known
  assign beat_in.data   = req_rx_i.data;
  assign beat_in.keep   = req_rx_i.keep;
  assign beat_in.poison = req_rx_i.poison;
  assign beat_in.last   = req_rx_i.last;

  trm_fifo #(
      .Width($bits(rx_beat_t)),
      .Depth(BeatDepth)
  ) u_beat_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (beat_take),
      .in_ready_o (beat_room),
      .in_data_i  (beat_in),
      .out_valid_o(beat_out_valid),
      .out_ready_i(beat_pop),
      .out_data_o (beat_out),
      .count_o    (beat_count)
  );

  assign decision_push = result_valid && result_has_payload;
  assign decision_in.forward = result_forward;
  assign decision_in.shape = result_shape;
  assign decision_in.info = result_info;

  trm_fifo #(
      .Width($bits(trm_tfe_decision_t)),
      .Depth(DecisionDepth)
  ) u_decision_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (decision_push),
      .in_ready_o (decision_room),
      .in_data_i  (decision_in),
      .out_valid_o(decision_out_valid),
      .out_ready_i(decision_pop),
      .out_data_o (decision_out),
      .count_o    (decision_count)
  );

  // Forward the beats of a request that passed and drop the others
  // A passed put whose beats break the packet format still goes on in the
  // shape that its header gives, marked malformed from the first bad beat, so
  // that the target memory engine releases its buffer space in the usual way
  // and answers it without writing. Beats stop while a payload fault waits
  // for the error output, so that faults never queue up.
  assign expect_last = (beat_index_q == decision_out.shape.last_beat);

  always_comb begin
    for (int unsigned lane = 0; lane < KeepW; lane++) begin
      expect_keep[lane] = !((beat_index_q == '0) && (lane < 32'(decision_out.shape.first_lane)))
          && !(expect_last && (lane > 32'(decision_out.shape.last_lane)));
    end
  end

  assign beat_unsound = (beat_out.keep != expect_keep) || (beat_out.last != expect_last);
  assign forwarding = clk_en_i && decision_out_valid && decision_out.forward && !drop_q
      && !fault_pending_q;
  assign beat_valid_o = forwarding && (pad_q || beat_out_valid);

  always_comb begin
    beat_o.data      = pad_q ? '0 : beat_out.data;
    beat_o.keep      = expect_keep;
    beat_o.poison    = !pad_q && beat_out.poison;
    beat_o.malformed = pad_q || bad_q || beat_unsound;
    beat_o.last      = expect_last;
  end

  assign beat_sent = beat_valid_o && beat_ready_i;
  assign beat_pop = clk_en_i && beat_out_valid && decision_out_valid && !pad_q
      && (!decision_out.forward || (!fault_pending_q && (drop_q || beat_ready_i)));
  assign decision_pop = (beat_pop && beat_out.last && (!forwarding || expect_last))
      || (pad_q && beat_sent && expect_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_index_q <= '0;
      bad_q <= 1'b0;
      pad_q <= 1'b0;
      drop_q <= 1'b0;
    end else if (decision_pop) begin
      beat_index_q <= '0;
      bad_q <= 1'b0;
      pad_q <= 1'b0;
      drop_q <= 1'b0;
    end else if (beat_sent) begin
      beat_index_q <= beat_index_q + 1'b1;
      bad_q <= bad_q || beat_unsound;
      // Pad a packet that ends early, and drop the beats of one that runs on
      if (!pad_q && beat_out.last) begin
        pad_q <= 1'b1;
      end
      if (expect_last) begin
        drop_q <= 1'b1;
      end
    end
  end

  // Hold a payload fault until the error output is free
  assign payload_fault = decision_pop && decision_out.forward
      && (bad_q || (beat_sent && beat_unsound));
  assign header_fault = result_valid && (result_status != ST_OK);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_pending_q <= 1'b0;
    end else if (payload_fault) begin
      fault_pending_q <= 1'b1;
    end else if (!header_fault) begin
      fault_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (payload_fault) begin
      fault_info_q <= decision_out.info;
    end
  end

  // Report failed checks, header faults first because the check cannot wait
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else if (header_fault || fault_pending_q || err_q.valid) begin
      err_q.valid <= header_fault || fault_pending_q;
      err_q.unit  <= UNIT_TARGET_FRONTEND;
      err_q.code  <= header_fault ? result_status : ST_BAD_REQUEST;
      err_q.info  <= header_fault ? result_info : fault_info_q;
    end
  end

  assign err_o = err_q;

  // Idle with no packet open and nothing queued or checked
  assign idle_o = expect_header_q && (header_count == '0) && (status_count == '0)
      && (beat_count == '0) && (decision_count == '0) && !check_busy && !table_busy
      && !err_q.valid && !fault_pending_q && !pad_q && !drop_q;

  // Checks
  `TRM_ASSERT_STABLE_VALID(TreqHeld_A, treq_valid_o, treq_ready_i, treq_o)
  `TRM_ASSERT_STABLE_VALID(BeatHeld_A, beat_valid_o, beat_ready_i, beat_o)
  `TRM_ASSERT(StatusBehindHeader_A, status_count <= header_count)
  `TRM_ASSERT(DecisionRoom_A, decision_push |-> decision_room)
  `TRM_ASSERT(StatusRoom_A, result_valid |-> status_room)
  `TRM_ASSERT(SlotWithHeader_A, (slot_valid_i && slot_ready_o) == header_take)
  `TRM_ASSERT(TreqKnown_A, treq_valid_o |-> !$isunknown(treq_o))
  `TRM_ASSERT(IdleMeansQuiet_A, idle_o |-> (!treq_valid_o && !beat_valid_o && !reg_rsp_valid_o))
  `TRM_ASSERT(PadOnlyForwarded_A,
              (pad_q || drop_q) |-> (decision_out_valid && decision_out.forward))
  `TRM_ASSERT(PadAndDropApart_A, !(pad_q && drop_q))
  `TRM_ASSERT(
      BeatsWithinShape_A,
      (decision_out_valid && decision_out.forward && !drop_q) |-> (beat_index_q <= decision_out.shape.last_beat))
  `TRM_ASSERT(PaddedBeatsMalformed_A, (beat_valid_o && pad_q) |-> beat_o.malformed)
  `TRM_ASSERT(OneFaultPending_A, payload_fault |-> !fault_pending_q)
  `TRM_ASSERT(MalformedToTheEnd_A, (beat_valid_o && bad_q) |-> beat_o.malformed)
  `TRM_ASSERT_KNOWN(RxValidKnown_A, req_rx_valid_i)
  `TRM_ASSERT_KNOWN(SlotValidKnown_A, slot_valid_i)

endmodule
