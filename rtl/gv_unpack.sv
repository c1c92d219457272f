// =============================================================================
// gv_unpack.sv : slot decode into typed objects
// =============================================================================

module gv_unpack
  import gv_pkg::*;
#(
  parameter int unsigned OBJ_LANES = OBJ_LANES_STD
) (
  input  logic          i_clk,
  input  logic          i_rst_n,
  input  aligned_evt_t  i_evt,
  output evt_info_t     o_info,
  output unpacked_evt_t o_obj
);

  localparam int unsigned WORDS = lane_words(OBJ_LANES);
  localparam int unsigned SLOTS = slot_count(OBJ_LANES);
  localparam int unsigned JETS = jet_count(OBJ_LANES);
  localparam int unsigned EGAM = egam_count(OBJ_LANES);
  localparam int unsigned MUON = muon_count(OBJ_LANES);
  localparam int unsigned TAU = tau_count(OBJ_LANES);
  localparam int unsigned SLOT_EGAM0 = slot_egam0(OBJ_LANES);
  localparam int unsigned SLOT_MUON0 = slot_muon0(OBJ_LANES);
  localparam int unsigned SLOT_TAU0 = slot_tau0(OBJ_LANES);
  localparam int unsigned SLOT_SUM0 = slot_sum0(OBJ_LANES);

  // ===========================================================================
  // Slot decode
  // ===========================================================================

  function automatic obj_type_e slot_type(input int unsigned slot);
    if (slot < SLOT_EGAM0) return OBJ_JET;
    if (slot < SLOT_MUON0) return OBJ_EGAM;
    if (slot < SLOT_TAU0) return OBJ_MUON;
    if (slot < SLOT_SUM0) return OBJ_TAU;
    return OBJ_SUM;
  endfunction

  obj_t [SLOTS-1:0] slot_obj;

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    localparam int unsigned LANE = obj_lane_port(s / WORDS);
    localparam obj_type_e SLOT_TYPE = slot_type(s);

    obj_word_t word;
    logic      valid;

    assign word  = obj_word_t'(i_evt.words[s]);
    assign valid = word.present && (word.otype == SLOT_TYPE) && i_evt.lane_good[LANE];

    // Invalid objects leave with every field zero
    always_comb begin
      slot_obj[s] = '0;
      if (valid) begin
        slot_obj[s].valid = 1'b1;
        slot_obj[s].pt    = word.pt;
        slot_obj[s].eta   = word.eta;
        slot_obj[s].phi   = word.phi;
        slot_obj[s].qual  = word.qual;
      end
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  logic                  info_valid_r;
  logic                  info_bank_r;
  logic                  info_run_first_r;
  evt_info_t             info_r;
  obj_t      [SLOTS-1:0] slot_r;

  // Valid, bank and run start select state further down, so they are reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      info_valid_r     <= 1'b0;
      info_bank_r      <= 1'b0;
      info_run_first_r <= 1'b0;
    end else begin
      info_valid_r     <= i_evt.info.valid;
      info_bank_r      <= i_evt.info.bank;
      info_run_first_r <= i_evt.info.run_first;
    end
  end

  always_ff @(posedge i_clk) begin
    info_r <= i_evt.info;
    slot_r <= slot_obj;
  end

  // Entries past this build's counts are tied to zero
  always_comb begin
    o_obj = '0;
    for (int j = 0; j < JETS; j++) o_obj.jet[j] = slot_r[j];
    for (int j = 0; j < EGAM; j++) o_obj.egam[j] = slot_r[SLOT_EGAM0+j];
    for (int j = 0; j < MUON; j++) o_obj.muon[j] = slot_r[SLOT_MUON0+j];
    for (int j = 0; j < TAU; j++) o_obj.tau[j] = slot_r[SLOT_TAU0+j];
    for (int k = 0; k < N_SUMS; k++) o_obj.sums[k] = slot_r[SLOT_SUM0+k];
  end

  always_comb begin
    o_info           = info_r;
    o_info.valid     = info_valid_r;
    o_info.bank      = info_bank_r;
    o_info.run_first = info_run_first_r;
  end

  // ===========================================================================
  // Inputs read elsewhere
  // ===========================================================================

  // Track words and lanes go to the vertex unit
  logic unused_tracks;

  assign unused_tracks = ^{i_evt.tracks, i_evt.lane_good[DENSE_LANE0-1:TRACK_LANE0]};

  // Slots and lanes of the 12-lane input only
  if (OBJ_LANES == OBJ_LANES_STD) begin : g_std_unused
    logic unused_words;

    assign unused_words = ^{i_evt.words[SLOTS_MAX-1:SLOTS], i_evt.lane_good[LANES_MAX-1:DENSE_LANE0]};
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  if (OBJ_LANES != OBJ_LANES_STD && OBJ_LANES != OBJ_LANES_DENSE) begin : g_bad_lanes
    $error("gv_unpack: OBJ_LANES must be 8 or 12");
  end

`ifndef SYNTHESIS
  obj_t [SLOTS-1:0] out_obj;

  assign out_obj = {
    o_obj.sums, o_obj.tau[TAU-1:0], o_obj.muon[MUON-1:0], o_obj.egam[EGAM-1:0], o_obj.jet[JETS-1:0]
  };

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_check
    a_invalid_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      info_valid_r && !out_obj[s].valid |-> (out_obj[s] == '0));
  end

  // Entries past the counts carry nothing
  unpacked_evt_t beyond_count;

  always_comb begin
    beyond_count = o_obj;
    for (int j = 0; j < JETS; j++) beyond_count.jet[j] = '0;
    for (int j = 0; j < EGAM; j++) beyond_count.egam[j] = '0;
    for (int j = 0; j < MUON; j++) beyond_count.muon[j] = '0;
    for (int j = 0; j < TAU; j++) beyond_count.tau[j] = '0;
    beyond_count.sums = '0;
  end

  a_beyond_count_zero :
  assert property (@(posedge i_clk) beyond_count == '0);

  a_info_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_info.valid));
`endif

endmodule
