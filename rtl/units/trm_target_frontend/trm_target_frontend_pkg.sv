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

endpackage
