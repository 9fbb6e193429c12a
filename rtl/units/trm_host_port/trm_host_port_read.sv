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

  // Every ARID owns four reorder beats, so a free tag always finds room for
  // its beats and the tag count also bounds the beats in use.
  localparam int unsigned BeatsPerId = MaxBurstBeats;
  localparam int unsigned BeatW = $clog2(BeatsPerId);
  localparam int unsigned LandedW = BeatW + 1;
  localparam int unsigned RdIdW = $clog2(RdIds);
  localparam int unsigned RobAddrW = $clog2(RobBeats);
  localparam int unsigned RobBanks = BeatsPerId;
  localparam int unsigned OutDepth = 3;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned OutWidth = $bits(trm_rd_data_t);
  localparam int unsigned ClientW = $clog2(NumRdClients);
  localparam logic [2:0] SizeBeat = 3'd6;
  localparam logic [1:0] BurstIncr = 2'b01;

  typedef logic [RdIdW-1:0] rd_id_t;
  typedef logic [BeatW-1:0] beat_t;
  typedef logic [LandedW-1:0] landed_t;
  typedef logic [RdCountW-1:0] rd_count_t;

  typedef struct packed {
    logic [1:0]       resp;
    logic [DataW-1:0] data;
  } rob_word_t;

  // A read beat as it arrives
  typedef struct packed {
    rd_id_t    id;
    rob_word_t word;
    logic      last;
  } r_beat_t;

  typedef struct packed {
    rd_id_t           id;
    logic [AddrW-1:0] addr;
    beat_t            len;
  } ar_t;

  // A client's reads in request order
  typedef struct packed {
    rd_id_t id;
    beat_t  last;
  } order_t;

  // Tags reserved for each client
  function automatic int unsigned reserved(int unsigned client);
    case (client)
      RdFetch:   return RdIds / 16;
      RdPutData: return RdIds / 8;
      RdGetData: return RdIds / 8;
      default:   return RdIds / 32;
    endcase
  endfunction

  function automatic int unsigned reserved_total();
    int unsigned total = 0;
    for (int unsigned i = 0; i < NumRdClients; i++) begin
      total += reserved(i);
    end
    return total;
  endfunction

  // Tags that any client may borrow
  localparam int unsigned SharedTags = RdIds - reserved_total();
  localparam rd_count_t SharedLimit = rd_count_t'(SharedTags);

  logic active_q;

  // Request side
  rd_count_t count_q[NumRdClients];
  rd_count_t shared_q;
  logic shared_up_q;
  logic shared_down_q;
  rd_count_t total_q;
  logic [NumRdClients-1:0] below_reserve;
  logic [NumRdClients-1:0] above_reserve;
  logic shared_room;
  logic [NumRdClients-1:0] borrow_up;
  logic [NumRdClients-1:0] borrow_down;
  logic [NumRdClients-1:0] request_eligible;
  logic [NumRdClients-1:0] request_grant;
  logic [ClientW-1:0] request_index;
  logic request_any;
  logic ar_free;
  ar_t ar_new;
  ar_t ar_head;
  ar_t ar_shown_q;
  ar_t ar_out;
  logic ar_valid;
  logic [1:0] ar_count;
  rd_count_t shared_plus;
  rd_count_t shared_minus;
  rd_count_t total_plus;
  rd_count_t total_minus;

  // Free tags, fresh ones first after reset
  logic [RdIdW:0] fresh_q;
  logic fresh_left;
  logic id_avail;
  rd_id_t alloc_id;
  logic free_push;
  logic free_pop;
  logic free_ready;
  logic free_valid;
  rd_id_t free_id;
  logic [RdIdW:0] free_count;
  order_t order_new;
  order_t order_q;
  logic [NumRdClients-1:0] order_push_q;

  // Read data landing
  r_beat_t r_in;
  logic r_in_ready;
  logic r_valid;
  r_beat_t r_head;
  logic land;
  landed_t landed_q[RdIds];
  beat_t r_beat;
  logic [RobAddrW-1:0] r_slot;
  logic rob_write_ready;
  logic rob_read_ready;
  logic [RobBanks-1:0] rob_draining;

  // Delivery side
  logic [NumRdClients-1:0] order_ready;
  logic [NumRdClients-1:0] order_valid;
  order_t order_out[NumRdClients];
  logic [NumRdClients-1:0] order_pop;
  logic [NumRdClients-1:0] head_valid_q;
  rd_id_t head_id_q[NumRdClients];
  beat_t head_beat_q[NumRdClients];
  beat_t head_last_q[NumRdClients];
  landed_t avail_q[NumRdClients];
  logic [NumRdClients-1:0] head_last;
  logic [OutCountW-1:0] inflight_q[NumRdClients];
  logic [NumRdClients-1:0] deliver_eligible;
  logic [NumRdClients-1:0] deliver_grant;
  logic [ClientW-1:0] deliver_index;
  logic deliver_any;
  logic deliver_last;
  logic retire_any;
  rd_id_t retire_id;
  logic [RobAddrW-1:0] deliver_slot;
  logic d_valid_q;
  logic [ClientW-1:0] d_client_q;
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

  // Offer requests that find a tag in their reserve or the shared rest
  // The clock enable qualifies only the ports. The unit clock stops whenever
  // the enable is low, and the enable arrives late in the cycle.
  // The shared count steps a cycle after its borrow, so the check adds the
  // step still pending, to keep the arbiters off the count's adder
  assign shared_room = !((shared_q == SharedLimit) && !shared_down_q)
                       && !((shared_q == SharedLimit - 1'b1) && shared_up_q);
  assign fresh_left = !fresh_q[RdIdW];
  assign id_avail = fresh_left || free_valid;

  always_comb begin
    for (int unsigned c = 0; c < NumRdClients; c++) begin
      below_reserve[c] = (32'(count_q[c]) < reserved(c));
      above_reserve[c] = (32'(count_q[c]) > reserved(c));
      request_eligible[c] = rd_req_valid_i[c] && (below_reserve[c] || shared_room) && id_avail
          && ar_free && active_q;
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

  // Take a fresh tag while any is left, else a returned one
  assign alloc_id = fresh_left ? fresh_q[RdIdW-1:0] : free_id;
  assign free_pop = request_any && !fresh_left;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
    end else if (request_any && fresh_left) begin
      fresh_q <= fresh_q + 1'b1;
    end
  end

  assign free_push = retire_any;

  trm_fifo_ram #(
      .Width(RdIdW),
      .Depth(RdIds)
  ) u_free (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (free_push),
      .in_ready_o (free_ready),
      .in_data_i  (retire_id),
      .out_valid_o(free_valid),
      .out_ready_i(free_pop),
      .out_data_o (free_id),
      .count_o    (free_count)
  );

  // Issue the granted request on AR
  // Two entries keep AR ready off the request arbiter, which it would
  // otherwise reach through a whole cycle of logic.
  assign ar_new.id   = alloc_id;
  assign ar_new.addr = rd_req_i[request_index].addr;
  assign ar_new.len  = beat_t'(rd_req_i[request_index].beats - 1'b1);

  trm_fifo #(
      .Width($bits(ar_t)),
      .Depth(2)
  ) u_ar (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (request_any),
      .in_ready_o (ar_free),
      .in_data_i  (ar_new),
      .out_valid_o(ar_valid),
      .out_ready_i(m_axi_arvalid_o && m_axi_arready_i),
      .out_data_o (ar_head),
      .count_o    (ar_count)
  );

  assign m_axi_arvalid_o = ar_valid && clk_en_i;

  // Keep the last shown address while AR is idle
  always_ff @(posedge clk_i) begin
    if (m_axi_arvalid_o) begin
      ar_shown_q <= ar_head;
    end
  end

  assign ar_out = m_axi_arvalid_o ? ar_head : ar_shown_q;
  assign m_axi_arid_o = AxiIdW'(ar_out.id);
  assign m_axi_araddr_o = ar_out.addr;
  assign m_axi_arlen_o = 8'(ar_out.len);
  assign m_axi_arsize_o = SizeBeat;
  assign m_axi_arburst_o = BurstIncr;

  `TRM_ASSERT(ArIdleIdHeld_A, !m_axi_arvalid_o |-> $stable(m_axi_arid_o))
  `TRM_ASSERT(ArIdleAddrHeld_A, !m_axi_arvalid_o |-> $stable(m_axi_araddr_o))
  `TRM_ASSERT(ArIdleLenHeld_A, !m_axi_arvalid_o |-> $stable(m_axi_arlen_o))

  assign order_new.id   = alloc_id;
  assign order_new.last = beat_t'(rd_req_i[request_index].beats - 1'b1);

  // Queue each read for its client a cycle after the grant, which keeps the
  // grant off the order queues' write enables. Its data takes far longer.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_push_q <= '0;
    end else begin
      order_push_q <= request_grant;
    end
  end

  always_ff @(posedge clk_i) begin
    if (request_any) begin
      order_q <= order_new;
    end
  end

  // Land read beats through a skid buffer, so that a bank conflict of the
  // reorder buffer never reaches rready in the same cycle
  assign r_in.id = rd_id_t'(m_axi_rid_i);
  assign r_in.word.data = m_axi_rdata_i;
  assign r_in.word.resp = m_axi_rresp_i;
  assign r_in.last = m_axi_rlast_i;
  assign m_axi_rready_o = active_q && clk_en_i && r_in_ready;

  trm_skid #(
      .Width($bits(r_beat_t))
  ) u_r_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (m_axi_rvalid_i && active_q && clk_en_i),
      .in_ready_o (r_in_ready),
      .in_data_i  (r_in),
      .out_valid_o(r_valid),
      .out_ready_i(rob_write_ready),
      .out_data_o (r_head)
  );

  // Place the beat after those of its tag that have landed
  assign land   = r_valid && rob_write_ready;
  assign r_beat = beat_t'(landed_q[r_head.id]);
  assign r_slot = {r_head.id, r_beat};

  // Report an error beat a cycle later, which keeps the bank decision off the
  // error count
  logic error_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_beat_q <= 1'b0;
    end else begin
      error_beat_q <= land && r_head.word.resp[1];
    end
  end

  assign error_beat_o = error_beat_q;

  // Count landed beats per tag, cleared when the tag retires
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < RdIds; i++) begin
        landed_q[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < RdIds; i++) begin
        if (land && (r_head.id == rd_id_t'(i))) begin
          landed_q[i] <= landed_q[i] + 1'b1;
        end else if (retire_any && (retire_id == rd_id_t'(i))) begin
          landed_q[i] <= '0;
        end
      end
    end
  end

  // Bank the data by beat, turned by the tag so that one-beat reads spread
  // over the banks. A read of four beats visits every bank once.
  function automatic beat_t rob_bank(beat_t turn, beat_t beat);
    return beat + turn;
  endfunction

  function automatic logic [RobAddrW-1:0] rob_index(rd_id_t id, beat_t beat);
    return {id, rob_bank(beat_t'(id), beat)};
  endfunction

  trm_ram_banked #(
      .Width(DataW),
      .Depth(RobBeats),
      .Banks(RobBanks)
  ) u_rob (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .read_valid_i   (deliver_any),
      .read_ready_o   (rob_read_ready),
      .read_addr_i    (rob_index(head_id_q[deliver_index], head_beat_q[deliver_index])),
      .read_data_o    (rob_rdata.data),
      .write_valid_i  (r_valid),
      .write_ready_o  (rob_write_ready),
      .write_addr_i   (rob_index(r_head.id, r_beat)),
      .write_data_i   (r_head.word.data),
      .bank_draining_o(rob_draining)
  );

  // Keep the response codes apart, so that the data fills whole macros. They
  // are written while the beat waits, because its slot stays the same until
  // it lands, which keeps the bank decision off their write enables.
  trm_ram_1r1w #(
      .Width($bits(rob_rdata.resp)),
      .Depth(RobBeats)
  ) u_rob_resp (
      .clk_i  (clk_i),
      .we_i   (r_valid),
      .waddr_i(r_slot),
      .wdata_i(r_head.word.resp),
      .re_i   (deliver_any),
      .raddr_i(deliver_slot),
      .rdata_o(rob_rdata.resp)
  );

  // Pick one client whose head beat has landed and whose output has room
  always_comb begin
    for (int unsigned c = 0; c < NumRdClients; c++) begin
      head_last[c] = (head_beat_q[c] == head_last_q[c]);
      deliver_eligible[c] = head_valid_q[c] && (avail_q[c] != '0)
          && (inflight_q[c] != OutCountW'(OutDepth)) && active_q
          && !rob_draining[rob_bank(beat_t'(head_id_q[c]), head_beat_q[c])];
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

  assign deliver_slot = {head_id_q[deliver_index], head_beat_q[deliver_index]};
  assign deliver_last = head_last[deliver_index];
  assign retire_any = deliver_any && deliver_last;
  assign retire_id = head_id_q[deliver_index];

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

  // Track the head read, counts and borrowed tags per client
  for (genvar c = 0; c < NumRdClients; c++) begin : g_client
    localparam int unsigned Reserve = reserved(c);
    logic take;
    logic retire;
    logic load;
    logic land_head;
    logic land_next;
    logic [$clog2(Reserve + SharedTags + 1)-1:0] order_count;
    rd_count_t count_plus;
    rd_count_t count_minus;

    assign take = request_grant[c];
    assign retire = deliver_grant[c] && head_last[c];
    assign load = order_valid[c] && (!head_valid_q[c] || retire);
    assign order_pop[c] = load;
    assign land_head = land && head_valid_q[c] && (r_head.id == head_id_q[c]);
    assign land_next = land && (r_head.id == order_out[c].id);

    // A tag moves in or out of the shared rest only when the count crosses
    // the reserve, and a take with a retire of the same client leaves it.
    assign count_plus = count_q[c] + 1'b1;
    assign count_minus = count_q[c] - 1'b1;
    assign borrow_up[c] = take && !retire && !below_reserve[c];
    assign borrow_down[c] = retire && !take && above_reserve[c];

    trm_fifo #(
        .Width($bits(order_t)),
        .Depth(Reserve + SharedTags)
    ) u_order (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (order_push_q[c]),
        .in_ready_o (order_ready[c]),
        .in_data_i  (order_q),
        .out_valid_o(order_valid[c]),
        .out_ready_i(order_pop[c]),
        .out_data_o (order_out[c]),
        .count_o    (order_count)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_valid_q[c] <= 1'b0;
        head_beat_q[c] <= '0;
        avail_q[c] <= '0;
        count_q[c] <= '0;
        inflight_q[c] <= '0;
      end else begin
        if (load) begin
          head_valid_q[c] <= 1'b1;
          head_beat_q[c] <= '0;
          avail_q[c] <= landed_q[order_out[c].id] + landed_t'(land_next);
        end else if (retire) begin
          head_valid_q[c] <= 1'b0;
          head_beat_q[c] <= '0;
          avail_q[c] <= '0;
        end else begin
          if (deliver_grant[c]) begin
            head_beat_q[c] <= head_beat_q[c] + 1'b1;
          end
          avail_q[c] <= avail_q[c] + landed_t'(land_head) - landed_t'(deliver_grant[c]);
        end
        if (take && !retire) begin
          count_q[c] <= count_plus;
        end else if (retire && !take) begin
          count_q[c] <= count_minus;
        end
        if (deliver_grant[c] && !out_pop[c]) begin
          inflight_q[c] <= inflight_q[c] + 1'b1;
        end else if (out_pop[c] && !deliver_grant[c]) begin
          inflight_q[c] <= inflight_q[c] - 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (load) begin
        head_id_q[c]   <= order_out[c].id;
        head_last_q[c] <= order_out[c].last;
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
    `TRM_ASSERT(OrderNoOverflow_A, order_push_q[c] |-> order_ready[c])
    `TRM_ASSERT(OrderCoversCount_A,
                32'(order_count) + 32'(head_valid_q[c]) + 32'(order_push_q[c]) == 32'(count_q[c]))
    `TRM_ASSERT(CountInLimit_A, 32'(count_q[c]) <= Reserve + SharedTags)
    `TRM_ASSERT(ReserveAlwaysFree_A, below_reserve[c] |-> (32'(total_q) < RdIds))
    `TRM_ASSERT(
        AvailInHead_A,
        head_valid_q[c] |-> (32'(avail_q[c]) + 32'(head_beat_q[c]) <= 32'(head_last_q[c]) + 1))
    `TRM_ASSERT(
        AvailMatchesLanded_A,
        head_valid_q[c] |-> (32'(avail_q[c]) + 32'(head_beat_q[c]) == 32'(landed_q[head_id_q[c]])))
    `TRM_ASSERT(InflightCoversOutput_A, 32'(out_count[c]) <= 32'(inflight_q[c]))
    `TRM_ASSERT_STABLE_VALID(DataHeld_A, rd_data_valid_o[c], rd_data_ready_i[c], rd_data_o[c])
    `TRM_ASSERT(RequestBeats_A, rd_req_valid_i[c] |-> (rd_req_i[c].beats inside {[3'd1 : 3'd4]}))
    `TRM_ASSERT(RequestAligned_A, rd_req_valid_i[c] |-> (rd_req_i[c].addr[5:0] == '0))
    `TRM_ASSERT(RequestInBlock_A,
                rd_req_valid_i[c] |-> (32'(rd_req_i[c].addr[7:6]) + 32'(rd_req_i[c].beats) <= 4))
    `TRM_ASSERT_STABLE_VALID(RequestHeld_A, rd_req_valid_i[c], rd_req_ready_o[c], rd_req_i[c])
  end

  // Count borrowed tags
  // The sums are formed from the registers alone, so that only the choice
  // waits for the arbiters.
  assign shared_plus  = shared_q + 1'b1;
  assign shared_minus = shared_q - 1'b1;
  assign total_plus   = total_q + 1'b1;
  assign total_minus  = total_q - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shared_up_q <= 1'b0;
      shared_down_q <= 1'b0;
    end else begin
      shared_up_q <= (borrow_up != '0) && (borrow_down == '0);
      shared_down_q <= (borrow_down != '0) && (borrow_up == '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shared_q <= '0;
    end else if (shared_up_q) begin
      shared_q <= shared_plus;
    end else if (shared_down_q) begin
      shared_q <= shared_minus;
    end
  end

  assign out_word.data = rob_rdata.data;
  assign out_word.resp = rob_rdata.resp;
  assign out_word.last = d_last_q;

  // Count reads in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_q <= '0;
    end else if (request_any && !retire_any) begin
      total_q <= total_plus;
    end else if (retire_any && !request_any) begin
      total_q <= total_minus;
    end
  end

  assign reads_outstanding_o = total_q;
  assign idle_o = (ar_count == '0) && (total_q == '0) && !shared_up_q && !shared_down_q && !r_valid && !d_valid_q && (out_valid == '0)
      && !error_beat_q;

  // Checks
`ifndef SYNTHESIS
  beat_t last_beat_q[RdIds];
  int unsigned borrowed_sum;
  int unsigned count_sum;

  always_ff @(posedge clk_i) begin
    if (request_any) begin
      last_beat_q[alloc_id] <= order_new.last;
    end
  end

  always_comb begin
    borrowed_sum = 0;
    count_sum = 0;
    for (int unsigned c = 0; c < NumRdClients; c++) begin
      count_sum += 32'(count_q[c]);
      if (32'(count_q[c]) > reserved(c)) begin
        borrowed_sum += 32'(count_q[c]) - reserved(c);
      end
    end
  end
`endif

  `TRM_ASSERT(RobFitsIds_A, RobBeats == RdIds * BeatsPerId)
  `TRM_ASSERT(ReservesWithinHalf_A, 2 * reserved_total() <= RdIds)
  `TRM_ASSERT(SharedMatchesCounts_A,
              32'(shared_q) + 32'(shared_up_q) - 32'(shared_down_q) == borrowed_sum)
  `TRM_ASSERT(SharedStepsApart_A, !(shared_up_q && shared_down_q))
  `TRM_ASSERT(TotalMatchesCounts_A, 32'(total_q) == count_sum)
  `TRM_ASSERT(TagsAddUp_A, 32'(total_q) + 32'(free_count) + (RdIds - 32'(fresh_q)) == RdIds)
  `TRM_ASSERT(FreeNoOverflow_A, free_push |-> free_ready)
  `TRM_ASSERT(ArNoOverflow_A, request_any |-> ar_free)
  `TRM_ASSERT_STABLE_VALID(ArHeld_A, m_axi_arvalid_o, m_axi_arready_i, {
                           m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o})
  if (RdIds < 2 ** AxiIdW) begin : g_id_range
    `TRM_ASSERT(ReadIdInRange_A, m_axi_rvalid_i |-> (32'(m_axi_rid_i) < RdIds))
  end
  `TRM_ASSERT(BeatWithinRead_A,
              r_valid |-> (32'(landed_q[r_head.id]) <= 32'(last_beat_q[r_head.id])))
  `TRM_ASSERT(LastMatchesLength_A, r_valid |-> (r_head.last == (r_beat == last_beat_q[r_head.id])))
  `TRM_ASSERT(DeliverReadTaken_A, deliver_any |-> rob_read_ready)
  `TRM_ASSERT(BanksMatchBeats_A, RobBanks == 2 ** BeatW)
  `TRM_ASSERT(FreshIdQuiet_A, request_any |-> (landed_q[alloc_id] == '0))
  `TRM_ASSERT_KNOWN(ReadValidKnown_A, m_axi_rvalid_i)

endmodule
