// Initiator packet build and lane rotation

`include "trm_assert.svh"

module trm_initiator_build
  import trm_pkg::*;
  import trm_initiator_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic [NodeW-1:0] node_id_i,

    input  logic         put_valid_i,
    output logic         put_ready_o,
    input  trm_ini_put_t put_i,

    input  logic           short_valid_i,
    output logic           short_ready_o,
    input  trm_ini_short_t short_i,

    input  logic         src_data_valid_i,
    output logic         src_data_ready_o,
    // The last flag of a source beat follows from the read sizes
    // verilator lint_off UNUSEDSIGNAL
    input  trm_rd_data_t src_data_i,
    // verilator lint_on UNUSEDSIGNAL

    output logic                       beat_valid_o,
    input  logic                       beat_ready_i,
    output trm_axis_t                  beat_o,
    // beat of a read-ahead packet, for the buffer slot
    output logic                       beat_ahead_o,
    output logic      [AheadSlotW-1:0] beat_slot_o,

    output logic         err_valid_o,
    output trm_pkt_tag_t err_tag_o,

    output logic busy_o
);

  localparam int unsigned PadW = StagedW - DataW;

  // current put segment
  logic active_q;
  logic first_q;
  logic [LaneW-1:0] shift_q;
  logic [LaneW-1:0] first_lane_q;
  logic [LaneW-1:0] end_lane_q;
  logic [SegBeatsW-1:0] src_left_q;
  logic [SegBeatsW-1:0] out_left_q;
  logic [NodeW-1:0] dest_q;
  trm_pkt_tag_t tag_q;
  logic ahead_q;
  logic [AheadSlotW-1:0] slot_q;
  logic [DataW-1:0] prev_q;
  logic prev_poison_q;
  logic prefer_put_q;

  // coarse rotation stage
  logic stage_valid_q;
  logic [StagedW-1:0] stage_data_q;
  logic [StepW-1:0] stage_fine_q;
  logic [KeepW-1:0] stage_keep_q;
  logic stage_poison_q;
  logic stage_last_q;
  logic [NodeW-1:0] stage_dest_q;
  logic stage_ahead_q;
  logic [AheadSlotW-1:0] stage_slot_q;

  logic stage_ready, stage_load;
  logic put_request, short_request, grant_put;
  logic start_put, start_short;
  logic need_source, payload_beat, last_beat;
  logic source_error, take_source;
  logic [KeepW-1:0] first_mask, last_mask, from_prev, payload_keep;
  logic payload_poison;
  logic [2*DataW-1:0] window;
  logic [StagedW-1:0] payload_staged, header_staged, stage_data_d;
  logic [KeepW-1:0] stage_keep_d;
  logic stage_poison_d, stage_last_d;
  logic [NodeW-1:0] stage_dest_d;
  trm_pkt_hdr_t put_header;
  logic [HalfW-1:0] put_upper;

  assign stage_ready = !stage_valid_q || beat_ready_i;

  // Alternate between waiting short packets and put segments with data
  assign put_request = !active_q && put_valid_i && src_data_valid_i;
  assign short_request = !active_q && short_valid_i;
  assign grant_put = put_request && (!short_request || prefer_put_q);
  assign start_put = grant_put && stage_ready;
  assign start_short = short_request && !grant_put && stage_ready;

  // Send a payload beat when its source beats are here
  assign need_source = (src_left_q != '0);
  assign payload_beat = active_q && stage_ready && (!need_source || src_data_valid_i);
  assign last_beat = (out_left_q == SegBeatsW'(1));

  // Prime the rotator with the first source beat in the header cycle
  always_comb begin
    src_data_ready_o = active_q && need_source && stage_ready;
    if (!active_q && put_valid_i && put_i.skip_first && stage_ready) begin
      src_data_ready_o = !short_request || prefer_put_q;
    end
  end

  assign take_source  = src_data_valid_i && src_data_ready_o;
  assign source_error = src_data_i.resp[1];

  // Mark the bytes of the segment in each payload beat
  always_comb begin
    for (int unsigned lane = 0; lane < KeepW; lane++) begin
      first_mask[lane] = (LaneW'(lane) >= first_lane_q);
      last_mask[lane]  = (LaneW'(lane) <= end_lane_q);
      from_prev[lane]  = ((lane + 32'(shift_q)) < KeepW);
    end
  end

  assign payload_keep = (first_q ? first_mask : '1) & (last_beat ? last_mask : '1);

  // Poison a beat that holds any byte of a failed source beat
  assign payload_poison = (prev_poison_q && ((payload_keep & from_prev) != '0))
      || (need_source && source_error && ((payload_keep & ~from_prev) != '0));

  // Rotate by whole 8-byte steps first
  assign window = {src_data_i.data, prev_q};
  assign payload_staged = window[shift_q[LaneW-1:StepW]*(8*StepBytes)+:StagedW];

  // Build the put header
  always_comb begin
    put_header = '0;
    put_header.pkt_type = PKT_PUT;
    put_header.flags.last_segment = put_i.last_segment;
    put_header.flags.signal = put_i.signal;
    put_header.flags.signal_add = put_i.signal_add;
    put_header.src_node = node_id_i;
    put_header.dst_node = put_i.dest;
    put_header.tag = put_i.tag;
    put_header.remote_addr = put_i.remote_addr;
    put_header.rkey = put_i.rkey;
    put_header.length = 16'(put_i.length);
    put_header.status = ST_OK;
    put_upper = '0;
    if (put_i.signal) begin
      put_upper[SignalW-1:0] = put_i.signal_word;
    end
  end

  assign header_staged = start_put ? {PadW'(0), put_upper, put_header} : {PadW'(0), short_i.data};

  // Select the next beat into the rotation stage
  assign stage_load = start_put || start_short || payload_beat;

  always_comb begin
    if (active_q) begin
      stage_data_d   = payload_staged;
      stage_keep_d   = payload_keep;
      stage_poison_d = payload_poison;
      stage_last_d   = last_beat;
      stage_dest_d   = dest_q;
    end else begin
      stage_data_d   = header_staged;
      stage_keep_d   = '1;
      stage_poison_d = 1'b0;
      stage_last_d   = start_short;
      stage_dest_d   = start_put ? put_i.dest : short_i.dest;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      first_q <= 1'b0;
      src_left_q <= '0;
      out_left_q <= '0;
      prefer_put_q <= 1'b0;
      stage_valid_q <= 1'b0;
      ahead_q <= 1'b0;
      stage_ahead_q <= 1'b0;
    end else begin
      if (stage_load) begin
        stage_ahead_q <= active_q ? ahead_q : (start_put && put_i.ahead);
      end
      if (start_put) begin
        ahead_q <= put_i.ahead;
        active_q <= 1'b1;
        first_q <= 1'b1;
        src_left_q <= put_i.src_beats - SegBeatsW'(put_i.skip_first);
        out_left_q <= put_i.out_beats;
        prefer_put_q <= 1'b0;
      end else if (payload_beat) begin
        first_q <= 1'b0;
        out_left_q <= out_left_q - 1'b1;
        if (need_source) begin
          src_left_q <= src_left_q - 1'b1;
        end
        if (last_beat) begin
          active_q <= 1'b0;
        end
      end
      if (start_short) begin
        prefer_put_q <= 1'b1;
      end
      if (stage_load) begin
        stage_valid_q <= 1'b1;
      end else if (beat_ready_i) begin
        stage_valid_q <= 1'b0;
      end
    end
  end

  // Load data registers on transfers only
  always_ff @(posedge clk_i) begin
    if (start_put) begin
      shift_q <= put_i.shift;
      first_lane_q <= put_i.remote_addr[LaneW-1:0];
      end_lane_q <= put_i.end_lane;
      dest_q <= put_i.dest;
      tag_q <= put_i.tag;
      slot_q <= put_i.slot;
    end
    if (take_source) begin
      prev_q <= src_data_i.data;
      prev_poison_q <= source_error;
    end
    if (stage_load) begin
      stage_data_q   <= stage_data_d;
      stage_fine_q   <= active_q ? shift_q[StepW-1:0] : '0;
      stage_keep_q   <= stage_keep_d;
      stage_poison_q <= stage_poison_d;
      stage_last_q   <= stage_last_d;
      stage_dest_q   <= stage_dest_d;
      stage_slot_q   <= active_q ? slot_q : put_i.slot;
    end
  end

  assign put_ready_o   = start_put;
  assign short_ready_o = start_short;

  // Finish the rotation by single bytes
  assign beat_valid_o  = stage_valid_q;
  // Zero the lanes outside tkeep so that no stale bytes leave the engine
  always_comb begin
    logic [DataW-1:0] rotated;
    rotated = stage_data_q[stage_fine_q*8+:DataW];
    for (int unsigned lane = 0; lane < KeepW; lane++) begin
      beat_o.data[lane*8+:8] = stage_keep_q[lane] ? rotated[lane*8+:8] : 8'h00;
    end
  end

  assign beat_o.keep = stage_keep_q;
  assign beat_o.last = stage_last_q;
  assign beat_o.dest = stage_dest_q;
  assign beat_o.poison = stage_poison_q;
  assign beat_ahead_o = stage_ahead_q;
  assign beat_slot_o = stage_slot_q;

  // Report each failed source beat with its tag
  assign err_valid_o = take_source && source_error;
  assign err_tag_o = active_q ? tag_q : put_i.tag;

  assign busy_o = active_q || stage_valid_q;

  // Checks
  `TRM_ASSERT_STABLE_VALID(BeatHeld_A, beat_valid_o, beat_ready_i, beat_o)
  `TRM_ASSERT(SourceOnlyForPut_A, take_source |-> (active_q || start_put))
  `TRM_ASSERT(PayloadKept_A, (payload_beat) |-> (payload_keep != '0))
  `TRM_ASSERT(SourceBeforeEnd_A, (payload_beat && last_beat) |-> (src_left_q <= SegBeatsW'(1)))
  `TRM_ASSERT(PutStartsWithData_A, start_put |-> src_data_valid_i)
  `TRM_ASSERT_KNOWN(SourceValidKnown_A, src_data_valid_i)
  `TRM_ASSERT_KNOWN(BeatReadyKnown_A, beat_ready_i)

endmodule
