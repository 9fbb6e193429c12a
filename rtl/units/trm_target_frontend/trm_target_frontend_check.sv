// Region check pipeline

`include "trm_assert.svh"

module trm_target_frontend_check
  import trm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                     start_i,
    // The check needs only some of the header fields
    // verilator lint_off UNUSEDSIGNAL
    input trm_pkt_hdr_t             hdr_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic         [AddrW-1:0] signal_addr_i,
    input logic                     has_payload_i,

    input trm_region_t region_i,

    output logic               result_valid_o,
    output trm_status_e        status_o,
    output logic               has_payload_o,
    output logic               forward_o,
    output logic        [31:0] err_info_o,

    output logic busy_o
);

  localparam int unsigned EndW = AddrW + 1;
  localparam int unsigned DiffW = AddrW + 2;
  localparam logic [EndW-1:0] SignalBytes = EndW'(8);

  typedef enum logic [1:0] {
    NEED_READ,
    NEED_WRITE,
    NEED_ATOMIC,
    NEED_NONE
  } need_e;

  // stage 1: header, while the table is read
  logic lookup_valid_q;
  need_e lookup_need_q;
  logic lookup_put_q;
  logic lookup_signal_q;
  logic lookup_index_ok_q;
  logic [19:0] lookup_check_q;
  logic [AddrW-1:0] lookup_addr_q;
  logic [15:0] lookup_length_q;
  logic [AddrW-1:0] lookup_signal_addr_q;
  logic lookup_payload_q;
  logic [31:0] lookup_info_q;

  // stage 2: table entry and request ends
  logic entry_valid_q;
  need_e entry_need_q;
  logic entry_put_q;
  logic entry_signal_q;
  logic entry_index_ok_q;
  logic [19:0] entry_key_check_q;
  trm_region_t entry_region_q;
  logic [AddrW-1:0] entry_addr_q;
  logic [EndW-1:0] entry_end_q;
  logic [AddrW-1:0] entry_signal_addr_q;
  logic [EndW-1:0] entry_signal_end_q;
  logic entry_payload_q;
  logic [31:0] entry_info_q;

  // stage 3: outcome of each check
  logic verdict_valid_q;
  logic key_ok_q;
  logic bounds_ok_q;
  logic rights_ok_q;
  logic verdict_put_q;
  logic verdict_payload_q;
  logic [31:0] verdict_info_q;

  need_e need;
  logic [DiffW-1:0] room_after_end, room_after_signal;
  logic start_in_region, signal_in_region, end_in_region, signal_end_in_region;
  logic key_ok, bounds_ok, rights_ok;

  // Find the right that the request needs
  always_comb begin
    unique case (hdr_i.pkt_type)
      PKT_PUT: need = NEED_WRITE;
      PKT_GET: need = NEED_READ;
      PKT_ATOMIC: need = NEED_ATOMIC;
      default: need = NEED_NONE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q  <= 1'b0;
      entry_valid_q   <= 1'b0;
      verdict_valid_q <= 1'b0;
    end else begin
      lookup_valid_q  <= start_i;
      entry_valid_q   <= lookup_valid_q;
      verdict_valid_q <= entry_valid_q;
    end
  end

  // Hold the header fields while the table is read
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      lookup_need_q <= need;
      lookup_put_q <= (hdr_i.pkt_type == PKT_PUT);
      lookup_signal_q <= (hdr_i.pkt_type == PKT_PUT) && hdr_i.flags.signal;
      lookup_index_ok_q <= (32'(hdr_i.rkey.index) < NumRegions);
      lookup_check_q <= hdr_i.rkey.check;
      lookup_addr_q <= hdr_i.remote_addr;
      lookup_length_q <= hdr_i.length;
      lookup_signal_addr_q <= signal_addr_i;
      lookup_payload_q <= has_payload_i;
      lookup_info_q <= {hdr_i.src_node, 16'(hdr_i.rkey.index)};
    end
  end

  // Register the entry and add up the request ends
  always_ff @(posedge clk_i) begin
    if (lookup_valid_q) begin
      entry_need_q <= lookup_need_q;
      entry_put_q <= lookup_put_q;
      entry_signal_q <= lookup_signal_q;
      entry_index_ok_q <= lookup_index_ok_q;
      entry_key_check_q <= lookup_check_q;
      entry_region_q <= region_i;
      entry_addr_q <= lookup_addr_q;
      entry_end_q <= EndW'(lookup_addr_q) + EndW'(lookup_length_q);
      entry_signal_addr_q <= lookup_signal_addr_q;
      entry_signal_end_q <= EndW'(lookup_signal_addr_q) + SignalBytes;
      entry_payload_q <= lookup_payload_q;
      entry_info_q <= lookup_info_q;
    end
  end

  // Compare against the region without wrap-around
  assign room_after_end = DiffW'(entry_region_q.base) + DiffW'(entry_region_q.length)
      - DiffW'(entry_end_q);
  assign room_after_signal = DiffW'(entry_region_q.base) + DiffW'(entry_region_q.length)
      - DiffW'(entry_signal_end_q);
  assign start_in_region = (entry_addr_q >= entry_region_q.base);
  assign signal_in_region = (entry_signal_addr_q >= entry_region_q.base);
  assign end_in_region = !room_after_end[DiffW-1];
  assign signal_end_in_region = !room_after_signal[DiffW-1];

  assign key_ok = entry_index_ok_q && entry_region_q.rights.valid
      && (entry_region_q.check == entry_key_check_q);
  assign bounds_ok = start_in_region && end_in_region
      && (!entry_signal_q || (signal_in_region && signal_end_in_region));

  always_comb begin
    unique case (entry_need_q)
      NEED_READ: rights_ok = entry_region_q.rights.read;
      NEED_WRITE: rights_ok = entry_region_q.rights.write;
      NEED_ATOMIC: rights_ok = entry_region_q.rights.atomic;
      default: rights_ok = 1'b0;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (entry_valid_q) begin
      key_ok_q <= key_ok;
      bounds_ok_q <= bounds_ok;
      rights_ok_q <= rights_ok;
      verdict_put_q <= entry_put_q;
      verdict_payload_q <= entry_payload_q;
      verdict_info_q <= entry_info_q;
    end
  end

  // Report the first check that failed
  always_comb begin
    if (!key_ok_q) begin
      status_o = ST_KEY;
    end else if (!bounds_ok_q) begin
      status_o = ST_BOUNDS;
    end else if (!rights_ok_q) begin
      status_o = ST_RIGHTS;
    end else begin
      status_o = ST_OK;
    end
  end

  assign result_valid_o = verdict_valid_q;
  assign has_payload_o = verdict_payload_q;
  assign forward_o = key_ok_q && bounds_ok_q && rights_ok_q && verdict_put_q;
  assign err_info_o = verdict_info_q;
  assign busy_o = lookup_valid_q || entry_valid_q || verdict_valid_q;

  // Checks
  `TRM_ASSERT(KeyKnown_A, entry_valid_q |-> !$isunknown(key_ok))
  `TRM_ASSERT(EntryKnown_A, (entry_valid_q && key_ok) |-> !$isunknown({bounds_ok, rights_ok}))
  `TRM_ASSERT_KNOWN(StartKnown_A, start_i)

endmodule
