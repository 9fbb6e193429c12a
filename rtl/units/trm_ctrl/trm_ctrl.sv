// Control and power unit

`include "trm_assert.svh"

module trm_ctrl
  import trm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [NodeW-1:0] node_id_i,

    input  logic [RegAddrW-1:0] s_axil_awaddr_i,
    input  logic                s_axil_awvalid_i,
    output logic                s_axil_awready_o,
    input  logic [RegDataW-1:0] s_axil_wdata_i,
    input  logic [         3:0] s_axil_wstrb_i,
    input  logic                s_axil_wvalid_i,
    output logic                s_axil_wready_o,
    output logic [         1:0] s_axil_bresp_o,
    output logic                s_axil_bvalid_o,
    input  logic                s_axil_bready_i,
    input  logic [RegAddrW-1:0] s_axil_araddr_i,
    input  logic                s_axil_arvalid_i,
    output logic                s_axil_arready_o,
    output logic [RegDataW-1:0] s_axil_rdata_o,
    output logic [         1:0] s_axil_rresp_o,
    output logic                s_axil_rvalid_o,
    input  logic                s_axil_rready_i,

    output logic         [NumGatedUnits-1:0] reg_req_valid_o,
    input  logic         [NumGatedUnits-1:0] reg_req_ready_i,
    output trm_reg_req_t                     reg_req_o,
    input  logic         [NumGatedUnits-1:0] reg_rsp_valid_i,
    input  trm_reg_rsp_t [NumGatedUnits-1:0] reg_rsp_i,

    input  logic     [NumGatedUnits-1:0] unit_idle_i,
    input  logic     [NumGatedUnits-1:0] unit_wake_i,
    input  trm_err_t [NumGatedUnits-1:0] unit_err_i,
    output logic     [NumGatedUnits-1:0] clk_en_o
);

  localparam int unsigned UnitW = $clog2(NumGatedUnits);
  localparam int unsigned ErrCountW = 32;
  localparam int unsigned ErrBatchW = $clog2(NumGatedUnits + 1);
  localparam logic [IdleCountW-1:0] MinIdleLimit = IdleCountW'(1);
  localparam logic [IdleCountW-1:0] MaxIdleLimit = IdleCountW'(MaxIdleCycles);
  localparam logic [IdleCountW-1:0] ResetIdleLimit = IdleCountW'(DefaultIdleCycles);

  typedef enum logic [2:0] {
    CtrlIdle,
    CtrlReadAddr,
    CtrlWriteCollect,
    CtrlAccess,
    CtrlRequest,
    CtrlWaitResponse,
    CtrlRespond
  } ctrl_state_e;

  // Access sequencer
  ctrl_state_e state_q, state_d;
  logic prefer_read_q, prefer_read_d;
  logic aw_taken_q, aw_taken_d;
  logic w_taken_q, w_taken_d;
  trm_reg_req_t access_q;
  logic aw_load, w_load, ar_load;

  // Response
  logic [RegDataW-1:0] read_data_q, rsp_data_d;
  logic read_error_q, write_error_q, rsp_error_d;
  logic rsp_load;

  // Window decode
  logic access_local;
  logic access_unit_valid;
  trm_unit_e access_unit;
  logic [NumGatedUnits-1:0] access_select;
  logic request_taken;
  logic unit_rsp_valid;
  trm_reg_rsp_t unit_rsp;
  logic [NumGatedUnits-1:0] access_hold;

  // Global registers
  logic [IdleCountW-1:0] idle_limit_q;
  logic gate_enable_q;
  logic [RegDataW-1:0] local_rdata;
  logic local_error;
  logic local_write;
  logic err_clear;

  // Error capture
  logic err_captured_q;
  logic [UnitW-1:0] err_unit_q;
  trm_status_e err_code_q;
  logic [31:0] err_info_q;
  logic [ErrCountW-1:0] err_count_q;
  logic [ErrBatchW-1:0] err_batch_q, err_batch_d;
  logic [ErrCountW:0] err_count_sum;
  logic err_any;
  logic [UnitW-1:0] err_first_unit;
  trm_status_e err_first_code;
  logic [31:0] err_first_info;

  // Clock enables
  logic [NumGatedUnits-1:0] clk_en_q, clk_en_d;
  logic [IdleCountW-1:0] idle_count_q[NumGatedUnits];
  logic [IdleCountW-1:0] idle_count_d[NumGatedUnits];

  // ---------------------------------------------------------------------------
  // AXI4-Lite channels
  // ---------------------------------------------------------------------------

  // Readies come from the state alone, so one transaction is accepted at a time
  assign s_axil_arready_o = (state_q == CtrlReadAddr);
  assign s_axil_awready_o = (state_q == CtrlWriteCollect) && !aw_taken_q;
  assign s_axil_wready_o = (state_q == CtrlWriteCollect) && !w_taken_q;
  assign ar_load = s_axil_arready_o && s_axil_arvalid_i;
  assign aw_load = s_axil_awready_o && s_axil_awvalid_i;
  assign w_load = s_axil_wready_o && s_axil_wvalid_i;

  assign s_axil_bvalid_o = (state_q == CtrlRespond) && access_q.write;
  assign s_axil_rvalid_o = (state_q == CtrlRespond) && !access_q.write;
  assign s_axil_bresp_o = write_error_q ? AxiSlvErr : AxiOkay;
  assign s_axil_rresp_o = read_error_q ? AxiSlvErr : AxiOkay;
  assign s_axil_rdata_o = read_data_q;

  // Capture the access
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_q <= '0;
    end else begin
      if (ar_load) begin
        access_q.write  <= 1'b0;
        access_q.window <= trm_reg_window_e'(s_axil_araddr_i[RegAddrW-1:UnitRegAddrW]);
        access_q.addr   <= s_axil_araddr_i[UnitRegAddrW-1:0];
        access_q.wdata  <= '0;
        access_q.wstrb  <= '0;
      end
      if (aw_load) begin
        access_q.write  <= 1'b1;
        access_q.window <= trm_reg_window_e'(s_axil_awaddr_i[RegAddrW-1:UnitRegAddrW]);
        access_q.addr   <= s_axil_awaddr_i[UnitRegAddrW-1:0];
      end
      if (w_load) begin
        access_q.wdata <= s_axil_wdata_i;
        access_q.wstrb <= s_axil_wstrb_i;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window decode
  // ---------------------------------------------------------------------------

  always_comb begin
    access_local = 1'b0;
    access_unit_valid = 1'b1;
    access_unit = UNIT_FRONTEND;
    unique case (access_q.window)
      WIN_GLOBAL: begin
        access_local = 1'b1;
        access_unit_valid = 1'b0;
      end
      WIN_DOORBELL, WIN_QUEUE: access_unit = UNIT_FRONTEND;
      WIN_REGION: access_unit = UNIT_TARGET_FRONTEND;
      WIN_COUNTER: access_unit = UNIT_COUNTER;
      WIN_EVENT: access_unit = UNIT_EVENT;
      WIN_TRACKER: access_unit = UNIT_TRACKER;
      WIN_ATOMIC: access_unit = UNIT_ATOMIC;
      WIN_HOST: access_unit = UNIT_HOST_PORT;
      WIN_TARGET: access_unit = UNIT_TARGET_MEMORY;
      WIN_ORDERING: access_unit = UNIT_ORDERING;
      default: access_unit_valid = 1'b0;
    endcase
  end

  always_comb begin
    access_select = '0;
    for (int unit = 0; unit < NumGatedUnits; unit++) begin
      access_select[unit] = access_unit_valid && (access_unit == trm_unit_e'(unit));
    end
  end

  // Keep the addressed unit awake from decode to its response
  assign access_hold = (state_q == CtrlAccess || state_q == CtrlRequest ||
                        state_q == CtrlWaitResponse) ? access_select : '0;

  // Present the request once the enable is registered high
  assign reg_req_valid_o = (state_q == CtrlRequest) ? (access_select & clk_en_q) : '0;
  assign request_taken = |(reg_req_valid_o & reg_req_ready_i);

  // Select the response of the addressed unit
  always_comb begin
    unit_rsp_valid = 1'b0;
    unit_rsp = '0;
    for (int unit = 0; unit < NumGatedUnits; unit++) begin
      if (access_select[unit]) begin
        unit_rsp_valid = reg_rsp_valid_i[unit];
        unit_rsp = reg_rsp_i[unit];
      end
    end
  end

  assign reg_req_o = access_q;

  // ---------------------------------------------------------------------------
  // Global registers
  // ---------------------------------------------------------------------------

  always_comb begin
    local_rdata = '0;
    local_error = 1'b0;
    unique case (access_q.addr)
      RegId: local_rdata = IdValue;
      RegVersion: local_rdata = VersionValue;
      RegNodeId: local_rdata = RegDataW'(node_id_i);
      RegConfig: begin
        local_rdata[3:0]   = 4'(QueueW);
        local_rdata[7:4]   = 4'(TagW);
        local_rdata[11:8]  = 4'(EventQueueW);
        local_rdata[15:12] = 4'(CounterW);
        local_rdata[19:16] = 4'(RegionW);
      end
      RegIdleLimit: local_rdata = RegDataW'(idle_limit_q);
      RegClockEnable: local_rdata = RegDataW'(clk_en_q);
      RegGateControl: local_rdata = RegDataW'(gate_enable_q);
      RegUnitIdle: local_rdata = RegDataW'(unit_idle_i);
      RegErrStatus: begin
        local_rdata[0] = err_captured_q;
        local_rdata[8+:UnitW] = err_captured_q ? err_unit_q : '0;
        local_rdata[23:16] = err_captured_q ? err_code_q : ST_OK;
      end
      RegErrInfo: local_rdata = err_captured_q ? err_info_q : '0;
      RegErrCount: local_rdata = err_count_q;
      default: local_error = 1'b1;
    endcase
    if (access_q.write || local_error) begin
      local_rdata = '0;
    end
  end

  assign local_write = (state_q == CtrlAccess) && access_local && access_q.write && !local_error;
  assign err_clear   = local_write && (access_q.addr == RegErrStatus) && access_q.wdata[0];

  // Clamp the idle limit to 1..64
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_limit_q  <= ResetIdleLimit;
      gate_enable_q <= 1'b1;
    end else if (local_write) begin
      if (access_q.addr == RegIdleLimit) begin
        if (access_q.wdata == '0) begin
          idle_limit_q <= MinIdleLimit;
        end else if (access_q.wdata > RegDataW'(MaxIdleCycles)) begin
          idle_limit_q <= MaxIdleLimit;
        end else begin
          idle_limit_q <= access_q.wdata[IdleCountW-1:0];
        end
      end
      if (access_q.addr == RegGateControl) begin
        gate_enable_q <= access_q.wdata[0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Access sequencer
  // ---------------------------------------------------------------------------

  always_comb begin
    state_d = state_q;
    prefer_read_d = prefer_read_q;
    aw_taken_d = aw_taken_q;
    w_taken_d = w_taken_q;
    rsp_load = 1'b0;
    rsp_data_d = '0;
    rsp_error_d = 1'b0;

    unique case (state_q)
      CtrlIdle: begin
        aw_taken_d = 1'b0;
        w_taken_d  = 1'b0;
        if (s_axil_arvalid_i && (prefer_read_q || !(s_axil_awvalid_i || s_axil_wvalid_i))) begin
          state_d = CtrlReadAddr;
        end else if (s_axil_awvalid_i || s_axil_wvalid_i) begin
          state_d = CtrlWriteCollect;
        end
      end

      CtrlReadAddr: begin
        if (ar_load) begin
          state_d = CtrlAccess;
        end
      end

      CtrlWriteCollect: begin
        aw_taken_d = aw_taken_q || aw_load;
        w_taken_d  = w_taken_q || w_load;
        if (aw_taken_d && w_taken_d) begin
          state_d = CtrlAccess;
        end
      end

      CtrlAccess: begin
        if (access_unit_valid) begin
          state_d = CtrlRequest;
        end else begin
          rsp_load = 1'b1;
          rsp_data_d = local_rdata;
          rsp_error_d = !access_local || local_error;
          state_d = CtrlRespond;
        end
      end

      CtrlRequest: begin
        if (request_taken) begin
          if (unit_rsp_valid) begin
            rsp_load = 1'b1;
            rsp_data_d = unit_rsp.rdata;
            rsp_error_d = unit_rsp.error;
            state_d = CtrlRespond;
          end else begin
            state_d = CtrlWaitResponse;
          end
        end
      end

      CtrlWaitResponse: begin
        if (unit_rsp_valid) begin
          rsp_load = 1'b1;
          rsp_data_d = unit_rsp.rdata;
          rsp_error_d = unit_rsp.error;
          state_d = CtrlRespond;
        end
      end

      CtrlRespond: begin
        if ((s_axil_bvalid_o && s_axil_bready_i) || (s_axil_rvalid_o && s_axil_rready_i)) begin
          prefer_read_d = access_q.write;
          state_d = CtrlIdle;
        end
      end

      default: state_d = CtrlIdle;
    endcase

    // Return zero read data on an error
    if (rsp_error_d) begin
      rsp_data_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CtrlIdle;
      prefer_read_q <= 1'b0;
      aw_taken_q <= 1'b0;
      w_taken_q <= 1'b0;
      read_data_q <= '0;
      read_error_q <= 1'b0;
      write_error_q <= 1'b0;
    end else begin
      state_q <= state_d;
      prefer_read_q <= prefer_read_d;
      aw_taken_q <= aw_taken_d;
      w_taken_q <= w_taken_d;
      if (rsp_load && !access_q.write) begin
        read_data_q  <= rsp_data_d;
        read_error_q <= rsp_error_d;
      end
      if (rsp_load && access_q.write) begin
        write_error_q <= rsp_error_d;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Error capture
  // ---------------------------------------------------------------------------

  // Take the lowest unit number when several report in one cycle
  always_comb begin
    err_any = 1'b0;
    err_first_code = ST_OK;
    err_first_info = '0;
    err_first_unit = '0;
    err_batch_d = '0;
    for (int unit = NumGatedUnits - 1; unit >= 0; unit--) begin
      if (unit_err_i[unit].valid) begin
        err_any = 1'b1;
        err_first_code = unit_err_i[unit].code;
        err_first_info = unit_err_i[unit].info;
        err_first_unit = UnitW'(unit);
        err_batch_d = err_batch_d + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_captured_q <= 1'b0;
      err_unit_q <= '0;
      err_code_q <= ST_OK;
      err_info_q <= '0;
    end else if (err_any && (!err_captured_q || err_clear)) begin
      err_captured_q <= 1'b1;
      err_unit_q <= err_first_unit;
      err_code_q <= err_first_code;
      err_info_q <= err_first_info;
    end else if (err_clear) begin
      err_captured_q <= 1'b0;
    end
  end

  // Count one cycle later, saturating
  assign err_count_sum = {1'b0, err_count_q} + (ErrCountW + 1)'(err_batch_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_batch_q <= '0;
      err_count_q <= '0;
    end else begin
      err_batch_q <= err_batch_d;
      if (err_batch_q != '0) begin
        err_count_q <= err_count_sum[ErrCountW] ? '1 : err_count_sum[ErrCountW-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Idle detection and clock enables
  // ---------------------------------------------------------------------------

  // A busy unit, a wake-up or a register access raises the enable. An idle
  // unit drops it after exactly idle_limit_q consecutive idle cycles.
  always_comb begin
    for (int unit = 0; unit < NumGatedUnits; unit++) begin
      clk_en_d[unit] = clk_en_q[unit];
      idle_count_d[unit] = idle_count_q[unit];
      if (!gate_enable_q || unit_wake_i[unit] || access_hold[unit] || !unit_idle_i[unit]) begin
        clk_en_d[unit] = 1'b1;
        idle_count_d[unit] = '0;
      end else if (clk_en_q[unit]) begin
        if (idle_count_q[unit] + 1'b1 >= idle_limit_q) begin
          clk_en_d[unit] = 1'b0;
          idle_count_d[unit] = '0;
        end else begin
          idle_count_d[unit] = idle_count_q[unit] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clk_en_q <= '1;
      for (int unit = 0; unit < NumGatedUnits; unit++) begin
        idle_count_q[unit] <= '0;
      end
    end else begin
      clk_en_q <= clk_en_d;
      for (int unit = 0; unit < NumGatedUnits; unit++) begin
        idle_count_q[unit] <= idle_count_d[unit];
      end
    end
  end

  assign clk_en_o = clk_en_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // AXI4-Lite master holds its valids
  `TRM_ASSUME(AwHeld_M, s_axil_awvalid_i && !s_axil_awready_o |=> s_axil_awvalid_i && $stable
                        (s_axil_awaddr_i))
  `TRM_ASSUME(WHeld_M, s_axil_wvalid_i && !s_axil_wready_o |=> s_axil_wvalid_i && $stable
                       (s_axil_wdata_i))
  `TRM_ASSUME(ArHeld_M, s_axil_arvalid_i && !s_axil_arready_o |=> s_axil_arvalid_i && $stable
                        (s_axil_araddr_i))

  // Responses are held until taken
  `TRM_ASSERT_STABLE_VALID(BHeld_A, s_axil_bvalid_o, s_axil_bready_i, s_axil_bresp_o)
  `TRM_ASSERT_STABLE_VALID(RHeld_A, s_axil_rvalid_o, s_axil_rready_i, {s_axil_rresp_o,
                                                                       s_axil_rdata_o})

  // Responses keep their payload between beats
  `TRM_ASSERT(BIdleHeld_A, !s_axil_bvalid_o |-> $stable(s_axil_bresp_o))
  `TRM_ASSERT(RIdleRespHeld_A, !s_axil_rvalid_o |-> $stable(s_axil_rresp_o))
  `TRM_ASSERT(RIdleDataHeld_A, !s_axil_rvalid_o |-> $stable(s_axil_rdata_o))

  // One transaction at a time
  `TRM_ASSERT(OneChannel_A, !(s_axil_arready_o && (s_axil_awready_o || s_axil_wready_o)))
  `TRM_ASSERT(OneResponse_A, !(s_axil_bvalid_o && s_axil_rvalid_o))

  // Register bus requests go to one awake unit and are held until taken
  `TRM_ASSERT(RequestOneHot_A, $onehot0(reg_req_valid_o))
  `TRM_ASSERT(RequestAwake_A, (reg_req_valid_o & ~clk_en_q) == '0)
  `TRM_ASSERT(RequestHeld_A, |(reg_req_valid_o & ~reg_req_ready_i) |=> (reg_req_valid_o == $past
                             (reg_req_valid_o)) && $stable(reg_req_o))
  `TRM_ASSERT(ResponseExpected_A, (reg_rsp_valid_i & ~access_hold) == '0)

  // Enables fall only on idle units
  for (genvar unit = 0; unit < NumGatedUnits; unit++) begin : g_check
    `TRM_ASSERT(FallOnlyWhenIdle_A, $fell(clk_en_q[unit]) |-> $past(unit_idle_i[unit]))
    `TRM_ASSERT(WakeRaises_A, $past(unit_wake_i[unit]) |-> clk_en_q[unit])
  end

  `TRM_ASSERT(IdleLimitInRange_A, idle_limit_q >= MinIdleLimit && idle_limit_q <= MaxIdleLimit)
  `TRM_ASSERT_KNOWN(StateKnown_A, state_q)
  `TRM_ASSERT_KNOWN(ClockEnableKnown_A, clk_en_q)

endmodule
