// Host memory port testbench

module tb_trm_host_port;
  import trm_pkg::*;

  localparam int unsigned PhaseCycles = 1500;
  localparam int unsigned WatchdogCycles = 5000;
  localparam int unsigned DrainCycles = 20000;
  localparam int unsigned StreamCycles = 3000;
  localparam int unsigned StreamLatency = 60;
  localparam int unsigned FloodCycles = 4000;
  localparam int unsigned WindowCycles = 3000;
  localparam int unsigned StallCycles = 6000;
  localparam int unsigned MinStallResponses = 20;
  localparam int unsigned OrderedId = WrIds;
  localparam int unsigned BlockBeats = 4;
  localparam logic [2:0] SizeBeat = 3'd6;
  localparam logic [1:0] BurstIncr = 2'b01;

  // Tags reserved for each client, and the rest that any client may borrow
  localparam int unsigned Reserve[NumRdClients] = '{RdIds / 16, RdIds / 8, RdIds / 8, RdIds / 32};
  localparam int unsigned SharedTags = RdIds - Reserve[0] - Reserve[1] - Reserve[2] - Reserve[3];
  localparam int unsigned HostLatency = 400;

  // Clock, reset and the unit
  logic clk_i;
  logic rst_ni;
  logic clk_en_i;
  logic idle_o;
  trm_err_t err_o;
  logic reg_req_valid_i;
  logic reg_req_ready_o;
  trm_reg_req_t reg_req_i;
  logic reg_rsp_valid_o;
  trm_reg_rsp_t reg_rsp_o;
  logic [NumRdClients-1:0] rd_req_valid_i;
  logic [NumRdClients-1:0] rd_req_ready_o;
  trm_rd_req_t [NumRdClients-1:0] rd_req_i;
  logic [NumRdClients-1:0] rd_data_valid_o;
  logic [NumRdClients-1:0] rd_data_ready_i;
  trm_rd_data_t [NumRdClients-1:0] rd_data_o;
  logic [NumWrClients-1:0] wr_req_valid_i;
  logic [NumWrClients-1:0] wr_req_ready_o;
  trm_wr_req_t [NumWrClients-1:0] wr_req_i;
  logic [NumWrClients-1:0] wr_data_valid_i;
  logic [NumWrClients-1:0] wr_data_ready_o;
  trm_wr_data_t [NumWrClients-1:0] wr_data_i;
  logic [NumWrClients-1:0] wr_rsp_valid_o;
  logic [NumWrClients-1:0] wr_rsp_ready_i;
  trm_wr_rsp_t [NumWrClients-1:0] wr_rsp_o;
  logic [AxiIdW-1:0] m_axi_awid_o;
  logic [AddrW-1:0] m_axi_awaddr_o;
  logic [7:0] m_axi_awlen_o;
  logic [2:0] m_axi_awsize_o;
  logic [1:0] m_axi_awburst_o;
  logic m_axi_awvalid_o;
  logic m_axi_awready_i;
  logic [DataW-1:0] m_axi_wdata_o;
  logic [KeepW-1:0] m_axi_wstrb_o;
  logic m_axi_wlast_o;
  logic m_axi_wvalid_o;
  logic m_axi_wready_i;
  logic [AxiIdW-1:0] m_axi_bid_i;
  logic [1:0] m_axi_bresp_i;
  logic m_axi_bvalid_i;
  logic m_axi_bready_o;
  logic [AxiIdW-1:0] m_axi_arid_o;
  logic [AddrW-1:0] m_axi_araddr_o;
  logic [7:0] m_axi_arlen_o;
  logic [2:0] m_axi_arsize_o;
  logic [1:0] m_axi_arburst_o;
  logic m_axi_arvalid_o;
  logic m_axi_arready_i;
  logic [AxiIdW-1:0] m_axi_rid_i;
  logic [DataW-1:0] m_axi_rdata_i;
  logic [1:0] m_axi_rresp_i;
  logic m_axi_rlast_i;
  logic m_axi_rvalid_i;
  logic m_axi_rready_o;

  logic unit_clk;

  trm_clk_gate u_gate (
      .clk_i    (clk_i),
      .en_i     (clk_en_i),
      .test_en_i(1'b0),
      .clk_o    (unit_clk)
  );

  trm_host_port u_dut (
      .clk_i          (unit_clk),
      .rst_ni         (rst_ni),
      .clk_en_i       (clk_en_i),
      .idle_o         (idle_o),
      .err_o          (err_o),
      .reg_req_valid_i(reg_req_valid_i),
      .reg_req_ready_o(reg_req_ready_o),
      .reg_req_i      (reg_req_i),
      .reg_rsp_valid_o(reg_rsp_valid_o),
      .reg_rsp_o      (reg_rsp_o),
      .rd_req_valid_i (rd_req_valid_i),
      .rd_req_ready_o (rd_req_ready_o),
      .rd_req_i       (rd_req_i),
      .rd_data_valid_o(rd_data_valid_o),
      .rd_data_ready_i(rd_data_ready_i),
      .rd_data_o      (rd_data_o),
      .wr_req_valid_i (wr_req_valid_i),
      .wr_req_ready_o (wr_req_ready_o),
      .wr_req_i       (wr_req_i),
      .wr_data_valid_i(wr_data_valid_i),
      .wr_data_ready_o(wr_data_ready_o),
      .wr_data_i      (wr_data_i),
      .wr_rsp_valid_o (wr_rsp_valid_o),
      .wr_rsp_ready_i (wr_rsp_ready_i),
      .wr_rsp_o       (wr_rsp_o),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o)
  );

  // ---------------------------------------------------------------------------
  // Host memory contents and error ranges
  // ---------------------------------------------------------------------------

  // Read-only memory holds a pattern of its address
  function automatic logic [DataW-1:0] pattern(logic [AddrW-1:0] addr);
    logic [DataW-1:0] word;
    for (int unsigned i = 0; i < DataW / 32; i++) begin
      word[i*32+:32] = (addr[37:6] * 32'h9e3779b9) ^ (i * 32'h85ebca6b) ^ addr[63:32];
    end
    return word;
  endfunction

  function automatic logic [1:0] read_resp(logic [AddrW-1:0] addr);
    if ((addr >> 6) % 23 == 5) return AxiSlvErr;
    if ((addr >> 6) % 29 == 7) return AxiDecErr;
    return AxiOkay;
  endfunction

  function automatic logic [1:0] write_resp(logic [AddrW-1:0] addr);
    if ((addr >> 8) % 19 == 4) return AxiSlvErr;
    if ((addr >> 8) % 31 == 9) return AxiDecErr;
    return AxiOkay;
  endfunction

  // Every client has its own address range
  function automatic logic [AddrW-1:0] read_base(int unsigned client);
    return AddrW'(client + 1) << 36;
  endfunction

  function automatic logic [AddrW-1:0] write_base(int unsigned client);
    return AddrW'(client + 8) << 36;
  endfunction

  function automatic int unsigned range_client(logic [AddrW-1:0] addr);
    return int'(addr[39:36]);
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  function automatic logic [DataW-1:0] random_data();
    logic [DataW-1:0] word;
    for (int unsigned i = 0; i < DataW / 32; i++) begin
      word[i*32+:32] = $urandom();
    end
    return word;
  endfunction

  function automatic logic [KeepW-1:0] random_strb();
    logic [KeepW-1:0] strb;
    case ($urandom_range(
        3
    ))
      0: strb = '1;
      1: strb = '0;
      default: strb = {$urandom(), $urandom()};
    endcase
    return strb;
  endfunction

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [AddrW-1:0] addr;
    logic [2:0]       beats;
  } read_t;

  typedef struct packed {
    int unsigned           client;
    logic [ClientTagW-1:0] tag;
    logic [2:0]            beats;
    logic [3:0][DataW-1:0] data;
    logic [3:0][KeepW-1:0] strb;
  } write_t;

  typedef struct packed {
    logic [AddrW-1:0] addr;
    int unsigned      len;
    longint unsigned  due;
  } burst_t;

  typedef struct packed {
    logic [1:0]      resp;
    longint unsigned due;
  } bresp_t;

  typedef struct packed {
    logic [ClientTagW-1:0] tag;
    logic [1:0]            resp;
  } expected_rsp_t;

  string testname;
  int unsigned cycles;
  int unsigned errors;
  longint unsigned now;
  longint unsigned last_progress;
  bit generating;
  bit stream_mode;
  bit flood_mode;
  bit stall_mode;
  bit resetting;
  int unsigned stream_client;
  int unsigned stream_latency;
  int unsigned flood_client;
  int unsigned other_client;
  int unsigned stall_client;
  int unsigned bready_low;

  // Rates of the current phase, in percent
  int unsigned rd_req_rate[NumRdClients];
  int unsigned rd_ready_rate[NumRdClients];
  int unsigned wr_req_rate[NumWrClients];
  int unsigned wr_ready_rate[NumWrClients];
  int unsigned ar_ready_rate;
  int unsigned aw_ready_rate;
  int unsigned w_ready_rate;
  int unsigned r_rate;
  int unsigned b_rate;
  int unsigned max_latency;

  // Read clients
  read_t rd_expected[NumRdClients][$];
  int unsigned rd_beat[NumRdClients];
  int unsigned rd_delivered[NumRdClients];
  int unsigned rd_requests[NumRdClients];

  // Write clients
  write_t pending_write[logic [AddrW-1:0]];
  logic [1:0] wr_open[NumWrClients][logic [ClientTagW-1:0]];
  expected_rsp_t wr_ordered[$];
  trm_wr_data_t wr_beats[NumWrClients][$];
  logic [ClientTagW-1:0] wr_next_tag[NumWrClients];
  int unsigned wr_next_block[NumWrClients];
  int unsigned wr_done[NumWrClients];
  int unsigned wr_accepted[NumWrClients];
  int unsigned accepted_writes;

  // Host memory model
  burst_t read_queue[int unsigned][$];
  int unsigned read_ids_busy[NumRdClients];
  int unsigned read_beats_busy[NumRdClients];
  int unsigned read_ids_peak[NumRdClients];
  int unsigned read_progress[int unsigned];
  int unsigned r_id;
  int unsigned read_errors_sent;
  int unsigned ar_serial;
  int unsigned serial_of[int unsigned];
  int unsigned open_serials[$];
  int unsigned reads_reordered;
  int unsigned delivered_errors[4];
  burst_t aw_queue[$];
  int unsigned aw_ids[$];
  trm_wr_data_t w_queue[$];
  bresp_t b_queue[int unsigned][$];
  int unsigned write_errors_sent;
  bit write_id_busy[int unsigned];

  // Register checks
  int unsigned reg_pending;
  int unsigned reg_expect_error;

  task automatic fail(string message);
    errors++;
    $error("%s: cycle %0d: %s", testname, now, message);
  endtask

  // ---------------------------------------------------------------------------
  // Clock and reset
  // ---------------------------------------------------------------------------

  initial begin
    clk_i = 1'b0;
    forever #1 clk_i = ~clk_i;
  end

  // Clear every model, as the host and the clients are reset with the unit
  task automatic clear_models();
    for (int unsigned c = 0; c < NumRdClients; c++) begin
      rd_expected[c].delete();
      rd_beat[c] = 0;
      read_ids_busy[c] = 0;
      read_beats_busy[c] = 0;
    end
    for (int unsigned c = 0; c < NumWrClients; c++) begin
      wr_open[c].delete();
      wr_beats[c].delete();
    end
    wr_ordered.delete();
    pending_write.delete();
    read_queue.delete();
    aw_queue.delete();
    aw_ids.delete();
    w_queue.delete();
    b_queue.delete();
    write_id_busy.delete();
    read_progress.delete();
    serial_of.delete();
    open_serials.delete();
    read_errors_sent = 0;
    write_errors_sent = 0;
    reg_pending = 0;
    accepted_writes = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Read clients
  // ---------------------------------------------------------------------------

  function automatic trm_rd_req_t random_read(int unsigned client);
    trm_rd_req_t request;
    int unsigned start;
    start = (stream_mode || flood_mode) ? 0 : $urandom_range(BlockBeats - 1);
    request.beats = (stream_mode || flood_mode) ? 3'd4 : 3'($urandom_range(1, BlockBeats - start));
    request.addr = read_base(client) + (AddrW'($urandom_range(65535)) << 8) + AddrW'(start * 64);
    return request;
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni && !resetting) begin
      for (int unsigned c = 0; c < NumRdClients; c++) begin
        // Record accepted requests
        if (rd_req_valid_i[c] && rd_req_ready_o[c]) begin
          rd_expected[c].push_back('{addr: rd_req_i[c].addr, beats: rd_req_i[c].beats});
          rd_requests[c]++;
          last_progress = now;
        end

        // Check every delivered beat against the oldest request
        if (rd_data_valid_o[c] && rd_data_ready_i[c]) begin
          last_progress = now;
          if (rd_expected[c].size() == 0) begin
            fail($sformatf("read client %0d got a beat with no request", c));
          end else begin
            read_t head;
            logic [AddrW-1:0] beat_addr;
            bit last;
            head = rd_expected[c][0];
            beat_addr = head.addr + AddrW'(rd_beat[c] * 64);
            last = (rd_beat[c] + 1 == int'(head.beats));
            if (rd_data_o[c].data !== pattern(beat_addr)) begin
              fail($sformatf("read client %0d, address %h: wrong data", c, beat_addr));
            end
            if (rd_data_o[c].resp !== read_resp(beat_addr)) begin
              fail($sformatf(
                   "read client %0d, address %h: resp %0d, expected %0d",
                   c,
                   beat_addr,
                   rd_data_o[c].resp,
                   read_resp(
                       beat_addr
                   )
                   ));
            end
            if (rd_data_o[c].resp != AxiOkay) begin
              delivered_errors[rd_data_o[c].resp]++;
            end
            if (rd_data_o[c].last !== last) begin
              fail($sformatf(
                   "read client %0d, address %h: last %b, expected %b",
                   c,
                   beat_addr,
                   rd_data_o[c].last,
                   last
                   ));
            end
            if (last) begin
              void'(rd_expected[c].pop_front());
              rd_beat[c] = 0;
              rd_delivered[c]++;
            end else begin
              rd_beat[c]++;
            end
          end
        end

        // Offer the next request, holding an unaccepted one
        if (!rd_req_valid_i[c] || rd_req_ready_o[c]) begin
          if (generating && (stream_mode ? (c == stream_client) :
                             flood_mode ? (c == flood_client || c == other_client) :
                             chance(
                  rd_req_rate[c]
              ))) begin
            rd_req_valid_i[c] <= 1'b1;
            rd_req_i[c] <= random_read(c);
          end else begin
            rd_req_valid_i[c] <= 1'b0;
          end
        end
        rd_data_ready_i[c] <= flood_mode ? (c != flood_client) : (stream_mode || chance(
            rd_ready_rate[c]
        ));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write clients
  // ---------------------------------------------------------------------------

  // Make a burst and record what must land and what must come back
  task automatic new_write(int unsigned client);
    write_t burst;
    trm_wr_req_t request;
    int unsigned start;
    start = $urandom_range(BlockBeats - 1);
    request.beats = 3'($urandom_range(1, BlockBeats - start));
    request.addr = write_base(client) + (AddrW'(wr_next_block[client]) << 8) + AddrW'(start * 64);
    request.tag = wr_next_tag[client];
    wr_next_block[client]++;
    wr_next_tag[client]++;
    burst.client = client;
    burst.tag = request.tag;
    burst.beats = request.beats;
    for (int unsigned k = 0; k < BlockBeats; k++) begin
      burst.data[k] = random_data();
      burst.strb[k] = random_strb();
    end
    pending_write[request.addr] = burst;
    if (client == WrAtomic) begin
      wr_ordered.push_back('{tag: request.tag, resp: write_resp(request.addr)});
    end else begin
      if (wr_open[client].exists(request.tag)) begin
        fail($sformatf("write client %0d reuses tag %h", client, request.tag));
      end
      wr_open[client][request.tag] = write_resp(request.addr);
    end
    for (int unsigned k = 0; k < int'(request.beats); k++) begin
      wr_beats[client].push_back('{data: burst.data[k], strb: burst.strb[k],
                                 last: (k + 1 == int'(request.beats))});
    end
    wr_req_valid_i[client] <= 1'b1;
    wr_req_i[client] <= request;
  endtask

  always @(posedge clk_i) begin
    if (rst_ni && !resetting) begin
      for (int unsigned c = 0; c < NumWrClients; c++) begin
        if (wr_data_valid_i[c] && wr_data_ready_o[c]) begin
          void'(wr_beats[c].pop_front());
          last_progress = now;
        end

        // Check every response against the open bursts of the client
        if (wr_rsp_valid_o[c] && wr_rsp_ready_i[c]) begin
          last_progress = now;
          wr_done[c]++;
          accepted_writes--;
          if (c == WrAtomic) begin
            if (wr_ordered.size() == 0) begin
              fail("ordered response with nothing outstanding");
            end else if (wr_rsp_o[c].tag !== wr_ordered[0].tag) begin
              fail($sformatf(
                   "ordered response tag %h, expected %h", wr_rsp_o[c].tag, wr_ordered[0].tag));
              void'(wr_ordered.pop_front());
            end else begin
              if (wr_rsp_o[c].resp !== wr_ordered[0].resp) begin
                fail($sformatf(
                     "ordered response resp %0d, expected %0d", wr_rsp_o[c].resp, wr_ordered[0].resp
                     ));
              end
              void'(wr_ordered.pop_front());
            end
          end else if (!wr_open[c].exists(wr_rsp_o[c].tag)) begin
            fail($sformatf(
                 "write client %0d got response tag %h that is not open", c, wr_rsp_o[c].tag));
          end else begin
            if (wr_rsp_o[c].resp !== wr_open[c][wr_rsp_o[c].tag]) begin
              fail($sformatf(
                   "write client %0d tag %h: resp %0d, expected %0d",
                   c,
                   wr_rsp_o[c].tag,
                   wr_rsp_o[c].resp,
                   wr_open[c][wr_rsp_o[c].tag]
                   ));
            end
            wr_open[c].delete(wr_rsp_o[c].tag);
          end
        end

        // Present a burst only when the last one's beats are all taken
        if (wr_req_valid_i[c] && wr_req_ready_o[c]) begin
          accepted_writes++;
          wr_accepted[c]++;
        end
        if (!wr_req_valid_i[c] || wr_req_ready_o[c]) begin
          wr_req_valid_i[c] <= 1'b0;
          if (generating && !stream_mode && !flood_mode && chance(
                  wr_req_rate[c]
              ) && (wr_open[c].size() < 200) && (wr_ordered.size() < 300)) begin
            new_write(c);
          end
        end
        wr_rsp_ready_i[c] <= !(stall_mode && c == stall_client) && chance(wr_ready_rate[c]);

        // Beats of presented bursts follow back to back
        wr_data_valid_i[c] <= (wr_beats[c].size() != 0);
        if (wr_beats[c].size() != 0) begin
          wr_data_i[c] <= wr_beats[c][0];
        end
      end
    end
  end

  // Tags at the host never pass the pool, and what clients hold above their
  // reserves never passes the shared rest
  task automatic check_tag_limits();
    int unsigned total;
    int unsigned borrowed;
    total = 0;
    borrowed = 0;
    for (int unsigned c = 0; c < NumRdClients; c++) begin
      total += read_ids_busy[c];
      if (read_ids_busy[c] > Reserve[c]) borrowed += read_ids_busy[c] - Reserve[c];
    end
    if (total > RdIds) begin
      fail($sformatf("%0d read IDs outstanding, pool %0d", total, RdIds));
    end
    if (borrowed > SharedTags) begin
      fail($sformatf("clients borrowed %0d read IDs, shared rest %0d", borrowed, SharedTags));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Host memory: read channels
  // ---------------------------------------------------------------------------

  // Pick a random ID whose oldest burst is due, often staying with the last
  function automatic bit pick_read(output int unsigned id);
    int unsigned due_ids[$];
    foreach (read_queue[i]) begin
      if (read_queue[i].size() != 0 && read_queue[i][0].due <= now) begin
        due_ids.push_back(i);
      end
    end
    if (due_ids.size() == 0) begin
      return 1'b0;
    end
    id = due_ids[$urandom_range(due_ids.size()-1)];
    foreach (due_ids[i]) begin
      if (due_ids[i] == r_id && read_progress[r_id] != 0 && (stream_mode || chance(70))) begin
        id = r_id;
      end
    end
    return 1'b1;
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni && !resetting) begin
      // Accept AR and check it
      if (m_axi_arvalid_o && m_axi_arready_i) begin
        int unsigned client;
        int unsigned id;
        last_progress = now;
        client = range_client(m_axi_araddr_o) - 1;
        id = int'(m_axi_arid_o);
        if (m_axi_arsize_o != SizeBeat || m_axi_arburst_o != BurstIncr) begin
          fail("AR is not an INCR burst of 64-byte beats");
        end
        if (m_axi_araddr_o[5:0] != 0 || int'(m_axi_araddr_o[7:6]) + int'(m_axi_arlen_o) > 3) begin
          fail($sformatf("AR address %h length %0d leaves its block", m_axi_araddr_o, m_axi_arlen_o
               ));
        end
        if (client >= NumRdClients) begin
          fail($sformatf("AR address %h belongs to no read client", m_axi_araddr_o));
        end else begin
          if (read_queue.exists(id) && read_queue[id].size() != 0) begin
            fail($sformatf("ARID %0d reused while outstanding", id));
          end
          if (id >= RdIds) begin
            fail($sformatf("ARID %0d outside the pool", id));
          end
          read_ids_busy[client]++;
          read_beats_busy[client] += int'(m_axi_arlen_o) + 1;
          if (read_ids_busy[client] > read_ids_peak[client]) begin
            read_ids_peak[client] = read_ids_busy[client];
          end
          check_tag_limits();
          serial_of[id] = ar_serial;
          open_serials.push_back(ar_serial++);
          read_queue[id].push_back('{addr: m_axi_araddr_o, len: int'(m_axi_arlen_o),
                                   due:
                                   now
                                   + 1 + longint'(
                                   (
                                   stream_mode || flood_mode
                                   ) ?
                                   stream_latency
                                   : $urandom_range(
                                       max_latency
                                   )
                                   )
                                   });
          if (!read_progress.exists(id)) begin
            read_progress[id] = 0;
          end
        end
      end
      m_axi_arready_i <= stream_mode || flood_mode || chance(ar_ready_rate);

      // Count a taken beat against its burst
      if (m_axi_rvalid_i && m_axi_rready_o) begin
        burst_t head;
        last_progress = now;
        head = read_queue[r_id][0];
        if (m_axi_rresp_i != AxiOkay) begin
          read_errors_sent++;
        end
        if (read_progress[r_id] == head.len) begin
          int unsigned client;
          int found[$];
          found = open_serials.find_first_index(x) with (x == serial_of[r_id]);
          if (found.size() != 0) open_serials.delete(found[0]);
          client = range_client(head.addr) - 1;
          void'(read_queue[r_id].pop_front());
          read_ids_busy[client]--;
          read_beats_busy[client] -= head.len + 1;
          read_progress[r_id] = 0;
        end else begin
          read_progress[r_id]++;
        end
      end

      // Offer the next beat, interleaving IDs at random
      if (!m_axi_rvalid_i || m_axi_rready_o) begin
        int unsigned id;
        m_axi_rvalid_i <= 1'b0;
        if ((stream_mode || flood_mode || chance(r_rate)) && pick_read(id)) begin
          burst_t head;
          logic [AddrW-1:0] beat_addr;
          int unsigned beat;
          head = read_queue[id][0];
          beat = read_progress[id];
          beat_addr = head.addr + AddrW'(beat * 64);
          r_id = id;
          if (beat == 0 && open_serials.size() != 0 && open_serials[0] != serial_of[id]) begin
            reads_reordered++;
          end
          m_axi_rvalid_i <= 1'b1;
          m_axi_rid_i <= AxiIdW'(id);
          m_axi_rdata_i <= pattern(beat_addr);
          m_axi_rresp_i <= read_resp(beat_addr);
          m_axi_rlast_i <= (beat == head.len);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Host memory: write channels
  // ---------------------------------------------------------------------------

  // Pick a random ID whose oldest response is due
  function automatic bit pick_response(output int unsigned id);
    int unsigned due_ids[$];
    foreach (b_queue[i]) begin
      if (b_queue[i].size() != 0 && b_queue[i][0].due <= now) begin
        due_ids.push_back(i);
      end
    end
    if (due_ids.size() == 0) begin
      return 1'b0;
    end
    id = due_ids[$urandom_range(due_ids.size()-1)];
    return 1'b1;
  endfunction

  // Check a whole burst against what its client wrote
  task automatic land_burst(burst_t aw, int unsigned id);
    write_t expected;
    int unsigned client;
    client = range_client(aw.addr) - 8;
    if (!pending_write.exists(aw.addr)) begin
      fail($sformatf("write to %h that no client made", aw.addr));
    end else begin
      expected = pending_write[aw.addr];
      pending_write.delete(aw.addr);
      if (int'(expected.beats) != aw.len + 1) begin
        fail($sformatf(
             "write to %h has %0d beats, expected %0d", aw.addr, aw.len + 1, expected.beats));
      end
      for (int unsigned k = 0; k <= aw.len; k++) begin
        trm_wr_data_t beat;
        beat = w_queue.pop_front();
        if (beat.last !== (k == aw.len)) begin
          fail($sformatf("write to %h beat %0d: wlast %b", aw.addr, k, beat.last));
        end
        if (beat.data !== expected.data[k] || beat.strb !== expected.strb[k]) begin
          fail($sformatf("write to %h beat %0d: wrong data or strobes", aw.addr, k));
        end
      end
    end
    if ((client == WrAtomic) != (id == OrderedId)) begin
      fail($sformatf("write client %0d used AWID %0d", client, id));
    end
    if (write_resp(aw.addr) != AxiOkay) begin
      write_errors_sent++;
    end
    b_queue[id].push_back('{resp: write_resp(aw.addr),
                          due: now + 1 + longint'($urandom_range(max_latency))});
  endtask

  always @(posedge clk_i) begin
    if (rst_ni && !resetting) begin
      // Accept AW and check it
      if (m_axi_awvalid_o && m_axi_awready_i) begin
        int unsigned id;
        last_progress = now;
        id = int'(m_axi_awid_o);
        if (m_axi_awsize_o != SizeBeat || m_axi_awburst_o != BurstIncr) begin
          fail("AW is not an INCR burst of 64-byte beats");
        end
        if (m_axi_awaddr_o[5:0] != 0 || int'(m_axi_awaddr_o[7:6]) + int'(m_axi_awlen_o) > 3) begin
          fail($sformatf("AW address %h length %0d leaves its block", m_axi_awaddr_o, m_axi_awlen_o
               ));
        end
        if (id > OrderedId) begin
          fail($sformatf("AWID %0d outside the pool", id));
        end else if (id != OrderedId) begin
          if (write_id_busy.exists(id) && write_id_busy[id]) begin
            fail($sformatf("AWID %0d reused while outstanding", id));
          end
          write_id_busy[id] = 1'b1;
        end
        aw_queue.push_back('{addr: m_axi_awaddr_o, len: int'(m_axi_awlen_o), due: now});
        aw_ids.push_back(id);
      end
      m_axi_awready_i <= chance(aw_ready_rate);

      // Collect W beats, which may come before their AW
      if (m_axi_wvalid_o && m_axi_wready_i) begin
        last_progress = now;
        w_queue.push_back('{data: m_axi_wdata_o, strb: m_axi_wstrb_o, last: m_axi_wlast_o});
      end
      m_axi_wready_i <= chance(w_ready_rate);
      if (aw_queue.size() != 0 && w_queue.size() > aw_queue[0].len) begin
        land_burst(aw_queue.pop_front(), aw_ids.pop_front());
      end

      // Return responses, in order per ID and in any order across IDs
      if (m_axi_bvalid_i && m_axi_bready_o) begin
        int unsigned id;
        last_progress = now;
        id = int'(m_axi_bid_i);
        void'(b_queue[id].pop_front());
        if (id != OrderedId) begin
          write_id_busy[id] = 1'b0;
        end
        m_axi_bvalid_i <= 1'b0;
      end
      if (!m_axi_bvalid_i || m_axi_bready_o) begin
        int unsigned id;
        m_axi_bvalid_i <= 1'b0;
        if (chance(b_rate) && pick_response(id)) begin
          m_axi_bvalid_i <= 1'b1;
          m_axi_bid_i <= AxiIdW'(id);
          m_axi_bresp_i <= b_queue[id][0].resp;
        end
      end
    end
  end

  // Count the enabled cycles in which write responses are refused
  always @(posedge clk_i) begin
    if (rst_ni && !resetting && clk_en_i && stall_mode && !m_axi_bready_o) begin
      bready_low++;
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  localparam logic [UnitRegAddrW-1:0] RegOffsets[6] = '{
      20'h00000,
      20'h00004,
      20'h00008,
      20'h0000C,
      20'h00010,
      20'h00404
  };

  always @(posedge clk_i) begin
    if (rst_ni && !resetting) begin
      if (reg_rsp_valid_o) begin
        if (reg_pending == 0) begin
          fail("register response with no request");
        end else begin
          reg_pending--;
          if (reg_rsp_o.error !== 1'(reg_expect_error)) begin
            fail($sformatf("register error %b, expected %0d", reg_rsp_o.error, reg_expect_error));
          end
        end
      end
      if (reg_req_valid_i && reg_req_ready_o) begin
        reg_pending++;
        reg_expect_error = (reg_req_i.addr > 20'h0000C) ? 1 : 0;
        reg_req_valid_i <= 1'b0;
      end else if (generating && !reg_req_valid_i && reg_pending == 0 && chance(2)) begin
        reg_req_valid_i <= 1'b1;
        reg_req_i <= '{
            write: 1'b0,
            window: WIN_HOST,
            addr: RegOffsets[$urandom_range(5)],
            wdata: '0,
            wstrb: 4'hf
        };
      end
    end
  end

  // Read one register outside of traffic
  task automatic read_register(input logic [UnitRegAddrW-1:0] addr, output logic [31:0] value,
                               output logic error);
    int unsigned waited;
    @(negedge clk_i);
    reg_req_valid_i = 1'b1;
    reg_req_i = '{write: 1'b0, window: WIN_HOST, addr: addr, wdata: '0, wstrb: 4'hf};
    waited = 0;
    do begin
      @(posedge clk_i);
      waited++;
    end while (!reg_req_ready_o && waited < 100);
    @(negedge clk_i);
    reg_req_valid_i = 1'b0;
    waited = 0;
    while (!reg_rsp_valid_o && waited < 100) begin
      @(negedge clk_i);
      waited++;
    end
    if (!reg_rsp_valid_o) begin
      fail($sformatf("no register response for offset %h", addr));
    end
    value = reg_rsp_o.rdata;
    error = reg_rsp_o.error;
  endtask

  // ---------------------------------------------------------------------------
  // Checks on every cycle
  // ---------------------------------------------------------------------------

  function automatic bit work_left();
    bit left;
    left = (wr_ordered.size() != 0) || (pending_write.size() != 0);
    for (int unsigned c = 0; c < NumRdClients; c++) begin
      left |= (rd_expected[c].size() != 0);
    end
    for (int unsigned c = 0; c < NumWrClients; c++) begin
      left |= (wr_open[c].size() != 0) || (wr_beats[c].size() != 0);
    end
    return left;
  endfunction

  // Work that the unit has accepted and not finished
  function automatic bit unit_busy();
    bit busy;
    busy = (accepted_writes != 0);
    for (int unsigned c = 0; c < NumRdClients; c++) begin
      busy |= (rd_expected[c].size() != 0);
    end
    return busy;
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni && !resetting) begin
      if (err_o.valid) begin
        fail("the port reported an error of its own");
      end
      if (work_left() && now - last_progress > longint'(WatchdogCycles)) begin
        $display("FAIL %s no progress for %0d cycles", testname, WatchdogCycles);
        $fatal(1);
      end
    end
  end

  // Compare idle with the model between clock edges
  // Count cycles between edges, so that every check at an edge sees one value
  always @(negedge clk_i) begin
    now++;
    if (rst_ni && !resetting && unit_busy() && idle_o) begin
      fail("idle with work outstanding");
    end
  end

  // Nothing is offered or accepted in reset
  task automatic check_quiet(string when);
    if (rd_req_ready_o != '0 || rd_data_valid_o != '0 || wr_req_ready_o != '0
        || wr_data_ready_o != '0 || wr_rsp_valid_o != '0 || m_axi_arvalid_o || m_axi_awvalid_o
        || m_axi_wvalid_o || m_axi_rready_o || m_axi_bready_o || reg_req_ready_o
        || reg_rsp_valid_o) begin
      fail($sformatf("a ready or valid is high %s", when));
    end
  endtask

  task automatic drive_idle();
    rd_req_valid_i  <= '0;
    rd_data_ready_i <= '0;
    wr_req_valid_i  <= '0;
    wr_data_valid_i <= '0;
    wr_rsp_ready_i  <= '0;
    m_axi_arready_i <= 1'b0;
    m_axi_awready_i <= 1'b0;
    m_axi_wready_i  <= 1'b0;
    m_axi_rvalid_i  <= 1'b0;
    m_axi_bvalid_i  <= 1'b0;
    reg_req_valid_i <= 1'b0;
  endtask

  task automatic reset_unit(int unsigned length);
    @(negedge clk_i);
    resetting = 1'b1;
    rst_ni = 1'b0;
    drive_idle();
    clear_models();
    repeat (length) begin
      @(negedge clk_i);
      check_quiet("in reset");
    end
    rst_ni = 1'b1;
    resetting = 1'b0;
  endtask

  task automatic new_phase();
    for (int unsigned c = 0; c < NumRdClients; c++) begin
      rd_req_rate[c]   = 10 + 30 * $urandom_range(3);
      rd_ready_rate[c] = 20 + 25 * $urandom_range(3);
    end
    for (int unsigned c = 0; c < NumWrClients; c++) begin
      wr_req_rate[c]   = 5 + 20 * $urandom_range(3);
      wr_ready_rate[c] = 20 + 25 * $urandom_range(3);
    end
    ar_ready_rate = 30 + 20 * $urandom_range(3);
    aw_ready_rate = 30 + 20 * $urandom_range(3);
    w_ready_rate = 30 + 20 * $urandom_range(3);
    r_rate = 40 + 20 * $urandom_range(3);
    b_rate = 40 + 20 * $urandom_range(3);
    max_latency = (1 << $urandom_range(3, 9)) - 1;
  endtask

  function automatic string progress();
    return $sformatf(
        "reads %0d/%0d/%0d/%0d, write responses %0d/%0d/%0d/%0d",
        rd_delivered[0],
        rd_delivered[1],
        rd_delivered[2],
        rd_delivered[3],
        wr_done[0],
        wr_done[1],
        wr_done[2],
        wr_done[3]
    );
  endfunction

  // Stop new work and let everything outstanding finish
  task automatic drain();
    generating = 1'b0;
    for (int unsigned c = 0; c < NumRdClients; c++) rd_ready_rate[c] = 100;
    for (int unsigned c = 0; c < NumWrClients; c++) wr_ready_rate[c] = 100;
    for (int unsigned i = 0; i < DrainCycles && (work_left() || !idle_o); i++) begin
      @(negedge clk_i);
    end
    if (work_left()) begin
      fail($sformatf("work left after draining: %s", progress()));
    end
    repeat (10) @(negedge clk_i);
    if (!idle_o) begin
      fail("not idle after draining");
    end
  endtask

  // Compare the status registers with the host model
  task automatic check_registers();
    logic [31:0] value;
    logic error;
    read_register(20'h00000, value, error);
    if (error || value != 0) fail($sformatf("reads outstanding %0d after draining", value));
    read_register(20'h00004, value, error);
    if (error || value != 0) fail($sformatf("writes outstanding %0d after draining", value));
    read_register(20'h00008, value, error);
    if (error || value != read_errors_sent) begin
      fail($sformatf("read error count %0d, expected %0d", value, read_errors_sent));
    end
    read_register(20'h0000C, value, error);
    if (error || value != write_errors_sent) begin
      fail($sformatf("write error count %0d, expected %0d", value, write_errors_sent));
    end
    read_register(20'h00010, value, error);
    if (!error || value != 0) fail("unmapped offset answered without error");
  endtask

  // Run one client alone against slow host reads and measure its beats
  task automatic measure_stream(int unsigned client, int unsigned latency, int unsigned min_tags,
                                int unsigned cycles_measured);
    int unsigned start_reads;
    int unsigned beats;
    $display("%s: streaming read client %0d with %0d-cycle host reads", testname, client, latency);
    stream_client = client;
    stream_latency = latency;
    stream_mode = 1'b1;
    generating = 1'b1;
    repeat (2 * latency + 1500) @(negedge clk_i);
    read_ids_peak[client] = read_ids_busy[client];
    start_reads = rd_delivered[client];
    repeat (cycles_measured) @(negedge clk_i);
    beats = 4 * (rd_delivered[client] - start_reads);
    $display(
        "%s: client %0d got %0d beats in %0d cycles (%0d%%, target 95%%), peak %0d read IDs at the host (target %0d)",
        testname, client, beats, cycles_measured, beats * 100 / cycles_measured,
        read_ids_peak[client], min_tags);
    if (beats * 100 < cycles_measured * 95) begin
      fail($sformatf("client %0d got %0d beats in %0d cycles", client, beats, cycles_measured));
    end
    if (read_ids_peak[client] < min_tags) begin
      fail($sformatf(
           "client %0d kept at most %0d reads in flight, expected %0d",
           client,
           read_ids_peak[client],
           min_tags
           ));
    end
    drain();
    stream_mode = 1'b0;
  endtask

  // One client takes data never while another keeps requesting
  task automatic measure_flood(int unsigned blocked, int unsigned other);
    int unsigned start_reads;
    int unsigned reads;
    int unsigned held;
    $display("%s: client %0d holds its data while client %0d reads", testname, blocked, other);
    flood_client = blocked;
    other_client = other;
    stream_latency = HostLatency;
    flood_mode = 1'b1;
    generating = 1'b1;
    repeat (FloodCycles) @(negedge clk_i);

    // The blocked client must hold its reserve and the whole shared rest
    held = rd_expected[blocked].size();
    $display("%s: client %0d holds %0d reads (reserve %0d, shared %0d)", testname, blocked, held,
             Reserve[blocked], SharedTags);
    if (held != Reserve[blocked] + SharedTags) begin
      fail($sformatf(
           "client %0d holds %0d reads, expected %0d", blocked, held, Reserve[blocked] + SharedTags
           ));
    end

    // The other client must still fill its reserve and keep reading
    read_ids_peak[other] = 0;
    start_reads = rd_delivered[other];
    repeat (WindowCycles) @(negedge clk_i);
    reads = rd_delivered[other] - start_reads;
    $display("%s: client %0d read %0d times in %0d cycles, peak %0d read IDs (reserve %0d)",
             testname, other, reads, WindowCycles, read_ids_peak[other], Reserve[other]);
    if (read_ids_peak[other] != Reserve[other]) begin
      fail($sformatf(
           "client %0d peaked at %0d read IDs, reserve %0d",
           other,
           read_ids_peak[other],
           Reserve[other]
           ));
    end
    if (reads * (HostLatency + 50) < Reserve[other] * WindowCycles) begin
      fail($sformatf("client %0d made only %0d reads", other, reads));
    end
    if (rd_expected[blocked].size() != held) begin
      fail("the blocked client's reads changed while it held its data");
    end
    flood_mode = 1'b0;
    drain();
  endtask

  // One write client takes no responses while the others go on
  task automatic measure_stall(int unsigned blocked);
    int unsigned room;
    int unsigned held;
    int unsigned start_done[NumWrClients];
    room = (blocked == WrAtomic) ? 2 ** AxiIdW : WrClientBursts;
    $display("%s: write client %0d takes no responses, room for %0d", testname, blocked, room);
    stall_client = blocked;
    stall_mode = 1'b1;
    repeat (2) @(negedge clk_i);
    bready_low = 0;
    for (int unsigned c = 0; c < NumWrClients; c++) begin
      wr_req_rate[c]   = (c == blocked) ? 100 : 30;
      wr_ready_rate[c] = 60;
    end
    generating = 1'b1;
    repeat (StallCycles) @(negedge clk_i);

    // The blocked client must have been granted exactly its room
    held = wr_accepted[blocked] - wr_done[blocked];
    $display("%s: client %0d holds %0d bursts, %0d responses taken", testname, blocked, held,
             wr_done[blocked]);
    if (wr_done[blocked] != 0) begin
      fail($sformatf("client %0d took %0d responses with its ready low", blocked,
                     wr_done[blocked]));
    end
    if (held != room) begin
      fail($sformatf("client %0d was granted %0d bursts, room %0d", blocked, held, room));
    end

    // The other clients' responses must still arrive
    for (int unsigned c = 0; c < NumWrClients; c++) start_done[c] = wr_done[c];
    repeat (WindowCycles) @(negedge clk_i);
    $display("%s: in %0d cycles: %s, BREADY low in %0d cycles", testname, WindowCycles,
             progress(), bready_low);
    for (int unsigned c = 0; c < NumWrClients; c++) begin
      if (c != blocked && wr_done[c] - start_done[c] < MinStallResponses) begin
        fail($sformatf("client %0d got %0d responses while client %0d held its own", c,
                       wr_done[c] - start_done[c], blocked));
      end
    end
    if (bready_low != 0) begin
      fail($sformatf("BREADY low in %0d enabled cycles", bready_low));
    end

    // Then the blocked client takes its responses
    stall_mode = 1'b0;
    drain();
  endtask

  initial begin
    string mode;
    int unsigned client;
    int unsigned blocked;
    if (!$value$plusargs("testname=%s", testname)) testname = "tb_trm_host_port";
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 24000;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    $display(
        "%s: mode %s, %0d read IDs (reserves %0d/%0d/%0d/%0d, shared %0d), %0d write IDs, %0d reorder beats",
        testname, mode, RdIds, Reserve[0], Reserve[1], Reserve[2], Reserve[3], SharedTags, WrIds,
        RobBeats);
    errors = 0;
    now = 0;
    last_progress = 0;
    generating = 1'b0;
    stream_mode = 1'b0;
    flood_mode = 1'b0;
    stall_mode = 1'b0;
    resetting = 1'b0;
    stream_client = RdPutData;
    stream_latency = StreamLatency;
    flood_client = RdPutData;
    other_client = RdGetData;
    clk_en_i = 1'b1;
    reg_req_i = '0;
    m_axi_rid_i = '0;
    m_axi_rdata_i = '0;
    m_axi_rresp_i = '0;
    m_axi_rlast_i = 1'b0;
    m_axi_bid_i = '0;
    m_axi_bresp_i = '0;
    rd_req_i = '0;
    wr_req_i = '0;
    for (int unsigned c = 0; c < NumRdClients; c++) begin
      rd_delivered[c]  = 0;
      rd_requests[c]   = 0;
      read_ids_peak[c] = 0;
    end
    for (int unsigned c = 0; c < NumWrClients; c++) begin
      wr_next_tag[c] = ClientTagW'($urandom());
      wr_next_block[c] = 0;
      wr_done[c] = 0;
      wr_accepted[c] = 0;
    end
    stall_client = WrTarget;
    bready_low = 0;
    new_phase();
    rst_ni = 1'b0;
    drive_idle();
    clear_models();
    repeat (4) @(negedge clk_i);
    check_quiet("in reset");
    rst_ni = 1'b1;

    if (mode == "stream") begin
      // A lone stream keeps a host latency of data in flight
      if (!$value$plusargs("client=%d", client)) client = RdPutData;
      measure_stream(client, HostLatency, HostLatency / BlockBeats, WindowCycles);
      check_registers();
    end else if (mode == "stall") begin
      // A client that holds its write responses holds no other client's
      if (!$value$plusargs("blocked=%d", blocked)) blocked = WrTarget;
      measure_stall(blocked);
      check_registers();
    end else if (mode == "flood") begin
      // A client of one class that holds its data cannot starve the other class
      if (!$value$plusargs("blocked=%d", blocked)) blocked = RdPutData;
      if (!$value$plusargs("client=%d", client)) client = RdGetData;
      measure_flood(blocked, client);
      check_registers();
    end else begin
      // Random traffic on every client, with a reset in mid-traffic
      generating = 1'b1;
      for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
        @(negedge clk_i);
        if (cycle % PhaseCycles == 0) begin
          new_phase();
          $display("%s: cycle %0d, latency up to %0d: %s", testname, cycle, max_latency,
                   progress());
        end
        if (cycle == cycles / 2) begin
          $display("%s: reset in traffic at cycle %0d", testname, cycle);
          reset_unit(3);
        end
      end
      $display("%s: draining: %s", testname, progress());
      drain();
      check_registers();

      // The host must have returned reads out of order and with both errors
      $display(
          "%s: %0d reads returned ahead of older ones, %0d SLVERR and %0d DECERR beats delivered",
          testname, reads_reordered, delivered_errors[AxiSlvErr], delivered_errors[AxiDecErr]);
      if (reads_reordered == 0) fail("the host never returned a read ahead of an older one");
      if (delivered_errors[AxiSlvErr] == 0 || delivered_errors[AxiDecErr] == 0) begin
        fail("SLVERR and DECERR beats were not both delivered");
      end

      // Borrowing must have happened for the limit checks to mean anything
      $display("%s: peak read IDs per client %0d/%0d/%0d/%0d", testname, read_ids_peak[0],
               read_ids_peak[1], read_ids_peak[2], read_ids_peak[3]);
      if (read_ids_peak[0] <= Reserve[0] && read_ids_peak[1] <= Reserve[1]
          && read_ids_peak[2] <= Reserve[2] && read_ids_peak[3] <= Reserve[3]) begin
        fail("no client ever borrowed beyond its reserve");
      end

      // Gate the idle unit while requests wait at its inputs, as the control
      // unit does, then wake it
      $display("%s: gating the idle unit", testname);
      clk_en_i   = 1'b0;
      generating = 1'b1;
      repeat (5) begin
        @(negedge clk_i);
        check_quiet("with the clock enable low");
      end
      clk_en_i = 1'b1;
      repeat (200) @(negedge clk_i);
      drain();

      // The put-data client alone must get a beat per cycle
      measure_stream(RdPutData, StreamLatency, 0, StreamCycles / 2);

      // An access in the first cycle after reset
      reset_unit(2);
      check_registers();
    end

    $display("%s: done: %s", testname, progress());
    if (errors == 0) begin
      $display("PASS %s", testname);
      $finish;
    end else begin
      $display("FAIL %s %0d errors", testname, errors);
      $fatal(1);
    end
  end

endmodule
