// Atomic unit registers and interlock ports testbench

module tb_trm_atomic;

  import trm_pkg::*;

  localparam int unsigned WatchdogCycles = 200;
  localparam int unsigned NumLocks = 300;
  localparam int unsigned BlockLsb = $clog2(MaxBurstBytes);

  logic                        clk_i;
  logic                        rst_ni;
  logic                        clk_en_i;
  logic                        idle_o;
  trm_err_t                    err_o;
  logic                        reg_req_valid_i;
  logic                        reg_req_ready_o;
  trm_reg_req_t                reg_req_i;
  logic                        reg_rsp_valid_o;
  trm_reg_rsp_t                reg_rsp_o;
  logic                        areq_valid_i;
  logic                        areq_ready_o;
  trm_areq_t                   areq_i;
  logic                        arsp_valid_o;
  logic                        arsp_ready_i;
  trm_arsp_t                   arsp_o;
  logic                        fill_req_valid_o;
  logic                        fill_req_ready_i;
  trm_rd_req_t                 fill_req_o;
  logic                        fill_data_valid_i;
  logic                        fill_data_ready_o;
  trm_rd_data_t                fill_data_i;
  logic                        wt_req_valid_o;
  logic                        wt_req_ready_i;
  trm_wr_req_t                 wt_req_o;
  logic                        wt_data_valid_o;
  logic                        wt_data_ready_i;
  trm_wr_data_t                wt_data_o;
  logic                        wt_rsp_valid_i;
  logic                        wt_rsp_ready_o;
  trm_wr_rsp_t                 wt_rsp_i;
  logic                        tm_lock_req_valid_i;
  logic                        tm_lock_req_ready_o;
  trm_lock_req_t               tm_lock_req_i;
  logic                        tm_lock_gnt_valid_o;
  logic                        tm_lock_gnt_ready_i;
  logic          [LockIdW-1:0] tm_lock_gnt_id_o;
  logic                        tm_lock_rel_valid_i;
  logic                        tm_lock_rel_ready_o;
  logic          [LockIdW-1:0] tm_lock_rel_id_i;
  logic                        trk_lock_req_valid_i;
  logic                        trk_lock_req_ready_o;
  trm_lock_req_t               trk_lock_req_i;
  logic                        trk_lock_gnt_valid_o;
  logic                        trk_lock_gnt_ready_i;
  logic          [LockIdW-1:0] trk_lock_gnt_id_o;
  logic                        trk_lock_rel_valid_i;
  logic                        trk_lock_rel_ready_o;
  logic          [LockIdW-1:0] trk_lock_rel_id_i;

  trm_atomic u_dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .clk_en_i            (clk_en_i),
      .idle_o              (idle_o),
      .err_o               (err_o),
      .reg_req_valid_i     (reg_req_valid_i),
      .reg_req_ready_o     (reg_req_ready_o),
      .reg_req_i           (reg_req_i),
      .reg_rsp_valid_o     (reg_rsp_valid_o),
      .reg_rsp_o           (reg_rsp_o),
      .areq_valid_i        (areq_valid_i),
      .areq_ready_o        (areq_ready_o),
      .areq_i              (areq_i),
      .arsp_valid_o        (arsp_valid_o),
      .arsp_ready_i        (arsp_ready_i),
      .arsp_o              (arsp_o),
      .fill_req_valid_o    (fill_req_valid_o),
      .fill_req_ready_i    (fill_req_ready_i),
      .fill_req_o          (fill_req_o),
      .fill_data_valid_i   (fill_data_valid_i),
      .fill_data_ready_o   (fill_data_ready_o),
      .fill_data_i         (fill_data_i),
      .wt_req_valid_o      (wt_req_valid_o),
      .wt_req_ready_i      (wt_req_ready_i),
      .wt_req_o            (wt_req_o),
      .wt_data_valid_o     (wt_data_valid_o),
      .wt_data_ready_i     (wt_data_ready_i),
      .wt_data_o           (wt_data_o),
      .wt_rsp_valid_i      (wt_rsp_valid_i),
      .wt_rsp_ready_o      (wt_rsp_ready_o),
      .wt_rsp_i            (wt_rsp_i),
      .tm_lock_req_valid_i (tm_lock_req_valid_i),
      .tm_lock_req_ready_o (tm_lock_req_ready_o),
      .tm_lock_req_i       (tm_lock_req_i),
      .tm_lock_gnt_valid_o (tm_lock_gnt_valid_o),
      .tm_lock_gnt_ready_i (tm_lock_gnt_ready_i),
      .tm_lock_gnt_id_o    (tm_lock_gnt_id_o),
      .tm_lock_rel_valid_i (tm_lock_rel_valid_i),
      .tm_lock_rel_ready_o (tm_lock_rel_ready_o),
      .tm_lock_rel_id_i    (tm_lock_rel_id_i),
      .trk_lock_req_valid_i(trk_lock_req_valid_i),
      .trk_lock_req_ready_o(trk_lock_req_ready_o),
      .trk_lock_req_i      (trk_lock_req_i),
      .trk_lock_gnt_valid_o(trk_lock_gnt_valid_o),
      .trk_lock_gnt_ready_i(trk_lock_gnt_ready_i),
      .trk_lock_gnt_id_o   (trk_lock_gnt_id_o),
      .trk_lock_rel_valid_i(trk_lock_rel_valid_i),
      .trk_lock_rel_ready_o(trk_lock_rel_ready_o),
      .trk_lock_rel_id_i   (trk_lock_rel_id_i)
  );

  string name;
  int unsigned errors;
  longint cycle;
  int unsigned reg_responses;
  int unsigned tm_granted;
  int unsigned trk_granted;
  bit tm_req_fired;
  bit tm_rel_fired;
  bit trk_req_fired;
  bit trk_rel_fired;
  logic [LockIdW-1:0] tm_held[$];
  logic [LockIdW-1:0] trk_held[$];

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  task automatic report_error(string message);
    errors++;
    $display("ERROR %s at cycle %0d: %s", name, cycle, message);
  endtask

  always @(posedge clk_i) begin
    cycle++;
    if (!rst_ni && (reg_req_ready_o || reg_rsp_valid_o || tm_lock_req_ready_o
                    || tm_lock_gnt_valid_o || tm_lock_rel_ready_o || trk_lock_req_ready_o
                    || trk_lock_gnt_valid_o || trk_lock_rel_ready_o)) begin
      report_error("valid or ready high in reset");
    end
    if (rst_ni) begin
      if (reg_rsp_valid_o) reg_responses++;
      tm_req_fired  = tm_lock_req_valid_i && tm_lock_req_ready_o;
      tm_rel_fired  = tm_lock_rel_valid_i && tm_lock_rel_ready_o;
      trk_req_fired = trk_lock_req_valid_i && trk_lock_req_ready_o;
      trk_rel_fired = trk_lock_rel_valid_i && trk_lock_rel_ready_o;
      if (tm_lock_gnt_valid_o && tm_lock_gnt_ready_i) begin
        tm_held.push_back(tm_lock_gnt_id_o);
        tm_granted++;
      end
      if (trk_lock_gnt_valid_o && trk_lock_gnt_ready_i) begin
        trk_held.push_back(trk_lock_gnt_id_o);
        trk_granted++;
      end
      if (err_o.valid) report_error("error reported without an atomic");
    end
  end

  // Present a register request in the current cycle
  task automatic start_access(input bit write, input logic [UnitRegAddrW-1:0] addr,
                              input logic [RegDataW-1:0] wdata);
    reg_req_i = '{write: write, window: WIN_ATOMIC, addr: addr, wdata: wdata, wstrb: 4'hf};
    reg_req_valid_i = 1'b1;
  endtask

  // Make one register access and return its response
  task automatic access (input bit write, input logic [UnitRegAddrW-1:0] addr,
                         input logic [RegDataW-1:0] wdata, output trm_reg_rsp_t rsp);
    @(negedge clk_i);
    start_access(write, addr, wdata);
    finish_access(addr, rsp);
  endtask

  // Wait for the request to be taken and for its one response
  task automatic finish_access(input logic [UnitRegAddrW-1:0] addr, output trm_reg_rsp_t rsp);
    int unsigned waited;
    waited = 0;
    do begin
      @(posedge clk_i);
      waited++;
    end while (!reg_req_ready_o && waited < WatchdogCycles);
    @(negedge clk_i);
    reg_req_valid_i = 1'b0;
    waited = 0;
    do begin
      @(posedge clk_i);
      waited++;
    end while (!reg_rsp_valid_o && waited < WatchdogCycles);
    if (!reg_rsp_valid_o) begin
      $fatal(1, "FAIL %s no register response at %h", name, addr);
    end
    rsp = reg_rsp_o;
    @(posedge clk_i);
    if (reg_rsp_valid_o) report_error("second register response");
  endtask

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  initial begin
    trm_reg_rsp_t rsp;
    int unsigned  polls;
    if (!$value$plusargs("testname=%s", name)) begin
      name = "trm_atomic";
    end
    errors = 0;
    cycle = 0;
    reg_responses = 0;
    tm_granted = 0;
    trk_granted = 0;
    clk_en_i = 1'b1;
    rst_ni = 1'b0;
    reg_req_valid_i = 1'b0;
    reg_req_i = '0;
    areq_valid_i = 1'b0;
    areq_i = '0;
    arsp_ready_i = 1'b1;
    fill_req_ready_i = 1'b1;
    fill_data_valid_i = 1'b0;
    fill_data_i = '0;
    wt_req_ready_i = 1'b1;
    wt_data_ready_i = 1'b1;
    wt_rsp_valid_i = 1'b0;
    wt_rsp_i = '0;
    tm_lock_req_valid_i = 1'b0;
    tm_lock_req_i = '0;
    tm_lock_gnt_ready_i = 1'b0;
    tm_lock_rel_valid_i = 1'b0;
    tm_lock_rel_id_i = '0;
    trk_lock_req_valid_i = 1'b0;
    trk_lock_req_i = '0;
    trk_lock_gnt_ready_i = 1'b0;
    trk_lock_rel_valid_i = 1'b0;
    trk_lock_rel_id_i = '0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;

    // Registers of an empty cache, the first read offered in the first cycle after reset
    $display("%s: registers", name);
    start_access(1'b0, AtoRegStatus, '0);
    finish_access(AtoRegStatus, rsp);
    if (rsp.error || rsp.rdata != '0) report_error($sformatf("STATUS read %p", rsp));
    access (1'b0, AtoRegInvalidate, '0, rsp);
    if (rsp.error || rsp.rdata != '0) report_error($sformatf("INVALIDATE read %p", rsp));
    access (1'b1, AtoRegInvalidate, 32'h1, rsp);
    if (rsp.error) report_error("INVALIDATE write failed");
    polls = 0;
    do begin
      access (1'b0, AtoRegInvalidate, '0, rsp);
      polls++;
    end while (rsp.rdata[0] && polls < 20);
    if (rsp.rdata[0]) report_error("invalidation never ends");
    access (1'b0, 20'h00008, '0, rsp);
    if (!rsp.error || rsp.rdata != '0) report_error("unmapped read did not fail");
    access (1'b1, 20'h00100, 32'h1, rsp);
    if (!rsp.error) report_error("unmapped write did not fail");

    // Locks on both writers, released as they arrive
    $display("%s: %0d locks on each writer", name, NumLocks);
    fork
      begin : tm_side
        int unsigned sent;
        sent = 0;
        while (sent < NumLocks || tm_held.size() != 0 || tm_granted < NumLocks) begin
          @(negedge clk_i);
          tm_lock_gnt_ready_i = chance(70);
          if (tm_req_fired) begin
            sent++;
            tm_lock_req_valid_i = 1'b0;
          end
          if (!tm_lock_req_valid_i && sent < NumLocks && chance(60)) begin
            tm_lock_req_i.block = (AddrW - BlockLsb)'({$urandom(), $urandom()});
            tm_lock_req_valid_i = 1'b1;
          end
          if (tm_rel_fired) begin
            void'(tm_held.pop_front());
            tm_lock_rel_valid_i = 1'b0;
          end
          if (!tm_lock_rel_valid_i && tm_held.size() != 0 && chance(50)) begin
            tm_lock_rel_id_i = tm_held[0];
            tm_lock_rel_valid_i = 1'b1;
          end
          if (cycle > 40 * NumLocks) $fatal(1, "FAIL %s locks hung", name);
        end
        tm_lock_req_valid_i = 1'b0;
        tm_lock_rel_valid_i = 1'b0;
      end
      begin : trk_side
        int unsigned sent;
        sent = 0;
        while (sent < NumLocks || trk_held.size() != 0 || trk_granted < NumLocks) begin
          @(negedge clk_i);
          trk_lock_gnt_ready_i = chance(70);
          if (trk_req_fired) begin
            sent++;
            trk_lock_req_valid_i = 1'b0;
          end
          if (!trk_lock_req_valid_i && sent < NumLocks && chance(60)) begin
            trk_lock_req_i.block = (AddrW - BlockLsb)'({$urandom(), $urandom()});
            trk_lock_req_valid_i = 1'b1;
          end
          if (trk_rel_fired) begin
            void'(trk_held.pop_front());
            trk_lock_rel_valid_i = 1'b0;
          end
          if (!trk_lock_rel_valid_i && trk_held.size() != 0 && chance(50)) begin
            trk_lock_rel_id_i = trk_held[0];
            trk_lock_rel_valid_i = 1'b1;
          end
          if (cycle > 40 * NumLocks) $fatal(1, "FAIL %s locks hung", name);
        end
        trk_lock_req_valid_i = 1'b0;
        trk_lock_rel_valid_i = 1'b0;
      end
    join

    repeat (3) @(negedge clk_i);
    if (!idle_o) report_error("not idle after every lock is released");
    $display("%s: %0d and %0d locks granted, %0d register responses", name, tm_granted,
             trk_granted, reg_responses);
    if (errors == 0) begin
      $display("PASS %s", name);
    end else begin
      $display("FAIL %s %0d errors", name, errors);
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
