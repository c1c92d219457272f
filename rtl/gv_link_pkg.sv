// =============================================================================
// gv_link_pkg.sv : types of the lane receivers and open events
// =============================================================================

package gv_link_pkg;

  import gv_pkg::*;

  // ===========================================================================
  // Open events
  // ===========================================================================

  // One bit per open-event entry
  typedef logic [OPEN_EVENTS-1:0] event_mask_t;

  typedef logic [$clog2(READ_AT + 1)-1:0] event_age_t;
  typedef logic [$clog2(MARKER_SPACING)-1:0] marker_gap_t;

  // ===========================================================================
  // Frame stores
  // ===========================================================================

  typedef logic [$clog2(FRAME_SLOTS)-1:0] frame_slot_t;
  typedef logic [$clog2(FRAME_WORDS)-1:0] word_index_t;

  typedef enum logic [1:0] {
    SLOT_FREE = 2'd0,
    SLOT_FILL = 2'd1,
    SLOT_HELD = 2'd2,
    SLOT_DONE = 2'd3
  } slot_state_e;

endpackage
