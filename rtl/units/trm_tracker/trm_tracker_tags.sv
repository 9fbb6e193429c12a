// Tracker free list

`include "trm_assert.svh"

module trm_tracker_tags
  import trm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clk_en_i,

    // returned tags, generation already advanced
    input logic     free_valid_i,
    input trm_tag_t free_i,

    // free tags to the ordering unit
    output logic     tag_valid_o,
    input  logic     tag_ready_i,
    output trm_tag_t tag_o
);

  localparam int unsigned FreshW = TagW + 1;
  localparam logic [FreshW-1:0] FreshEnd = FreshW'(NumTags);
  localparam int unsigned FreeCountW = $clog2(NumTags + 1);

  logic [FreshW-1:0] fresh_q, fresh_d;
  logic tag_valid_q, tag_valid_d;
  trm_tag_t tag_q;
  logic tag_load;
  logic take_fresh;
  logic take_returned;

  logic returned_valid;
  logic returned_ready;
  logic returned_push_ready;
  trm_tag_t returned_tag;
  logic [FreeCountW-1:0] returned_count;

  // Returned tags wait here in the order they came back
  trm_fifo_ram #(
      .Width($bits(trm_tag_t)),
      .Depth(NumTags)
  ) u_returned (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (free_valid_i),
      .in_ready_o (returned_push_ready),
      .in_data_i  (free_i),
      .out_valid_o(returned_valid),
      .out_ready_i(returned_ready),
      .out_data_o (returned_tag),
      .count_o    (returned_count)
  );

  // Refill the offer when it is empty or taken
  assign tag_load = !tag_valid_q || (tag_valid_o && tag_ready_i);
  assign take_fresh = tag_load && (fresh_q != FreshEnd);
  assign take_returned = tag_load && (fresh_q == FreshEnd) && returned_valid;
  assign returned_ready = take_returned;

  always_comb begin
    fresh_d = fresh_q;
    tag_valid_d = tag_valid_q;
    if (take_fresh) begin
      fresh_d = fresh_q + 1'b1;
    end
    if (tag_load) begin
      tag_valid_d = take_fresh || take_returned;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
      tag_valid_q <= 1'b0;
    end else begin
      fresh_q <= fresh_d;
      tag_valid_q <= tag_valid_d;
    end
  end

  // Never-used tags start at generation zero
  always_ff @(posedge clk_i) begin
    if (take_fresh) begin
      tag_q <= '{gen: '0, tag: fresh_q[TagW-1:0]};
    end else if (take_returned) begin
      tag_q <= returned_tag;
    end
  end

  assign tag_valid_o = tag_valid_q && clk_en_i;
  assign tag_o = tag_q;

  // Checks
  `TRM_ASSERT(ReturnNeverOverflows_A, free_valid_i |-> returned_push_ready)
  `TRM_ASSERT(ReturnedBounded_A, 32'(returned_count) <= NumTags)
  `TRM_ASSERT(FreshInRange_A, fresh_q <= FreshEnd)
  `TRM_ASSERT_STABLE_VALID(TagHeld_A, tag_valid_o, tag_ready_i, tag_o)
  `TRM_ASSERT_KNOWN(FreeValidKnown_A, free_valid_i)

endmodule
