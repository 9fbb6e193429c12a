// Put write responses and segment entries

`include "trm_assert.svh"

module trm_target_memory_put_resp
  import trm_pkg::*;
  import trm_target_memory_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clk_en_i,

    // Entry of a segment, opened with its first burst
    output logic                  free_seg_valid_o,
    output logic [ WriteSegW-1:0] free_seg_o,
    input  logic                  seg_alloc_i,
    input  logic [  RspSlotW-1:0] seg_slot_i,
    input  logic                  seg_signal_i,
    input  logic [SegBurstsW-1:0] seg_bursts_i,

    // Host write responses
    input  logic        wr_rsp_valid_i,
    output logic        wr_rsp_ready_o,
    input  trm_wr_rsp_t wr_rsp_i,

    // Grant of each answered burst
    output logic               rel_valid_o,
    input  logic               rel_ready_i,
    output logic [LockIdW-1:0] rel_id_o,

    // Segments written
    output logic         done_valid_o,
    input  logic         done_ready_i,
    output trm_tm_done_t done_o,
    output logic         done_signal_o,

    output logic busy_o
);

  // One done entry per segment, because a segment keeps its entry until its
  // done entry leaves
  localparam int unsigned DoneFifoDepth = WriteSegs;

  typedef struct packed {
    logic [WriteSegW-1:0] seg;
    logic                 signal;
    trm_tm_done_t         done;
  } done_entry_t;

  logic           [               RspSlotW-1:0] seg_slot_q      [WriteSegs];
  logic                                         seg_signal_q    [WriteSegs];
  logic           [             SegBurstsW-1:0] seg_left_q      [WriteSegs];
  logic                                         seg_error_q     [WriteSegs];
  logic           [              WriteSegs-1:0] seg_busy_q;
  logic           [              WriteSegs-1:0] seg_busy_d;
  logic                                         seg_free;
  logic           [              WriteSegW-1:0] seg_free_idx;

  trm_tm_wr_tag_t                               rsp_tag;
  logic                                         rsp_fire;
  logic                                         rsp_error;
  logic                                         rsp_complete;
  logic                                         rsp_last;
  logic                                         done_fifo_ready;
  logic                                         done_pop;
  trm_tm_done_t                                 done_new;
  done_entry_t                                  done_in;
  done_entry_t                                  done_head;
  logic           [$clog2(DoneFifoDepth+1)-1:0] done_count;

  // Take entries never used since reset first, then freed ones in the order
  // they were freed, because a search of 128 entries is too slow here
  logic           [                WriteSegW:0] fresh_seg_q;
  logic                                         fresh_seg_left;
  logic                                         freed_valid;
  logic           [              WriteSegW-1:0] freed_seg;
  logic                                         freed_ready;
  logic           [                WriteSegW:0] freed_count;

  assign fresh_seg_left = (fresh_seg_q != (WriteSegW + 1)'(WriteSegs));

  // Return a freed entry a cycle later, off the response lookup's path
  logic                 seg_freed_q;
  logic [WriteSegW-1:0] seg_freed_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_freed_q <= 1'b0;
    end else begin
      seg_freed_q <= seg_free;
    end
  end

  always_ff @(posedge clk_i) begin
    if (seg_free) begin
      seg_freed_idx_q <= seg_free_idx;
    end
  end

  trm_fifo #(
      .Width(WriteSegW),
      .Depth(WriteSegs)
  ) u_free_seg_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (seg_freed_q),
      .in_ready_o (freed_ready),
      .in_data_i  (seg_freed_idx_q),
      .out_valid_o(freed_valid),
      .out_ready_i(seg_alloc_i && !fresh_seg_left),
      .out_data_o (freed_seg),
      .count_o    (freed_count)
  );

  assign free_seg_valid_o = fresh_seg_left || freed_valid;
  assign free_seg_o = fresh_seg_left ? fresh_seg_q[WriteSegW-1:0] : freed_seg;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_seg_q <= '0;
    end else if (seg_alloc_i && fresh_seg_left) begin
      fresh_seg_q <= fresh_seg_q + 1'b1;
    end
  end

  // Register each response before the table update, which is too long a path
  // behind the port
  // A response waits only for the grant return, which the atomic unit takes
  // in every enabled cycle. The done queue has an entry for every segment.
  logic        rsp_valid_q;
  trm_wr_rsp_t rsp_q;
  logic        rsp_take;

  assign rsp_fire = rsp_valid_q && rel_ready_i;
  assign wr_rsp_ready_o = clk_en_i && rel_ready_i;
  assign rsp_take = wr_rsp_valid_i && wr_rsp_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else if (rsp_take) begin
      rsp_valid_q <= 1'b1;
    end else if (rsp_fire) begin
      rsp_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_take) begin
      rsp_q <= wr_rsp_i;
    end
  end

  assign rsp_tag = trm_tm_wr_tag_t'(rsp_q.tag);
  assign rsp_error = rsp_q.resp[1];
  // Count down the bursts left, so that the last is found from one entry
  assign rsp_complete = (seg_left_q[rsp_tag.seg] == SegBurstsW'(1));
  assign rsp_last = rsp_fire && rsp_complete;

  // Free a segment's entry as its done entry leaves
  assign done_pop = done_valid_o && done_ready_i;
  assign seg_free = done_pop;
  assign seg_free_idx = done_head.seg;

  always_comb begin
    done_new.slot   = seg_slot_q[rsp_tag.seg];
    done_new.status = (seg_error_q[rsp_tag.seg] || rsp_error) ? ST_TARGET_WRITE : ST_OK;
  end

  always_comb begin
    seg_busy_d = seg_busy_q;
    if (seg_alloc_i) begin
      seg_busy_d[free_seg_o] = 1'b1;
    end
    if (seg_free) begin
      seg_busy_d[seg_free_idx] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_busy_q <= '0;
    end else begin
      seg_busy_q <= seg_busy_d;
    end
  end

  // Each field has one writer: allocation or the response of one of its bursts
  for (genvar s = 0; s < WriteSegs; s++) begin : g_seg
    logic alloc_here;
    logic rsp_here;
    assign alloc_here = seg_alloc_i && (free_seg_o == WriteSegW'(s));
    assign rsp_here   = rsp_fire && (rsp_tag.seg == WriteSegW'(s));

    always_ff @(posedge clk_i) begin
      if (alloc_here) begin
        seg_slot_q[s]   <= seg_slot_i;
        seg_signal_q[s] <= seg_signal_i;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        seg_left_q[s]  <= '0;
        seg_error_q[s] <= 1'b0;
      end else if (alloc_here) begin
        seg_left_q[s]  <= seg_bursts_i;
        seg_error_q[s] <= 1'b0;
      end else if (rsp_here) begin
        seg_left_q[s]  <= seg_left_q[s] - 1'b1;
        seg_error_q[s] <= seg_error_q[s] || rsp_error;
      end
    end
  end

  // Return the burst's grant
  assign rel_valid_o = rsp_fire;
  assign rel_id_o = rsp_tag.lock;

  // Queue written segments
  assign done_in.seg = rsp_tag.seg;
  assign done_in.signal = seg_signal_q[rsp_tag.seg];
  assign done_in.done = done_new;

  trm_fifo_ram #(
      .Width($bits(done_entry_t)),
      .Depth(DoneFifoDepth)
  ) u_done_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rsp_last),
      .in_ready_o (done_fifo_ready),
      .in_data_i  (done_in),
      .out_valid_o(done_valid_o),
      .out_ready_i(done_ready_i),
      .out_data_o (done_head),
      .count_o    (done_count)
  );

  assign done_o = done_head.done;
  assign done_signal_o = done_head.signal;

  logic unused_fields;
  assign unused_fields = ^{rsp_tag.unused, freed_count};

  assign busy_o = (seg_busy_q != '0) || done_valid_o || rsp_valid_q || seg_freed_q;

  // Checks
  `TRM_ASSERT_STABLE_VALID(DoneHeld_A, done_valid_o, done_ready_i, done_o)
  `TRM_ASSERT(ResponseTakenWhenFree_A, rsp_take |-> (!rsp_valid_q || rsp_fire))
  `TRM_ASSERT(DoneNeverOverflows_A, rsp_last |-> done_fifo_ready)
  `TRM_ASSERT(DoneOfBusySegment_A, done_valid_o |-> seg_busy_q[done_head.seg])
  `TRM_ASSERT(DoneWithinSegments_A, 32'(done_count) <= 32'($countones(seg_busy_q)))
  `TRM_ASSERT(ResponseForBusySegment_A, rsp_fire |-> seg_busy_q[rsp_tag.seg])
  `TRM_ASSERT(ResponseWithinBursts_A, rsp_fire |-> (seg_left_q[rsp_tag.seg] != '0))
  `TRM_ASSERT(AllocWithEntry_A, seg_alloc_i |-> free_seg_valid_o)
  `TRM_ASSERT_KNOWN(WrRspValidKnown_A, wr_rsp_valid_i)
  `TRM_PROVE(FreedSegmentsFit_A, !seg_freed_q || freed_ready)
  `TRM_PROVE(SegmentsCounted_A, 32'($countones(seg_busy_q)
             ) + 32'(freed_count) + 32'(seg_freed_q) == 32'(fresh_seg_q))
  `TRM_PROVE(AllocOfFreeSegment_A, !seg_alloc_i || !seg_busy_q[free_seg_o])

endmodule
