// Target front end types

package trm_target_frontend_pkg;

  import trm_pkg::*;

  localparam int unsigned TfeLaneW = $clog2(BeatBytes);
  localparam int unsigned TfeBeatW = $clog2(MaxSegBytes) - TfeLaneW + 1;

  // Lanes and beats that a put segment's payload must have
  typedef struct packed {
    logic [TfeBeatW-1:0] last_beat;
    logic [TfeLaneW-1:0] last_lane;
    logic [TfeLaneW-1:0] first_lane;
  } trm_tfe_shape_t;

  // Fate of a packet's payload beats, and the detail of a fault in them
  typedef struct packed {
    logic           forward;
    trm_tfe_shape_t shape;
    logic [31:0]    info;
  } trm_tfe_decision_t;

  // Add one to a page number four bits at a time, each group taking its carry
  // from the groups below, with the carry out on top. A carry that ripples
  // through every bit misses the clock.
  localparam int unsigned TfePageW = AddrW - $clog2(MaxSegBytes);
  localparam int unsigned TfeGroupW = 4;

  function automatic logic [TfePageW:0] tfe_next_page(logic [TfePageW-1:0] page);
    logic [TfePageW-1:0] next;
    logic                carry;
    carry = 1'b1;
    for (int unsigned lsb = 0; lsb < TfePageW; lsb += TfeGroupW) begin
      next[lsb+:TfeGroupW] = carry ? (page[lsb+:TfeGroupW] + 1'b1) : page[lsb+:TfeGroupW];
      carry = carry && (&page[lsb+:TfeGroupW]);
    end
    return {carry, next};
  endfunction

endpackage
