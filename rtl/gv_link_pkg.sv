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

  // Object words kept per frame slot
  function automatic int unsigned stored_words(input frame_e format);
    return format == FRAME_DENSE ? DENSE_WORDS : OBJ_WORDS;
  endfunction

  // ===========================================================================
  // Dense frame
  // ===========================================================================

  // Bits 19:16 of words 0 to 3 carry the tag and of words 4 to 7 the CRC, one
  // nibble per word from the most significant down
  localparam int unsigned DENSE_FIELD_LSB = 16;
  localparam int unsigned DENSE_FIELD_W = 4;

  typedef logic [DENSE_FIELD_W-1:0] dense_field_t;

  // CRC-16 over the lane number, which opens a dense frame
  function automatic logic [15:0] crc16_lane(input logic [15:0] crc_in,
                                             input logic [LANE_ID_W-1:0] lane);
    logic [15:0] crc;
    crc = crc_in;
    for (int i = LANE_ID_W - 1; i >= 0; i--) begin
      crc = {crc[14:0], 1'b0} ^ ((crc[15] ^ lane[i]) ? CRC_POLY : 16'h0000);
    end
    return crc;
  endfunction

  // CRC-16 over a word of dense words 4 to 7, bits 63:20 then 15:0
  function automatic logic [15:0] crc16_dense(input logic [15:0] crc_in, input logic [63:0] data);
    logic [15:0] crc;
    crc = crc_in;
    for (int i = 63; i >= 0; i--) begin
      if (i < DENSE_FIELD_LSB || i >= DENSE_FIELD_LSB + DENSE_FIELD_W) begin
        crc = {crc[14:0], 1'b0} ^ ((crc[15] ^ data[i]) ? CRC_POLY : 16'h0000);
      end
    end
    return crc;
  endfunction

endpackage
