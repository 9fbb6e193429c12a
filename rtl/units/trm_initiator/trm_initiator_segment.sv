// Initiator segmentation

`include "trm_assert.svh"

module trm_initiator_segment
  import trm_pkg::*;
  import trm_initiator_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic [NodeW-1:0] node_id_i,

    input  logic      work_valid_i,
    output logic      work_ready_o,
    // The queue number plays no part in packets
    // verilator lint_off UNUSEDSIGNAL
    input  trm_work_t work_i,
    // verilator lint_on UNUSEDSIGNAL
    // first segment already built by read-ahead
    input  logic      skip_first_i,

    output logic         put_valid_o,
    input  logic         put_ready_i,
    output trm_ini_seg_t put_o,

    output logic           short_valid_o,
    input  logic           short_ready_i,
    output trm_ini_short_t short_o,

    // one-packet work taken straight to the request output
    output logic           direct_valid_o,
    input  logic           direct_ready_i,
    output trm_ini_short_t direct_o,

    output logic busy_o
);

  localparam int unsigned PageW = 12;
  localparam int unsigned LengthW = 32;
  localparam logic [SegLenW-1:0] PageBytes = SegLenW'(MaxSegBytes);

  typedef enum logic [2:0] {
    KIND_PUT,
    KIND_GET,
    KIND_INLINE,
    KIND_ATOMIC,
    KIND_DROP
  } kind_e;

  logic op_valid_q;
  logic first_q;
  logic handback_q;
  logic skip_q;
  kind_e kind_q;
  logic [NodeW-1:0] dest_q;
  trm_pkt_tag_t tag_q;
  trm_rkey_t rkey_q;
  trm_atomic_op_t atomic_op_q;
  logic signal_q;
  logic signal_add_q;
  logic [HalfW-1:0] payload_q;
  logic [AddrW-1:0] remote_q, remote_d;
  logic [AddrW-1:0] local_q, local_d;
  logic [LengthW-1:0] remaining_q, remaining_d;
  logic [SegLenW-1:0] room_q, room_d;
  logic seg_last_q, seg_last_d;

  kind_e work_kind;
  kind_e direct_kind;
  logic [HalfW-1:0] inline_payload, work_payload, direct_payload;
  logic accept, direct, emit, finish;
  logic [SegLenW-1:0] remote_room, local_room, room, seg_length;
  logic [SegLenW-1:0] work_remote_room, work_local_room, work_room;
  logic work_local_first, work_short, work_last_remote, work_last_local;
  logic [PageW-1:0] page_gap;
  logic [SegLenW:0] reach;
  logic seg_last;
  logic hold;
  logic skip;

  // Decode the operation kind
  always_comb begin
    unique case (work_i.cmd.opcode)
      OP_PUT, OP_PUT_SIGNAL: work_kind = KIND_PUT;
      OP_GET: work_kind = KIND_GET;
      OP_PUT_INLINE: work_kind = KIND_INLINE;
      OP_ATOMIC: work_kind = KIND_ATOMIC;
      default: work_kind = KIND_DROP;
    endcase
  end

  // Place inline bytes in their lanes of the upper half
  always_comb begin
    logic [HalfW-1:0] masked;
    logic [InlineBytes-1:0] byte_valid;
    logic [$clog2(InlineBytes)-1:0] lane_offset;
    logic [$clog2(InlineBytes)-1:0] source;
    for (int unsigned i = 0; i < InlineBytes; i++) begin
      byte_valid[i] = (work_i.cmd.length > LengthW'(i));
    end
    for (int unsigned i = 0; i < InlineBytes; i++) begin
      masked[i*8+:8] = byte_valid[i] ? work_i.cmd.payload[i*8+:8] : 8'h00;
    end
    lane_offset = work_i.cmd.remote_addr[$clog2(InlineBytes)-1:0];
    inline_payload = work_i.cmd.payload;
    for (int unsigned lane = 0; lane < InlineBytes; lane++) begin
      source = $clog2(InlineBytes)'(lane) - lane_offset;
      inline_payload[lane*8+:8] = masked[source*8+:8];
    end
  end

  assign work_payload = (work_kind == KIND_INLINE) ? inline_payload : work_i.cmd.payload;

  // Tell the two direct kinds apart by one opcode compare, because the select
  // reaches every payload lane of the output register in the same cycle
  assign direct_kind = (work_i.cmd.opcode == OP_ATOMIC) ? KIND_ATOMIC : KIND_INLINE;
  assign direct_payload = (direct_kind == KIND_ATOMIC) ? work_i.cmd.payload : inline_payload;

  // An inline put or atomic may leave at once, even past an operation that
  // is still being cut here, because the two are different operations
  assign direct_valid_o = work_valid_i
      && ((work_i.cmd.opcode == OP_PUT_INLINE) || (work_i.cmd.opcode == OP_ATOMIC));
  assign direct = direct_valid_o && direct_ready_i;

  // Accept other work when the last packet of the current operation leaves
  assign work_ready_o = !op_valid_q || finish || direct;
  assign accept = work_valid_i && (!op_valid_q || finish) && !direct;

  // Cut at remote 4 KB boundaries, and gets also at local ones
  assign remote_room = PageBytes - SegLenW'(remote_q[PageW-1:0]);
  assign local_room = PageBytes - SegLenW'(local_q[PageW-1:0]);
  assign room = ((kind_q == KIND_GET) && (local_room < remote_room)) ? local_room : remote_room;

  // Take the room and the last-segment flag from registers set a cycle
  // ahead, because the compare behind them reaches the enables of every
  // address register. The combinational forms above serve the checks.
  assign seg_last = seg_last_q;
  assign seg_length = seg_last ? remaining_q[SegLenW-1:0] : room_q;

  // Keep back the last segment of a put with signal that has others, with no
  // reads, until the tracker hands it back after their acknowledgements
  assign hold = op_valid_q && (kind_q == KIND_PUT) && signal_q && seg_last && !first_q;

  // Pass over a first segment that read-ahead has built already
  assign skip = op_valid_q && (kind_q == KIND_PUT) && first_q && skip_q;

  // Offer the segment on its path
  assign put_valid_o = op_valid_q && (kind_q == KIND_PUT) && !hold && !skip;
  assign short_valid_o = op_valid_q && (kind_q inside {KIND_GET, KIND_INLINE, KIND_ATOMIC});
  assign emit = (put_valid_o && put_ready_i) || (short_valid_o && short_ready_i)
      || (op_valid_q && (kind_q == KIND_DROP)) || hold || skip;
  assign finish = emit && (seg_last || (kind_q inside {KIND_INLINE, KIND_ATOMIC, KIND_DROP}));

  always_comb begin
    put_o = '0;
    put_o.dest = dest_q;
    put_o.tag = tag_q;
    put_o.rkey = rkey_q;
    put_o.remote_addr = remote_q;
    put_o.local_addr = local_q;
    put_o.length = seg_length;
    put_o.last_segment = seg_last;
    put_o.signal = signal_q && seg_last;
    put_o.signal_add = signal_add_q && signal_q && seg_last;
    if (signal_q && seg_last) begin
      put_o.signal_word = payload_q[SignalW-1:0];
    end
  end

  // Build the header beat of a get, inline put or atomic
  function automatic trm_ini_short_t short_packet(
      input kind_e kind, input logic [NodeW-1:0] node, input logic [NodeW-1:0] dest,
      input trm_pkt_tag_t tag, input trm_rkey_t rkey, input logic [AddrW-1:0] remote,
      input logic [AddrW-1:0] local_addr, input logic [15:0] length, input logic last,
      input trm_atomic_op_t atomic_op, input logic [HalfW-1:0] payload);
    trm_ini_short_t packet;
    trm_pkt_hdr_t header;
    logic [HalfW-1:0] upper;
    header = '0;
    upper = '0;
    header.src_node = node;
    header.dst_node = dest;
    header.tag = tag;
    header.remote_addr = remote;
    header.rkey = rkey;
    header.status = ST_OK;
    header.flags.last_segment = 1'b1;
    unique case (kind)
      KIND_GET: begin
        header.pkt_type = PKT_GET;
        header.flags.last_segment = last;
        header.length = length;
        header.local_addr = local_addr;
      end
      KIND_INLINE: begin
        header.pkt_type = PKT_PUT;
        header.flags.inline_data = 1'b1;
        header.length = length;
        upper = payload;
      end
      KIND_ATOMIC: begin
        header.pkt_type = PKT_ATOMIC;
        header.atomic_op = atomic_op;
        header.length = atomic_op.wide ? 16'd8 : 16'd4;
        upper[SignalW-1:0] = payload[SignalW-1:0];
      end
      default: begin
        header.pkt_type = PKT_NONE;
      end
    endcase
    packet.dest = dest;
    packet.data = {upper, header};
    return packet;
  endfunction

  assign short_o = short_packet(
      .kind(kind_q),
      .node(node_id_i),
      .dest(dest_q),
      .tag(tag_q),
      .rkey(rkey_q),
      .remote(remote_q),
      .local_addr(local_q),
      .length((kind_q == KIND_GET) ? 16'(seg_length) : remaining_q[15:0]),
      .last(seg_last),
      .atomic_op(atomic_op_q),
      .payload(payload_q)
  );

  // Build the same beat from the work itself
  trm_pkt_tag_t work_tag;

  assign work_tag.gen = work_i.tag.gen;
  assign work_tag.tag = PktTagW'(work_i.tag.tag);
  assign direct_o = short_packet(
      .kind(direct_kind),
      .node(node_id_i),
      .dest(work_i.cmd.dest),
      .tag(work_tag),
      .rkey(work_i.cmd.rkey),
      .remote(work_i.cmd.remote_addr),
      .local_addr(work_i.cmd.local_addr),
      .length(work_i.cmd.length[15:0]),
      .last(1'b1),
      .atomic_op(work_i.cmd.atomic_op),
      .payload(direct_payload)
  );

  // Add the segment length to the low bits and select the high bits with their
  // increment made beside it. The increment is cut in two halves with a carry
  // select, because synthesis builds each as a ripple and one through 48 bits
  // leaves too little margin.
  localparam int unsigned LowW = PageW + 4;
  localparam int unsigned MidW = (AddrW - LowW) / 2;

  function automatic logic [AddrW-1:0] advance(logic [AddrW-1:0] addr, logic [SegLenW-1:0] length);
    logic [LowW:0] low;
    logic [LowW+MidW-1:LowW] mid, mid_next;
    logic [AddrW-1:LowW+MidW] top, top_next;
    logic [AddrW-1:LowW] high_next;
    low = {1'b0, addr[LowW-1:0]} + (LowW + 1)'(length);
    mid = addr[LowW+MidW-1:LowW];
    top = addr[AddrW-1:LowW+MidW];
    mid_next = mid + 1'b1;
    top_next = top + 1'b1;
    high_next = {(&mid) ? top_next : top, mid_next};
    return {low[LowW] ? high_next : addr[AddrW-1:LowW], low[LowW-1:0]};
  endfunction

  // Find the room of the first segment of new work. Both last-segment
  // compares are made beside the offset compare and selected after it,
  // because the work arrives late in the cycle.
  assign work_remote_room = PageBytes - SegLenW'(work_i.cmd.remote_addr[PageW-1:0]);
  assign work_local_room = PageBytes - SegLenW'(work_i.cmd.local_addr[PageW-1:0]);
  assign work_local_first = (work_i.cmd.opcode == OP_GET)
      && (work_i.cmd.local_addr[PageW-1:0] > work_i.cmd.remote_addr[PageW-1:0]);
  assign work_room = work_local_first ? work_local_room : work_remote_room;
  assign work_short = (work_i.cmd.length[LengthW-1:SegLenW] == '0);
  assign work_last_remote = work_short && (work_i.cmd.length[SegLenW-1:0] <= work_remote_room);
  assign work_last_local = work_short && (work_i.cmd.length[SegLenW-1:0] <= work_local_room);

  // A move aligns the side with less room, so a get's next room is the
  // distance between the two page offsets, and the room of this segment and
  // the next together reach to the farther page end. Equal offsets and puts
  // align both, and their next room is a whole page.
  assign page_gap = (local_q[PageW-1:0] > remote_q[PageW-1:0])
      ? local_q[PageW-1:0] - remote_q[PageW-1:0] : remote_q[PageW-1:0] - local_q[PageW-1:0];
  assign reach = ((kind_q == KIND_GET) && (page_gap != '0))
      ? (SegLenW + 1)'(remote_room > local_room ? remote_room : local_room)
      : (SegLenW + 1)'(room_q) + (SegLenW + 1)'(PageBytes);

  // Advance to the next segment. Only a segment that is not the last moves
  // on, and it fills its room, so the room is added instead of the segment
  // length to keep the last-segment compare off the address adders.
  always_comb begin
    remote_d = remote_q;
    local_d = local_q;
    remaining_d = remaining_q;
    room_d = room_q;
    seg_last_d = seg_last_q;
    if (accept) begin
      remote_d = work_i.cmd.remote_addr;
      local_d = work_i.cmd.local_addr;
      remaining_d = work_i.cmd.length;
      room_d = work_room;
      seg_last_d = work_local_first ? work_last_local : work_last_remote;
    end else if (emit && !finish) begin
      remote_d = advance(remote_q, room_q);
      local_d = advance(local_q, room_q);
      remaining_d = remaining_q - LengthW'(room_q);
      room_d = ((kind_q == KIND_GET) && (page_gap != '0)) ? SegLenW'(page_gap) : PageBytes;
      seg_last_d = (remaining_q[LengthW-1:SegLenW+1] == '0) && (remaining_q[SegLenW:0] <= reach);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
      first_q <= 1'b0;
      kind_q <= KIND_DROP;
    end else begin
      if (accept) begin
        op_valid_q <= 1'b1;
        first_q <= 1'b1;
        kind_q <= work_kind;
      end else begin
        if (finish) begin
          op_valid_q <= 1'b0;
        end
        if (emit) begin
          first_q <= 1'b0;
        end
      end
    end
  end

  // Load operation fields with the work only
  always_ff @(posedge clk_i) begin
    if (accept) begin
      dest_q <= work_i.cmd.dest;
      tag_q <= work_tag;
      rkey_q <= work_i.cmd.rkey;
      atomic_op_q <= work_i.cmd.atomic_op;
      signal_q <= (work_i.cmd.opcode == OP_PUT_SIGNAL);
      signal_add_q <= work_i.cmd.flags.signal_add;
      handback_q <= work_i.cmd.flags.reserved[WorkHandbackFlag];
      skip_q <= skip_first_i;
    end
    if (accept && ((work_kind inside {KIND_INLINE, KIND_ATOMIC})
        || (work_i.cmd.opcode == OP_PUT_SIGNAL))) begin
      payload_q <= work_payload;
    end
    if (accept || (emit && !finish)) begin
      remote_q <= remote_d;
      local_q <= local_d;
      remaining_q <= remaining_d;
      room_q <= room_d;
      seg_last_q <= seg_last_d;
    end
  end

  assign busy_o = op_valid_q;

  // Checks
  `TRM_ASSERT_STABLE_VALID(PutHeld_A, put_valid_o, put_ready_i, put_o)
  `TRM_ASSERT_STABLE_VALID(ShortHeld_A, short_valid_o, short_ready_i, short_o)
  `TRM_ASSERT(OnlyPacketWork_A, accept |-> (work_kind != KIND_DROP))
  `TRM_ASSERT(NoEmptyTransfer_A,
              (accept && (work_kind inside {KIND_PUT, KIND_GET})) |-> (work_i.cmd.length != '0))
  `TRM_ASSERT(
      SegmentInPage_A,
      (op_valid_q && (kind_q inside {KIND_PUT, KIND_GET})) |-> ((seg_length != '0) && (seg_length <= remote_room)))
  `TRM_ASSERT(HandbackIsLastSegment_A,
              (op_valid_q && handback_q) |-> (signal_q && first_q && seg_last))
  `TRM_ASSERT(HoldOnlyLastSegment_A, hold |-> finish)
  `TRM_ASSERT(SkipOnlyPut_A, (accept && skip_first_i) |-> (work_kind == KIND_PUT))
  `TRM_ASSERT(SkipNotHeld_A, !(skip && hold))
  `TRM_ASSERT(MoveFillsRoom_A, (emit && !finish) |-> (seg_length == room))
  `TRM_ASSERT(RoomAhead_A,
              (op_valid_q && (kind_q inside {KIND_PUT, KIND_GET})) |-> (room_q == room))
  `TRM_ASSERT(
      LastAhead_A,
      (op_valid_q && (kind_q inside {KIND_PUT, KIND_GET})) |-> (seg_last_q == ((remaining_q[LengthW-1:SegLenW] == '0) && (remaining_q[SegLenW-1:0] <= room))))
  `TRM_ASSERT_KNOWN(WorkValidKnown_A, work_valid_i)

endmodule
