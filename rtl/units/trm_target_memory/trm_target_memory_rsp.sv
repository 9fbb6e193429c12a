// Target memory engine response queue and transmit

`include "trm_assert.svh"

module trm_target_memory_rsp
  import trm_pkg::*;
  import trm_target_memory_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clk_en_i,

    input logic [NodeW-1:0] node_id_i,

    // Request headers, read by slot
    output logic                           hdr_read_o,
    output logic            [RspSlotW-1:0] hdr_read_slot_o,
    input  logic                           hdr_read_ready_i,
    input  trm_tm_rsp_hdr_t                hdr_rdata_i,

    // Responses ready to send
    input  logic         check_valid_i,
    output logic         check_ready_o,
    input  trm_tm_done_t check_i,
    input  logic         done_valid_i,
    output logic         done_ready_o,
    input  trm_tm_done_t done_i,
    input  logic         refused_valid_i,
    output logic         refused_ready_o,
    input  trm_tm_done_t refused_i,
    input  logic         arsp_valid_i,
    output logic         arsp_ready_o,
    input  trm_arsp_t    arsp_i,
    input  logic         get_valid_i,
    output logic         get_ready_o,
    input  trm_tm_done_t get_i,

    // Get payload, in the order of the get responses
    input  logic      payload_valid_i,
    output logic      payload_ready_o,
    input  trm_beat_t payload_i,

    // Response channel
    output logic      rsp_tx_valid_o,
    input  logic      rsp_tx_ready_i,
    output trm_axis_t rsp_tx_o,

    // Slot freed once its response has left
    output logic                slot_free_o,
    output logic [RspSlotW-1:0] slot_free_id_o,

    output trm_err_t err_o,
    output logic     busy_o
);

  localparam int unsigned NumSources = 5;
  localparam int unsigned SrcCheck = 0;
  localparam int unsigned SrcDone = 1;
  localparam int unsigned SrcRefused = 2;
  localparam int unsigned SrcAtomic = 3;
  localparam int unsigned SrcGet = 4;
  localparam int unsigned SourceW = $clog2(NumSources);
  localparam int unsigned InFifoDepth = 2;
  localparam int unsigned OutFifoDepth = 3;
  localparam int unsigned OutCountW = $clog2(OutFifoDepth + 1);

  typedef struct packed {
    logic [RspSlotW-1:0] slot;
    trm_status_e         status;
    logic [63:0]         value;
    logic                payload;
  } ready_t;

  typedef struct packed {
    logic [RspSlotW-1:0] slot;
    trm_pkt_hdr_t        hdr;
    logic [63:0]         value;
    logic                payload;
  } out_t;

  // ---------------------------------------------------------------------------
  // Sources
  // ---------------------------------------------------------------------------

  logic         [$clog2(InFifoDepth+1)-1:0] check_count;
  logic         [$clog2(InFifoDepth+1)-1:0] arsp_count;
  logic                                     out_fifo_ready;
  logic                                     check_push;
  logic                                     check_fifo_ready;
  logic                                     check_valid;
  trm_tm_done_t                             check_head;
  logic                                     arsp_push;
  logic                                     arsp_fifo_ready;
  logic                                     arsp_valid;
  trm_arsp_t                                arsp_head;

  logic         [           NumSources-1:0] src_valid;
  ready_t                                   src_data         [NumSources];
  logic         [           NumSources-1:0] src_pop;

  assign check_ready_o = check_fifo_ready;
  assign check_push = check_valid_i && check_fifo_ready;

  trm_fifo #(
      .Width($bits(trm_tm_done_t)),
      .Depth(InFifoDepth)
  ) u_check_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (check_push),
      .in_ready_o (check_fifo_ready),
      .in_data_i  (check_i),
      .out_valid_o(check_valid),
      .out_ready_i(src_pop[SrcCheck]),
      .out_data_o (check_head),
      .count_o    (check_count)
  );

  assign arsp_ready_o = clk_en_i && arsp_fifo_ready;
  assign arsp_push = arsp_valid_i && arsp_ready_o;

  trm_fifo #(
      .Width($bits(trm_arsp_t)),
      .Depth(InFifoDepth)
  ) u_arsp_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (arsp_push),
      .in_ready_o (arsp_fifo_ready),
      .in_data_i  (arsp_i),
      .out_valid_o(arsp_valid),
      .out_ready_i(src_pop[SrcAtomic]),
      .out_data_o (arsp_head),
      .count_o    (arsp_count)
  );

  always_comb begin
    src_valid[SrcCheck] = check_valid;
    src_data[SrcCheck] = '{
        slot: check_head.slot,
        status: check_head.status,
        value: '0,
        payload: 1'b0
    };
    src_valid[SrcDone] = done_valid_i;
    src_data[SrcDone] = '{slot: done_i.slot, status: done_i.status, value: '0, payload: 1'b0};
    src_valid[SrcRefused] = refused_valid_i;
    src_data[SrcRefused] = '{
        slot: refused_i.slot,
        status: refused_i.status,
        value: '0,
        payload: 1'b0
    };
    src_valid[SrcAtomic] = arsp_valid;
    src_data[SrcAtomic] = '{
        slot: arsp_head.slot,
        status: arsp_head.status,
        value: arsp_head.value,
        payload: 1'b0
    };
    src_valid[SrcGet] = get_valid_i;
    src_data[SrcGet] = '{slot: get_i.slot, status: get_i.status, value: '0, payload: 1'b1};
  end

  assign done_ready_o = src_pop[SrcDone];
  assign refused_ready_o = src_pop[SrcRefused];
  assign get_ready_o = src_pop[SrcGet];

  // ---------------------------------------------------------------------------
  // Pick one response a cycle and read its header
  // ---------------------------------------------------------------------------

  logic            [NumSources-1:0] grant;
  logic            [   SourceW-1:0] grant_idx;
  logic                             grant_valid;
  logic                             credit;
  logic                             pick;
  ready_t                           picked;
  ready_t                           read_ctx_q;
  logic                             read_pending_q;
  logic            [ OutCountW-1:0] out_count;
  trm_tm_rsp_hdr_t                  hdr_rdata;

  assign credit = (32'(out_count) + 32'(read_pending_q)) < OutFifoDepth;

  trm_rr_arb #(
      .N(NumSources)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (src_valid & {NumSources{credit}}),
      .advance_i  (pick),
      .gnt_o      (grant),
      .gnt_idx_o  (grant_idx),
      .gnt_valid_o(grant_valid)
  );

  // Pick only when the slot's header can be read in this cycle
  assign pick = grant_valid && hdr_read_ready_i;
  assign src_pop = grant & {NumSources{hdr_read_ready_i}};
  // Select the granted source by its one-hot grant
  always_comb begin
    picked = '0;
    for (int unsigned i = 0; i < NumSources; i++) begin
      if (grant[i]) begin
        picked = picked | src_data[i];
      end
    end
  end

  assign hdr_read_o = pick;
  assign hdr_read_slot_o = picked.slot;
  assign hdr_rdata = hdr_rdata_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= pick;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick) begin
      read_ctx_q <= picked;
    end
  end

  // ---------------------------------------------------------------------------
  // Build the header beat
  // ---------------------------------------------------------------------------

  out_t out_in;
  logic out_valid;
  out_t out_head;
  logic out_pop;

  always_comb begin
    out_in.slot = read_ctx_q.slot;
    out_in.payload = read_ctx_q.payload;
    out_in.value = (hdr_rdata.kind == RSP_ATOMIC) ? read_ctx_q.value : '0;
    out_in.hdr = '0;
    unique case (hdr_rdata.kind)
      RSP_GET: out_in.hdr.pkt_type = PKT_GET_RSP;
      RSP_ATOMIC: out_in.hdr.pkt_type = PKT_ATOMIC_RSP;
      default: out_in.hdr.pkt_type = PKT_ACK;
    endcase
    out_in.hdr.src_node = node_id_i;
    out_in.hdr.dst_node = hdr_rdata.node;
    out_in.hdr.tag = hdr_rdata.tag;
    out_in.hdr.remote_addr = hdr_rdata.remote_addr;
    out_in.hdr.length = hdr_rdata.length;
    out_in.hdr.atomic_op = hdr_rdata.atomic_op;
    out_in.hdr.status = read_ctx_q.status;
    out_in.hdr.local_addr = hdr_rdata.local_addr;
  end

  trm_fifo #(
      .Width($bits(out_t)),
      .Depth(OutFifoDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (read_pending_q),
      .in_ready_o (out_fifo_ready),
      .in_data_i  (out_in),
      .out_valid_o(out_valid),
      .out_ready_i(out_pop),
      .out_data_o (out_head),
      .count_o    (out_count)
  );

  // ---------------------------------------------------------------------------
  // Send the header, then a get's payload behind it
  // ---------------------------------------------------------------------------

  trm_pkt_atomic_t                upper;
  logic                           payload_mode_q;
  logic            [   NodeW-1:0] payload_dest_q;
  logic            [RspSlotW-1:0] payload_slot_q;
  logic                           header_fire;
  logic                           payload_fire;
  logic                           packet_end;

  always_comb begin
    upper = '0;
    upper.operand = out_head.value;
  end

  trm_axis_t offered;
  trm_axis_t offered_q;

  always_comb begin
    if (payload_mode_q) begin
      offered.data   = payload_i.data;
      offered.keep   = payload_i.keep;
      offered.last   = payload_i.last;
      offered.dest   = payload_dest_q;
      offered.poison = payload_i.poison;
    end else begin
      offered.data   = {upper, out_head.hdr};
      offered.keep   = '1;
      offered.last   = !out_head.payload;
      offered.dest   = out_head.hdr.dst_node;
      offered.poison = 1'b0;
    end
  end

  assign rsp_tx_valid_o = clk_en_i && (payload_mode_q ? payload_valid_i : out_valid);

  // Hold the last beat offered while nothing is valid. The FIFO heads and the
  // payload source move on after a packet's last beat, and an idle channel
  // must not toggle.
  always_ff @(posedge clk_i) begin
    if (rsp_tx_valid_o) begin
      offered_q <= offered;
    end
  end

  assign rsp_tx_o = rsp_tx_valid_o ? offered : offered_q;
  assign payload_ready_o = clk_en_i && payload_mode_q && rsp_tx_ready_i;
  assign header_fire = rsp_tx_valid_o && rsp_tx_ready_i && !payload_mode_q;
  assign payload_fire = payload_valid_i && payload_ready_o;
  assign out_pop = header_fire;
  assign packet_end = (header_fire && !out_head.payload) || (payload_fire && payload_i.last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      payload_mode_q <= 1'b0;
    end else if (header_fire && out_head.payload) begin
      payload_mode_q <= 1'b1;
    end else if (payload_fire && payload_i.last) begin
      payload_mode_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (header_fire && out_head.payload) begin
      payload_dest_q <= out_head.hdr.dst_node;
      payload_slot_q <= out_head.slot;
    end
  end

  assign slot_free_o = packet_end;
  assign slot_free_id_o = payload_mode_q ? payload_slot_q : out_head.slot;

  // Report host errors of this unit as their responses leave
  trm_err_t err_q, err_d;
  always_comb begin
    err_d = '0;
    if (header_fire && (out_head.hdr.status inside {ST_TARGET_WRITE, ST_TARGET_READ})) begin
      err_d.valid = 1'b1;
      err_d.unit  = UNIT_TARGET_MEMORY;
      err_d.code  = out_head.hdr.status;
      err_d.info  = {out_head.hdr.dst_node, out_head.hdr.tag};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q <= err_d;
    end
  end

  // A gated unit holds its report until the clock runs again, so it is seen once
  always_comb begin
    err_o = err_q;
    err_o.valid = clk_en_i && err_q.valid;
  end

  // Get payload is never malformed
  logic unused_counts;
  assign unused_counts = ^{check_count, arsp_count, grant_idx, payload_i.malformed};
  assign busy_o = check_valid || arsp_valid || read_pending_q || out_valid || payload_mode_q;

  // Checks
  `TRM_ASSERT_STABLE_VALID(RspTxHeld_A, rsp_tx_valid_o, rsp_tx_ready_i, rsp_tx_o)
  `TRM_ASSERT(RspTxIdleStill_A, !rsp_tx_valid_o && $past(rsp_tx_valid_o) |-> $stable(rsp_tx_o))
  `TRM_ASSERT(OutputNeverOverflows_A, read_pending_q |-> out_fifo_ready)
  `TRM_ASSERT(KnownKind_A,
              read_pending_q |-> (hdr_rdata.kind inside {RSP_ACK, RSP_GET, RSP_ATOMIC}))
  `TRM_ASSERT(PayloadOnlyForGets_A,
              (header_fire && out_head.payload) |-> (out_head.hdr.pkt_type == PKT_GET_RSP))
  `TRM_ASSERT_KNOWN(ArspValidKnown_A, arsp_valid_i)
  `TRM_ASSERT_KNOWN(RspTxReadyKnown_A, rsp_tx_ready_i)

endmodule
