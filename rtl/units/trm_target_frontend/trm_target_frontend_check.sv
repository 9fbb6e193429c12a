// Region check pipeline

`include "trm_assert.svh"

module trm_target_frontend_check
  import trm_pkg::*;
  import trm_target_frontend_pkg::*;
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
    input logic                     header_sound_i,

    input trm_region_t region_i,

    output logic                  result_valid_o,
    output trm_status_e           status_o,
    output logic                  has_payload_o,
    output logic                  forward_o,
    output logic           [31:0] err_info_o,
    output trm_tfe_shape_t        shape_o,

    output logic busy_o
);

  localparam int unsigned EndW = AddrW + 1;
  localparam int unsigned DiffW = AddrW + 2;
  localparam int unsigned PageW = $clog2(MaxSegBytes);
  localparam int unsigned LaneW = $clog2(BeatBytes);
  localparam logic [PageW:0] PageBytes = (PageW + 1)'(MaxSegBytes);
  localparam logic [15:0] SegmentLimit = 16'(MaxSegBytes);
  localparam logic [15:0] InlineLimit = 16'(InlineBytes);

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
  trm_pkt_type_e lookup_type_q;
  logic lookup_inline_q;
  logic lookup_signal_flag_q;
  logic lookup_wide_q;
  trm_aop_e lookup_op_q;
  logic lookup_aop_reserved_q;
  logic [PageW-1:0] lookup_local_q;
  logic lookup_sound_q;

  // stage 2: table entry and request ends
  logic entry_valid_q;
  need_e entry_need_q;
  logic entry_put_q;
  logic entry_signal_q;
  logic entry_index_ok_q;
  logic [19:0] entry_key_check_q;
  trm_region_t entry_region_q;
  logic [AddrW-1:0] entry_addr_q;
  logic [EndW-1:0] entry_last_q;
  logic [AddrW-1:0] entry_signal_addr_q;
  logic [EndW-1:0] entry_signal_last_q;
  logic entry_payload_q;
  logic [31:0] entry_info_q;
  logic entry_format_ok_q;
  trm_tfe_shape_t entry_shape_q;

  // stage 3: outcome of each check
  logic verdict_valid_q;
  logic key_ok_q;
  logic bounds_ok_q;
  logic rights_ok_q;
  logic verdict_put_q;
  logic verdict_payload_q;
  logic [31:0] verdict_info_q;
  logic format_ok_q;
  trm_tfe_shape_t verdict_shape_q;

  need_e need;
  logic [DiffW-1:0] room_after_end, room_after_signal;
  logic start_in_region, signal_in_region, end_in_region, signal_end_in_region;
  logic key_ok, bounds_ok, rights_ok;

  // Request format
  logic is_put, is_get, is_atomic;
  logic length_in_segment, length_inline, remote_in_page, local_in_page;
  logic atomic_size_ok, atomic_aligned, atomic_op_known;
  logic put_ok, inline_ok, get_ok, atomic_ok, format_ok;
  logic [ LaneW:0] operand_bytes;
  logic [ PageW:0] last_byte;
  logic [ PageW:0] last_in_page;
  logic [EndW-1:0] request_last;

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
      lookup_type_q <= hdr_i.pkt_type;
      lookup_inline_q <= hdr_i.flags.inline_data;
      lookup_signal_flag_q <= hdr_i.flags.signal;
      lookup_wide_q <= hdr_i.atomic_op.wide;
      lookup_op_q <= hdr_i.atomic_op.op;
      lookup_aop_reserved_q <= (hdr_i.atomic_op.reserved != '0);
      lookup_local_q <= hdr_i.local_addr[PageW-1:0];
      lookup_sound_q <= header_sound_i;
    end
  end

  // Check the fields that the target relies on
  assign is_put = (lookup_type_q == PKT_PUT);
  assign is_get = (lookup_type_q == PKT_GET);
  assign is_atomic = (lookup_type_q == PKT_ATOMIC);
  assign length_in_segment = (lookup_length_q != '0) && (lookup_length_q <= SegmentLimit);
  assign length_inline = (lookup_length_q != '0) && (lookup_length_q <= InlineLimit);
  assign remote_in_page = ((PageW + 1)'(lookup_addr_q[PageW-1:0])
      + (PageW + 1)'(lookup_length_q) <= PageBytes);
  assign local_in_page = ((PageW + 1)'(lookup_local_q) + (PageW + 1)'(lookup_length_q) <= PageBytes);

  assign operand_bytes = lookup_wide_q ? (LaneW + 1)'(8) : (LaneW + 1)'(4);
  assign atomic_size_ok = (lookup_length_q == 16'(operand_bytes));
  assign atomic_aligned = lookup_wide_q ? (lookup_addr_q[2:0] == '0) : (lookup_addr_q[1:0] == '0);
  assign atomic_op_known = (lookup_op_q <= AOP_FADD) && !lookup_aop_reserved_q;

  assign inline_ok = length_inline && !lookup_payload_q && !lookup_signal_flag_q;
  assign put_ok = length_in_segment && remote_in_page && lookup_payload_q
      && (!lookup_signal_flag_q || (lookup_signal_addr_q[2:0] == '0));
  assign get_ok = length_in_segment && remote_in_page && local_in_page && !lookup_payload_q
      && !lookup_inline_q && !lookup_signal_flag_q;
  assign atomic_ok = atomic_size_ok && atomic_aligned && atomic_op_known && !lookup_payload_q
      && !lookup_inline_q && !lookup_signal_flag_q;

  always_comb begin
    format_ok = 1'b0;
    if (is_put) begin
      format_ok = lookup_inline_q ? inline_ok : put_ok;
    end else if (is_get) begin
      format_ok = get_ok;
    end else if (is_atomic) begin
      format_ok = atomic_ok;
    end
    format_ok = format_ok && lookup_sound_q;
  end

  // Find the lanes and beats that the payload must have
  assign last_byte = (PageW + 1)'(lookup_addr_q[LaneW-1:0]) + (PageW + 1)'(lookup_length_q) - 1'b1;

  // Find the last byte of the request, which lies at most one page on
  // Only an inline put reaches the next page, so the page is counted on in
  // groups rather than by a full-width add. Lengths above a page fail the
  // format check, which makes their bounds result irrelevant.
  assign last_in_page = (PageW + 1)'(lookup_addr_q[PageW-1:0]) + (PageW + 1)'(lookup_length_q)
      - 1'b1;
  always_comb begin
    request_last = {1'b0, lookup_addr_q[AddrW-1:PageW], last_in_page[PageW-1:0]};
    if (last_in_page[PageW]) begin
      request_last[EndW-1:PageW] = tfe_next_page(lookup_addr_q[AddrW-1:PageW]);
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
      entry_last_q <= request_last;
      entry_signal_addr_q <= lookup_signal_addr_q;
      entry_signal_last_q <= EndW'({lookup_signal_addr_q[AddrW-1:3], 3'b111});
      entry_payload_q <= lookup_payload_q;
      entry_info_q <= lookup_info_q;
      entry_format_ok_q <= format_ok;
      entry_shape_q.first_lane <= lookup_addr_q[LaneW-1:0];
      entry_shape_q.last_lane <= last_byte[LaneW-1:0];
      entry_shape_q.last_beat <= last_byte[PageW:LaneW];
    end
  end

  // Compare last bytes against the region without wrap-around
  // The signal word's last byte is its address with the low three bits set,
  // because a signal address that is not aligned fails the format check.
  assign room_after_end = DiffW'(entry_region_q.base) + DiffW'(entry_region_q.length)
      + ~DiffW'(entry_last_q);
  assign room_after_signal = DiffW'(entry_region_q.base) + DiffW'(entry_region_q.length)
      + ~DiffW'(entry_signal_last_q);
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
      format_ok_q <= entry_format_ok_q;
      verdict_shape_q <= entry_shape_q;
    end
  end

  // Report the first check that failed
  always_comb begin
    if (!format_ok_q) begin
      status_o = ST_BAD_REQUEST;
    end else if (!key_ok_q) begin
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
  assign forward_o = format_ok_q && key_ok_q && bounds_ok_q && rights_ok_q && verdict_put_q;
  assign shape_o = verdict_shape_q;
  assign err_info_o = verdict_info_q;
  assign busy_o = lookup_valid_q || entry_valid_q || verdict_valid_q;

  // Checks
  `TRM_ASSERT(KeyKnown_A, entry_valid_q |-> !$isunknown(key_ok))
  `TRM_ASSERT(EntryKnown_A, (entry_valid_q && key_ok) |-> !$isunknown({bounds_ok, rights_ok}))
  `TRM_ASSERT(
      ShapeInSegment_A,
      (entry_valid_q && entry_format_ok_q && entry_put_q && entry_payload_q) |-> (32'(entry_shape_q.last_beat) < MaxSegBytes / BeatBytes + 1))
  `TRM_ASSERT_KNOWN(StartKnown_A, start_i)

endmodule
