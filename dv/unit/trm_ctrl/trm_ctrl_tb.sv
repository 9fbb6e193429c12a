// Control unit testbench

`include "trm_assert.svh"

module trm_ctrl_tb;
  import trm_pkg::*;

  localparam int unsigned Units = NumGatedUnits;
  localparam int unsigned WatchdogCycles = 5000;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  // Responder offsets in this page answer with an error
  localparam logic [7:0] ErrorPage = 8'hEE;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #5 clk_i = ~clk_i;

  // DUT ports
  logic [NodeW-1:0] node_id;
  logic [RegAddrW-1:0] awaddr;
  logic awvalid;
  logic awready;
  logic [RegDataW-1:0] wdata;
  logic [3:0] wstrb;
  logic wvalid;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [RegAddrW-1:0] araddr;
  logic arvalid;
  logic arready;
  logic [RegDataW-1:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready;
  logic [Units-1:0] reg_req_valid;
  logic [Units-1:0] reg_req_ready;
  trm_reg_req_t reg_req;
  logic [Units-1:0] reg_rsp_valid;
  trm_reg_rsp_t [Units-1:0] reg_rsp;
  logic [Units-1:0] unit_idle;
  logic [Units-1:0] unit_wake;
  trm_err_t [Units-1:0] unit_err;
  logic [Units-1:0] clk_en;

  trm_ctrl u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .node_id_i       (node_id),
      .s_axil_awaddr_i (awaddr),
      .s_axil_awvalid_i(awvalid),
      .s_axil_awready_o(awready),
      .s_axil_wdata_i  (wdata),
      .s_axil_wstrb_i  (wstrb),
      .s_axil_wvalid_i (wvalid),
      .s_axil_wready_o (wready),
      .s_axil_bresp_o  (bresp),
      .s_axil_bvalid_o (bvalid),
      .s_axil_bready_i (bready),
      .s_axil_araddr_i (araddr),
      .s_axil_arvalid_i(arvalid),
      .s_axil_arready_o(arready),
      .s_axil_rdata_o  (rdata),
      .s_axil_rresp_o  (rresp),
      .s_axil_rvalid_o (rvalid),
      .s_axil_rready_i (rready),
      .reg_req_valid_o (reg_req_valid),
      .reg_req_ready_i (reg_req_ready),
      .reg_req_o       (reg_req),
      .reg_rsp_valid_i (reg_rsp_valid),
      .reg_rsp_i       (reg_rsp),
      .unit_idle_i     (unit_idle),
      .unit_wake_i     (unit_wake),
      .unit_err_i      (unit_err),
      .clk_en_o        (clk_en)
  );

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------

  string test_name;
  int unsigned errors = 0;
  int unsigned accesses = 0;
  int unsigned progress_cycle = 0;
  int unsigned cycle = 0;

  // Stimulus knobs
  logic [Units-1:0] drive_idle;
  logic [Units-1:0] drive_wake;
  int unsigned ready_percent = 60;
  int unsigned resp_ready_percent = 60;
  int unsigned max_latency = 12;
  int unsigned start_delay_max = 3;

  // Model state
  int unsigned model_limit;
  bit model_gate;
  bit model_check_enables = 1'b0;
  logic [Units-1:0] model_en;
  int unsigned model_count[Units];
  int unsigned idle_run[Units];
  logic [Units-1:0] prev_en;
  logic [Units-1:0] prev_wake;
  logic prev_rst_n;

  // Expected register bus target of a window, -1 for an error response
  function automatic int window_unit(int window);
    case (window)
      1, 2: return 0;
      3: return 4;
      4: return 7;
      5: return 8;
      6: return 2;
      7: return 6;
      8: return 9;
      9: return 5;
      10: return 1;
      default: return -1;
    endcase
  endfunction

  task automatic fail(string reason);
    errors++;
    $error("FAIL %s %s", test_name, reason);
    $fatal(1, "stopping at the first failure");
  endtask

  // ---------------------------------------------------------------------------
  // Unit responders
  // ---------------------------------------------------------------------------

  // Each responder keeps a register file and answers after a random latency,
  // and only while its clock enable is high, as a gated unit would.
  logic [RegDataW-1:0] unit_regs[Units][logic [23:0]];
  bit pending[Units];
  int unsigned pending_latency[Units];
  trm_reg_req_t pending_req[Units];
  bit answer_now[Units];
  bit ready_draw[Units];
  int unsigned requests_seen[Units];

  function automatic logic [RegDataW-1:0] unit_read_value(int unit, trm_reg_req_t req);
    logic [23:0] key = {req.window, req.addr};
    if (unit_regs[unit].exists(key)) begin
      return unit_regs[unit][key];
    end
    return {req.window, 8'(unit), req.addr[19:0]} ^ 32'h5a5a_0000;
  endfunction

  function automatic trm_reg_rsp_t unit_answer(int unit, trm_reg_req_t req);
    trm_reg_rsp_t rsp;
    rsp.error = (req.addr[19:12] == ErrorPage);
    rsp.rdata = (req.write || rsp.error) ? '0 : unit_read_value(unit, req);
    return rsp;
  endfunction

  // Same-cycle answers go out combinationally
  for (genvar unit = 0; unit < Units; unit++) begin : g_unit
    always_comb begin
      reg_req_ready[unit] = 1'b0;
      reg_rsp_valid[unit] = 1'b0;
      reg_rsp[unit] = '0;
      if (unit != int'(UNIT_INITIATOR) && clk_en[unit] && rst_ni) begin
        if (pending[unit] && pending_latency[unit] == 0) begin
          reg_rsp_valid[unit] = 1'b1;
          reg_rsp[unit] = unit_answer(unit, pending_req[unit]);
        end else if (!pending[unit]) begin
          reg_req_ready[unit] = ready_draw[unit];
          if (reg_req_valid[unit] && ready_draw[unit] && answer_now[unit]) begin
            reg_rsp_valid[unit] = 1'b1;
            reg_rsp[unit] = unit_answer(unit, reg_req);
          end
        end
      end
    end
    assign unit_idle[unit] = drive_idle[unit] && !pending[unit];
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unit = 0; unit < Units; unit++) begin
        pending[unit] <= 1'b0;
        pending_latency[unit] <= 0;
        answer_now[unit] <= 1'b0;
        ready_draw[unit] <= 1'b0;
      end
    end else begin
      for (int unit = 0; unit < Units; unit++) begin
        if (clk_en[unit]) begin
          ready_draw[unit] <= ($urandom_range(99) < ready_percent);
          answer_now[unit] <= ($urandom_range(3) == 0);
          if (reg_rsp_valid[unit]) begin
            pending[unit] <= 1'b0;
          end
          if (pending[unit] && pending_latency[unit] != 0) begin
            pending_latency[unit] <= pending_latency[unit] - 1;
          end
          if (reg_req_valid[unit] && reg_req_ready[unit]) begin
            requests_seen[unit]++;
            if (reg_req.write && reg_req.addr[19:12] != ErrorPage) begin
              unit_regs[unit][{reg_req.window, reg_req.addr}] = reg_req.wdata;
            end
            if (!reg_rsp_valid[unit]) begin
              pending[unit] <= 1'b1;
              pending_req[unit] <= reg_req;
              pending_latency[unit] <= $urandom_range(max_latency);
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle checks
  // ---------------------------------------------------------------------------

  always @(posedge clk_i) begin
    cycle++;
    if (!rst_ni) begin
      if (awready || wready || arready || bvalid || rvalid || (reg_req_valid != '0)) begin
        fail("a ready or valid is high in reset");
      end
    end else begin
      for (int unit = 0; unit < Units; unit++) begin
        // A request is presented only to an awake unit
        if (reg_req_valid[unit] && !clk_en[unit]) begin
          fail($sformatf("request to unit %0d while its enable is low", unit));
        end
        // A unit with a request in hand keeps its enable
        if (pending[unit] && !clk_en[unit]) begin
          fail($sformatf("unit %0d gated while answering a request", unit));
        end
        // An enable falls only after the limit of idle cycles
        if (!clk_en[unit] && prev_en[unit] && idle_run[unit] < model_limit) begin
          fail($sformatf(
               "unit %0d gated after %0d idle cycles, limit %0d", unit, idle_run[unit], model_limit
               ));
        end
        if (prev_wake[unit] && prev_rst_n && !clk_en[unit]) begin
          fail($sformatf("unit %0d not awake in the cycle after its wake-up", unit));
        end
      end
      if (model_check_enables && clk_en !== model_en) begin
        fail($sformatf("clock enables %b, expected %b", clk_en, model_en));
      end
    end
    prev_en <= clk_en;
    prev_wake <= unit_wake;
    prev_rst_n <= rst_ni;
  end

  // Track idle runs and the enable model
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unit = 0; unit < Units; unit++) begin
        idle_run[unit] <= 0;
        model_count[unit] = 0;
      end
      model_en <= '1;
    end else begin
      for (int unit = 0; unit < Units; unit++) begin
        idle_run[unit] <= unit_idle[unit] ? idle_run[unit] + 1 : 0;
        if (!model_gate || unit_wake[unit] || !unit_idle[unit]) begin
          model_en[unit] <= 1'b1;
          model_count[unit] = 0;
        end else if (model_en[unit]) begin
          model_count[unit]++;
          if (model_count[unit] >= model_limit) begin
            model_en[unit] <= 1'b0;
            model_count[unit] = 0;
          end
        end
      end
    end
  end

  // Watchdog on AXI4-Lite progress
  always @(posedge clk_i) begin
    if ((bvalid && bready) || (rvalid && rready) || !rst_ni) begin
      progress_cycle <= cycle;
    end else if (cycle - progress_cycle > WatchdogCycles) begin
      fail($sformatf("no AXI4-Lite progress for %0d cycles", WatchdogCycles));
    end
  end

  // ---------------------------------------------------------------------------
  // AXI4-Lite master
  // ---------------------------------------------------------------------------

  task automatic idle_axi();
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    bready  = 1'b0;
    rready  = 1'b0;
    awaddr  = '0;
    wdata   = '0;
    wstrb   = '0;
    araddr  = '0;
  endtask

  task automatic send_aw(logic [RegAddrW-1:0] addr, int unsigned delay);
    repeat (delay) @(negedge clk_i);
    awaddr  = addr;
    awvalid = 1'b1;
    do @(posedge clk_i); while (!awready);
    @(negedge clk_i);
    awvalid = 1'b0;
    awaddr  = RegAddrW'($urandom());
  endtask

  task automatic send_w(logic [RegDataW-1:0] data, int unsigned delay);
    repeat (delay) @(negedge clk_i);
    wdata  = data;
    wstrb  = 4'hf;
    wvalid = 1'b1;
    do @(posedge clk_i); while (!wready);
    @(negedge clk_i);
    wvalid = 1'b0;
    wdata  = $urandom();
  endtask

  task automatic axi_write(logic [RegAddrW-1:0] addr, logic [RegDataW-1:0] data,
                           output logic [1:0] resp);
    int unsigned aw_delay = $urandom_range(start_delay_max);
    int unsigned w_delay = $urandom_range(start_delay_max);
    fork
      send_aw(addr, aw_delay);
      send_w(data, w_delay);
    join
    forever begin
      bready = ($urandom_range(99) < resp_ready_percent);
      @(posedge clk_i);
      if (bvalid && bready) break;
      @(negedge clk_i);
    end
    resp = bresp;
    @(negedge clk_i);
    bready = 1'b0;
    accesses++;
  endtask

  task automatic axi_read(logic [RegAddrW-1:0] addr, output logic [RegDataW-1:0] data,
                          output logic [1:0] resp);
    repeat ($urandom_range(start_delay_max)) @(negedge clk_i);
    araddr  = addr;
    arvalid = 1'b1;
    do @(posedge clk_i); while (!arready);
    @(negedge clk_i);
    arvalid = 1'b0;
    forever begin
      rready = ($urandom_range(99) < resp_ready_percent);
      @(posedge clk_i);
      if (rvalid && rready) break;
      @(negedge clk_i);
    end
    data = rdata;
    resp = rresp;
    @(negedge clk_i);
    rready = 1'b0;
    accesses++;
  endtask

  task automatic expect_read(logic [RegAddrW-1:0] addr, logic [RegDataW-1:0] data, logic [1:0] resp,
                             string what);
    logic [RegDataW-1:0] got;
    logic [1:0] got_resp;
    axi_read(addr, got, got_resp);
    if (got_resp !== resp || got !== data) begin
      fail(
          $sformatf(
          "%s: read of %06h gave %08h/%0d, expected %08h/%0d", what, addr, got, got_resp, data, resp
          ));
    end
  endtask

  task automatic expect_write(logic [RegAddrW-1:0] addr, logic [RegDataW-1:0] data,
                              logic [1:0] resp, string what);
    logic [1:0] got_resp;
    axi_write(addr, data, got_resp);
    if (got_resp !== resp) begin
      fail($sformatf("%s: write of %06h gave response %0d, expected %0d", what, addr, got_resp, resp
           ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Register bus monitor
  // ---------------------------------------------------------------------------

  // The testbench master puts every access here before it starts
  logic [RegAddrW-1:0] expected_addr;
  bit expected_write;
  logic [RegDataW-1:0] expected_wdata;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int unit = 0; unit < Units; unit++) begin
        if (reg_req_valid[unit] && reg_req_ready[unit]) begin
          if (window_unit(int'(expected_addr[23:20])) != unit) begin
            fail($sformatf("access to %06h went to unit %0d", expected_addr, unit));
          end
          if (reg_req.window != trm_reg_window_e'(expected_addr[23:20]) ||
              reg_req.addr != expected_addr[19:0] || reg_req.write != expected_write ||
              (expected_write && reg_req.wdata != expected_wdata)) begin
            fail($sformatf(
                 "register bus request %p does not match the access to %06h", reg_req, expected_addr
                 ));
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------

  task automatic apply_reset(int unsigned cycles);
    @(negedge clk_i);
    rst_ni = 1'b0;
    idle_axi();
    model_check_enables = 1'b0;
    repeat (cycles) @(negedge clk_i);
    model_limit = DefaultIdleCycles;
    model_gate = 1'b1;
    rst_ni = 1'b1;
  endtask

  // Keep every unit busy so that the enables are high and the counts clear
  task automatic settle_busy();
    @(negedge clk_i);
    drive_idle = '0;
    drive_wake = '0;
    unit_wake  = '0;
    repeat (2) @(negedge clk_i);
  endtask

  // Lower the model's limit first, so that the check never runs ahead of the DUT
  task automatic set_idle_limit(int unsigned limit);
    if (limit < model_limit) model_limit = limit;
    expect_write(24'h000010, limit, RespOkay, "IDLE_LIMIT");
    model_limit = limit;
  endtask

  task automatic check_config();
    logic [RegDataW-1:0] config_value;
    config_value = '0;
    config_value[3:0] = 4'($clog2(NumQueues));
    config_value[7:4] = 4'($clog2(NumTags));
    config_value[11:8] = 4'($clog2(NumEventQueues));
    config_value[15:12] = 4'($clog2(NumCounters));
    config_value[19:16] = 4'($clog2(NumRegions));
    expect_read(24'h000000, 32'h5452_4d41, RespOkay, "ID");
    expect_read(24'h000004, 32'h0001_0000, RespOkay, "VERSION");
    expect_read(24'h000008, {16'h0, node_id}, RespOkay, "NODE_ID");
    expect_read(24'h00000c, config_value, RespOkay, "CONFIG");
  endtask

  task automatic check_reset_values();
    expect_read(24'h000010, 32'd32, RespOkay, "IDLE_LIMIT after reset");
    expect_read(24'h000018, 32'd1, RespOkay, "GATE_CONTROL after reset");
    expect_read(24'h000020, 32'd0, RespOkay, "ERR_STATUS after reset");
    expect_read(24'h000024, 32'd0, RespOkay, "ERR_INFO after reset");
    expect_read(24'h000028, 32'd0, RespOkay, "ERR_COUNT after reset");
  endtask

  task automatic test_global_registers();
    logic [RegDataW-1:0] value;
    logic [RegDataW-1:0] expected;
    logic [RegDataW-1:0] limits[] = '{0, 1, 2, 31, 63, 64, 65, 100, 32'hffff_ffff, 32'h8000_0001};
    $display("[%0d] global registers", cycle);
    settle_busy();
    check_config();
    check_reset_values();

    // Clamp the idle limit
    foreach (limits[i]) begin
      expected = (limits[i] == 0) ? 1 : (limits[i] > 64) ? 64 : limits[i];
      expect_write(24'h000010, limits[i], RespOkay, "IDLE_LIMIT write");
      expect_read(24'h000010, expected, RespOkay, "IDLE_LIMIT clamp");
    end
    set_idle_limit(32);

    // Read-only registers ignore writes
    expect_write(24'h000000, 32'h1234_5678, RespOkay, "ID write");
    expect_read(24'h000000, 32'h5452_4d41, RespOkay, "ID after write");
    expect_write(24'h000028, 32'h1234_5678, RespOkay, "ERR_COUNT write");
    expect_read(24'h000028, 32'd0, RespOkay, "ERR_COUNT after write");

    // Unit idle flags and enables
    for (int i = 0; i < 4; i++) begin
      @(negedge clk_i);
      drive_idle = Units'($urandom());
      expect_read(24'h00001c, 32'(drive_idle), RespOkay, "UNIT_IDLE");
      drive_idle = '0;
      expect_read(24'h000014, 32'(1 << Units) - 1, RespOkay, "CLOCK_ENABLE all awake");
    end

    // Unmapped offsets
    expect_read(24'h00002c, 32'd0, RespSlvErr, "unmapped global offset");
    expect_read(24'h000002, 32'd0, RespSlvErr, "misaligned global offset");
    expect_read(24'h0fff00, 32'd0, RespSlvErr, "high global offset");
    expect_write(24'h000030, 32'h1, RespSlvErr, "unmapped global write");
    for (int window = 11; window < 16; window++) begin
      expected_addr = {4'(window), 20'($urandom())};
      expect_read(expected_addr, 32'd0, RespSlvErr, "reserved window read");
      expect_write(expected_addr, $urandom(), RespSlvErr, "reserved window write");
    end
  endtask

  task automatic test_errors();
    int unsigned count = 0;
    logic [RegDataW-1:0] status;
    logic [31:0] info;
    $display("[%0d] error capture", cycle);
    settle_busy();
    for (int round = 0; round < 8; round++) begin
      expect_write(24'h000020, 32'h1, RespOkay, "ERR_STATUS clear");
      expect_read(24'h000020, 32'h0, RespOkay, "ERR_STATUS cleared");
      expect_read(24'h000024, 32'h0, RespOkay, "ERR_INFO cleared");
      status = '0;
      info   = '0;

      // Odd rounds send a second burst, which must not replace the capture
      for (int burst = 0; burst < 1 + round % 2; burst++) begin
        for (int pulse = 0; pulse < 1 + $urandom_range(3); pulse++) begin
          @(negedge clk_i);
          for (int unit = 0; unit < Units; unit++) begin
            unit_err[unit] = '0;
            if ($urandom_range(2) == 0) begin
              unit_err[unit].valid = 1'b1;
              unit_err[unit].unit  = trm_unit_e'(unit);
              unit_err[unit].code  = trm_status_e'($urandom_range(13));
              unit_err[unit].info  = $urandom();
              count++;
            end
          end
          for (int unit = 0; unit < Units && !status[0]; unit++) begin
            if (unit_err[unit].valid) begin
              status = {8'h0, 8'(unit_err[unit].code), 4'h0, 4'(unit), 7'h0, 1'b1};
              info   = unit_err[unit].info;
            end
          end
          @(negedge clk_i);
          unit_err = '0;
          repeat ($urandom_range(3)) @(negedge clk_i);
        end
        expect_read(24'h000028, count, RespOkay, "ERR_COUNT");
        expect_read(24'h000020, status, RespOkay, "ERR_STATUS");
        if (status[0]) begin
          expect_read(24'h000024, info, RespOkay, "ERR_INFO");
        end
      end

      // A write of zero keeps the capture
      expect_write(24'h000020, 32'h0, RespOkay, "ERR_STATUS write of zero");
      expect_read(24'h000020, status, RespOkay, "ERR_STATUS kept");
    end
    expect_write(24'h000020, 32'h1, RespOkay, "ERR_STATUS final clear");
  endtask

  task automatic test_unit_windows(int unsigned count);
    int window;
    logic [RegDataW-1:0] data;
    logic [RegDataW-1:0] expected;
    logic [1:0] resp;
    logic [23:0] key;
    trm_reg_req_t probe;
    int unit;
    $display("[%0d] %0d accesses to unit windows", cycle, count);
    for (int i = 0; i < count; i++) begin
      window = $urandom_range(1, 10);
      unit = window_unit(window);
      expected_addr = {
        4'(window),
        ($urandom_range(3) == 0) ? ErrorPage : 8'($urandom_range(3)),
        10'($urandom()),
        2'b00
      };
      @(negedge clk_i);
      // Let units idle at random, so that some accesses find their unit gated
      drive_idle = Units'($urandom()) | Units'($urandom());
      if ($urandom_range(1) == 0) begin
        expected_write = 1'b1;
        expected_wdata = $urandom();
        expect_write(expected_addr, expected_wdata,
                     (expected_addr[19:12] == ErrorPage) ? RespSlvErr : RespOkay, "unit write");
      end else begin
        expected_write = 1'b0;
        probe = '0;
        probe.window = trm_reg_window_e'(window);
        probe.addr = expected_addr[19:0];
        key = {probe.window, probe.addr};
        if (expected_addr[19:12] == ErrorPage) begin
          expect_read(expected_addr, 32'd0, RespSlvErr, "unit read error");
        end else begin
          expected = unit_regs[unit].exists(key) ?
              unit_regs[unit][key] : {4'(window), 8'(unit), expected_addr[19:0]} ^ 32'h5a5a_0000;
          expect_read(expected_addr, expected, RespOkay, "unit read");
        end
      end
      repeat ($urandom_range(40)) @(negedge clk_i);
    end
    drive_idle = '0;
  endtask

  // Exact idle drop and wake-up timing against the enable model
  task automatic test_idle_timing();
    int unsigned limit;
    $display("[%0d] idle limit and wake-up timing", cycle);
    for (int round = 0; round < 8; round++) begin
      limit = (round == 0) ? 1 : (round == 1) ? 64 : $urandom_range(1, 64);
      set_idle_limit(limit);
      settle_busy();
      model_check_enables = 1'b1;

      // Every unit idles once for limit - 1 cycles, which must not gate it
      drive_idle = '1;
      repeat (limit - 1) @(negedge clk_i);
      drive_idle = '0;
      if (clk_en !== '1) fail("a unit was gated one cycle early");
      @(negedge clk_i);

      // Now idle for exactly the limit and check the drop cycle
      drive_idle = '1;
      repeat (limit) begin
        if (clk_en !== '1) fail("a unit was gated before the limit");
        @(negedge clk_i);
      end
      if (clk_en !== '0)
        fail($sformatf("enables %b not all low after %0d idle cycles", clk_en, limit));

      // Wake units one at a time and together
      for (int i = 0; i < 6; i++) begin
        unit_wake = '0;
        unit_wake[$urandom_range(Units-1)] = 1'b1;
        if (i == 5) unit_wake = Units'($urandom());
        @(negedge clk_i);
        unit_wake = '0;
        repeat ($urandom_range(limit + 3)) @(negedge clk_i);
      end

      // Random idle, busy and wake patterns
      for (int i = 0; i < 300; i++) begin
        for (int unit = 0; unit < Units; unit++) begin
          if ($urandom_range(9) == 0) drive_idle[unit] = !drive_idle[unit];
          unit_wake[unit] = ($urandom_range(30) == 0);
        end
        @(negedge clk_i);
      end
      unit_wake = '0;
      model_check_enables = 1'b0;
    end

    // Without gating every enable stays high
    set_idle_limit(1);
    expect_write(24'h000018, 0, RespOkay, "GATE_CONTROL off");
    model_gate = 1'b0;
    expect_read(24'h000018, 0, RespOkay, "GATE_CONTROL read");
    model_check_enables = 1'b1;
    drive_idle = '1;
    repeat (100) @(negedge clk_i);
    if (clk_en !== '1) fail("an enable dropped with gating off");
    model_check_enables = 1'b0;
    expect_write(24'h000018, 1, RespOkay, "GATE_CONTROL on");
    model_gate = 1'b1;
    repeat (3) @(negedge clk_i);
    if (clk_en !== '0) fail("idle units not gated with a limit of one");
    expect_read(24'h000014, 0, RespOkay, "CLOCK_ENABLE all gated");
    drive_idle = '0;
    set_idle_limit(32);
  endtask

  // Gate a unit, then access it and watch the wake-up come first
  task automatic test_gated_access();
    int window;
    int unit;
    int unsigned seen_before;
    logic [1:0] resp;
    $display("[%0d] accesses to gated units", cycle);
    set_idle_limit(4);
    for (int i = 0; i < 20; i++) begin
      window = $urandom_range(1, 10);
      unit   = window_unit(window);
      @(negedge clk_i);
      drive_idle = '1;
      repeat (8) @(negedge clk_i);
      if (clk_en[unit]) fail($sformatf("unit %0d still awake after idling", unit));
      seen_before = requests_seen[unit];
      expected_addr = {4'(window), 8'h01, 10'($urandom()), 2'b00};
      expected_write = 1'b1;
      expected_wdata = $urandom();
      axi_write(expected_addr, expected_wdata, resp);
      if (resp !== RespOkay) fail("write to a gated unit failed");
      if (requests_seen[unit] == seen_before) fail("gated unit never saw its request");
      if (!clk_en[unit] && idle_run[unit] < model_limit) fail("unit gated right after its access");
    end
    drive_idle = '0;
    set_idle_limit(32);
  endtask

  // Reads and writes both pending are served in turn
  task automatic test_fairness();
    int unsigned reads = 0;
    int unsigned writes = 0;
    string order = "";
    $display("[%0d] read and write fairness", cycle);
    // Both masters start again at once, so both kinds are always pending
    resp_ready_percent = 100;
    start_delay_max = 0;
    fork
      begin
        logic [1:0] resp;
        for (int i = 0; i < 16; i++) begin
          axi_write(24'h000010, 32 - i, resp);
          writes++;
          order = {order, "w"};
        end
      end
      begin
        logic [RegDataW-1:0] data;
        logic [1:0] resp;
        for (int i = 0; i < 16; i++) begin
          axi_read(24'h000000, data, resp);
          if (data !== 32'h5452_4d41) fail("ID read during fairness test");
          reads++;
          order = {order, "r"};
        end
      end
    join
    $display("[%0d] completion order %s", cycle, order);
    for (int i = 2; i < 24; i++) begin
      if (order[i] == order[i-1] && order[i] == order[i-2]) begin
        fail($sformatf("three %s in a row while both kinds were pending", string'(order[i])));
      end
    end
    resp_ready_percent = 60;
    start_delay_max = 3;
    expect_write(24'h000010, 32, RespOkay, "IDLE_LIMIT default");
  endtask

  // Reset while an access waits for a slow unit
  task automatic test_reset_mid_access();
    logic [1:0] resp;
    $display("[%0d] reset in mid-access", cycle);
    for (int i = 0; i < 6; i++) begin
      set_idle_limit(5);
      expect_write(24'h000018, 0, RespOkay, "GATE_CONTROL before reset");
      unit_err[UNIT_HOST_PORT] = '{
          valid: 1'b1,
          unit: UNIT_HOST_PORT,
          code: ST_FETCH,
          info: 32'h1
      };
      @(negedge clk_i);
      unit_err = '0;
      max_latency = 60;
      expected_addr = {4'(4 + i % 6), 8'h02, 12'h040};
      expected_write = i[0];
      expected_wdata = $urandom();
      fork
        begin
          logic [RegDataW-1:0] data;
          if (expected_write) axi_write(expected_addr, expected_wdata, resp);
          else axi_read(expected_addr, data, resp);
        end
        begin
          repeat (2 + $urandom_range(12)) @(negedge clk_i);
        end
      join_any
      disable fork;
      apply_reset(1 + $urandom_range(3));
      max_latency = 12;
      // The first access starts in the first cycle out of reset
      araddr = 24'h000000;
      arvalid = 1'b1;
      do @(posedge clk_i); while (!arready);
      @(negedge clk_i);
      arvalid = 1'b0;
      rready  = 1'b1;
      do @(posedge clk_i); while (!rvalid);
      if (rdata !== 32'h5452_4d41 || rresp !== RespOkay) fail("first read after reset");
      @(negedge clk_i);
      rready = 1'b0;
      if (clk_en !== '1) fail("enables not high after reset");
      check_reset_values();
      // A write in the first cycle out of reset, address and data together
      apply_reset(2);
      expected_addr = {4'd2, 20'h00100};
      expected_write = 1'b1;
      expected_wdata = 32'hcafe_0000 + i;
      awaddr = expected_addr;
      awvalid = 1'b1;
      wdata = expected_wdata;
      wstrb = 4'hf;
      wvalid = 1'b1;
      bready = 1'b1;
      fork
        begin
          do @(posedge clk_i); while (!awready);
          @(negedge clk_i);
          awvalid = 1'b0;
        end
        begin
          do @(posedge clk_i); while (!wready);
          @(negedge clk_i);
          wvalid = 1'b0;
        end
      join
      do @(posedge clk_i); while (!bvalid);
      if (bresp !== RespOkay) fail("first write after reset");
      @(negedge clk_i);
      bready = 1'b0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("testname=%s", test_name)) begin
      test_name = "trm_ctrl";
    end
    node_id = 16'($urandom());
    drive_idle = '0;
    drive_wake = '0;
    unit_wake = '0;
    unit_err = '0;
    idle_axi();
    model_limit = DefaultIdleCycles;
    model_gate  = 1'b1;
    apply_reset(4);
    $display("[%0d] %s: node %04h, %0d units", cycle, test_name, node_id, Units);

    test_global_registers();
    test_errors();
    test_unit_windows(150);
    test_idle_timing();
    test_gated_access();
    test_fairness();
    test_unit_windows(100);
    test_reset_mid_access();
    test_unit_windows(50);

    for (int unit = 0; unit < Units; unit++) begin
      $display("unit %0d answered %0d requests", unit, requests_seen[unit]);
      if (unit != int'(UNIT_INITIATOR) && requests_seen[unit] == 0) begin
        fail($sformatf("unit %0d was never addressed", unit));
      end
    end
    if (requests_seen[UNIT_INITIATOR] != 0) fail("a request reached the initiator");
    $display("[%0d] %0d AXI4-Lite accesses", cycle, accesses);
    if (errors == 0) begin
      $display("PASS %s", test_name);
    end
    $finish;
  end

endmodule
