// Memory-region table and its register window

`include "trm_assert.svh"

module trm_target_frontend_table
  import trm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic        [RegionW-1:0] lookup_index_i,
    input  logic                      lookup_i,
    output logic                      lookup_allowed_o,
    output trm_region_t               region_o,

    input  logic         reg_req_valid_i,
    output logic         reg_req_ready_o,
    // Registers are written as whole words, so the strobes are not used
    // verilator lint_off UNUSEDSIGNAL
    input  trm_reg_req_t reg_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic         reg_rsp_valid_o,
    output trm_reg_rsp_t reg_rsp_o,

    output logic busy_o
);

  localparam int unsigned CheckW = 20;
  localparam int unsigned RightsW = $bits(trm_rights_t);
  localparam int unsigned WordW = 32;
  localparam int unsigned EntryLsb = $clog2(RegionStride);
  localparam int unsigned WaitW = 3;

  // Lookups go first, but a register access waits at most this many cycles
  localparam logic [WaitW-1:0] WaitLimit = WaitW'(4);

  typedef enum logic [2:0] {
    FIELD_CHECK,
    FIELD_RIGHTS,
    FIELD_BASE_LO,
    FIELD_BASE_HI,
    FIELD_LENGTH_LO,
    FIELD_LENGTH_HI
  } field_e;

  localparam int unsigned NumFields = 6;

  logic pending_q;
  logic write_q;
  field_e field_q;
  logic [RegionW-1:0] entry_q;
  logic [RegDataW-1:0] wdata_q;
  logic [WaitW-1:0] wait_q;
  logic reading_q;
  logic rsp_valid_q;
  trm_reg_rsp_t rsp_q;

  logic accept, mapped, forced, access;
  field_e req_field;
  logic [RegionW-1:0] req_entry;
  logic [NumFields-1:0] select;
  logic [NumFields-1:0] field_hit;
  logic [CheckW-1:0] check_rdata;
  logic [RightsW-1:0] rights_rdata;
  logic [WordW-1:0] base_lo_rdata, base_hi_rdata, length_lo_rdata, length_hi_rdata;
  logic [RegDataW-1:0] field_rdata;

  // Decode the offset within the window
  always_comb begin
    logic [UnitRegAddrW-EntryLsb-1:0] entry;
    entry = reg_req_i.addr[UnitRegAddrW-1:EntryLsb];
    req_entry = RegionW'(entry);
    req_field = FIELD_CHECK;
    mapped = (reg_req_i.window == WIN_REGION) && (32'(entry) < NumRegions);
    unique case (reg_req_i.addr[EntryLsb-1:0])
      MrRegCheck: req_field = FIELD_CHECK;
      MrRegRights: req_field = FIELD_RIGHTS;
      MrRegBaseLo: req_field = FIELD_BASE_LO;
      MrRegBaseHi: req_field = FIELD_BASE_HI;
      MrRegLengthLo: req_field = FIELD_LENGTH_LO;
      MrRegLengthHi: req_field = FIELD_LENGTH_HI;
      default: mapped = 1'b0;
    endcase
  end

  // Take one register request at a time
  assign reg_req_ready_o = !pending_q && !reading_q && !rsp_valid_q;
  assign accept = reg_req_valid_i && reg_req_ready_o;

  // Give the RAMs to a register access that has waited long enough
  assign forced = pending_q && (wait_q == WaitLimit);
  assign lookup_allowed_o = !forced;
  assign access = pending_q && !lookup_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      reading_q <= 1'b0;
      rsp_valid_q <= 1'b0;
      wait_q <= '0;
    end else begin
      reading_q   <= access && !write_q;
      rsp_valid_q <= (accept && !mapped) || (access && write_q) || reading_q;
      if (accept && mapped) begin
        pending_q <= 1'b1;
        wait_q <= '0;
      end else if (access) begin
        pending_q <= 1'b0;
      end else if (pending_q && !forced) begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      write_q <= reg_req_i.write;
      field_q <= req_field;
      entry_q <= req_entry;
      wdata_q <= reg_req_i.wdata;
    end
  end

  // Select one RAM for a register access and all of them for a lookup
  always_comb begin
    for (int unsigned field = 0; field < NumFields; field++) begin
      field_hit[field] = (field_q == field_e'(field));
      select[field] = lookup_i || (access && field_hit[field]);
    end
  end

  trm_ram_1p #(
      .Width(CheckW),
      .Depth(NumRegions)
  ) u_check_ram (
      .clk_i  (clk_i),
      .cs_i   (select[FIELD_CHECK]),
      .we_i   (!lookup_i && write_q),
      .addr_i (lookup_i ? lookup_index_i : entry_q),
      .wdata_i(wdata_q[CheckW-1:0]),
      .rdata_o(check_rdata)
  );

  trm_ram_1p #(
      .Width(RightsW),
      .Depth(NumRegions)
  ) u_rights_ram (
      .clk_i  (clk_i),
      .cs_i   (select[FIELD_RIGHTS]),
      .we_i   (!lookup_i && write_q),
      .addr_i (lookup_i ? lookup_index_i : entry_q),
      .wdata_i(wdata_q[RightsW-1:0]),
      .rdata_o(rights_rdata)
  );

  trm_ram_1p #(
      .Width(WordW),
      .Depth(NumRegions)
  ) u_base_lo_ram (
      .clk_i  (clk_i),
      .cs_i   (select[FIELD_BASE_LO]),
      .we_i   (!lookup_i && write_q),
      .addr_i (lookup_i ? lookup_index_i : entry_q),
      .wdata_i(wdata_q),
      .rdata_o(base_lo_rdata)
  );

  trm_ram_1p #(
      .Width(WordW),
      .Depth(NumRegions)
  ) u_base_hi_ram (
      .clk_i  (clk_i),
      .cs_i   (select[FIELD_BASE_HI]),
      .we_i   (!lookup_i && write_q),
      .addr_i (lookup_i ? lookup_index_i : entry_q),
      .wdata_i(wdata_q),
      .rdata_o(base_hi_rdata)
  );

  trm_ram_1p #(
      .Width(WordW),
      .Depth(NumRegions)
  ) u_length_lo_ram (
      .clk_i  (clk_i),
      .cs_i   (select[FIELD_LENGTH_LO]),
      .we_i   (!lookup_i && write_q),
      .addr_i (lookup_i ? lookup_index_i : entry_q),
      .wdata_i(wdata_q),
      .rdata_o(length_lo_rdata)
  );

  trm_ram_1p #(
      .Width(WordW),
      .Depth(NumRegions)
  ) u_length_hi_ram (
      .clk_i  (clk_i),
      .cs_i   (select[FIELD_LENGTH_HI]),
      .we_i   (!lookup_i && write_q),
      .addr_i (lookup_i ? lookup_index_i : entry_q),
      .wdata_i(wdata_q),
      .rdata_o(length_hi_rdata)
  );

  assign region_o.rights = trm_rights_t'(rights_rdata);
  assign region_o.check  = check_rdata;
  assign region_o.base   = {base_hi_rdata, base_lo_rdata};
  assign region_o.length = {length_hi_rdata, length_lo_rdata};

  // Answer a read from the RAM that was read
  always_comb begin
    unique case (field_q)
      FIELD_CHECK: field_rdata = RegDataW'(check_rdata);
      FIELD_RIGHTS: field_rdata = RegDataW'(rights_rdata);
      FIELD_BASE_LO: field_rdata = base_lo_rdata;
      FIELD_BASE_HI: field_rdata = base_hi_rdata;
      FIELD_LENGTH_LO: field_rdata = length_lo_rdata;
      default: field_rdata = length_hi_rdata;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (accept && !mapped) begin
      rsp_q.rdata <= '0;
      rsp_q.error <= 1'b1;
    end else if (access && write_q) begin
      rsp_q.rdata <= '0;
      rsp_q.error <= 1'b0;
    end else if (reading_q) begin
      rsp_q.rdata <= field_rdata;
      rsp_q.error <= 1'b0;
    end
  end

  assign reg_rsp_valid_o = rsp_valid_q;
  assign reg_rsp_o = rsp_q;
  assign busy_o = pending_q || reading_q || rsp_valid_q;

  // Checks
  `TRM_ASSERT(LookupNotWhenForced_A, lookup_i |-> lookup_allowed_o)
  `TRM_ASSERT(WaitBounded_A, pending_q |-> (wait_q <= WaitLimit))
  `TRM_ASSERT(OneRequestAtATime_A, accept |-> (!pending_q && !reading_q && !rsp_valid_q))
  `TRM_ASSERT(ForcedAccessGoes_A, forced |-> access)
  `TRM_ASSERT_KNOWN(RegValidKnown_A, reg_req_valid_i)
  `TRM_ASSERT_KNOWN(LookupKnown_A, lookup_i)

endmodule
