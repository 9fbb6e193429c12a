// Host port write path

`include "trm_assert.svh"

module trm_host_port_write
  import trm_pkg::*;
#(
    localparam int unsigned WrIdW = $clog2(WrIds + 1),
    localparam int unsigned WrCountW = $clog2(WrIds + 2 ** AxiIdW + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clk_en_i,
    output logic idle_o,
    output logic [WrCountW-1:0] writes_outstanding_o,
    output logic error_burst_o,

    // Write clients
    input  logic         [NumWrClients-1:0] wr_req_valid_i,
    output logic         [NumWrClients-1:0] wr_req_ready_o,
    input  trm_wr_req_t  [NumWrClients-1:0] wr_req_i,
    input  logic         [NumWrClients-1:0] wr_data_valid_i,
    output logic         [NumWrClients-1:0] wr_data_ready_o,
    input  trm_wr_data_t [NumWrClients-1:0] wr_data_i,
    output logic         [NumWrClients-1:0] wr_rsp_valid_o,
    input  logic         [NumWrClients-1:0] wr_rsp_ready_i,
    output trm_wr_rsp_t  [NumWrClients-1:0] wr_rsp_o,

    // AXI4 write channels
    output logic [AxiIdW-1:0] m_axi_awid_o,
    output logic [ AddrW-1:0] m_axi_awaddr_o,
    output logic [       7:0] m_axi_awlen_o,
    output logic [       2:0] m_axi_awsize_o,
    output logic [       1:0] m_axi_awburst_o,
    output logic              m_axi_awvalid_o,
    input  logic              m_axi_awready_i,
    output logic [ DataW-1:0] m_axi_wdata_o,
    output logic [ KeepW-1:0] m_axi_wstrb_o,
    output logic              m_axi_wlast_o,
    output logic              m_axi_wvalid_o,
    input  logic              m_axi_wready_i,
    input  logic [AxiIdW-1:0] m_axi_bid_i,
    input  logic [       1:0] m_axi_bresp_i,
    input  logic              m_axi_bvalid_i,
    output logic              m_axi_bready_o
);

  // IDs 0 to WrIds - 1 form the pool and ID WrIds is the ordered one
  localparam logic [WrIdW-1:0] OrderedId = WrIdW'(WrIds);
  localparam int unsigned OrderedDepth = 2 ** AxiIdW;
  localparam int unsigned OrderedCountW = $clog2(OrderedDepth + 1);
  localparam int unsigned ClientW = $clog2(NumWrClients);
  localparam int unsigned BeatW = $clog2(MaxBurstBeats);
  localparam int unsigned BurstQueueDepth = 4;
  // One more entry in each queue for the burst granted in the cycle before
  localparam int unsigned AwDepth = 3;
  localparam int unsigned QueueDepth = BurstQueueDepth + 1;
  // Owners fit in flops, which cost less than a macro of this size
  localparam int unsigned OwnerFlopBits = 16 * 1024;
  localparam int unsigned PoolRspDepth = WrClientBursts;
  localparam int unsigned PoolQueueDepth = 2 ** $clog2(PoolRspDepth);
  localparam int unsigned ReserveW = $clog2(PoolRspDepth + 1);
  localparam int unsigned RspCountW = $clog2(OrderedDepth + 1);
  localparam int unsigned PoolCountW = WrIdW + 1;
  localparam logic [2:0] SizeBeat = 3'd6;
  localparam logic [1:0] BurstIncr = 2'b01;

  typedef logic [WrIdW-1:0] wr_id_t;
  typedef logic [BeatW-1:0] beat_t;
  typedef logic [ClientW-1:0] client_t;

  typedef struct packed {
    client_t               client;
    logic [ClientTagW-1:0] tag;
  } owner_t;

  typedef struct packed {
    client_t client;
    beat_t   last_beat;
  } burst_t;

  typedef struct packed {
    wr_id_t           id;
    logic [AddrW-1:0] addr;
    beat_t            len;
  } aw_t;

  logic active_q;

  // ID pool
  wr_id_t fresh_q;
  logic fresh_left;
  logic pool_available;
  wr_id_t pool_id;
  logic free_push;
  logic free_ready;
  logic free_valid;
  logic free_pop;
  wr_id_t free_head;
  logic [PoolCountW-1:0] free_count;
  logic [PoolCountW-1:0] in_use;
  logic free_next_ready;
  logic free_next_valid;
  wr_id_t free_next_head;
  logic [1:0] free_next_count;

  // Ordered ID tags
  logic ordered_push;
  logic ordered_ready;
  logic ordered_valid;
  logic ordered_pop;
  logic [ClientTagW-1:0] ordered_head;
  logic [OrderedCountW-1:0] ordered_count;
  logic ordered_room;
  logic ordered_push_q;
  logic [ClientTagW-1:0] ordered_tag_q;

  // Burst arbitration
  logic [NumWrClients-1:0] burst_eligible;
  logic [NumWrClients-1:0] grant_here_q;
  logic [NumWrClients-1:0] reserve_room;
  logic [NumWrClients-1:0] burst_grant;
  client_t burst_index;
  logic burst_any;
  logic grant_ordered;
  wr_id_t grant_id;
  logic aw_free;
  aw_t aw_new;
  aw_t aw_new_q;
  aw_t aw_head;
  logic aw_valid;
  logic [$clog2(AwDepth+1)-1:0] aw_count;
  logic aw_room;
  logic grant_q;

  // W order
  logic queue_ready;
  logic queue_valid;
  logic queue_pop;
  burst_t queue_in;
  burst_t queue_in_q;
  burst_t queue_head;
  logic [$clog2(QueueDepth+1)-1:0] queue_count;
  logic queue_room;
  beat_t w_beat_q;
  logic w_free;
  logic w_take;
  logic w_take_last;
  logic w_valid_q;
  logic [DataW-1:0] w_data_q;
  logic [KeepW-1:0] w_strb_q;
  logic w_last_q;

  // Responses
  logic b0_valid_q;
  wr_id_t b0_id_q;
  logic [1:0] b0_resp_q;
  logic b1_valid_q;
  wr_id_t b1_id_q;
  logic [1:0] b1_resp_q;
  logic b1_ordered_q;
  owner_t owner_rdata;
  owner_t owner_wdata;
  logic owner_we_q;
  wr_id_t owner_waddr_q;
  owner_t owner_wdata_q;
  client_t b1_client;
  trm_wr_rsp_t b1_rsp;
  logic [NumWrClients-1:0] rsp_push;
  logic [NumWrClients-1:0] rsp_ready;
  logic [NumWrClients-1:0] rsp_valid;
  logic [NumWrClients-1:0] rsp_take;
  logic [RspCountW-1:0] rsp_count[NumWrClients];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Hand out never-used IDs first, then recycled ones
  assign fresh_left = (fresh_q != OrderedId);
  assign pool_available = fresh_left || free_next_valid;
  assign pool_id = fresh_left ? fresh_q : free_next_head;

  // Grant whole bursts
  // The clock enable qualifies only the ports. The unit clock stops whenever
  // the enable is low, and the enable arrives late in the cycle.
  always_comb begin
    for (int unsigned c = 0; c < NumWrClients; c++) begin
      burst_eligible[c] = wr_req_valid_i[c]
                          && ((c == WrAtomic) ? ordered_room : (pool_available && reserve_room[c]))
                          && aw_room && queue_room && active_q;
    end
  end

  trm_rr_arb #(
      .N(NumWrClients)
  ) u_burst_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (burst_eligible),
      .advance_i  (burst_any),
      .gnt_o      (burst_grant),
      .gnt_idx_o  (burst_index),
      .gnt_valid_o(burst_any)
  );

  assign wr_req_ready_o = burst_grant & {NumWrClients{clk_en_i}};
  assign grant_ordered = (burst_index == client_t'(WrAtomic));
  assign grant_id = grant_ordered ? OrderedId : pool_id;
  assign free_pop = burst_any && !grant_ordered && !fresh_left;
  assign ordered_push = burst_any && grant_ordered;

  // Queue an ordered tag a cycle after its grant, so that the late grant
  // stays off the queue's count. Until then the tag takes one more place.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ordered_push_q <= 1'b0;
    end else begin
      ordered_push_q <= ordered_push;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_req_valid_i[WrAtomic]) begin
      ordered_tag_q <= wr_req_i[WrAtomic].tag;
    end
  end

  assign ordered_room = ordered_ready
                        && !(ordered_push_q && (ordered_count == OrderedCountW'(OrderedDepth - 1)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
    end else if (burst_any && !grant_ordered && fresh_left) begin
      fresh_q <= fresh_q + 1'b1;
    end
  end

  // Issue AW
  // A granted burst enters the AW and W queues a cycle later from registers,
  // because the grant comes too late to load them. The room checks count the
  // burst on its way.
  assign aw_new.id   = grant_id;
  assign aw_new.addr = wr_req_i[burst_index].addr;
  assign aw_new.len  = beat_t'(wr_req_i[burst_index].beats - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q <= 1'b0;
    end else begin
      grant_q <= burst_any;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_req_valid_i != '0) begin
      aw_new_q   <= aw_new;
      queue_in_q <= queue_in;
    end
  end

  assign aw_room = (32'(aw_count) + 32'(grant_q)) < AwDepth;
  assign queue_room = (32'(queue_count) + 32'(grant_q)) < QueueDepth;

  trm_fifo #(
      .Width($bits(aw_t)),
      .Depth(AwDepth)
  ) u_aw (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (grant_q),
      .in_ready_o (aw_free),
      .in_data_i  (aw_new_q),
      .out_valid_o(aw_valid),
      .out_ready_i(m_axi_awvalid_o && m_axi_awready_i),
      .out_data_o (aw_head),
      .count_o    (aw_count)
  );

  assign m_axi_awvalid_o = aw_valid && clk_en_i;

  // Keep the last shown address while AW is idle
  aw_t aw_shown_q;
  aw_t aw_out;

  always_ff @(posedge clk_i) begin
    if (m_axi_awvalid_o) begin
      aw_shown_q <= aw_head;
    end
  end

  assign aw_out = m_axi_awvalid_o ? aw_head : aw_shown_q;
  assign m_axi_awid_o = AxiIdW'(aw_out.id);
  assign m_axi_awaddr_o = aw_out.addr;
  assign m_axi_awlen_o = 8'(aw_out.len);
  assign m_axi_awsize_o = SizeBeat;
  assign m_axi_awburst_o = BurstIncr;

  `TRM_ASSERT(AwIdleIdHeld_A, !m_axi_awvalid_o |-> $stable(m_axi_awid_o))
  `TRM_ASSERT(AwIdleAddrHeld_A, !m_axi_awvalid_o |-> $stable(m_axi_awaddr_o))
  `TRM_ASSERT(AwIdleLenHeld_A, !m_axi_awvalid_o |-> $stable(m_axi_awlen_o))

  // Record the owner of every pool ID
  // The write waits a cycle in registers, because the grant comes late. A
  // burst's response needs at least four more cycles to reach the read.
  assign owner_wdata.client = burst_index;
  assign owner_wdata.tag = wr_req_i[burst_index].tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_we_q <= 1'b0;
    end else begin
      owner_we_q <= burst_any && !grant_ordered;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_req_valid_i != '0) begin
      owner_waddr_q <= pool_id;
      owner_wdata_q <= owner_wdata;
    end
  end

  trm_ram_1r1w #(
      .Width   ($bits(owner_t)),
      .Depth   (2 ** WrIdW),
      .FlopBits(OwnerFlopBits)
  ) u_owner (
      .clk_i  (clk_i),
      .we_i   (owner_we_q),
      .waddr_i(owner_waddr_q),
      .wdata_i(owner_wdata_q),
      .re_i   (b0_valid_q && (b0_id_q != OrderedId)),
      .raddr_i(b0_id_q),
      .rdata_o(owner_rdata)
  );

  trm_fifo #(
      .Width(WrIdW),
      .Depth(2 ** WrIdW)
  ) u_free (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (free_push),
      .in_ready_o (free_ready),
      .in_data_i  (b1_id_q),
      .out_valid_o(free_valid),
      .out_ready_i(free_next_ready),
      .out_data_o (free_head),
      .count_o    (free_count)
  );

  // Take free IDs through two registered entries, so that the late grant
  // pops only this short queue
  trm_fifo #(
      .Width(WrIdW),
      .Depth(2)
  ) u_free_next (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (free_valid),
      .in_ready_o (free_next_ready),
      .in_data_i  (free_head),
      .out_valid_o(free_next_valid),
      .out_ready_i(free_pop),
      .out_data_o (free_next_head),
      .count_o    (free_next_count)
  );

  trm_fifo_ram #(
      .Width(ClientTagW),
      .Depth(OrderedDepth)
  ) u_ordered (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ordered_push_q),
      .in_ready_o (ordered_ready),
      .in_data_i  (ordered_tag_q),
      .out_valid_o(ordered_valid),
      .out_ready_i(ordered_pop),
      .out_data_o (ordered_head),
      .count_o    (ordered_count)
  );

  // Queue bursts for the W channel in AW order
  assign queue_in.client = burst_index;
  assign queue_in.last_beat = beat_t'(wr_req_i[burst_index].beats - 1'b1);

  trm_fifo #(
      .Width($bits(burst_t)),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (grant_q),
      .in_ready_o (queue_ready),
      .in_data_i  (queue_in_q),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_pop),
      .out_data_o (queue_head),
      .count_o    (queue_count)
  );

  // Move the head burst's beats to W
  assign w_free = !w_valid_q || m_axi_wready_i;
  assign w_take = queue_valid && w_free && wr_data_valid_i[queue_head.client] && active_q;
  assign w_take_last = (w_beat_q == queue_head.last_beat);
  assign queue_pop = w_take && w_take_last;

  always_comb begin
    for (int unsigned c = 0; c < NumWrClients; c++) begin
      wr_data_ready_o[c] = queue_valid && w_free && (queue_head.client == client_t'(c))
                           && active_q && clk_en_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q  <= '0;
      w_valid_q <= 1'b0;
    end else begin
      if (w_take) begin
        w_beat_q <= w_take_last ? '0 : w_beat_q + 1'b1;
      end
      if (w_free) begin
        w_valid_q <= w_take;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_take) begin
      w_data_q <= wr_data_i[queue_head.client].data;
      w_strb_q <= wr_data_i[queue_head.client].strb;
      w_last_q <= w_take_last;
    end
  end

  assign m_axi_wvalid_o = w_valid_q && clk_en_i;
  assign m_axi_wdata_o  = w_data_q;
  assign m_axi_wstrb_o  = w_strb_q;
  assign m_axi_wlast_o  = w_last_q;

  // Register write responses
  // Both stages move in every cycle, because the reservation made at grant
  // leaves room in the client's queue for every response.
  assign m_axi_bready_o = active_q && clk_en_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b0_valid_q <= 1'b0;
      b1_valid_q <= 1'b0;
    end else begin
      b0_valid_q <= m_axi_bvalid_i && m_axi_bready_o;
      b1_valid_q <= b0_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_axi_bvalid_i && m_axi_bready_o) begin
      b0_id_q   <= wr_id_t'(m_axi_bid_i);
      b0_resp_q <= m_axi_bresp_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b0_valid_q) begin
      b1_id_q <= b0_id_q;
      b1_resp_q <= b0_resp_q;
      b1_ordered_q <= (b0_id_q == OrderedId);
    end
  end

  // Route each response to its owner and recycle the ID
  assign b1_client = b1_ordered_q ? client_t'(WrAtomic) : owner_rdata.client;
  assign b1_rsp.tag = owner_rdata.tag;
  assign b1_rsp.resp = b1_resp_q;
  assign free_push = b1_valid_q && !b1_ordered_q;
  assign error_burst_o = b1_valid_q && b1_resp_q[1];

  // Count the pool IDs in use from registers only, because the grant comes
  // too late in the cycle to step a counter
  assign in_use = PoolCountW'(fresh_q) - free_count - PoolCountW'(free_next_count);

  // Queue each client's responses apart
  // A pool client's room is reserved from its grant until it takes the
  // response. The count steps from the registered grant, and the room check
  // adds that grant, so the late grant stays off the counter.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_here_q <= '0;
    end else begin
      grant_here_q <= burst_grant & {NumWrClients{burst_any}};
    end
  end

  for (genvar c = 0; c < NumWrClients; c++) begin : g_rsp
    assign rsp_push[c] = b1_valid_q && (b1_client == client_t'(c));
    assign rsp_take[c] = wr_rsp_valid_o[c] && wr_rsp_ready_i[c];

    if (c == WrAtomic) begin : g_ordered
      logic [1:0] resp_head;
      logic [$clog2(OrderedDepth+1)-1:0] count;

      // Keep only the codes, because the tags wait in the ordered tag queue
      trm_fifo_ram #(
          .Width(2),
          .Depth(OrderedDepth)
      ) u_rsp (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .flush_i    (1'b0),
          .in_valid_i (rsp_push[c]),
          .in_ready_o (rsp_ready[c]),
          .in_data_i  (b1_resp_q),
          .out_valid_o(rsp_valid[c]),
          .out_ready_i(wr_rsp_ready_i[c]),
          .out_data_o (resp_head),
          .count_o    (count)
      );

      assign rsp_count[c] = RspCountW'(count);
      assign wr_rsp_o[c].tag = ordered_head;
      assign wr_rsp_o[c].resp = resp_head;
      assign ordered_pop = rsp_take[c];
      // The ordered tag queue's room limits these grants instead
      logic unused_grant;
      assign reserve_room[c] = 1'b0;
      assign unused_grant = grant_here_q[c];

      `TRM_ASSERT(OrderedTagOfResponse_A, rsp_valid[c] |-> ordered_valid)
      `TRM_ASSERT(OrderedTagsCoverResponses_A, 32'(count) <= 32'(ordered_count))
    end else begin : g_pool
      logic [ReserveW-1:0] reserved;
      logic [$clog2(PoolQueueDepth+1)-1:0] count;

      assign reserve_room[c] = (32'(reserved) + 32'(grant_here_q[c])) < PoolRspDepth;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          reserved <= '0;
        end else if (grant_here_q[c] != rsp_take[c]) begin
          reserved <= grant_here_q[c] ? reserved + 1'b1 : reserved - 1'b1;
        end
      end

      trm_fifo_ram #(
          .Width($bits(trm_wr_rsp_t)),
          .Depth(PoolQueueDepth)
      ) u_rsp (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .flush_i    (1'b0),
          .in_valid_i (rsp_push[c]),
          .in_ready_o (rsp_ready[c]),
          .in_data_i  (b1_rsp),
          .out_valid_o(rsp_valid[c]),
          .out_ready_i(wr_rsp_ready_i[c]),
          .out_data_o (wr_rsp_o[c]),
          .count_o    (count)
      );

      assign rsp_count[c] = RspCountW'(count);

      // Count the client's bursts from grant to response
`ifndef SYNTHESIS
      logic [ReserveW-1:0] granted_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          granted_q <= '0;
        end else if (grant_here_q[c] != rsp_push[c]) begin
          granted_q <= grant_here_q[c] ? granted_q + 1'b1 : granted_q - 1'b1;
        end
      end

      `TRM_ASSERT(ReservationCounted_A, 32'(reserved) == 32'(granted_q) + 32'(count))
`endif

      `TRM_ASSERT(ReservationInRange_A, 32'(reserved) <= PoolRspDepth)
      `TRM_ASSERT(ReservationCoversQueue_A, 32'(count) <= 32'(reserved))
      `TRM_ASSERT(TakeOfReserved_A, rsp_take[c] |-> (reserved != '0))
      `TRM_ASSERT(GrantWithinReservation_A, (burst_any && burst_grant[c]) |-> reserve_room[c])
    end

    assign wr_rsp_valid_o[c] = rsp_valid[c] && clk_en_i;

    `TRM_ASSERT(RspNoOverflow_A, rsp_push[c] |-> rsp_ready[c])
    `TRM_ASSERT(RspCountMatches_A, rsp_valid[c] == (rsp_count[c] != '0))
    `TRM_ASSERT_STABLE_VALID(RspHeld_A, wr_rsp_valid_o[c], wr_rsp_ready_i[c], wr_rsp_o[c])
    `TRM_ASSERT_STABLE_VALID(RequestHeld_A, wr_req_valid_i[c], wr_req_ready_o[c], wr_req_i[c])
    `TRM_ASSERT(RequestBeats_A, wr_req_valid_i[c] |-> (wr_req_i[c].beats inside {[3'd1 : 3'd4]}))
    `TRM_ASSERT(RequestInBlock_A,
                wr_req_valid_i[c] |-> (32'(wr_req_i[c].addr[7:6]) + 32'(wr_req_i[c].beats) <= 4))
  end

  // Leave out the ordered tags whose response has arrived
  assign writes_outstanding_o = WrCountW'(in_use) + WrCountW'(ordered_count)
                                + WrCountW'(ordered_push_q) - WrCountW'(rsp_count[WrAtomic]);
  assign idle_o = !grant_q && (aw_count == '0) && !queue_valid && !w_valid_q && (in_use == '0)
                  && (ordered_count == '0) && !ordered_push_q && !owner_we_q && !b0_valid_q
                  && !b1_valid_q && (rsp_valid == '0);

  // Checks
`ifndef SYNTHESIS
  logic [2**WrIdW-1:0] busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      if (burst_any && !grant_ordered) begin
        busy_q[pool_id] <= 1'b1;
      end
      if (free_push) begin
        busy_q[b1_id_q] <= 1'b0;
      end
    end
  end

  `TRM_ASSERT(IdNotReused_A, (burst_any && !grant_ordered) |-> !busy_q[pool_id])
  `TRM_ASSERT(ResponseIdBusy_A, b0_valid_q && (b0_id_q != OrderedId) |-> busy_q[b0_id_q])
  `TRM_ASSERT(OrderedTagPresent_A, b1_valid_q && b1_ordered_q |-> ordered_valid)
`endif

  `TRM_ASSERT(QueueCountMatches_A, queue_valid == (queue_count != '0))
  `TRM_ASSERT(FreeNeverFull_A, free_push |-> free_ready)
  `TRM_ASSERT(AwNoOverflow_A, grant_q |-> aw_free)
  `TRM_ASSERT(QueueNoOverflow_A, grant_q |-> queue_ready)
  `TRM_ASSERT(OwnerWrittenBeforeRead_A,
              !(owner_we_q && b0_valid_q && (b0_id_q != OrderedId) && (b0_id_q == owner_waddr_q)))
  `TRM_ASSERT(InUseNotAbovePool_A, 32'(free_count) + 32'(free_next_count) <= 32'(fresh_q))
  `TRM_ASSERT(WriteLastMatches_A, w_take |-> (wr_data_i[queue_head.client].last == w_take_last))
  if (WrIds + 1 < 2 ** AxiIdW) begin : g_id_range
    `TRM_ASSERT(ResponseIdInRange_A, m_axi_bvalid_i |-> (32'(m_axi_bid_i) <= WrIds))
  end
  `TRM_ASSERT_STABLE_VALID(AwHeld_A, m_axi_awvalid_o, m_axi_awready_i, {
                           m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o})
  `TRM_ASSERT_STABLE_VALID(WHeld_A, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wstrb_o,
                                                                     m_axi_wlast_o})
  `TRM_ASSERT_KNOWN(ResponseValidKnown_A, m_axi_bvalid_i)

endmodule
