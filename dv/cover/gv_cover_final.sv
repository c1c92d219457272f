// =============================================================================
// gv_cover_final.sv : cover points of prescales, rules and latency
// =============================================================================

module gv_cover_final
  import gv_pkg::*;
(
  input logic                                              i_clk,
  input logic                                              i_rst_n,
  input logic                                              i_valid,
  input logic                                              i_bank,
  input logic  [          1:0][N_TRIG-1:0][PRESCALE_W-1:0] i_prescale,
  input logic  [   N_TRIG-1:0]                             i_raw,
  input logic  [   N_TRIG-1:0]                             i_prescaled,
  input rule_t [  N_RULES-1:0]                             i_rule,
  input logic  [  N_RULES-1:0]                             i_rule_veto,
  input logic  [LATENCY_W-1:0]                             i_latency,
  input logic                                              i_dec_valid
);

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // ===========================================================================
  // Prescales
  // ===========================================================================

  logic pass_one;
  logic pass_many;
  logic held_back;

  always_comb begin
    pass_one  = 1'b0;
    pass_many = 1'b0;
    held_back = 1'b0;
    for (int i = 0; i < N_TRIG; i++) begin
      pass_one |= i_prescaled[i] && (i_prescale[i_bank][i] == PRESCALE_W'(1));
      pass_many |= i_prescaled[i] && (i_prescale[i_bank][i] > PRESCALE_W'(1));
      held_back |= i_raw[i] && !i_prescaled[i] && (i_prescale[i_bank][i] > PRESCALE_W'(1));
    end
  end

  c_prescale_pass_p1 :
  cover property (i_valid && pass_one);

  c_prescale_pass_p_above_1 :
  cover property (i_valid && pass_many);

  c_prescale_held_back :
  cover property (i_valid && held_back);

  // ===========================================================================
  // Trigger rules
  // ===========================================================================

  logic stop_w1;
  logic stop_w256;

  always_comb begin
    stop_w1   = 1'b0;
    stop_w256 = 1'b0;
    for (int r = 0; r < N_RULES; r++) begin
      stop_w1 |= i_rule_veto[r] && (32'(i_rule[r].window) == 1);
      stop_w256 |= i_rule_veto[r] && (32'(i_rule[r].window) == RULE_W_MAX);
    end
  end

  c_rule0_stop :
  cover property (i_valid && i_rule_veto[0]);

  c_rule1_stop :
  cover property (i_valid && i_rule_veto[1]);

  c_rule2_stop :
  cover property (i_valid && i_rule_veto[2]);

  c_rule3_stop :
  cover property (i_valid && i_rule_veto[3]);

  c_rule_stop_w1 :
  cover property (i_valid && stop_w1);

  c_rule_stop_w256 :
  cover property (i_valid && stop_w256);

  // ===========================================================================
  // Latency line
  // ===========================================================================

  c_latency_natural :
  cover property (i_dec_valid && (32'(i_latency) == NATURAL_LATENCY));

  c_latency_max :
  cover property (i_dec_valid && (32'(i_latency) == LATENCY_MAX));

endmodule

bind gv_final gv_cover_final u_cover (
  .i_clk      (i_clk),
  .i_rst_n    (i_rst_n),
  .i_valid    (i_info.valid),
  .i_bank     (i_info.bank),
  .i_prescale (i_prescale),
  .i_raw      (i_raw),
  .i_prescaled(prescaled),
  .i_rule     (i_rule),
  .i_rule_veto(rule_veto),
  .i_latency  (i_latency),
  .i_dec_valid(o_dec_valid)
);
