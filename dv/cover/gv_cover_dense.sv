// =============================================================================
// gv_cover_dense.sv : cover points of the 12-lane input
// =============================================================================

module gv_cover_dense
  import gv_pkg::*;
(
  input logic                              i_clk,
  input logic                              i_rst_n,
  input logic                              i_valid,
  input lane_flags_t [LANES_MAX-1:0]       i_flags,
  input logic        [LANES_MAX-1:0]       i_good,
  input logic        [SLOTS_MAX-1:0][63:0] i_words
);

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // ===========================================================================
  // Lane groups
  // ===========================================================================

  localparam logic [LANES_MAX-1:0] TRACK_MASK = LANES_MAX'(((1 << TRACK_LANES) - 1) << TRACK_LANE0);
  localparam logic [LANES_MAX-1:0] OBJECT_MASK = ~TRACK_MASK;

  logic        [LANES_MAX-1:0] crc_only;
  logic        [LANES_MAX-1:0] flagged;
  int unsigned                 crc_pairs;

  always_comb begin
    crc_pairs = 0;
    for (int l = 0; l < LANES_MAX; l++) begin
      flagged[l]  = i_flags[l] != '0;
      crc_only[l] = i_flags[l].crc && !i_flags[l].tag;
      if (OBJECT_MASK[l] && crc_only[l]) crc_pairs++;
    end
  end

  // ===========================================================================
  // Slots at the aligned read
  // ===========================================================================

  // Type of each slot of the 96-slot map, and one pT shared by every slot
  logic equal_pt;

  always_comb begin
    equal_pt = 1'b1;
    for (int s = 0; s < SLOTS_MAX; s++) begin
      automatic logic [2:0] slot_type;
      slot_type = s < 32 ? 3'd1 : s < 56 ? 3'd2 : s < 72 ? 3'd3 : s < 88 ? 3'd4 : 3'd5;
      if (!i_words[s][63] || (i_words[s][62:60] != slot_type) || (i_words[s][59:44] != i_words[0][59:44]))
        equal_pt = 1'b0;
    end
  end

  // ===========================================================================
  // Points
  // ===========================================================================

  c_all_lanes_good :
  cover property (i_valid && (i_good == '1));

  // Standard frames on every object lane, read as dense frames
  c_object_lanes_crc :
  cover property (i_valid && ((crc_only & OBJECT_MASK) == OBJECT_MASK) && ((i_good & TRACK_MASK) == TRACK_MASK));

  // Two object lanes with exchanged frames, every other lane good
  c_exchanged_pair :
  cover property (i_valid && (crc_pairs == 2) && ((flagged & ~crc_only) == '0) &&
                  ((i_good | crc_only) == '1));

  c_all_slots_equal_pt :
  cover property (i_valid && (i_good == '1) && equal_pt);

endmodule

bind gv_link_align gv_cover_dense u_cover_dense (
  .i_clk  (i_clk),
  .i_rst_n(i_rst_n),
  .i_valid(o_evt.info.valid),
  .i_flags(o_evt.info.lane_flags),
  .i_good (o_evt.lane_good),
  .i_words(o_evt.words)
);
