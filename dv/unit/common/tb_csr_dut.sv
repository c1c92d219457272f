// =============================================================================
// tb_csr_dut.sv : register block with the port list the register benches share
// =============================================================================

// The APB side comes from tb_apb_driver. Every other input is at rest unless
// the bench connects it, so a bench names only the ports its checks use.
module tb_csr_dut
  import gv_pkg::*;
#(
  parameter int unsigned TREE_LANES    = 32,
  parameter bit          PAIRWISE_EN   = 1'b1,
  parameter bit          SPY_EN        = 1'b1,
  parameter bit          MULTICLASS_EN = 1'b1
) (
  input  logic                                       clk,
  input  logic                                       rst_n,
         tb_apb_driver                               apb,
  output logic                                       run_en,
  output logic         [  LATENCY_W-1:0]             latency,
  output logic                                       bank_sel,
  output logic         [     N_TRIG-1:0]             veto_mask,
  output logic         [     N_TRIG-1:0]             accept_mask,
  output rule_t        [    N_RULES-1:0]             rule,
  output tbl_req_t                                   tbl_req,
  input  tbl_rsp_t                                   tbl_rsp = '0,
  input  logic                                       busy = 1'b0,
  input  logic                                       open = 1'b0,
  input  logic         [      TAG_W-1:0]             open_tag = '0,
  input  logic                                       accept = 1'b0,
  input  logic                                       marker_drop = 1'b0,
  input  logic                                       marker_idle = 1'b0,
  input  logic                                       tag_seq = 1'b0,
  input  logic         [      LANES-1:0][N_LCNT-1:0] lane_inc = '0,
  input  logic                                       raw_valid = 1'b0,
  input  logic         [     N_TRIG-1:0]             raw = '0,
  input  logic                                       spy_valid = 1'b0,
  input  spy_in_t                                    spy_in = '0,
  input  logic                                       rec_valid = 1'b0,
  input  decision_rec_t                                   rec = '0,
  input  logic         [  EVT_NUM_W-1:0]             rec_number = '0,
  output logic         [DAQ_COUNT_W-1:0]             water_high,
  output logic         [DAQ_COUNT_W-1:0]             water_low,
  output logic                                       cnt_clr,
  input  logic         [DAQ_COUNT_W-1:0]             daq_held = '0,
  input  logic                                       daq_busy = 1'b0,
  input  logic         [      CNT_W-1:0]             daq_drops = '0,
  output logic                                       run_stop,
  output swap_cmd_t                                  swap_cmd,
  input  logic                                       swap_refuse = 1'b0,
  input  logic                                       swap_commit = 1'b0,
  input  swap_state_t                                swap_state = '0
);

  gv_csr #(
    .TREE_LANES   (TREE_LANES),
    .PAIRWISE_EN  (PAIRWISE_EN),
    .SPY_EN       (SPY_EN),
    .MULTICLASS_EN(MULTICLASS_EN)
  ) u_csr (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_psel       (apb.psel),
    .i_penable    (apb.penable),
    .i_pwrite     (apb.pwrite),
    .i_paddr      (apb.paddr),
    .i_pwdata     (apb.pwdata),
    .i_pstrb      (apb.pstrb),
    .i_pprot      (apb.pprot),
    .o_prdata     (apb.prdata),
    .o_pready     (apb.pready),
    .o_pslverr    (apb.pslverr),
    .o_run_en     (run_en),
    .o_latency    (latency),
    .o_bank_sel   (bank_sel),
    .o_veto_mask  (veto_mask),
    .o_accept_mask(accept_mask),
    .o_rule       (rule),
    .o_tbl_req    (tbl_req),
    .i_tbl_rsp    (tbl_rsp),
    .i_busy       (busy),
    .i_open       (open),
    .i_open_tag   (open_tag),
    .i_accept     (accept),
    .i_marker_drop(marker_drop),
    .i_marker_idle(marker_idle),
    .i_tag_seq    (tag_seq),
    .i_lane_inc   (lane_inc),
    .i_raw_valid  (raw_valid),
    .i_raw        (raw),
    .i_spy_valid  (spy_valid),
    .i_spy_in     (spy_in),
    .i_rec_valid  (rec_valid),
    .i_rec        (rec),
    .i_rec_number (rec_number),
    .o_water_high (water_high),
    .o_water_low  (water_low),
    .o_cnt_clr    (cnt_clr),
    .i_daq_held   (daq_held),
    .i_daq_busy   (daq_busy),
    .i_daq_drops  (daq_drops),
    .o_run_stop   (run_stop),
    .o_swap_cmd   (swap_cmd),
    .i_swap_refuse(swap_refuse),
    .i_swap_commit(swap_commit),
    .i_swap_state (swap_state)
  );

endmodule
