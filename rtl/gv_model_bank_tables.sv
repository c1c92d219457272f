// =============================================================================
// gv_model_bank_tables.sv : model-wide tables of one bank
// =============================================================================

module gv_model_bank_tables
  import gv_pkg::*;
#(
  parameter bit MULTICLASS_EN = 1'b1,
  parameter bit TRACK_EN      = 1'b1,
  parameter bit BANK          = 1'b0
) (
  input  logic                                        i_clk,
  input  logic                                        i_rst_n,
  input  logic                                        i_bank_sel,
  input  tbl_req_t                                    i_req,
  input  logic                                        i_write,
  input  logic                                        i_read,
  output logic          [       31:0]                 o_rdata,
  output logic          [N_CLASS-1:0][   SCORE_W-1:0] o_base,
  output cut_t          [ N_CUTS-1:0]                 o_cut,
  output trig_t         [ N_TRIG-1:0]                 o_trig,
  output logic          [ N_TRIG-1:0][PRESCALE_W-1:0] o_prescale,
  output track_params_t                               o_track
);

  localparam int unsigned WORD_W = 32;
  localparam int unsigned INDEX_W = $clog2(N_TRIG);
  localparam int unsigned BASE_N = MULTICLASS_EN ? N_CLASS : 1;
  localparam int unsigned TRACK_WORD_W = $clog2(TBL_TRACK_WORDS);

  // ===========================================================================
  // Request register
  // ===========================================================================

  // Each bank decodes and takes its own copy of the request, as each lane
  // does, and acts on it only when the request is for this bank. The window
  // addresses the bank that is not active.
  tbl_global_t                   dec;
  logic                          req_bank_hit_r;
  logic                          req_base_r;
  logic                          req_cut_thr_r;
  logic                          req_cut_cfg_r;
  logic                          req_trig_lo_r;
  logic                          req_trig_hi_r;
  logic                          req_trig_mode_r;
  logic                          req_prescale_r;
  logic        [NODE_ADDR_W-1:0] req_addr_r;
  logic        [     WORD_W-1:0] req_wdata_r;
  logic        [    INDEX_W-1:0] req_index;

  assign dec = tbl_global(i_req.addr, BASE_N);

  always_ff @(posedge i_clk) begin
    if (i_req.valid) begin
      req_bank_hit_r  <= (i_bank_sel != BANK);
      req_base_r      <= dec.base;
      req_cut_thr_r   <= dec.cut_thr;
      req_cut_cfg_r   <= dec.cut_cfg;
      req_trig_lo_r   <= dec.trig_lo;
      req_trig_hi_r   <= dec.trig_hi;
      req_trig_mode_r <= dec.trig_mode;
      req_prescale_r  <= dec.prescale;
      req_addr_r      <= dec.addr;
      req_wdata_r     <= i_req.wdata;
    end
  end

  assign req_index = req_addr_r[INDEX_W-1:0];

  // Writes come from the window's request register, and the window answers
  // unmapped words
  logic unused_req;

  assign unused_req = ^{i_req.write, dec.mapped};

  // ===========================================================================
  // Tables
  // ===========================================================================

  logic  [BASE_N-1:0][   SCORE_W-1:0] base_r;
  cut_t  [N_CUTS-1:0]                 cut_r;
  trig_t [N_TRIG-1:0]                 trig_r;
  logic  [N_TRIG-1:0][PRESCALE_W-1:0] prescale_r;
  logic                               table_we;

  assign table_we = i_write && req_bank_hit_r;

  always_ff @(posedge i_clk) begin
    if (table_we) begin
      for (int c = 0; c < BASE_N; c++) begin
        if (req_base_r && (req_addr_r == NODE_ADDR_W'(c))) begin
          base_r[c] <= req_wdata_r[SCORE_W-1:0];
        end
      end
      if (req_cut_thr_r) begin
        cut_r[req_index].thr <= req_wdata_r[SCORE_W-1:0];
      end
      if (req_cut_cfg_r) begin
        cut_r[req_index].idx      <= req_wdata_r[WORD_CUT_INDEX+:FEAT_IDX_W];
        cut_r[req_index].src_feat <= req_wdata_r[WORD_CUT_SRC];
        cut_r[req_index].op_lt    <= req_wdata_r[WORD_CUT_OP];
      end
      if (req_trig_lo_r) begin
        trig_r[req_index].mask[WORD_W-1:0] <= req_wdata_r;
      end
      if (req_trig_hi_r) begin
        trig_r[req_index].mask[N_CUTS-1:WORD_W] <= req_wdata_r;
      end
      if (req_trig_mode_r) begin
        trig_r[req_index].mode_or <= req_wdata_r[0];
      end
      if (req_prescale_r) begin
        prescale_r[req_index] <= req_wdata_r[PRESCALE_W-1:0];
      end
    end
  end

  for (genvar c = 0; c < N_CLASS; c++) begin : g_class
    if (c < BASE_N) begin : g_stored
      assign o_base[c] = base_r[c];
    end else begin : g_zero
      assign o_base[c] = '0;
    end
  end

  assign o_cut      = cut_r;
  assign o_trig     = trig_r;
  assign o_prescale = prescale_r;

  // ===========================================================================
  // Read data
  // ===========================================================================

  logic  [WORD_W-1:0] table_rdata;
  logic  [WORD_W-1:0] track_rdata;
  logic  [WORD_W-1:0] table_rdata_r;
  cut_t               rd_cut;
  trig_t              rd_trig;

  assign rd_cut  = cut_r[req_index];
  assign rd_trig = trig_r[req_index];

  always_comb begin
    table_rdata = '0;
    for (int c = 0; c < BASE_N; c++) begin
      if (req_base_r && (req_addr_r == NODE_ADDR_W'(c))) begin
        table_rdata = table_rdata | WORD_W'(base_r[c]);
      end
    end
    if (req_cut_thr_r) begin
      table_rdata = table_rdata | WORD_W'(rd_cut.thr);
    end
    if (req_cut_cfg_r) begin
      table_rdata[WORD_CUT_INDEX+:FEAT_IDX_W] |= rd_cut.idx;
      table_rdata[WORD_CUT_SRC] |= rd_cut.src_feat;
      table_rdata[WORD_CUT_OP] |= rd_cut.op_lt;
    end
    if (req_trig_lo_r) begin
      table_rdata = table_rdata | rd_trig.mask[WORD_W-1:0];
    end
    if (req_trig_hi_r) begin
      table_rdata = table_rdata | rd_trig.mask[N_CUTS-1:WORD_W];
    end
    if (req_trig_mode_r) begin
      table_rdata = table_rdata | WORD_W'(rd_trig.mode_or);
    end
    if (req_prescale_r) begin
      table_rdata = table_rdata | WORD_W'(prescale_r[req_index]);
    end
    table_rdata = table_rdata | track_rdata;
  end

  // Read data is zero outside a read of this bank, so the banks merge by OR
  always_ff @(posedge i_clk) begin
    table_rdata_r <= (i_read && req_bank_hit_r) ? table_rdata : '0;
  end

  assign o_rdata = table_rdata_r;

  // ===========================================================================
  // Track selection and association
  // ===========================================================================

  if (TRACK_EN) begin : g_track
    logic                             req_track_r;
    logic                             track_we;
    logic          [TRACK_WORD_W-1:0] track_word;
    track_params_t                    track_r;

    always_ff @(posedge i_clk) begin
      if (i_req.valid) req_track_r <= dec.track;
    end

    assign track_we   = table_we && req_track_r;
    assign track_word = req_addr_r[TRACK_WORD_W-1:0];

    always_ff @(posedge i_clk) begin
      if (track_we) begin
        if (track_word == TRACK_WORD_W'(TBL_TRACK_SELECT)) begin
          track_r.min_stubs   <= req_wdata_r[WORD_MIN_STUBS+:STUBS_W];
          track_r.max_chi2    <= req_wdata_r[WORD_MAX_CHI2+:CHI2_W];
          track_r.weight_clip <= req_wdata_r[WORD_WEIGHT_CLIP+:TRACK_WEIGHT_W];
        end
        for (int r = 0; r < ETA_REGIONS - 1; r++) begin
          if (track_word == TRACK_WORD_W'(TBL_TRACK_BOUND0 + r)) begin
            track_r.eta_bound[r] <= req_wdata_r[ETA_BOUND_W-1:0];
          end
        end
        for (int r = 0; r < ETA_REGIONS; r++) begin
          if (track_word == TRACK_WORD_W'(TBL_TRACK_WINDOW0 + r)) begin
            track_r.assoc_window[r] <= req_wdata_r[ASSOC_WIN_W-1:0];
          end
        end
      end
    end

    always_comb begin
      track_rdata = '0;
      if (req_track_r) begin
        if (track_word == TRACK_WORD_W'(TBL_TRACK_SELECT)) begin
          track_rdata[WORD_MIN_STUBS+:STUBS_W]          = track_r.min_stubs;
          track_rdata[WORD_MAX_CHI2+:CHI2_W]            = track_r.max_chi2;
          track_rdata[WORD_WEIGHT_CLIP+:TRACK_WEIGHT_W] = track_r.weight_clip;
        end
        for (int r = 0; r < ETA_REGIONS - 1; r++) begin
          if (track_word == TRACK_WORD_W'(TBL_TRACK_BOUND0 + r)) begin
            track_rdata = track_rdata | WORD_W'(track_r.eta_bound[r]);
          end
        end
        for (int r = 0; r < ETA_REGIONS; r++) begin
          if (track_word == TRACK_WORD_W'(TBL_TRACK_WINDOW0 + r)) begin
            track_rdata = track_rdata | WORD_W'(track_r.assoc_window[r]);
          end
        end
      end
    end

    assign o_track = track_r;
  end else begin : g_track_off
    // No storage, so the words read as zero and writes to them are lost
    logic unused_track;

    assign unused_track = dec.track;
    assign track_rdata  = '0;
    assign o_track      = '0;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Active bank tables held
  a_active_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_bank_sel == BANK) |=> $stable(
    {o_base, o_cut, o_trig, o_prescale}
  ));
  // Only a track word write to this bank changes its parameters
  if (TRACK_EN) begin : g_track_check
    a_track_write_only :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !g_track.track_we |=> $stable(
      g_track.track_r
    ));
  end
`endif

endmodule
