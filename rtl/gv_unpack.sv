// =============================================================================
// gv_unpack.sv : slot decode into typed objects
// =============================================================================

module gv_unpack
  import gv_pkg::*;
(
  input  logic          i_clk,
  input  logic          i_rst_n,
  input  aligned_evt_t  i_evt,
  output evt_info_t     o_info,
  output unpacked_evt_t o_obj
);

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
    localparam int unsigned LANE = s / OBJ_WORDS;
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

  logic          info_valid_r;
  logic          info_bank_r;
  logic          info_run_first_r;
  evt_info_t     info_r;
  unpacked_evt_t obj_r;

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
    for (int j = 0; j < N_JETS; j++) obj_r.jet[j] <= slot_obj[SLOT_JET0+j];
    for (int j = 0; j < N_EGAM; j++) obj_r.egam[j] <= slot_obj[SLOT_EGAM0+j];
    for (int j = 0; j < N_MUON; j++) obj_r.muon[j] <= slot_obj[SLOT_MUON0+j];
    for (int j = 0; j < N_TAU; j++) obj_r.tau[j] <= slot_obj[SLOT_TAU0+j];
    for (int k = 0; k < N_SUMS; k++) obj_r.sums[k] <= slot_obj[SLOT_SUM0+k];
  end

  always_comb begin
    o_info           = info_r;
    o_info.valid     = info_valid_r;
    o_info.bank      = info_bank_r;
    o_info.run_first = info_run_first_r;
  end

  assign o_obj = obj_r;

  // Track words and lanes, read by the vertex unit
  logic unused_tracks;
  assign unused_tracks = ^{i_evt.tracks, i_evt.lane_good[LANES-1:TRACK_LANE0]};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  obj_t [SLOTS-1:0] out_obj;

  assign out_obj = {o_obj.sums, o_obj.tau, o_obj.muon, o_obj.egam, o_obj.jet};

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_check
    a_invalid_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      info_valid_r && !out_obj[s].valid |-> (out_obj[s] == '0));
  end

  a_info_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_info.valid));
`endif

endmodule
