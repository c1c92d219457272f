// =============================================================================
// gv_model_bank.sv : model tables of both banks and host window
// =============================================================================

module gv_model_bank
  import gv_pkg::*;
#(
  parameter int unsigned TREE_LANES    = 32,
  parameter bit          MULTICLASS_EN = 1'b1
) (
  input  logic                                                                       i_clk,
  input  logic                                                                       i_rst_n,
  input  logic                                                                       i_bank_sel,
  input  tbl_req_t                                                                   i_tbl_req,
  output tbl_rsp_t                                                                   o_tbl_rsp,
  input  logic                                                                       i_run_en,
  input  logic                                                                       i_run_stop,
  input  logic                                                                       i_marker_open,
  input  logic        [     TAG_W-1:0]                                               i_evt_tag,
  output logic                                                                       o_evt_bank,
  input  logic                                                                       i_open,
  input  logic        [     TAG_W-1:0]                                               i_open_tag,
  input  logic                                                                       i_open_seq_ok,
  input  logic                                                                       i_dec_valid,
  input  swap_cmd_t                                                                  i_swap_cmd,
  output logic                                                                       o_swap_refuse,
  output logic                                                                       o_swap_commit,
  output swap_state_t                                                                o_swap_state,
  input  logic        [TREE_LANES-1:0][ LEVELS-1:0]                                  i_rd_en,
  input  logic        [TREE_LANES-1:0][ LEVELS-1:0]                                  i_rd_bank,
  input  logic        [TREE_LANES-1:0][ LEVELS-1:0][   NODE_ADDR_W-1:0]              i_rd_addr,
  output node_t       [TREE_LANES-1:0][ LEVELS-1:0]                                  o_rd_node,
  output leaf_row_t   [TREE_LANES-1:0]                                               o_rd_leaf,
  output logic        [TREE_LANES-1:0][        1:0][TREES_PER_LANE-1:0][CLASS_W-1:0] o_class,
  output logic        [           1:0][N_CLASS-1:0][       SCORE_W-1:0]              o_base,
  output cut_t        [           1:0][ N_CUTS-1:0]                                  o_cut,
  output trig_t       [           1:0][ N_TRIG-1:0]                                  o_trig,
  output logic        [           1:0][ N_TRIG-1:0][    PRESCALE_W-1:0]              o_prescale
);

  localparam int unsigned WORD_W = 32;
  localparam int unsigned LANE_OFF_W = $clog2(TBL_LANE_WORDS);
  localparam int unsigned LANE_IDX_W = $clog2(TBL_GLOBAL0 / TBL_LANE_WORDS);
  localparam int unsigned INDEX_W = $clog2(N_TRIG);
  localparam int unsigned BASE_N = MULTICLASS_EN ? N_CLASS : 1;

  // Cut configuration word
  localparam int unsigned CUT_SRC_BIT = FEAT_IDX_W;
  localparam int unsigned CUT_OP_BIT = FEAT_IDX_W + 1;

  // Trigger word offsets
  localparam logic [1:0] TRIG_LO = 2'd0;
  localparam logic [1:0] TRIG_HI = 2'd1;
  localparam logic [1:0] TRIG_MODE = 2'd2;

  // ===========================================================================
  // Bank choice and swap
  // ===========================================================================

  gv_swap u_swap (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_bank_sel   (i_bank_sel),
    .i_run_en     (i_run_en),
    .i_run_stop   (i_run_stop),
    .i_marker_open(i_marker_open),
    .i_evt_tag    (i_evt_tag),
    .o_evt_bank   (o_evt_bank),
    .i_open       (i_open),
    .i_open_tag   (i_open_tag),
    .i_open_seq_ok(i_open_seq_ok),
    .i_dec_valid  (i_dec_valid),
    .i_cmd        (i_swap_cmd),
    .o_refuse     (o_swap_refuse),
    .o_commit     (o_swap_commit),
    .o_state      (o_swap_state)
  );

  // ===========================================================================
  // Window decode
  // ===========================================================================

  logic [ TBL_ADDR_W-1:0] word;
  logic [ LANE_IDX_W-1:0] word_lane;
  logic [ LANE_OFF_W-1:0] word_off;
  logic [     TREE_W-1:0] node_tree;
  logic [     LEVELS-1:0] heap_next;
  logic [ TBL_ADDR_W-1:0] base_rel;
  logic [ TBL_ADDR_W-1:0] cut_rel;
  logic [ TBL_ADDR_W-1:0] trig_rel;
  logic [ TBL_ADDR_W-1:0] prescale_rel;
  logic                   lane_ok;

  logic                   dec_mapped;
  logic [ TREE_LANES-1:0] dec_lane;
  logic [     LEVELS-1:0] dec_node;
  logic                   dec_leaf;
  logic                   dec_class;
  logic                   dec_base;
  logic                   dec_cut_thr;
  logic                   dec_cut_cfg;
  logic                   dec_trig_lo;
  logic                   dec_trig_hi;
  logic                   dec_trig_mode;
  logic                   dec_prescale;
  logic [NODE_ADDR_W-1:0] dec_addr;

  assign word         = i_tbl_req.addr;
  assign word_lane    = word[LANE_OFF_W+:LANE_IDX_W];
  assign word_off     = word[LANE_OFF_W-1:0];
  assign node_tree    = word_off[LEVELS+:TREE_W];
  assign heap_next    = word_off[LEVELS-1:0] + LEVELS'(1);
  assign base_rel     = word - TBL_ADDR_W'(TBL_BASE_SCORE0);
  assign cut_rel      = word - TBL_ADDR_W'(TBL_CUT0);
  assign trig_rel     = word - TBL_ADDR_W'(TBL_TRIG0);
  assign prescale_rel = word - TBL_ADDR_W'(TBL_PRESCALE0);
  assign lane_ok      = (32'(word_lane) < TREE_LANES);

  always_comb begin
    for (int l = 0; l < TREE_LANES; l++) begin
      dec_lane[l] = (32'(word_lane) == l);
    end
  end

  always_comb begin
    dec_mapped    = 1'b0;
    dec_node      = '0;
    dec_leaf      = 1'b0;
    dec_class     = 1'b0;
    dec_base      = 1'b0;
    dec_cut_thr   = 1'b0;
    dec_cut_cfg   = 1'b0;
    dec_trig_lo   = 1'b0;
    dec_trig_hi   = 1'b0;
    dec_trig_mode = 1'b0;
    dec_prescale  = 1'b0;
    dec_addr      = '0;

    if (32'(word) < TBL_GLOBAL0) begin
      if (32'(word_off) < TBL_LEAF0) begin
        // Level k holds the heap indices with h + 1 = 2^k + n. Index 63 matches no
        // level and is refused.
        for (int k = 0; k < LEVELS; k++) begin
          if ((heap_next >> k) == LEVELS'(1)) begin
            dec_node[k] = lane_ok;
            dec_mapped  = lane_ok;
            dec_addr    = (NODE_ADDR_W'(node_tree) << k) | NODE_ADDR_W'(heap_next ^ (1 << k));
          end
        end
      end else if (32'(word_off) < TBL_CLASS) begin
        dec_mapped = lane_ok;
        dec_leaf   = lane_ok;
        dec_addr   = word_off[NODE_ADDR_W-1:0];
      end else if (32'(word_off) == TBL_CLASS) begin
        dec_mapped = lane_ok;
        dec_class  = lane_ok && MULTICLASS_EN;
      end
    end else if (32'(base_rel) < N_CLASS) begin
      dec_mapped = 1'b1;
      dec_base   = (32'(base_rel) < BASE_N);
      dec_addr   = base_rel[NODE_ADDR_W-1:0];
    end else if (32'(cut_rel) < 2 * N_CUTS) begin
      dec_mapped  = 1'b1;
      dec_cut_thr = !cut_rel[0];
      dec_cut_cfg = cut_rel[0];
      dec_addr    = NODE_ADDR_W'(cut_rel[INDEX_W:1]);
    end else if (32'(trig_rel) < 4 * N_TRIG) begin
      dec_mapped    = (trig_rel[1:0] == TRIG_LO) || (trig_rel[1:0] == TRIG_HI) ||
                      (trig_rel[1:0] == TRIG_MODE);
      dec_trig_lo = (trig_rel[1:0] == TRIG_LO);
      dec_trig_hi = (trig_rel[1:0] == TRIG_HI);
      dec_trig_mode = (trig_rel[1:0] == TRIG_MODE);
      dec_addr = NODE_ADDR_W'(trig_rel[INDEX_W+1:2]);
    end else if (32'(prescale_rel) < N_TRIG) begin
      dec_mapped   = 1'b1;
      dec_prescale = 1'b1;
      dec_addr     = NODE_ADDR_W'(prescale_rel[INDEX_W-1:0]);
    end
  end

  // ===========================================================================
  // Request register
  // ===========================================================================

  logic                   req_valid_r;
  logic                   req_write_r;
  logic                   req_bank_r;
  logic                   req_err_r;
  logic [ TREE_LANES-1:0] req_lane_r;
  logic [     LEVELS-1:0] req_node_r;
  logic                   req_leaf_r;
  logic                   req_class_r;
  logic                   req_base_r;
  logic                   req_cut_thr_r;
  logic                   req_cut_cfg_r;
  logic                   req_trig_lo_r;
  logic                   req_trig_hi_r;
  logic                   req_trig_mode_r;
  logic                   req_prescale_r;
  logic [NODE_ADDR_W-1:0] req_addr_r;
  logic [     WORD_W-1:0] req_wdata_r;
  logic [    INDEX_W-1:0] req_index;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
    end else begin
      req_valid_r <= i_tbl_req.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_tbl_req.valid) begin
      req_write_r     <= i_tbl_req.write;
      req_bank_r      <= !i_bank_sel;
      req_err_r       <= !dec_mapped;
      req_lane_r      <= dec_lane;
      req_node_r      <= dec_node;
      req_leaf_r      <= dec_leaf;
      req_class_r     <= dec_class;
      req_base_r      <= dec_base;
      req_cut_thr_r   <= dec_cut_thr;
      req_cut_cfg_r   <= dec_cut_cfg;
      req_trig_lo_r   <= dec_trig_lo;
      req_trig_hi_r   <= dec_trig_hi;
      req_trig_mode_r <= dec_trig_mode;
      req_prescale_r  <= dec_prescale;
      req_addr_r      <= dec_addr;
      req_wdata_r     <= i_tbl_req.wdata;
    end
  end

  assign req_index = req_addr_r[INDEX_W-1:0];

  // ===========================================================================
  // Lane tables
  // ===========================================================================

  logic [TREE_LANES-1:0][LEVELS-1:0] lane_node_en;
  logic [TREE_LANES-1:0]             lane_leaf_en;
  logic [TREE_LANES-1:0]             lane_class_en;
  logic [TREE_LANES-1:0][WORD_W-1:0] lane_rdata;

  for (genvar l = 0; l < TREE_LANES; l++) begin : g_lane
    // Each lane takes its own copy of the request, loaded only when the request
    // addresses it. One shared register cannot drive the write ports of every
    // lane in one clock. A stale copy is never used, because its lane's enables
    // are low.
    logic                   host_write_r;
    logic                   host_bank_r;
    logic [NODE_ADDR_W-1:0] host_addr_r;
    logic [     WORD_W-1:0] host_wdata_r;

    always_ff @(posedge i_clk) begin
      if (i_tbl_req.valid && dec_lane[l]) begin
        host_write_r <= i_tbl_req.write;
        host_bank_r  <= !i_bank_sel;
        host_addr_r  <= dec_addr;
        host_wdata_r <= i_tbl_req.wdata;
      end
    end

    assign lane_node_en[l]  = (req_valid_r && req_lane_r[l]) ? req_node_r : '0;
    assign lane_leaf_en[l]  = req_valid_r && req_lane_r[l] && req_leaf_r;
    assign lane_class_en[l] = req_valid_r && req_lane_r[l] && req_class_r;

    gv_lane_tables #(
      .MULTICLASS_EN(MULTICLASS_EN)
    ) u_tables (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_rd_en        (i_rd_en[l]),
      .i_rd_bank      (i_rd_bank[l]),
      .i_rd_addr      (i_rd_addr[l]),
      .o_rd_node      (o_rd_node[l]),
      .o_rd_leaf      (o_rd_leaf[l]),
      .o_class        (o_class[l]),
      .i_host_node_en (lane_node_en[l]),
      .i_host_leaf_en (lane_leaf_en[l]),
      .i_host_class_en(lane_class_en[l]),
      .i_host_write   (host_write_r),
      .i_host_bank    (host_bank_r),
      .i_host_addr    (host_addr_r),
      .i_host_wdata   (host_wdata_r),
      .o_host_rdata   (lane_rdata[l])
    );
  end

  // ===========================================================================
  // Model-wide tables
  // ===========================================================================

  logic  [1:0][BASE_N-1:0][   SCORE_W-1:0] base_r;
  cut_t  [1:0][N_CUTS-1:0]                 cut_r;
  trig_t [1:0][N_TRIG-1:0]                 trig_r;
  logic  [1:0][N_TRIG-1:0][PRESCALE_W-1:0] prescale_r;
  logic                                    table_we;

  assign table_we = req_valid_r && req_write_r;

  always_ff @(posedge i_clk) begin
    if (table_we) begin
      for (int c = 0; c < BASE_N; c++) begin
        if (req_base_r && (req_addr_r == NODE_ADDR_W'(c))) begin
          base_r[req_bank_r][c] <= req_wdata_r[SCORE_W-1:0];
        end
      end
      if (req_cut_thr_r) begin
        cut_r[req_bank_r][req_index].thr <= req_wdata_r[SCORE_W-1:0];
      end
      if (req_cut_cfg_r) begin
        cut_r[req_bank_r][req_index].idx      <= req_wdata_r[FEAT_IDX_W-1:0];
        cut_r[req_bank_r][req_index].src_feat <= req_wdata_r[CUT_SRC_BIT];
        cut_r[req_bank_r][req_index].op_lt    <= req_wdata_r[CUT_OP_BIT];
      end
      if (req_trig_lo_r) begin
        trig_r[req_bank_r][req_index].mask[WORD_W-1:0] <= req_wdata_r;
      end
      if (req_trig_hi_r) begin
        trig_r[req_bank_r][req_index].mask[N_CUTS-1:WORD_W] <= req_wdata_r;
      end
      if (req_trig_mode_r) begin
        trig_r[req_bank_r][req_index].mode_or <= req_wdata_r[0];
      end
      if (req_prescale_r) begin
        prescale_r[req_bank_r][req_index] <= req_wdata_r[PRESCALE_W-1:0];
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_base_bank
    for (genvar c = 0; c < N_CLASS; c++) begin : g_class
      if (c < BASE_N) begin : g_stored
        assign o_base[b][c] = base_r[b][c];
      end else begin : g_zero
        assign o_base[b][c] = '0;
      end
    end
  end

  assign o_cut      = cut_r;
  assign o_trig     = trig_r;
  assign o_prescale = prescale_r;

  // ===========================================================================
  // Response
  // ===========================================================================

  logic  [WORD_W-1:0] table_rdata;
  logic  [WORD_W-1:0] table_rdata_r;
  logic               rsp_valid_r;
  logic               rsp_err_r;
  cut_t               rd_cut;
  trig_t              rd_trig;

  assign rd_cut  = cut_r[req_bank_r][req_index];
  assign rd_trig = trig_r[req_bank_r][req_index];

  always_comb begin
    table_rdata = '0;
    for (int c = 0; c < BASE_N; c++) begin
      if (req_base_r && (req_addr_r == NODE_ADDR_W'(c))) begin
        table_rdata = table_rdata | WORD_W'(base_r[req_bank_r][c]);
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
      table_rdata = table_rdata | WORD_W'(prescale_r[req_bank_r][req_index]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
      rsp_err_r   <= 1'b0;
    end else begin
      rsp_valid_r <= req_valid_r;
      rsp_err_r   <= req_valid_r && req_err_r;
    end
  end

  always_ff @(posedge i_clk) begin
    table_rdata_r <= (req_valid_r && !req_write_r) ? table_rdata : '0;
  end

  // Lane read data is already zero outside its own read, so the lanes merge by OR
  always_comb begin
    o_tbl_rsp.valid = rsp_valid_r;
    o_tbl_rsp.err   = rsp_err_r;
    o_tbl_rsp.rdata = table_rdata_r;
    for (int l = 0; l < TREE_LANES; l++) begin
      o_tbl_rsp.rdata = o_tbl_rsp.rdata | lane_rdata[l];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Bank of each opened event, carried to its tree start
  logic [START_AT:1] hist_open_r;
  logic [START_AT:1] hist_bank_r;
  logic              start_due;
  logic              start_bank;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_open_r <= '0;
      hist_bank_r <= '0;
    end else begin
      hist_open_r <= {hist_open_r[START_AT-1:1], i_marker_open};
      hist_bank_r <= {hist_bank_r[START_AT-1:1], o_evt_bank};
    end
  end

  assign start_due  = hist_open_r[START_AT];
  assign start_bank = hist_bank_r[START_AT];

  // Every lane starts the event on the bank given at its marker. Each lane
  // keeps that bank for all levels of the event (checked in gv_tree_lane).
  for (genvar l = 0; l < TREE_LANES; l++) begin : g_check_lane
    a_start_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start_due |-> i_rd_en[l][0] && (i_rd_bank[l][0] == start_bank));

    for (genvar k = 0; k < LEVELS; k++) begin : g_level
      a_host_apart :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        req_valid_r && i_rd_en[l][k] |-> (i_rd_bank[l][k] != req_bank_r));
    end
  end

  a_host_not_in_swap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tbl_req.valid |-> !o_swap_state.armed && !o_swap_state.drain);

  a_rsp_follows_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tbl_req.valid |-> ##2 o_tbl_rsp.valid);

  a_rsp_has_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tbl_rsp.valid |-> $past(
    i_tbl_req.valid, 2
  ));

  a_one_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_valid_r |-> $onehot0(
    {
      req_node_r,
      req_leaf_r,
      req_class_r,
      req_base_r,
      req_cut_thr_r,
      req_cut_cfg_r,
      req_trig_lo_r,
      req_trig_hi_r,
      req_trig_mode_r,
      req_prescale_r
    }
  ));
`endif

endmodule
