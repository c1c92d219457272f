// =============================================================================
// gv_model_bank.sv : model tables of both banks and host window
// =============================================================================

module gv_model_bank
  import gv_pkg::*;
#(
  parameter int unsigned TREE_LANES    = 32,
  parameter bit          MULTICLASS_EN = 1'b1,
  parameter bit          TRACK_EN      = 1'b1
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_bank_sel,
  input tbl_req_t i_tbl_req,
  output tbl_rsp_t o_tbl_rsp,
  input logic i_run_en,
  input logic i_run_stop,
  input logic i_evt_marker,
  input logic [TAG_W-1:0] i_evt_tag,
  input logic i_open_ready,
  input logic [TAG_W-1:0] i_tag_next,
  input logic i_run_first,
  output logic o_evt_bank,
  input logic i_open,
  input logic [TAG_W-1:0] i_open_tag,
  input logic i_dec_valid,
  input swap_cmd_t i_swap_cmd,
  output logic o_swap_refuse,
  output logic o_swap_commit,
  output swap_state_t o_swap_state,
  input logic [TREE_LANES-1:0][LEVELS-1:0] i_rd_en,
  input logic [TREE_LANES-1:0][LEVELS-1:0] i_rd_bank,
  input logic [TREE_LANES-1:0][LEVELS-1:0][NODE_ADDR_W-1:0] i_rd_addr,
  input logic [TREE_LANES-1:0] i_leaf_rd_en,
  input logic [TREE_LANES-1:0] i_leaf_rd_bank,
  input logic [TREE_LANES-1:0][NODE_ADDR_W-1:0] i_leaf_rd_addr,
  output node_t [TREE_LANES-1:0] o_rd_root,
  output node_pair_t [TREE_LANES-1:0][LEVELS-1:1] o_rd_pair,
  output leaf_row_t [TREE_LANES-1:0] o_rd_leaf,
  output logic [TREE_LANES-1:0][1:0][TREES_PER_LANE-1:0][CLASS_W-1:0] o_class,
  output logic [1:0][N_CLASS-1:0][SCORE_W-1:0] o_base,
  output cut_t [1:0][N_CUTS-1:0] o_cut,
  output trig_t [1:0][N_TRIG-1:0] o_trig,
  output logic [1:0][N_TRIG-1:0][PRESCALE_W-1:0] o_prescale,
  output track_params_t [1:0] o_track_params
);

  localparam int unsigned WORD_W = 32;

  // ===========================================================================
  // Bank choice and swap
  // ===========================================================================

  gv_swap u_swap (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_bank_sel  (i_bank_sel),
    .i_run_en    (i_run_en),
    .i_run_stop  (i_run_stop),
    .i_evt_marker(i_evt_marker),
    .i_evt_tag   (i_evt_tag),
    .i_open_ready(i_open_ready),
    .i_tag_next  (i_tag_next),
    .i_run_first (i_run_first),
    .o_evt_bank  (o_evt_bank),
    .i_open      (i_open),
    .i_open_tag  (i_open_tag),
    .i_dec_valid (i_dec_valid),
    .i_cmd       (i_swap_cmd),
    .o_refuse    (o_swap_refuse),
    .o_commit    (o_swap_commit),
    .o_state     (o_swap_state)
  );

  // ===========================================================================
  // Host window
  // ===========================================================================

  logic                                   table_write;
  logic                                   table_read;
  logic [           1:0][     WORD_W-1:0] table_rdata;
  logic [TREE_LANES-1:0][     LEVELS-1:0] lane_node_en;
  logic [TREE_LANES-1:0]                  lane_leaf_en;
  logic [TREE_LANES-1:0]                  lane_class_en;
  logic [TREE_LANES-1:0]                  lane_write;
  logic [TREE_LANES-1:0]                  lane_bank;
  logic [TREE_LANES-1:0][NODE_ADDR_W-1:0] lane_addr;
  logic [TREE_LANES-1:0]                  lane_node_word;
  logic [TREE_LANES-1:0][     WORD_W-1:0] lane_wdata;
  logic [TREE_LANES-1:0][     WORD_W-1:0] lane_rdata;

  gv_model_bank_window #(
    .TREE_LANES   (TREE_LANES),
    .MULTICLASS_EN(MULTICLASS_EN)
  ) u_window (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_bank_sel      (i_bank_sel),
    .i_tbl_req       (i_tbl_req),
    .o_tbl_rsp       (o_tbl_rsp),
    .o_table_write   (table_write),
    .o_table_read    (table_read),
    .i_table_rdata   (table_rdata),
    .o_host_node_en  (lane_node_en),
    .o_host_leaf_en  (lane_leaf_en),
    .o_host_class_en (lane_class_en),
    .o_host_write    (lane_write),
    .o_host_bank     (lane_bank),
    .o_host_addr     (lane_addr),
    .o_host_node_word(lane_node_word),
    .o_host_wdata    (lane_wdata),
    .i_host_rdata    (lane_rdata)
  );

  // ===========================================================================
  // Lane tables
  // ===========================================================================

  for (genvar l = 0; l < TREE_LANES; l++) begin : g_lane
    gv_lane_tables #(
      .MULTICLASS_EN(MULTICLASS_EN)
    ) u_tables (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rd_en         (i_rd_en[l]),
      .i_rd_bank       (i_rd_bank[l]),
      .i_rd_addr       (i_rd_addr[l]),
      .i_leaf_rd_en    (i_leaf_rd_en[l]),
      .i_leaf_rd_bank  (i_leaf_rd_bank[l]),
      .i_leaf_rd_addr  (i_leaf_rd_addr[l]),
      .o_rd_root       (o_rd_root[l]),
      .o_rd_pair       (o_rd_pair[l]),
      .o_rd_leaf       (o_rd_leaf[l]),
      .o_class         (o_class[l]),
      .i_host_node_en  (lane_node_en[l]),
      .i_host_leaf_en  (lane_leaf_en[l]),
      .i_host_class_en (lane_class_en[l]),
      .i_host_write    (lane_write[l]),
      .i_host_bank     (lane_bank[l]),
      .i_host_addr     (lane_addr[l]),
      .i_host_node_word(lane_node_word[l]),
      .i_host_wdata    (lane_wdata[l]),
      .o_host_rdata    (lane_rdata[l])
    );
  end

  // ===========================================================================
  // Model-wide tables
  // ===========================================================================

  // One instance per bank
  for (genvar b = 0; b < 2; b++) begin : g_bank
    gv_model_bank_tables #(
      .MULTICLASS_EN(MULTICLASS_EN),
      .TRACK_EN     (TRACK_EN),
      .BANK         (1'(b))
    ) u_tables (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_bank_sel(i_bank_sel),
      .i_req     (i_tbl_req),
      .i_write   (table_write),
      .i_read    (table_read),
      .o_rdata   (table_rdata[b]),
      .o_base    (o_base[b]),
      .o_cut     (o_cut[b]),
      .o_trig    (o_trig[b]),
      .o_prescale(o_prescale[b]),
      .o_track   (o_track_params[b])
    );
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Bank of each opened event, carried to its tree start. The open strobe and
  // the bank are both registered once at the marker edge.
  logic [START_AT:2] hist_open_r;
  logic [START_AT:2] hist_bank_r;
  logic              start_due;
  logic              start_bank;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_open_r <= '0;
      hist_bank_r <= '0;
    end else begin
      hist_open_r <= {hist_open_r[START_AT-1:2], i_open};
      hist_bank_r <= {hist_bank_r[START_AT-1:2], o_evt_bank};
    end
  end

  assign start_due  = hist_open_r[START_AT];
  assign start_bank = hist_bank_r[START_AT];

  // Host request in the window's request register, the clock after it (where
  // a node write stores its merged pair), and its bank
  logic host_req_r;
  logic host_merge_r;
  logic host_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_req_r   <= 1'b0;
      host_merge_r <= 1'b0;
    end else begin
      host_req_r   <= i_tbl_req.valid;
      host_merge_r <= host_req_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_tbl_req.valid) host_bank_r <= !i_bank_sel;
  end

  // Every lane starts the event on the bank given at its marker. Each lane
  // keeps that bank for all levels of the event (checked in gv_tree_lane).
  for (genvar l = 0; l < TREE_LANES; l++) begin : g_check_lane
    a_start_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start_due |-> i_rd_en[l][0] && (i_rd_bank[l][0] == start_bank));

    for (genvar k = 0; k < LEVELS; k++) begin : g_level
      a_host_apart :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (host_req_r || host_merge_r) && i_rd_en[l][k] |-> (i_rd_bank[l][k] != host_bank_r));
    end

    a_host_apart_leaf :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (host_req_r || host_merge_r) && i_leaf_rd_en[l] |-> (i_leaf_rd_bank[l] != host_bank_r));
  end

  a_host_not_in_swap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tbl_req.valid |-> !o_swap_state.armed && !o_swap_state.drain);
`endif

endmodule
