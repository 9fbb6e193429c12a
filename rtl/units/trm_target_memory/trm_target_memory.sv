// Target memory engine

`include "trm_assert.svh"

module trm_target_memory
  import trm_pkg::*;
  import trm_target_memory_pkg::*;
#(
    parameter int unsigned Slots = RspSlots
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clk_en_i,
    output logic idle_o,
    output trm_err_t err_o,

    input logic [NodeW-1:0] node_id_i,

    // Register bus
    input  logic         reg_req_valid_i,
    output logic         reg_req_ready_o,
    input  trm_reg_req_t reg_req_i,
    output logic         reg_rsp_valid_o,
    output trm_reg_rsp_t reg_rsp_o,

    // Free response slots
    output logic                slot_valid_o,
    input  logic                slot_ready_i,
    output logic [RspSlotW-1:0] slot_o,

    // Checked requests and their payload
    input  logic      treq_valid_i,
    output logic      treq_ready_o,
    input  trm_treq_t treq_i,
    input  logic      beat_valid_i,
    output logic      beat_ready_o,
    input  trm_beat_t beat_i,

    // Host write client
    output logic         wr_req_valid_o,
    input  logic         wr_req_ready_i,
    output trm_wr_req_t  wr_req_o,
    output logic         wr_data_valid_o,
    input  logic         wr_data_ready_i,
    output trm_wr_data_t wr_data_o,
    input  logic         wr_rsp_valid_i,
    output logic         wr_rsp_ready_o,
    input  trm_wr_rsp_t  wr_rsp_i,

    // Host read client
    output logic         rd_req_valid_o,
    input  logic         rd_req_ready_i,
    output trm_rd_req_t  rd_req_o,
    input  logic         rd_data_valid_i,
    output logic         rd_data_ready_o,
    input  trm_rd_data_t rd_data_i,

    // Atomic unit
    output logic      areq_valid_o,
    input  logic      areq_ready_i,
    output trm_areq_t areq_o,
    input  logic      arsp_valid_i,
    output logic      arsp_ready_o,
    input  trm_arsp_t arsp_i,

    // Coherence interlock
    output logic                        lock_req_valid_o,
    input  logic                        lock_req_ready_i,
    output trm_lock_req_t               lock_req_o,
    input  logic                        lock_gnt_valid_i,
    output logic                        lock_gnt_ready_o,
    input  logic          [LockIdW-1:0] lock_gnt_id_i,
    output logic                        lock_rel_valid_o,
    input  logic                        lock_rel_ready_i,
    output logic          [LockIdW-1:0] lock_rel_id_o,

    // Response channel
    output logic      rsp_tx_valid_o,
    input  logic      rsp_tx_ready_i,
    output trm_axis_t rsp_tx_o
);

  localparam int unsigned SlotCountW = RspSlotW + 1;
  localparam logic [SlotCountW-1:0] AllSlots = SlotCountW'(Slots);

  // ---------------------------------------------------------------------------
  // Free response slots
  // ---------------------------------------------------------------------------

  logic [SlotCountW-1:0] init_count_q;
  logic                  free_fifo_ready;
  logic [SlotCountW-1:0] free_count;
  logic                  init_active;
  logic                  free_valid;
  logic [  RspSlotW-1:0] free_slot;
  logic                  free_pop;
  logic                  slot_fire;
  logic                  slot_free;
  logic [  RspSlotW-1:0] slot_free_id;
  logic                  slot_return_q;
  logic [  RspSlotW-1:0] slot_return_id_q;

  // Keep the slot offer and register ready low until the first edge after reset
  logic                  running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // Hand out every slot once after reset, then the returned ones
  assign init_active = (init_count_q != AllSlots);
  assign slot_valid_o = clk_en_i && running_q && (init_active || free_valid);
  assign slot_o = init_active ? init_count_q[RspSlotW-1:0] : free_slot;
  assign slot_fire = slot_valid_o && slot_ready_i;
  assign free_pop = slot_fire && !init_active;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_count_q <= '0;
    end else if (slot_fire && init_active) begin
      init_count_q <= init_count_q + 1'b1;
    end
  end

  // Register each returned slot before the free list, because the response
  // channel's handshake and the list's count together miss the clock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_return_q <= 1'b0;
    end else begin
      slot_return_q <= slot_free;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_free) begin
      slot_return_id_q <= slot_free_id;
    end
  end

  trm_fifo #(
      .Width(RspSlotW),
      .Depth(Slots)
  ) u_free_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (slot_return_q),
      .in_ready_o (free_fifo_ready),
      .in_data_i  (slot_return_id_q),
      .out_valid_o(free_valid),
      .out_ready_i(free_pop),
      .out_data_o (free_slot),
      .count_o    (free_count)
  );

  // ---------------------------------------------------------------------------
  // Request stage
  // ---------------------------------------------------------------------------

  logic                          treq_fire;
  logic                          is_put;
  logic                          is_atomic;
  logic                          is_get;
  logic                          get_push;
  logic                          get_ready;
  trm_tm_get_t                   get_new;
  logic                          passed;
  logic                          check_push;
  logic                          check_ready;
  trm_tm_done_t                  check_new;
  logic                          put_push;
  logic                          put_ready;
  trm_tm_put_t                   put_new;
  logic                          areq_push;
  logic                          areq_fifo_ready;
  trm_areq_t                     areq_new;
  trm_tm_rsp_hdr_t               hdr_new;
  trm_pkt_atomic_t               atomic_fields;

  logic            [PageLsb-1:0] seg_start;
  logic            [PageLsb-1:0] seg_last;

  assign treq_ready_o = clk_en_i && check_ready && put_ready && get_ready && areq_fifo_ready;
  assign treq_fire = treq_valid_i && treq_ready_o;
  assign passed = (treq_i.check == ST_OK);
  assign is_put = (treq_i.hdr.pkt_type == PKT_PUT);
  assign is_atomic = (treq_i.hdr.pkt_type == PKT_ATOMIC);
  assign is_get = (treq_i.hdr.pkt_type == PKT_GET);

  // Keep what the response copies
  always_comb begin
    // A request of an unknown type fails its check and gets an acknowledgement
    unique case (treq_i.hdr.pkt_type)
      PKT_GET: hdr_new.kind = RSP_GET;
      PKT_ATOMIC: hdr_new.kind = RSP_ATOMIC;
      default: hdr_new.kind = RSP_ACK;
    endcase
    hdr_new.node = treq_i.hdr.src_node;
    hdr_new.tag = treq_i.hdr.tag;
    hdr_new.remote_addr = treq_i.hdr.remote_addr;
    hdr_new.length = treq_i.hdr.length;
    hdr_new.atomic_op = treq_i.hdr.atomic_op;
    hdr_new.local_addr = treq_i.hdr.local_addr;
  end

  // Answer failed checks at once
  assign check_push = treq_fire && !passed;
  assign check_new.slot = treq_i.slot;
  assign check_new.status = treq_i.check;

  // Split the put segment by beats within its page. An inline put can run into
  // the next page, and its last beat then wraps below its first.
  assign seg_start = treq_i.hdr.remote_addr[PageLsb-1:0];
  assign seg_last = seg_start + treq_i.hdr.length[PageLsb-1:0] - 1'b1;
  assign put_push = treq_fire && passed && is_put;

  always_comb begin
    put_new.slot = treq_i.slot;
    put_new.page = treq_i.hdr.remote_addr[AddrW-1:PageLsb];
    put_new.first_beat = seg_start[PageLsb-1:LaneW];
    put_new.last_beat = seg_last[PageLsb-1:LaneW];
    put_new.first_lane = seg_start[LaneW-1:0];
    put_new.last_lane = seg_last[LaneW-1:0];
    put_new.inline_data = treq_i.hdr.flags.inline_data;
    put_new.signal = treq_i.hdr.flags.signal;
    put_new.inline_bytes = treq_i.upper;
  end

  // Place the get's data by the initiator's address
  logic [LaneW-1:0] local_lane;
  logic [PageLsb:0] local_last;
  assign local_lane = treq_i.hdr.local_addr[LaneW-1:0];
  assign local_last = (PageLsb + 1)'(local_lane) + (PageLsb + 1)'(treq_i.hdr.length) - 1'b1;
  assign get_push   = treq_fire && passed && is_get;

  always_comb begin
    get_new.slot = treq_i.slot;
    get_new.page = treq_i.hdr.remote_addr[AddrW-1:PageLsb];
    get_new.first_beat = seg_start[PageLsb-1:LaneW];
    get_new.last_beat = seg_last[PageLsb-1:LaneW];
    get_new.shift = seg_start[LaneW-1:0] - local_lane;
    get_new.lead = (seg_start[LaneW-1:0] < local_lane);
    get_new.out_beats = SegBeatsW'(local_last[PageLsb:LaneW]) + 1'b1;
    get_new.first_lane = local_lane;
    get_new.last_lane = local_last[LaneW-1:0];
  end

  // Forward atomics in arrival order
  assign atomic_fields = trm_pkt_atomic_t'(treq_i.upper);
  assign areq_push = treq_fire && passed && is_atomic;

  always_comb begin
    areq_new.slot = treq_i.slot;
    areq_new.atomic_op = treq_i.hdr.atomic_op;
    areq_new.addr = treq_i.hdr.remote_addr;
    areq_new.operand = atomic_fields.operand;
    areq_new.compare = atomic_fields.compare;
  end

  logic            done_valid;
  logic            done_signal;
  logic            signal_due;
  logic            ack_valid;
  logic            ack_ready;
  logic            done_ready;
  trm_tm_done_t    done;
  logic            signal_write;
  trm_tm_signal_t  signal_new;
  trm_pkt_signal_t signal_fields;
  logic            written_valid;
  logic            written_ready;
  logic            areq_busy;

  // Keep the signal of a put with signal until its data is written
  assign signal_fields = trm_pkt_signal_t'(treq_i.upper);
  assign signal_write = put_push && treq_i.hdr.flags.signal;
  assign signal_new.add = treq_i.hdr.flags.signal_add;
  assign signal_new.value = signal_fields.value;
  assign signal_new.addr = signal_fields.addr;

  logic                           hdr_read;
  logic            [RspSlotW-1:0] hdr_read_slot;
  logic                           hdr_read_ready;
  trm_tm_rsp_hdr_t                hdr_rdata;
  logic                           signal_read;
  logic            [RspSlotW-1:0] signal_read_slot;
  logic                           signal_read_ready;
  trm_tm_signal_t                 signal_rdata;

  // Keep each request's header, and a put's signal, by slot
  trm_target_memory_slot_ram #(
      .HeaderW($bits(trm_tm_rsp_hdr_t)),
      .SignalW($bits(trm_tm_signal_t))
  ) u_slot_ram (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .header_write_i(treq_fire),
      .signal_write_i(signal_write),
      .write_slot_i  (treq_i.slot),
      .header_i      (hdr_new),
      .signal_i      (signal_new),
      .header_read_i (hdr_read),
      .header_slot_i (hdr_read_slot),
      .header_ready_o(hdr_read_ready),
      .header_o      (hdr_rdata),
      .signal_read_i (signal_read),
      .signal_slot_i (signal_read_slot),
      .signal_ready_o(signal_read_ready),
      .signal_o      (signal_rdata)
  );

  trm_target_memory_areq u_areq (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clk_en_i           (clk_en_i),
      .atomic_valid_i     (areq_push),
      .atomic_ready_o     (areq_fifo_ready),
      .atomic_i           (areq_new),
      .signal_read_o      (signal_read),
      .signal_read_slot_o (signal_read_slot),
      .signal_read_ready_i(signal_read_ready),
      .signal_rdata_i     (signal_rdata),
      .written_valid_i    (written_valid),
      .written_ready_o    (written_ready),
      .written_slot_i     (done.slot),
      .areq_valid_o       (areq_valid_o),
      .areq_ready_i       (areq_ready_i),
      .areq_o             (areq_o),
      .busy_o             (areq_busy)
  );

  // The compare field and the register request are not needed, the latter
  // because the window holds no registers
  logic unused_inputs;
  assign unused_inputs = ^{atomic_fields.reserved, signal_fields.reserved, reg_req_i};

  // ---------------------------------------------------------------------------
  // Put writes and responses
  // ---------------------------------------------------------------------------

  logic         refused_valid;
  logic         refused_ready;
  trm_tm_done_t refused;
  logic         put_busy;
  logic         rsp_busy;
  logic         get_busy;
  logic         get_done_valid;
  logic         get_done_ready;
  trm_tm_done_t get_done;
  logic         payload_valid;
  logic         payload_ready;
  trm_beat_t    payload;

  trm_target_memory_get u_get (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clk_en_i       (clk_en_i),
      .get_valid_i    (get_push),
      .get_ready_o    (get_ready),
      .get_i          (get_new),
      .rd_req_valid_o (rd_req_valid_o),
      .rd_req_ready_i (rd_req_ready_i),
      .rd_req_o       (rd_req_o),
      .rd_data_valid_i(rd_data_valid_i),
      .rd_data_ready_o(rd_data_ready_o),
      .rd_data_i      (rd_data_i),
      .done_valid_o   (get_done_valid),
      .done_ready_i   (get_done_ready),
      .done_o         (get_done),
      .payload_valid_o(payload_valid),
      .payload_ready_i(payload_ready),
      .payload_o      (payload),
      .busy_o         (get_busy)
  );

  trm_target_memory_put u_put (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clk_en_i        (clk_en_i),
      .put_valid_i     (put_push),
      .put_ready_o     (put_ready),
      .put_i           (put_new),
      .beat_valid_i    (beat_valid_i),
      .beat_ready_o    (beat_ready_o),
      .beat_i          (beat_i),
      .lock_req_valid_o(lock_req_valid_o),
      .lock_req_ready_i(lock_req_ready_i),
      .lock_req_o      (lock_req_o),
      .lock_gnt_valid_i(lock_gnt_valid_i),
      .lock_gnt_ready_o(lock_gnt_ready_o),
      .lock_gnt_id_i   (lock_gnt_id_i),
      .lock_rel_valid_o(lock_rel_valid_o),
      .lock_rel_ready_i(lock_rel_ready_i),
      .lock_rel_id_o   (lock_rel_id_o),
      .wr_req_valid_o  (wr_req_valid_o),
      .wr_req_ready_i  (wr_req_ready_i),
      .wr_req_o        (wr_req_o),
      .wr_data_valid_o (wr_data_valid_o),
      .wr_data_ready_i (wr_data_ready_i),
      .wr_data_o       (wr_data_o),
      .wr_rsp_valid_i  (wr_rsp_valid_i),
      .wr_rsp_ready_o  (wr_rsp_ready_o),
      .wr_rsp_i        (wr_rsp_i),
      .done_valid_o    (done_valid),
      .done_ready_i    (done_ready),
      .done_o          (done),
      .done_signal_o   (done_signal),
      .refused_valid_o (refused_valid),
      .refused_ready_i (refused_ready),
      .refused_o       (refused),
      .busy_o          (put_busy)
  );

  // A written segment with a signal acknowledges once the signal is written
  assign signal_due = done_signal && (done.status == ST_OK);
  assign written_valid = done_valid && signal_due;
  assign ack_valid = done_valid && !signal_due;
  assign done_ready = signal_due ? written_ready : ack_ready;

  trm_target_memory_rsp u_rsp (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clk_en_i        (clk_en_i),
      .node_id_i       (node_id_i),
      .hdr_read_o      (hdr_read),
      .hdr_read_slot_o (hdr_read_slot),
      .hdr_read_ready_i(hdr_read_ready),
      .hdr_rdata_i     (hdr_rdata),
      .check_valid_i   (check_push),
      .check_ready_o   (check_ready),
      .check_i         (check_new),
      .done_valid_i    (ack_valid),
      .done_ready_o    (ack_ready),
      .done_i          (done),
      .refused_valid_i (refused_valid),
      .refused_ready_o (refused_ready),
      .refused_i       (refused),
      .arsp_valid_i    (arsp_valid_i),
      .arsp_ready_o    (arsp_ready_o),
      .arsp_i          (arsp_i),
      .get_valid_i     (get_done_valid),
      .get_ready_o     (get_done_ready),
      .get_i           (get_done),
      .payload_valid_i (payload_valid),
      .payload_ready_o (payload_ready),
      .payload_i       (payload),
      .rsp_tx_valid_o  (rsp_tx_valid_o),
      .rsp_tx_ready_i  (rsp_tx_ready_i),
      .rsp_tx_o        (rsp_tx_o),
      .slot_free_o     (slot_free),
      .slot_free_id_o  (slot_free_id),
      .err_o           (err_o),
      .busy_o          (rsp_busy)
  );

  // ---------------------------------------------------------------------------
  // Register window
  // ---------------------------------------------------------------------------

  // The window holds no registers, so every access answers with an error
  logic reg_rsp_valid_q;
  logic reg_fire;

  assign reg_req_ready_o = clk_en_i && running_q && !reg_rsp_valid_q;
  assign reg_fire = reg_req_valid_i && reg_req_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_rsp_valid_q <= 1'b0;
    end else begin
      reg_rsp_valid_q <= reg_fire;
    end
  end

  assign reg_rsp_valid_o = clk_en_i && reg_rsp_valid_q;
  assign reg_rsp_o.rdata = '0;
  assign reg_rsp_o.error = 1'b1;

  // ---------------------------------------------------------------------------
  // Activity
  // ---------------------------------------------------------------------------

  // Requests hold their slot until the response leaves. A free slot on offer is
  // not work, because a request reaching the target front end wakes this unit.
  logic [SlotCountW-1:0] in_flight_q, in_flight_d;

  always_comb begin
    in_flight_d = in_flight_q;
    if (treq_fire && !slot_free) begin
      in_flight_d = in_flight_q + 1'b1;
    end else if (slot_free && !treq_fire) begin
      in_flight_d = in_flight_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_d;
    end
  end

  assign idle_o = (in_flight_q == '0) && !slot_return_q && !put_busy && !get_busy && !rsp_busy
                  && !areq_busy && !reg_rsp_valid_q;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `TRM_ASSERT_STABLE_VALID(SlotHeld_A, slot_valid_o, slot_ready_i, slot_o)
  `TRM_ASSERT(SignalNotInline_A, signal_write |-> !treq_i.hdr.flags.inline_data)
  `TRM_ASSERT(InFlightInRange_A, in_flight_q <= AllSlots)
  `TRM_ASSERT(FreeListNeverOverflows_A, slot_return_q |-> free_fifo_ready)
  `TRM_ASSERT(SlotsAddUp_A, 32'(free_count) + 32'(in_flight_q) + 32'(slot_return_q) <= Slots)
  `TRM_ASSERT(KnownTypePassed_A,
              (treq_fire && passed) |-> (treq_i.hdr.pkt_type inside {PKT_PUT, PKT_GET, PKT_ATOMIC}))
  `TRM_ASSERT(
      PutLengthInPage_A,
      put_push |-> ((treq_i.hdr.length != '0) && (put_new.inline_data || ((32'(seg_start) + 32'(treq_i.hdr.length)) <= MaxSegBytes))))
  `TRM_ASSERT(InlineLength_A,
              (put_push && put_new.inline_data) |-> (32'(treq_i.hdr.length) <= InlineBytes))
  `TRM_ASSERT(
      GetLengthInPage_A,
      get_push |-> ((treq_i.hdr.length != '0) && ((32'(seg_start) + 32'(treq_i.hdr.length)) <= MaxSegBytes)))
  `TRM_ASSERT(InlineHasNoPayload_A, (put_push && put_new.inline_data) |-> !treq_i.has_payload)
  `TRM_ASSERT_KNOWN(TreqValidKnown_A, treq_valid_i)
  `TRM_ASSERT_KNOWN(SlotReadyKnown_A, slot_ready_i)
  `TRM_ASSERT_KNOWN(RegReqValidKnown_A, reg_req_valid_i)
  `TRM_ASSERT_KNOWN(IdleKnown_A, idle_o)

  // Response slot ownership, also proved formally
`ifndef SYNTHESIS
  logic [Slots-1:0] slot_out_q;

  // Mark a slot out from its hand-out until its response frees it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_out_q <= '0;
    end else begin
      if (slot_free) begin
        slot_out_q[slot_free_id] <= 1'b0;
      end
      if (slot_fire) begin
        slot_out_q[slot_o] <= 1'b1;
      end
    end
  end
`endif

  `TRM_PROVE(HandedSlotFree_A, !slot_fire || !slot_out_q[slot_o])
  `TRM_PROVE(FreedSlotWasOut_A,
             !slot_free || ((32'(slot_free_id) < Slots) && slot_out_q[slot_free_id]))
  `TRM_PROVE(RequestSlotOut_A,
             !treq_fire || ((32'(treq_i.slot) < Slots) && slot_out_q[treq_i.slot]))
  `TRM_PROVE(SlotsAccounted_A, 32'($countones(slot_out_q)
             ) + 32'(free_count) + 32'(slot_return_q) + 32'(AllSlots - init_count_q) == Slots)

  // Slot offer progress, in cycles that the target front end is ready. A
  // free slot waits behind at most every other slot.
`ifndef SYNTHESIS
  localparam int unsigned OfferBound = Slots + 1;
  localparam int unsigned OfferWaitW = $clog2(OfferBound + 2);

  logic [Slots-1:0][OfferWaitW-1:0] offer_wait_q;
  logic [Slots-1:0] offer_late;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_wait_q <= '0;
    end else begin
      for (int unsigned s = 0; s < Slots; s++) begin
        if (slot_out_q[s]) begin
          offer_wait_q[s] <= '0;
        end else if (slot_ready_i && clk_en_i && running_q
                     && (offer_wait_q[s] <= OfferWaitW'(OfferBound))) begin
          offer_wait_q[s] <= offer_wait_q[s] + 1'b1;
        end
      end
    end
  end

  for (genvar s = 0; s < Slots; s++) begin : g_offer
    assign offer_late[s] = (offer_wait_q[s] > OfferWaitW'(OfferBound));
  end
`endif

  `TRM_PROVE(SlotOfferWithinBound_A, offer_late == '0)

endmodule
