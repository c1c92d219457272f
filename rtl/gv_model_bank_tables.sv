// =============================================================================
// gv_model_bank_tables.sv : model-wide tables of one bank
// =============================================================================

module gv_model_bank_tables
  import gv_pkg::*;
#(
  parameter bit MULTICLASS_EN = 1'b1,
  parameter bit BANK          = 1'b0
) (
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,
  input  logic                                   i_bank_sel,
  input  tbl_req_t                               i_req,
  input  logic                                   i_write,
  input  logic                                   i_read,
  output logic     [       31:0]                 o_rdata,
  output logic     [N_CLASS-1:0][   SCORE_W-1:0] o_base,
  output cut_t     [ N_CUTS-1:0]                 o_cut,
  output trig_t    [ N_TRIG-1:0]                 o_trig,
  output logic     [ N_TRIG-1:0][PRESCALE_W-1:0] o_prescale
);

  localparam int unsigned WORD_W = 32;
  localparam int unsigned INDEX_W = $clog2(N_TRIG);
  localparam int unsigned BASE_N = MULTICLASS_EN ? N_CLASS : 1;

  // Cut configuration word
  localparam int unsigned CUT_SRC_BIT = FEAT_IDX_W;
  localparam int unsigned CUT_OP_BIT = FEAT_IDX_W + 1;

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
        cut_r[req_index].idx      <= req_wdata_r[FEAT_IDX_W-1:0];
        cut_r[req_index].src_feat <= req_wdata_r[CUT_SRC_BIT];
        cut_r[req_index].op_lt    <= req_wdata_r[CUT_OP_BIT];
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
      table_rdata = table_rdata | WORD_W'({rd_cut.op_lt, rd_cut.src_feat, rd_cut.idx});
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
  end

  // Read data is zero outside a read of this bank, so the banks merge by OR
  always_ff @(posedge i_clk) begin
    table_rdata_r <= (i_read && req_bank_hit_r) ? table_rdata : '0;
  end

  assign o_rdata = table_rdata_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Active bank tables held
  a_active_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_bank_sel == BANK) |=> $stable(
    {o_base, o_cut, o_trig, o_prescale}
  ));
`endif

endmodule
