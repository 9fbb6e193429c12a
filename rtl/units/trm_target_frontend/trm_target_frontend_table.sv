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

  // Stored entry, without the valid bit, which is held in flops
  typedef struct packed {
    logic              atomic;
    logic              write;
    logic              read;
    logic [CheckW-1:0] check;
    logic [63:0]       base;
    logic [63:0]       length;
  } entry_t;

  localparam int unsigned EntryW = $bits(entry_t);

  logic pending_q;
  logic write_q;
  field_e field_q;
  logic [RegionW-1:0] entry_q;
  logic [RegDataW-1:0] wdata_q;
  logic [WaitW-1:0] wait_q;
  logic reading_q;
  logic merging_q;
  logic rsp_valid_q;
  trm_reg_rsp_t rsp_q;

  logic accept, mapped, forced, access;
  field_e req_field;
  logic [RegionW-1:0] req_entry;
  logic ram_select, ram_write;
  logic [RegionW-1:0] ram_addr;
  entry_t ram_rdata, merged;
  logic [NumRegions-1:0] valid_q;
  logic [RegionW-1:0] lookup_index_q;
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
  assign reg_req_ready_o = !pending_q && !reading_q && !merging_q && !rsp_valid_q;
  assign accept = reg_req_valid_i && reg_req_ready_o;

  // Give the RAM to a register access that has waited long enough. A write
  // reads its entry first and writes it back in the next cycle, which no
  // lookup may take, because the macro has no write mask.
  assign forced = pending_q && (wait_q == WaitLimit);
  assign lookup_allowed_o = !forced && !merging_q;
  assign access = pending_q && !lookup_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      reading_q <= 1'b0;
      merging_q <= 1'b0;
      rsp_valid_q <= 1'b0;
      wait_q <= '0;
    end else begin
      reading_q   <= access && !write_q;
      merging_q   <= access && write_q;
      rsp_valid_q <= (accept && !mapped) || merging_q || reading_q;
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

  // Merge the written field into the entry as it was read
  always_comb begin
    merged = ram_rdata;
    unique case (field_q)
      FIELD_CHECK: merged.check = wdata_q[CheckW-1:0];
      FIELD_RIGHTS: begin
        merged.atomic = wdata_q[2];
        merged.write  = wdata_q[1];
        merged.read   = wdata_q[0];
      end
      FIELD_BASE_LO: merged.base[31:0] = wdata_q;
      FIELD_BASE_HI: merged.base[63:32] = wdata_q;
      FIELD_LENGTH_LO: merged.length[31:0] = wdata_q;
      default: merged.length[63:32] = wdata_q;
    endcase
  end

  // Read on a lookup or a register access, write back a merged entry
  assign ram_select = lookup_i || access || merging_q;
  assign ram_write  = merging_q;
  assign ram_addr   = lookup_i ? lookup_index_i : entry_q;

  trm_ram_1p #(
      .Width(EntryW),
      .Depth(NumRegions)
  ) u_entries (
      .clk_i  (clk_i),
      .cs_i   (ram_select),
      .we_i   (ram_write),
      .addr_i (ram_addr),
      .wdata_i(merged),
      .rdata_o(ram_rdata)
  );

  // Keep the valid bits in flops, so that every entry is invalid after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (merging_q && (field_q == FIELD_RIGHTS)) begin
      valid_q[entry_q] <= wdata_q[3];
    end
  end

  // Read the valid bit beside the entry, a cycle after the lookup
  always_ff @(posedge clk_i) begin
    if (lookup_i) begin
      lookup_index_q <= lookup_index_i;
    end
  end

  assign region_o.rights.valid = valid_q[lookup_index_q];
  assign region_o.rights.atomic = ram_rdata.atomic;
  assign region_o.rights.write = ram_rdata.write;
  assign region_o.rights.read = ram_rdata.read;
  assign region_o.check = ram_rdata.check;
  assign region_o.base = ram_rdata.base;
  assign region_o.length = ram_rdata.length;

  // Answer a read from the entry that was read
  always_comb begin
    unique case (field_q)
      FIELD_CHECK: field_rdata = RegDataW'(ram_rdata.check);
      FIELD_RIGHTS:
      field_rdata = RegDataW'({
        valid_q[entry_q], ram_rdata.atomic, ram_rdata.write, ram_rdata.read
      });
      FIELD_BASE_LO: field_rdata = ram_rdata.base[31:0];
      FIELD_BASE_HI: field_rdata = ram_rdata.base[63:32];
      FIELD_LENGTH_LO: field_rdata = ram_rdata.length[31:0];
      default: field_rdata = ram_rdata.length[63:32];
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (accept && !mapped) begin
      rsp_q.rdata <= '0;
      rsp_q.error <= 1'b1;
    end else if (merging_q) begin
      rsp_q.rdata <= '0;
      rsp_q.error <= 1'b0;
    end else if (reading_q) begin
      rsp_q.rdata <= field_rdata;
      rsp_q.error <= 1'b0;
    end
  end

  assign reg_rsp_valid_o = rsp_valid_q;
  assign reg_rsp_o = rsp_q;
  assign busy_o = pending_q || reading_q || merging_q || rsp_valid_q;

  // Checks
  `TRM_ASSERT(LookupNotWhenForced_A, lookup_i |-> lookup_allowed_o)
  `TRM_ASSERT(NoLookupWhileMerging_A, merging_q |-> !lookup_i)
  `TRM_ASSERT(WaitBounded_A, pending_q |-> (wait_q <= WaitLimit))
  `TRM_ASSERT(OneRequestAtATime_A,
              accept |-> (!pending_q && !reading_q && !merging_q && !rsp_valid_q))
  `TRM_ASSERT(ForcedAccessGoes_A, forced |-> access)
  `TRM_ASSERT(OnePhaseAtATime_A, $onehot0({pending_q, reading_q, merging_q}))
  `TRM_ASSERT_KNOWN(RegValidKnown_A, reg_req_valid_i)
  `TRM_ASSERT_KNOWN(LookupKnown_A, lookup_i)

endmodule
