// Tracker free list proof harness

module fv_trm_tracker_tags
  import trm_pkg::*;
#(
    parameter int unsigned Tags = 4
) (
    input logic     clk_i,
    input logic     rst_ni,
    input logic     clk_en_i,
    input logic     free_valid_i,
    input trm_tag_t free_i,
    input logic     tag_ready_i
);

  logic tag_valid;
  trm_tag_t tag;
  logic [Tags-1:0] out_q;

  // Hold reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb begin
    if (init_q) begin
      InitReset_M : assume (!rst_ni);
    end else begin
      NoLaterReset_M : assume (rst_ni);
    end
  end

  trm_tracker_tags #(
      .Tags(Tags)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clk_en_i    (clk_en_i),
      .free_valid_i(free_valid_i),
      .free_i      (free_i),
      .tag_valid_o (tag_valid),
      .tag_ready_i (tag_ready_i),
      .tag_o       (tag)
  );

  // Track the tags held outside the free list
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
    end else begin
      if (tag_valid && tag_ready_i) begin
        out_q[tag.tag] <= 1'b1;
      end
      if (free_valid_i) begin
        out_q[free_i.tag] <= 1'b0;
      end
    end
  end

  // Return only tags that are out
  always_comb begin
    if (!init_q) begin
      ReturnOnlyOut_M : assume (!free_valid_i || out_q[free_i.tag]);
      ReturnInRange_M : assume (32'(free_i.tag) < Tags);
    end
  end

  // Count hand-outs up to one past the fresh tags
  logic [TagW+1:0] handed_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handed_q <= '0;
    end else if (tag_valid && tag_ready_i && (handed_q <= (TagW + 2)'(Tags))) begin
      handed_q <= handed_q + 1'b1;
    end
  end

  // Reach the hand-out of a returned tag
  always_comb begin
    if (rst_ni && !init_q) begin
      ReturnedPath_C : cover (handed_q > (TagW + 2)'(Tags));
    end
  end

endmodule
