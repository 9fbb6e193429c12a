// Tracker free list

`include "trm_assert.svh"

module trm_tracker_tags
  import trm_pkg::*;
#(
    parameter int unsigned Tags = NumTags
) (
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
  localparam logic [FreshW-1:0] FreshEnd = FreshW'(Tags);
  localparam int unsigned ListDepth = Tags / 2;
  localparam int unsigned ListCountW = $clog2(ListDepth + 1);
  localparam int unsigned FreeCountW = $clog2(Tags + 1);
  // The return lists fit in flops, which cost less than macros of their size
  localparam int unsigned QueueFlopBits = 16 * 1024;

  logic [FreshW-1:0] fresh_q, fresh_d;
  logic tag_valid_q, tag_valid_d;
  trm_tag_t tag_q;
  logic tag_load;
  logic take_fresh;
  logic take_returned;

  logic [1:0] list_push_ready;
  logic [1:0] list_valid;
  logic [1:0] list_pop;
  trm_tag_t [1:0] list_head;
  logic [1:0][ListCountW-1:0] list_count;
  logic [FreeCountW-1:0] returned_count;
  logic last_bank_q;
  logic turn;
  logic pick;
  trm_tag_t returned_tag;

  // Returned tags wait by entry bank, in the order they came back
  for (genvar b = 0; b < 2; b++) begin : g_list
    trm_fifo_ram #(
        .Width   ($bits(trm_tag_t)),
        .Depth   (ListDepth),
        .FlopBits(QueueFlopBits)
    ) u_returned (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (free_valid_i && (free_i.tag[0] == 1'(b))),
        .in_ready_o (list_push_ready[b]),
        .in_data_i  (free_i),
        .out_valid_o(list_valid[b]),
        .out_ready_i(list_pop[b]),
        .out_data_o (list_head[b]),
        .count_o    (list_count[b])
    );
  end

  assign returned_count = FreeCountW'(list_count[0]) + FreeCountW'(list_count[1]);

  // Hand out the banks in turn, and the other bank when the turn's list is
  // empty
  assign turn = !last_bank_q;
  assign pick = list_valid[turn] ? turn : !turn;
  assign returned_tag = list_head[pick];

  // Refill the offer when it is empty or taken
  assign tag_load = !tag_valid_q || (tag_valid_o && tag_ready_i);
  assign take_fresh = tag_load && (fresh_q != FreshEnd);
  assign take_returned = tag_load && (fresh_q == FreshEnd) && (list_valid != '0);
  assign list_pop[0] = take_returned && !pick;
  assign list_pop[1] = take_returned && pick;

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
      last_bank_q <= 1'b1;
    end else begin
      fresh_q <= fresh_d;
      tag_valid_q <= tag_valid_d;
      if (take_fresh) begin
        last_bank_q <= fresh_q[0];
      end else if (take_returned) begin
        last_bank_q <= pick;
      end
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
  `TRM_ASSERT(ReturnNeverOverflows_A, free_valid_i |-> list_push_ready[free_i.tag[0]])
  `TRM_ASSERT(ListHeadInBank_A, take_returned |-> (returned_tag.tag[0] == pick))
  `TRM_ASSERT(ReturnedBounded_A, 32'(returned_count) <= Tags)
  `TRM_ASSERT(FreshInRange_A, fresh_q <= FreshEnd)
  `TRM_ASSERT_STABLE_VALID(TagHeld_A, tag_valid_o, tag_ready_i, tag_o)
  `TRM_ASSERT_KNOWN(FreeValidKnown_A, free_valid_i)

  // Tag ownership, also proved formally
`ifndef SYNTHESIS
  logic [Tags-1:0] owned_q;
  logic [1:0] offer_wait_q;
  logic handed;
  logic tag_left;

  // Mark a tag owned from its return or first offer until it is handed out
  assign handed   = tag_valid_o && tag_ready_i;
  assign tag_left = (fresh_q != FreshEnd) || (returned_count != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
      offer_wait_q <= '0;
    end else begin
      if (handed) begin
        owned_q[tag_o.tag] <= 1'b0;
      end
      if (take_fresh) begin
        owned_q[fresh_q[TagW-1:0]] <= 1'b1;
      end
      if (free_valid_i) begin
        owned_q[free_i.tag] <= 1'b1;
      end
      offer_wait_q <= (tag_left && !tag_valid_q) ? offer_wait_q + 2'd1 : 2'd0;
    end
  end
`endif

  `TRM_PROVE(ReturnedTagWasOut_A,
             !free_valid_i || (!owned_q[free_i.tag] && ({1'b0, free_i.tag} < fresh_q)))
  `TRM_PROVE(HandedTagOwned_A, !handed || owned_q[tag_o.tag])
  `TRM_PROVE(OwnedTagsHeld_A, 32'($countones(owned_q)) == 32'(returned_count) + 32'(tag_valid_q))
  `TRM_PROVE(OfferWithinOneCycle_A, offer_wait_q <= 2'd1)

  // Hand-out progress, in cycles that the ordering unit takes a tag. A tag
  // held here waits behind at most every other tag.
`ifndef SYNTHESIS
  localparam int unsigned HandOutBound = Tags;
  localparam int unsigned HandOutWaitW = $clog2(HandOutBound + 2);

  logic [Tags-1:0][HandOutWaitW-1:0] hand_out_wait_q;
  logic [Tags-1:0] hand_out_late;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < Tags; t++) begin
        hand_out_wait_q[t] <= '0;
      end
    end else begin
      for (int unsigned t = 0; t < Tags; t++) begin
        if (!owned_q[t]) begin
          hand_out_wait_q[t] <= '0;
        end else if (tag_ready_i && clk_en_i
                     && (hand_out_wait_q[t] <= HandOutWaitW'(HandOutBound))) begin
          hand_out_wait_q[t] <= hand_out_wait_q[t] + 1'b1;
        end
      end
    end
  end

  for (genvar t = 0; t < Tags; t++) begin : g_hand_out
    assign hand_out_late[t] = (hand_out_wait_q[t] > HandOutWaitW'(HandOutBound));
  end
`endif

  `TRM_PROVE(HandOutWithinBound_A, hand_out_late == '0)

endmodule
