// Initiator read-ahead of parked puts

`include "trm_assert.svh"

module trm_initiator_ahead
  import trm_pkg::*;
  import trm_initiator_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic enabled_i,

    // parked puts from the ordering unit
    input  logic       notice_valid_i,
    output logic       notice_ready_o,
    // Only the tag and the fields of the first segment are used
    // verilator lint_off UNUSEDSIGNAL
    input  trm_issue_t notice_i,
    // verilator lint_on UNUSEDSIGNAL

    // parked operations that ended without work; a drop discards the slot of
    // its tag whatever the generation, because that slot is stale if not its own
    input  logic     drop_valid_i,
    output logic     drop_ready_o,
    input  trm_tag_t drop_i,

    // first segments to read
    output logic         seg_valid_o,
    input  logic         seg_ready_i,
    output trm_ini_seg_t seg_o,

    // built beats of read-ahead packets, always taken
    input logic                       fill_valid_i,
    input trm_axis_t                  fill_i,
    input logic      [AheadSlotW-1:0] fill_slot_i,

    // work lookup, and the work transfer
    input  logic      work_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input  trm_work_t work_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic      work_take_i,
    output logic      hit_o,

    // packets to the request channel
    input  logic      boundary_i,
    input  logic      bypass_ok_i,
    output logic      replay_valid_o,
    input  logic      replay_ready_i,
    output trm_axis_t replay_o,
    output logic      claim_o,

    output logic busy_o
);

  localparam int unsigned PageW = 12;
  localparam int unsigned BufferBeats = AheadSlots * AheadBeats;
  localparam int unsigned BufferAddrW = AheadSlotW + AheadBeatW;
  localparam int unsigned CountW = AheadBeatW + 1;
  localparam int unsigned OutDepth = 3;
  localparam int unsigned ReleaseCountW = (AheadSlots > 1) ? $clog2(AheadSlots + 1) : 1;
  localparam logic [SegLenW-1:0] PageBytes = SegLenW'(MaxSegBytes);

  typedef struct packed {
    logic [DataW-1:0] data;
    logic [KeepW-1:0] keep;
    logic             poison;
  } buffer_beat_t;

  // slot state
  logic [AheadSlots-1:0] used_q;
  logic [AheadSlots-1:0] complete_q;
  logic [AheadSlots-1:0] dropped_q;
  logic [AheadSlots-1:0] released_q;
  trm_tag_t tag_q[AheadSlots];
  logic [CountW-1:0] count_q[AheadSlots];
  logic [NodeW-1:0] dest_q[AheadSlots];
  logic [DataW-1:0] header_q[AheadSlots];

  // notice register
  logic notice_valid_q;
  trm_ini_seg_t notice_seg_q;

  // fill side
  logic fill_header_q;
  logic [AheadBeatW-1:0] fill_index_q;

  // release queue, in work order
  logic [AheadSlotW-1:0] queue_q[AheadSlots];
  logic [ReleaseCountW-1:0] queue_count_q;

  // replay
  logic active_q;
  logic [AheadSlotW-1:0] replay_slot_q;
  logic [AheadBeatW-1:0] read_index_q;
  logic [CountW-1:0] read_left_q;
  logic read_pending_q;
  logic read_last_q;

  logic notice_take, notice_wanted, free_any;
  logic [AheadSlotW-1:0] free_slot;
  logic [SegLenW-1:0] first_room, first_length;
  logic first_last, first_signal;
  trm_ini_seg_t first_seg;
  logic drop_take;
  logic [AheadSlots-1:0] work_match, work_stale, drop_match, notice_stale, free_now;
  logic [AheadSlots-1:0] drop_released;
  logic [AheadSlotW-1:0] hit_slot;
  logic work_put, take, queue_push, queue_pop;
  logic [AheadSlotW-1:0] launch_slot;
  logic launch_queued, launch_bypass, launch;
  logic fill_payload, fill_last;
  buffer_beat_t write_beat, read_beat;
  logic read_go, finish;
  logic out_valid, out_ready, out_in_ready;
  trm_axis_t out_in, out_beat;
  logic [$clog2(OutDepth+1)-1:0] out_count;

  // Find a free slot
  always_comb begin
    free_any  = 1'b0;
    free_slot = '0;
    for (int unsigned s = 0; s < AheadSlots; s++) begin
      if (!used_q[s] && !free_any) begin
        free_any  = 1'b1;
        free_slot = AheadSlotW'(s);
      end
    end
  end

  // Take a notice when a slot is free, and keep only puts that read source
  // data. A put-with-signal has its signal in a held last segment only when
  // it has several, and read-ahead covers the first one only.
  assign notice_ready_o = enabled_i && !notice_valid_q && free_any;
  assign notice_take = notice_valid_i && notice_ready_o;
  assign notice_wanted = (notice_i.op.cmd.opcode inside {OP_PUT, OP_PUT_SIGNAL})
      && (notice_i.op.cmd.length != '0) && (notice_i.op.status == ST_OK)
      && (notice_i.op.event_type == EV_COMPLETION);

  // Cut the first segment at the remote page end
  assign first_room = PageBytes - SegLenW'(notice_i.op.cmd.remote_addr[PageW-1:0]);
  assign first_last = (notice_i.op.cmd.length[31:SegLenW] == '0)
      && (notice_i.op.cmd.length[SegLenW-1:0] <= first_room);
  assign first_length = first_last ? notice_i.op.cmd.length[SegLenW-1:0] : first_room;
  assign first_signal = first_last && (notice_i.op.cmd.opcode == OP_PUT_SIGNAL);

  always_comb begin
    first_seg = '0;
    first_seg.dest = notice_i.op.cmd.dest;
    first_seg.tag.gen = notice_i.tag.gen;
    first_seg.tag.tag = PktTagW'(notice_i.tag.tag);
    first_seg.rkey = notice_i.op.cmd.rkey;
    first_seg.remote_addr = notice_i.op.cmd.remote_addr;
    first_seg.local_addr = notice_i.op.cmd.local_addr;
    first_seg.length = first_length;
    first_seg.last_segment = first_last;
    first_seg.signal = first_signal;
    first_seg.signal_add = first_signal && notice_i.op.cmd.flags.signal_add;
    if (first_signal) begin
      first_seg.signal_word = notice_i.op.cmd.payload[SignalW-1:0];
    end
    first_seg.ahead = 1'b1;
    first_seg.slot  = free_slot;
  end

  assign seg_valid_o = notice_valid_q;
  assign seg_o = notice_seg_q;

  // Match work, drops and new notices against the slots
  assign work_put = (work_i.cmd.opcode inside {OP_PUT, OP_PUT_SIGNAL})
      && !work_i.cmd.flags.reserved[WorkHandbackFlag];
  assign drop_ready_o = enabled_i;
  assign drop_take = drop_valid_i && drop_ready_o;

  always_comb begin
    hit_slot = '0;
    for (int unsigned s = 0; s < AheadSlots; s++) begin
      work_match[s] = used_q[s] && !dropped_q[s] && !released_q[s]
          && (tag_q[s].tag == work_i.tag.tag);
      work_stale[s] = work_match[s] && (tag_q[s].gen != work_i.tag.gen);
      drop_match[s] = used_q[s] && !released_q[s] && (tag_q[s].tag == drop_i.tag);
      drop_released[s] = used_q[s] && released_q[s] && (tag_q[s] == drop_i);
      notice_stale[s] = used_q[s] && !released_q[s] && (tag_q[s].tag == notice_i.tag.tag);
      if (work_match[s] && !work_stale[s]) begin
        hit_slot = AheadSlotW'(s);
      end
    end
  end

  assign hit_o = work_valid_i && work_put && ((work_match & ~work_stale) != '0);
  assign take = work_take_i && hit_o;

  // Launch the oldest released packet once it is whole, or the one taken in
  // this cycle when nothing waits, so that a released put leaves in the
  // cycle after its work as an inline put does. The bypass is offered only
  // when the work is sure to be taken, which keeps the segmentation stage's
  // ready off the path to the request channel.
  assign launch_slot = (queue_count_q != '0) ? queue_q[0] : hit_slot;
  assign launch_queued = !active_q && (queue_count_q != '0) && complete_q[queue_q[0]] && boundary_i;
  assign launch_bypass = !active_q && (queue_count_q == '0) && hit_o && complete_q[hit_slot]
      && bypass_ok_i;
  assign launch = (launch_queued || launch_bypass) && replay_ready_i;
  assign queue_push = take && !(launch_bypass && replay_ready_i);
  assign queue_pop = launch_queued && replay_ready_i;
  assign claim_o = active_q || launch_queued;

  // Write payload beats to the buffer, the header beat to its slot
  assign fill_payload = fill_valid_i && !fill_header_q;
  assign fill_last = fill_payload && fill_i.last;
  assign write_beat.data = fill_i.data;
  assign write_beat.keep = fill_i.keep;
  assign write_beat.poison = fill_i.poison;

  // Read the payload while the output queue has room
  assign read_go = active_q && (read_left_q != '0)
      && ((32'(out_count) + 32'(read_pending_q)) < OutDepth);

  trm_ram_1r1w #(
      .Width($bits(buffer_beat_t)),
      .Depth(BufferBeats)
  ) u_buffer (
      .clk_i  (clk_i),
      .we_i   (fill_payload),
      .waddr_i(BufferAddrW'({fill_slot_i, fill_index_q})),
      .wdata_i(write_beat),
      .re_i   (read_go),
      .raddr_i(BufferAddrW'({replay_slot_q, read_index_q})),
      .rdata_o(read_beat)
  );

  always_comb begin
    out_in.data   = read_beat.data;
    out_in.keep   = read_beat.keep;
    out_in.poison = read_beat.poison;
    out_in.last   = read_last_q;
    out_in.dest   = dest_q[replay_slot_q];
  end

  trm_fifo #(
      .Width($bits(trm_axis_t)),
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (read_pending_q),
      .in_ready_o (out_in_ready),
      .in_data_i  (out_in),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_beat),
      .count_o    (out_count)
  );

  // Offer the header, then the payload
  assign out_ready = active_q && replay_ready_i;
  assign replay_valid_o = active_q ? out_valid : (launch_queued || launch_bypass);
  always_comb begin
    if (active_q) begin
      replay_o = out_beat;
    end else begin
      replay_o.data   = header_q[launch_slot];
      replay_o.keep   = '1;
      replay_o.last   = 1'b0;
      replay_o.dest   = dest_q[launch_slot];
      replay_o.poison = 1'b0;
    end
  end

  assign finish = out_valid && out_ready && out_beat.last;

  // Free a slot after its packet has left, or once a dropped slot has every
  // beat that was read for it, so that no late beat lands in a reused slot
  always_comb begin
    for (int unsigned s = 0; s < AheadSlots; s++) begin
      free_now[s] = (used_q[s] && dropped_q[s] && complete_q[s])
          || (finish && (replay_slot_q == AheadSlotW'(s)));
    end
  end

  // Slot state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
      complete_q <= '0;
      dropped_q <= '0;
      released_q <= '0;
      notice_valid_q <= 1'b0;
      fill_header_q <= 1'b1;
      fill_index_q <= '0;
      queue_count_q <= '0;
      active_q <= 1'b0;
      read_index_q <= '0;
      read_left_q <= '0;
      read_pending_q <= 1'b0;
      read_last_q <= 1'b0;
    end else begin
      for (int unsigned s = 0; s < AheadSlots; s++) begin
        if (free_now[s]) begin
          used_q[s] <= 1'b0;
          complete_q[s] <= 1'b0;
          dropped_q[s] <= 1'b0;
          released_q[s] <= 1'b0;
        end
        if ((drop_take && drop_match[s]) || (notice_take && notice_stale[s])
            || (work_take_i && work_put && work_stale[s])) begin
          dropped_q[s] <= 1'b1;
        end
        if (take && (hit_slot == AheadSlotW'(s))) begin
          released_q[s] <= 1'b1;
        end
        if (fill_last && (fill_slot_i == AheadSlotW'(s))) begin
          complete_q[s] <= 1'b1;
        end
      end
      if (notice_take && notice_wanted) begin
        used_q[free_slot] <= 1'b1;
        notice_valid_q <= 1'b1;
      end else if (seg_ready_i) begin
        notice_valid_q <= 1'b0;
      end

      // Fill
      if (fill_valid_i) begin
        if (fill_header_q) begin
          fill_header_q <= 1'b0;
          fill_index_q  <= '0;
        end else begin
          fill_index_q <= fill_index_q + 1'b1;
          if (fill_i.last) begin
            fill_header_q <= 1'b1;
          end
        end
      end

      // Release queue
      queue_count_q <= queue_count_q + ReleaseCountW'(queue_push) - ReleaseCountW'(queue_pop);

      // Replay
      if (launch) begin
        active_q <= 1'b1;
        read_index_q <= '0;
        read_left_q <= count_q[launch_slot];
      end else if (finish) begin
        active_q <= 1'b0;
      end
      read_pending_q <= read_go;
      read_last_q <= read_go && (read_left_q == CountW'(1));
      if (read_go) begin
        read_index_q <= read_index_q + 1'b1;
        read_left_q  <= read_left_q - 1'b1;
      end
    end
  end

  // Release queue entries
  always_ff @(posedge clk_i) begin
    if (queue_pop) begin
      for (int unsigned i = 0; i + 1 < AheadSlots; i++) begin
        queue_q[i] <= queue_q[i+1];
      end
    end
    if (queue_push) begin
      queue_q[32'(queue_count_q)-32'(queue_pop)] <= hit_slot;
    end
  end

  // Slot fields, loaded with their events only
  always_ff @(posedge clk_i) begin
    if (notice_take && notice_wanted) begin
      tag_q[free_slot] <= notice_i.tag;
      notice_seg_q <= first_seg;
    end
    if (fill_valid_i && fill_header_q) begin
      header_q[fill_slot_i] <= fill_i.data;
      dest_q[fill_slot_i]   <= fill_i.dest;
    end
    if (fill_last) begin
      count_q[fill_slot_i] <= CountW'(fill_index_q) + 1'b1;
    end
    if (launch) begin
      replay_slot_q <= launch_slot;
    end
  end

  assign busy_o = notice_valid_q || active_q || (queue_count_q != '0)
      || ((used_q & (~complete_q | dropped_q)) != '0);

  // Checks
  `TRM_ASSERT_STABLE_VALID(SegHeld_A, seg_valid_o, seg_ready_i, seg_o)
  `TRM_ASSERT_STABLE_VALID(ReplayHeld_A, replay_valid_o && active_q, replay_ready_i, replay_o)
  `TRM_ASSERT(FillIntoUsedSlot_A, fill_valid_i |-> used_q[fill_slot_i])
  `TRM_ASSERT(FillNotDone_A, fill_valid_i |-> !complete_q[fill_slot_i])
  `TRM_ASSERT(FillHeaderNotLast_A, (fill_valid_i && fill_header_q) |-> !fill_i.last)
  `TRM_ASSERT(OneHit_A, $onehot0(work_match & ~work_stale))
  `TRM_ASSERT(BypassTaken_A, launch_bypass |-> take)
  `TRM_ASSERT(ReleasedNotDropped_A, (released_q & dropped_q) == '0)
  `TRM_ASSERT(DropNotReleased_A, drop_take |-> (drop_released == '0))
  `TRM_ASSERT(QueueBounded_A, 32'(queue_count_q) <= AheadSlots)
  `TRM_ASSERT(QueuePushRoom_A, queue_push |-> (32'(queue_count_q) - 32'(queue_pop) < AheadSlots))
  `TRM_ASSERT(OutRoom_A, read_pending_q |-> out_in_ready)
  `TRM_ASSERT(ReplayWhole_A, launch |-> complete_q[launch_slot] && used_q[launch_slot])
  `TRM_ASSERT(ReplayCount_A, launch |-> (count_q[launch_slot] != '0))
  `TRM_COVER(HitBypass_C, launch_bypass && replay_ready_i)
  `TRM_COVER(HitQueued_C, launch_queued && replay_ready_i)
  `TRM_COVER(DropWhileReading_C, drop_take && ((drop_match & used_q & ~complete_q) != '0))
  `TRM_ASSERT_KNOWN(NoticeValidKnown_A, notice_valid_i)
  `TRM_ASSERT_KNOWN(DropValidKnown_A, drop_valid_i)

endmodule
