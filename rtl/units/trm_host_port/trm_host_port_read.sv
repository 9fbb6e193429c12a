// Host port read path

`include "trm_assert.svh"

module trm_host_port_read
  import trm_pkg::*;
#(
    localparam int unsigned RdCountW = $clog2(RdIds + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clk_en_i,
    output logic idle_o,
    output logic [RdCountW-1:0] reads_outstanding_o,
    output logic error_beat_o,

    // Read clients
    input  logic         [NumRdClients-1:0] rd_req_valid_i,
    output logic         [NumRdClients-1:0] rd_req_ready_o,
    input  trm_rd_req_t  [NumRdClients-1:0] rd_req_i,
    output logic         [NumRdClients-1:0] rd_data_valid_o,
    input  logic         [NumRdClients-1:0] rd_data_ready_i,
    output trm_rd_data_t [NumRdClients-1:0] rd_data_o,

    // AXI4 read channels
    output logic [AxiIdW-1:0] m_axi_arid_o,
    output logic [ AddrW-1:0] m_axi_araddr_o,
    output logic [       7:0] m_axi_arlen_o,
    output logic [       2:0] m_axi_arsize_o,
    output logic [       1:0] m_axi_arburst_o,
    output logic              m_axi_arvalid_o,
    input  logic              m_axi_arready_i,
    input  logic [AxiIdW-1:0] m_axi_rid_i,
    input  logic [ DataW-1:0] m_axi_rdata_i,
    input  logic [       1:0] m_axi_rresp_i,
    input  logic              m_axi_rlast_i,
    input  logic              m_axi_rvalid_i,
    output logic              m_axi_rready_o
);

  // Every ARID owns four reorder beats, so a client's region is four beats
  // per tag of its share and a free tag always finds room for its beats.
  localparam int unsigned BeatsPerId = MaxBurstBeats;
  localparam int unsigned BeatW = $clog2(BeatsPerId);
  localparam int unsigned RdIdW = $clog2(RdIds);
  localparam int unsigned RobAddrW = $clog2(RobBeats);
  localparam int unsigned ShareUnit = RdIds / 32;
  localparam int unsigned OutDepth = 3;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned RobWidth = DataW + 2;
  localparam int unsigned OutWidth = $bits(trm_rd_data_t);
  localparam logic [2:0] SizeBeat = 3'd6;
  localparam logic [1:0] BurstIncr = 2'b01;

  typedef logic [RdIdW-1:0] rd_id_t;
  typedef logic [BeatW-1:0] beat_t;
  typedef logic [RdCountW-1:0] rd_count_t;

  typedef struct packed {
    logic [1:0]       resp;
    logic [DataW-1:0] data;
  } rob_word_t;

  // Tag share of each client
  function automatic int unsigned share(int unsigned client);
    case (client)
      RdFetch:   return 7 * ShareUnit;
      RdPutData: return 14 * ShareUnit;
      RdGetData: return 10 * ShareUnit;
      default:   return ShareUnit;
    endcase
  endfunction

  function automatic int unsigned share_base(int unsigned client);
    int unsigned base = 0;
    for (int unsigned i = 0; i < client; i++) begin
      base += share(i);
    end
    return base;
  endfunction

  logic active_q;

  // Request side
  rd_id_t alloc_id_q[NumRdClients];
  rd_count_t count_q[NumRdClients];
  rd_count_t total_q;
  logic [NumRdClients-1:0] request_eligible;
  logic [NumRdClients-1:0] request_grant;
  logic [$clog2(NumRdClients)-1:0] request_index;
  logic request_any;
  logic ar_free;
  logic ar_valid_q;
  rd_id_t ar_id_q;
  logic [AddrW-1:0] ar_addr_q;
  beat_t ar_len_q;
  beat_t last_beat_q[RdIds];

  // Read data landing
  logic r_valid_q;
  rd_id_t r_id_q;
  rob_word_t r_word_q;
  logic r_last_q;
  beat_t received_q[RdIds];
  beat_t r_beat;
  logic [RobAddrW-1:0] r_slot;
  logic [RobBeats-1:0] filled_q;

  // Delivery side
  rd_id_t head_id_q[NumRdClients];
  beat_t head_beat_q[NumRdClients];
  logic [RobAddrW-1:0] head_slot[NumRdClients];
  logic [OutCountW-1:0] inflight_q[NumRdClients];
  logic [NumRdClients-1:0] deliver_eligible;
  logic [NumRdClients-1:0] head_last;
  logic [NumRdClients-1:0] deliver_grant;
  logic [$clog2(NumRdClients)-1:0] deliver_index;
  logic deliver_any;
  logic deliver_last;
  logic [RobAddrW-1:0] deliver_slot;
  logic d_valid_q;
  logic [$clog2(NumRdClients)-1:0] d_client_q;
  logic d_last_q;
  rob_word_t rob_rdata;

  // Client outputs
  logic [NumRdClients-1:0] out_push;
  logic [NumRdClients-1:0] out_ready;
  logic [NumRdClients-1:0] out_valid;
  logic [NumRdClients-1:0] out_pop;
  logic [OutCountW-1:0] out_count[NumRdClients];
  trm_rd_data_t out_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Offer requests that find a free tag
  // The clock enable qualifies only the ports. The unit clock stops whenever
  // the enable is low, and the enable arrives late in the cycle.
  assign ar_free = !ar_valid_q || m_axi_arready_i;

  always_comb begin
    for (int unsigned c = 0; c < NumRdClients; c++) begin
      request_eligible[c] = rd_req_valid_i[c] && (32'(count_q[c]) != share(c)) && ar_free &&
          active_q;
    end
  end

  trm_rr_arb #(
      .N(NumRdClients)
  ) u_request_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (request_eligible),
      .advance_i  (request_any),
      .gnt_o      (request_grant),
      .gnt_idx_o  (request_index),
      .gnt_valid_o(request_any)
  );

  assign rd_req_ready_o = request_grant & {NumRdClients{clk_en_i}};

  // Issue the granted request on AR
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (ar_free) begin
      ar_valid_q <= request_any;
    end
  end

  always_ff @(posedge clk_i) begin
    if (request_any) begin
      ar_id_q <= alloc_id_q[request_index];
      ar_addr_q <= rd_req_i[request_index].addr;
      ar_len_q <= beat_t'(rd_req_i[request_index].beats - 1'b1);
      last_beat_q[alloc_id_q[request_index]] <= beat_t'(rd_req_i[request_index].beats - 1'b1);
    end
  end

  assign m_axi_arvalid_o = ar_valid_q && clk_en_i;
  assign m_axi_arid_o = AxiIdW'(ar_id_q);
  assign m_axi_araddr_o = ar_addr_q;
  assign m_axi_arlen_o = 8'(ar_len_q);
  assign m_axi_arsize_o = SizeBeat;
  assign m_axi_arburst_o = BurstIncr;

  // Register every read beat
  assign m_axi_rready_o = active_q && clk_en_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= m_axi_rvalid_i && m_axi_rready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_axi_rvalid_i && m_axi_rready_o) begin
      r_id_q <= rd_id_t'(m_axi_rid_i);
      r_word_q.data <= m_axi_rdata_i;
      r_word_q.resp <= m_axi_rresp_i;
      r_last_q <= m_axi_rlast_i;
    end
  end

  // Place the beat in its ID's slots
  assign r_beat = received_q[r_id_q];
  assign r_slot = {r_id_q, r_beat};
  assign error_beat_o = r_valid_q && r_word_q.resp[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < RdIds; i++) begin
        received_q[i] <= '0;
      end
    end else if (r_valid_q) begin
      received_q[r_id_q] <= (r_beat == last_beat_q[r_id_q]) ? '0 : r_beat + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q <= '0;
    end else begin
      if (r_valid_q) begin
        filled_q[r_slot] <= 1'b1;
      end
      if (deliver_any) begin
        filled_q[deliver_slot] <= 1'b0;
      end
    end
  end

  trm_ram_1r1w #(
      .Width(RobWidth),
      .Depth(RobBeats)
  ) u_rob (
      .clk_i  (clk_i),
      .we_i   (r_valid_q),
      .waddr_i(r_slot),
      .wdata_i(r_word_q),
      .re_i   (deliver_any),
      .raddr_i(deliver_slot),
      .rdata_o(rob_rdata)
  );

  // Pick one client whose next beat has landed and whose output has room
  always_comb begin
    for (int unsigned c = 0; c < NumRdClients; c++) begin
      head_slot[c] = {head_id_q[c], head_beat_q[c]};
      deliver_eligible[c] = filled_q[head_slot[c]] && (inflight_q[c] != OutCountW'(OutDepth))
                            && active_q;
      head_last[c] = (head_beat_q[c] == last_beat_q[head_id_q[c]]);
    end
  end

  trm_rr_arb #(
      .N(NumRdClients)
  ) u_deliver_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (deliver_eligible),
      .advance_i  (deliver_any),
      .gnt_o      (deliver_grant),
      .gnt_idx_o  (deliver_index),
      .gnt_valid_o(deliver_any)
  );

  assign deliver_slot = head_slot[deliver_index];
  assign deliver_last = head_last[deliver_index];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q <= 1'b0;
    end else begin
      d_valid_q <= deliver_any;
    end
  end

  always_ff @(posedge clk_i) begin
    if (deliver_any) begin
      d_client_q <= deliver_index;
      d_last_q   <= deliver_last;
    end
  end

  // Advance tag rings and counts per client
  for (genvar c = 0; c < NumRdClients; c++) begin : g_client
    localparam rd_id_t FirstId = rd_id_t'(share_base(c));
    localparam rd_id_t LastId = rd_id_t'(share_base(c) + share(c) - 1);
    logic take;
    logic retire;

    assign take   = request_grant[c];
    assign retire = deliver_grant[c] && deliver_last;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        alloc_id_q[c] <= FirstId;
        head_id_q[c] <= FirstId;
        head_beat_q[c] <= '0;
        count_q[c] <= '0;
        inflight_q[c] <= '0;
      end else begin
        if (take) begin
          alloc_id_q[c] <= (alloc_id_q[c] == LastId) ? FirstId : alloc_id_q[c] + 1'b1;
        end
        if (deliver_grant[c]) begin
          head_beat_q[c] <= deliver_last ? '0 : head_beat_q[c] + 1'b1;
        end
        if (retire) begin
          head_id_q[c] <= (head_id_q[c] == LastId) ? FirstId : head_id_q[c] + 1'b1;
        end
        if (take && !retire) begin
          count_q[c] <= count_q[c] + 1'b1;
        end else if (retire && !take) begin
          count_q[c] <= count_q[c] - 1'b1;
        end
        if (deliver_grant[c] && !out_pop[c]) begin
          inflight_q[c] <= inflight_q[c] + 1'b1;
        end else if (out_pop[c] && !deliver_grant[c]) begin
          inflight_q[c] <= inflight_q[c] - 1'b1;
        end
      end
    end

    // Buffer beats for the client
    assign out_push[c] = d_valid_q && (d_client_q == c);

    trm_fifo #(
        .Width(OutWidth),
        .Depth(OutDepth)
    ) u_out (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (out_push[c]),
        .in_ready_o (out_ready[c]),
        .in_data_i  (out_word),
        .out_valid_o(out_valid[c]),
        .out_ready_i(rd_data_ready_i[c]),
        .out_data_o (rd_data_o[c]),
        .count_o    (out_count[c])
    );

    assign rd_data_valid_o[c] = out_valid[c] && clk_en_i;
    assign out_pop[c] = rd_data_valid_o[c] && rd_data_ready_i[c];

    `TRM_ASSERT(OutNoOverflow_A, out_push[c] |-> out_ready[c])
    `TRM_ASSERT(CountInShare_A, 32'(count_q[c]) <= share(c))
    `TRM_ASSERT(InflightCoversOutput_A, 32'(out_count[c]) <= 32'(inflight_q[c]))
    `TRM_ASSERT_STABLE_VALID(DataHeld_A, rd_data_valid_o[c], rd_data_ready_i[c], rd_data_o[c])
    `TRM_ASSERT(RequestBeats_A, rd_req_valid_i[c] |-> (rd_req_i[c].beats inside {[3'd1 : 3'd4]}))
    `TRM_ASSERT(RequestAligned_A, rd_req_valid_i[c] |-> (rd_req_i[c].addr[5:0] == '0))
    `TRM_ASSERT(RequestInBlock_A,
                rd_req_valid_i[c] |-> (32'(rd_req_i[c].addr[7:6]) + 32'(rd_req_i[c].beats) <= 4))
    `TRM_ASSERT_STABLE_VALID(RequestHeld_A, rd_req_valid_i[c], rd_req_ready_o[c], rd_req_i[c])
  end

  assign out_word.data = rob_rdata.data;
  assign out_word.resp = rob_rdata.resp;
  assign out_word.last = d_last_q;

  // Count reads in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_q <= '0;
    end else if (request_any && !(deliver_any && deliver_last)) begin
      total_q <= total_q + 1'b1;
    end else if (deliver_any && deliver_last && !request_any) begin
      total_q <= total_q - 1'b1;
    end
  end

  assign reads_outstanding_o = total_q;
  assign idle_o = !ar_valid_q && (total_q == '0) && !r_valid_q && !d_valid_q && (out_valid == '0);

  // Checks
  `TRM_ASSERT(RobFitsIds_A, RobBeats == RdIds * BeatsPerId)
  `TRM_ASSERT_STABLE_VALID(ArHeld_A, m_axi_arvalid_o, m_axi_arready_i, {
                           m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o})
  if (RdIds < 2 ** AxiIdW) begin : g_id_range
    `TRM_ASSERT(ReadIdInRange_A, m_axi_rvalid_i |-> (32'(m_axi_rid_i) < RdIds))
  end
  `TRM_ASSERT(BeatIntoEmptySlot_A, r_valid_q |-> !filled_q[r_slot])
  `TRM_ASSERT(LastMatchesLength_A, r_valid_q |-> (r_last_q == (r_beat == last_beat_q[r_id_q])))
  `TRM_ASSERT(
      FreshIdQuiet_A,
      request_any |-> (received_q[alloc_id_q[request_index]] == '0) && (filled_q[{alloc_id_q[request_index], beat_t'(0)}+:BeatsPerId] == '0))
  `TRM_ASSERT_KNOWN(ReadValidKnown_A, m_axi_rvalid_i)

endmodule
