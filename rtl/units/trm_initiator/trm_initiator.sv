// Initiator engine

`include "trm_assert.svh"

module trm_initiator
  import trm_pkg::*;
  import trm_initiator_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 clk_en_i,
    output logic                 idle_o,
    output trm_err_t             err_o,
    input  logic     [NodeW-1:0] node_id_i,

    input  logic      work_valid_i,
    output logic      work_ready_o,
    input  trm_work_t work_i,

    // parked puts to read ahead, and parked operations dropped
    input  logic       notice_valid_i,
    output logic       notice_ready_o,
    input  trm_issue_t notice_i,
    input  logic       drop_valid_i,
    output logic       drop_ready_o,
    input  trm_tag_t   drop_i,

    output logic        src_req_valid_o,
    input  logic        src_req_ready_i,
    output trm_rd_req_t src_req_o,

    input  logic         src_data_valid_i,
    output logic         src_data_ready_o,
    input  trm_rd_data_t src_data_i,

    output logic      req_tx_valid_o,
    input  logic      req_tx_ready_i,
    output trm_axis_t req_tx_o
);

  // Put plans cover the reads that the host port lets us keep in flight
  localparam int unsigned PutPlans = 32;
  localparam int unsigned ShortPackets = 2;

  logic segment_work_ready, segment_busy;
  logic seg_valid, seg_ready;
  trm_ini_seg_t seg;
  logic short_in_valid, short_in_ready, short_out_valid, short_out_ready;
  trm_ini_short_t short_in, short_out;
  logic read_req_valid, read_busy;
  logic plan_in_valid, plan_in_ready, plan_out_valid, plan_out_ready;
  trm_ini_put_t plan_in, plan_out;
  logic [$clog2(PutPlans+1)-1:0] plan_count;
  logic [$clog2(ShortPackets+1)-1:0] short_count;
  logic build_src_ready, build_busy;
  logic beat_valid, beat_ready;
  trm_axis_t beat;
  logic beat_ahead;
  logic [AheadSlotW-1:0] beat_slot;
  logic build_beat_ready, build_tx_valid, build_tx_go, build_open_q;
  logic ahead_seg_valid, ahead_seg_ready;
  trm_ini_seg_t ahead_seg;
  logic read_seg_valid, read_seg_ready;
  trm_ini_seg_t read_seg;
  logic hit, work_take, replay_valid, replay_ready, replay_claim, replay_go, ahead_busy;
  trm_axis_t replay;
  logic notice_ready, drop_ready;
  logic direct_valid, direct_ready, direct_go;
  trm_ini_short_t direct;
  logic tx_in_valid;
  trm_axis_t tx_in;
  logic tx_valid;
  logic build_err_valid;
  trm_pkt_tag_t build_err_tag;
  trm_err_t err_q;
  logic running_q;
  logic enabled;

  // Offer no ready before the first edge after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  assign enabled = clk_en_i && running_q;

  // Cut operations into segments
  trm_initiator_segment u_segment (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .node_id_i     (node_id_i),
      .work_valid_i  (work_valid_i && enabled),
      .work_ready_o  (segment_work_ready),
      .work_i        (work_i),
      .skip_first_i  (hit),
      .put_valid_o   (seg_valid),
      .put_ready_i   (seg_ready),
      .put_o         (seg),
      .short_valid_o (short_in_valid),
      .short_ready_i (short_in_ready),
      .short_o       (short_in),
      .direct_valid_o(direct_valid),
      .direct_ready_i(direct_ready),
      .direct_o      (direct),
      .busy_o        (segment_busy)
  );

  assign work_ready_o = segment_work_ready && enabled;
  assign work_take = work_valid_i && work_ready_o;

  // Read ahead the first packet of parked puts
  trm_initiator_ahead u_ahead (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enabled_i     (enabled),
      .notice_valid_i(notice_valid_i),
      .notice_ready_o(notice_ready),
      .notice_i      (notice_i),
      .drop_valid_i  (drop_valid_i),
      .drop_ready_o  (drop_ready),
      .drop_i        (drop_i),
      .seg_valid_o   (ahead_seg_valid),
      .seg_ready_i   (ahead_seg_ready),
      .seg_o         (ahead_seg),
      .fill_valid_i  (beat_valid && beat_ahead),
      .fill_i        (beat),
      .fill_slot_i   (beat_slot),
      .work_valid_i  (work_valid_i && enabled),
      .work_i        (work_i),
      .work_take_i   (work_take),
      .hit_o         (hit),
      .boundary_i    (!build_open_q),
      .bypass_ok_i   (!build_open_q && !build_tx_valid && !segment_busy),
      .replay_valid_o(replay_valid),
      .replay_ready_i(replay_ready),
      .replay_o      (replay),
      .claim_o       (replay_claim),
      .busy_o        (ahead_busy)
  );

  assign notice_ready_o = notice_ready;
  assign drop_ready_o = drop_ready;

  // Give first segments of parked puts the read path first, so that the later
  // segments of a released put never pass its first
  assign read_seg_valid = ahead_seg_valid || seg_valid;
  assign read_seg = ahead_seg_valid ? ahead_seg : seg;
  assign ahead_seg_ready = read_seg_ready;
  assign seg_ready = read_seg_ready && !ahead_seg_valid;

  // Issue source reads ahead of packet build
  trm_initiator_read u_read (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .seg_valid_i    (read_seg_valid),
      .seg_ready_o    (read_seg_ready),
      .seg_i          (read_seg),
      .src_req_valid_o(read_req_valid),
      .src_req_ready_i(src_req_ready_i && clk_en_i),
      .src_req_o      (src_req_o),
      .desc_valid_o   (plan_in_valid),
      .desc_ready_i   (plan_in_ready),
      .desc_o         (plan_in),
      .busy_o         (read_busy)
  );

  assign src_req_valid_o = read_req_valid && clk_en_i;

  // Queue put plans and short packets for packet build
  trm_fifo_ram #(
      .Width($bits(trm_ini_put_t)),
      .Depth(PutPlans)
  ) u_plan_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (plan_in_valid),
      .in_ready_o (plan_in_ready),
      .in_data_i  (plan_in),
      .out_valid_o(plan_out_valid),
      .out_ready_i(plan_out_ready),
      .out_data_o (plan_out),
      .count_o    (plan_count)
  );

  trm_fifo #(
      .Width($bits(trm_ini_short_t)),
      .Depth(ShortPackets)
  ) u_short_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (short_in_valid),
      .in_ready_o (short_in_ready),
      .in_data_i  (short_in),
      .out_valid_o(short_out_valid),
      .out_ready_i(short_out_ready),
      .out_data_o (short_out),
      .count_o    (short_count)
  );

  // Build packets and rotate payload into remote lanes
  trm_initiator_build u_build (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .node_id_i       (node_id_i),
      .put_valid_i     (plan_out_valid),
      .put_ready_o     (plan_out_ready),
      .put_i           (plan_out),
      .short_valid_i   (short_out_valid),
      .short_ready_o   (short_out_ready),
      .short_i         (short_out),
      .src_data_valid_i(src_data_valid_i && enabled),
      .src_data_ready_o(build_src_ready),
      .src_data_i      (src_data_i),
      .beat_valid_o    (beat_valid),
      .beat_ready_i    (build_beat_ready),
      .beat_o          (beat),
      .beat_ahead_o    (beat_ahead),
      .beat_slot_o     (beat_slot),
      .err_valid_o     (build_err_valid),
      .err_tag_o       (build_err_tag),
      .busy_o          (build_busy)
  );

  assign src_data_ready_o = build_src_ready && enabled;

  // Share the request channel between packet build, read-ahead packets and
  // direct packets, switching only between packets. A released read-ahead
  // packet goes ahead of a built one that waits.
  assign build_tx_valid = beat_valid && !beat_ahead;
  assign replay_ready = beat_ready && (replay_claim || !build_open_q);
  assign replay_go = replay_valid && replay_ready;
  assign build_beat_ready = beat_ahead || (beat_ready && !replay_claim);
  assign build_tx_go = build_tx_valid && build_beat_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      build_open_q <= 1'b0;
    end else if (build_tx_go) begin
      build_open_q <= !beat.last;
    end
  end

  // Send an inline put or atomic straight to the output register when no
  // packet is open or waiting at the output, so that a put released by a
  // fence leaves in the cycle after its work. It may pass packets of other
  // operations still queued for build, which are unordered against it.
  assign direct_ready = beat_ready && !build_open_q && !build_tx_valid && !replay_claim;
  assign direct_go = direct_valid && direct_ready;

  assign tx_in_valid = replay_go || build_tx_go || direct_go;
  always_comb begin
    if (replay_go) begin
      tx_in = replay;
    end else if (build_tx_valid) begin
      tx_in = beat;
    end else begin
      tx_in.data   = direct.data;
      tx_in.keep   = '1;
      tx_in.last   = 1'b1;
      tx_in.dest   = direct.dest;
      tx_in.poison = 1'b0;
    end
  end

  // Cut the ready path from the request channel
  trm_skid #(
      .Width($bits(trm_axis_t))
  ) u_tx_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (tx_in_valid),
      .in_ready_o (beat_ready),
      .in_data_i  (tx_in),
      .out_valid_o(tx_valid),
      .out_ready_i(req_tx_ready_i && clk_en_i),
      .out_data_o (req_tx_o)
  );

  assign req_tx_valid_o = tx_valid && clk_en_i;

  // Report source read errors
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else if (build_err_valid || err_q.valid) begin
      err_q.valid <= build_err_valid;
      err_q.unit  <= UNIT_INITIATOR;
      err_q.code  <= ST_SOURCE_READ;
      err_q.info  <= 32'(build_err_tag);
    end
  end

  assign err_o = err_q;

  // Idle when nothing is held anywhere
  assign idle_o = !segment_busy && !read_busy && (plan_count == '0) && (short_count == '0)
      && !build_busy && !ahead_busy && !tx_valid && !err_q.valid;

  // Checks
  `TRM_ASSERT_STABLE_VALID(TxHeld_A, req_tx_valid_o, req_tx_ready_i, req_tx_o)
  `TRM_ASSERT_STABLE_VALID(ReadHeld_A, src_req_valid_o, src_req_ready_i, src_req_o)
  `TRM_ASSERT(TxKnown_A, req_tx_valid_o |-> !$isunknown(req_tx_o))
  `TRM_ASSERT(ReadKnown_A, src_req_valid_o |-> !$isunknown(src_req_o))
  `TRM_ASSERT(IdleMeansQuiet_A, idle_o |-> (!req_tx_valid_o && !src_req_valid_o))
  `TRM_ASSERT(DirectAlone_A, direct_go |-> !build_tx_valid && !replay_go)
  `TRM_ASSERT(OneSource_A, !(replay_go && build_tx_go))
  `TRM_ASSERT(NoticeReadyGated_A, notice_ready_o |-> clk_en_i)
  `TRM_ASSERT(DropReadyGated_A, drop_ready_o |-> clk_en_i)
  `TRM_COVER(DirectPacket_C, direct_go)
  `TRM_ASSERT_KNOWN(WorkValidKnown_A, work_valid_i)
  `TRM_ASSERT_KNOWN(TxReadyKnown_A, req_tx_ready_i)

endmodule
