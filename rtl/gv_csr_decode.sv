// =============================================================================
// gv_csr_decode.sv : APB setup phase address and register decode
// =============================================================================

module gv_csr_decode
  import gv_pkg::*;
  import gv_csr_pkg::*;
#(
  parameter int unsigned OBJ_LANES = OBJ_LANES_STD,
  parameter bit          SPY_EN    = 1'b1
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  input  logic                   i_pwrite,
  input  logic [ APB_ADDR_W-1:0] i_paddr,
  input  logic [           31:0] i_pwdata,
  input  logic [            3:0] i_pstrb,
  input  logic                   i_spy_frozen,
  input  logic [ SPY_HELD_W-1:0] i_spy_held,
  input  logic                   i_spy_page,
  input  logic                   i_swap_lock,
  output logic                   o_in_regs,
  output logic                   o_in_table,
  output logic                   o_in_spy,
  output logic                   o_page_main,
  output logic                   o_page_marker,
  output logic                   o_page_lane,
  output logic                   o_page_rate,
  output logic [    INDEX_W-1:0] o_index,
  output logic [  LANE_ID_W-1:0] o_lane,
  output logic                   o_run_const,
  output logic                   o_spy_page_sel,
  output logic [       N_WR-1:0] o_wsel,
  output logic                   o_refuse,
  output logic [SPY_ENTRY_W-1:0] o_spy_entry,
  output logic [ SPY_WORD_W-1:0] o_spy_word
);

  // ===========================================================================
  // Address decode
  // ===========================================================================

  localparam bit DENSE = (OBJ_LANES == OBJ_LANES_DENSE);
  localparam int unsigned LANE_COUNT = lane_count(OBJ_LANES);

  // The spy window runs to the top of the address space, so it has no end test
  if (SPY_END != {APB_ADDR_W{1'b1}}) begin : g_bad_spy_end
    $fatal(1, "gv_csr_decode: spy window ends at 0x%05h", SPY_END);
  end

  logic                    in_regs;
  logic                    in_table;
  logic                    in_spy;
  logic [      PAGE_W-1:0] page;
  logic [     INDEX_W-1:0] index;
  logic [   LANE_ID_W-1:0] lane;
  logic                    page_main;
  logic                    page_marker;
  logic                    page_lane;
  logic                    page_rate;
  logic                    reg_mapped;
  logic                    reg_read_only;
  logic                    reg_run_const;
  logic [        N_WR-1:0] reg_wsel;
  logic                    value_bad;
  logic                    refuse;
  logic [RULE_FIELD_W-1:0] rule_window;
  logic [ SPY_ENTRY_W-1:0] spy_entry;
  logic [  SPY_WORD_W-1:0] spy_word;
  logic                    spy_read_ok;

  assign in_regs     = (i_paddr < TABLE_BASE);
  assign in_table    = (i_paddr >= TABLE_BASE) && (i_paddr <= TABLE_END);
  assign in_spy      = (i_paddr >= SPY_BASE);
  assign page        = i_paddr[15:8];
  assign index       = i_paddr[7:2];
  assign lane        = i_paddr[LANE_SEL_LSB+:LANE_ID_W];

  assign page_main   = in_regs && (page == PAGE_MAIN);
  assign page_marker = in_regs && (page == PAGE_MARKER);
  assign page_lane   = in_regs && (i_paddr[15:LANE_AREA_LSB] == REG_LANE_CNT0[15:LANE_AREA_LSB]);
  assign page_rate   = in_regs && (page == PAGE_RATE);

  assign rule_window = i_pwdata[RULE_W_LSB+:RULE_FIELD_W];

  // Spy reads are checked against the state at the edge that samples the setup phase
  assign spy_entry   = i_paddr[SPY_WORD_W+2+:SPY_ENTRY_W];
  assign spy_word    = i_paddr[2+:SPY_WORD_W];

  always_comb begin
    spy_read_ok = SPY_EN && !i_pwrite && i_spy_frozen;
    if (spy_word >= SPY_WORD_W'(SPY_WORDS)) spy_read_ok = 1'b0;
    if (spy_word == SPY_WORD_W'(SPY_WORD_GAP)) spy_read_ok = 1'b0;
    if (SPY_HELD_W'(spy_entry) >= i_spy_held) spy_read_ok = 1'b0;
    if (DENSE && i_spy_page) begin
      spy_read_ok = SPY_EN && !i_pwrite && i_spy_frozen && (SPY_HELD_W'(spy_entry) < i_spy_held) &&
          (spy_word < SPY_WORD_W'(SPY_PAGE1_WORDS));
    end
  end

  if (!DENSE) begin : g_no_page
    logic unused_page;
    assign unused_page = i_spy_page;
  end

  // ===========================================================================
  // Register decode
  // ===========================================================================

  always_comb begin
    reg_mapped    = 1'b0;
    reg_read_only = 1'b1;
    reg_run_const = 1'b0;
    reg_wsel      = '0;
    value_bad     = 1'b0;

    if (page_main) begin
      case (index)
        IDX_ID, IDX_BUILD, IDX_STATUS, IDX_SWAP_STATUS, IDX_SNAP_SEQ, IDX_SPY_STATUS,
            IDX_DAQ_STATUS, IDX_DAQ_DROPS, IDX_LAST_TAG, IDX_EVENTS, IDX_ACCEPTS: begin
          reg_mapped = 1'b1;
        end
        IDX_CTRL: begin
          reg_mapped = 1'b1;
          reg_read_only = 1'b0;
          reg_wsel[WR_CTRL] = 1'b1;
        end
        IDX_LATENCY: begin
          reg_mapped = 1'b1;
          reg_read_only = 1'b0;
          reg_run_const = 1'b1;
          reg_wsel[WR_LATENCY] = 1'b1;
          value_bad = (i_pwdata < WORD_W'(LATENCY_RESET)) || (i_pwdata > WORD_W'(LATENCY_MAX));
        end
        IDX_BANK_SEL: begin
          reg_mapped = 1'b1;
          reg_read_only = 1'b0;
          reg_run_const = 1'b1;
          reg_wsel[WR_BANK_SEL] = 1'b1;
        end
        IDX_SWAP_CTRL: begin
          reg_mapped = 1'b1;
          reg_read_only = 1'b0;
        end
        IDX_VETO_LO, IDX_VETO_HI, IDX_ACCEPT_LO, IDX_ACCEPT_HI: begin
          reg_mapped = 1'b1;
          reg_read_only = 1'b0;
          reg_run_const = 1'b1;
          reg_wsel[WR_VETO_LO] = (index == IDX_VETO_LO);
          reg_wsel[WR_VETO_HI] = (index == IDX_VETO_HI);
          reg_wsel[WR_ACCEPT_LO] = (index == IDX_ACCEPT_LO);
          reg_wsel[WR_ACCEPT_HI] = (index == IDX_ACCEPT_HI);
        end
        IDX_BOUNDARY: begin
          reg_mapped = 1'b1;
          reg_read_only = 1'b0;
          reg_wsel[WR_BOUNDARY] = 1'b1;
        end
        // Exactly one of FREEZE and RELEASE, the state is checked at completion
        IDX_SPY_CTRL: begin
          reg_mapped = 1'b1;
          reg_read_only = 1'b0;
          value_bad = !SPY_EN || (i_pwdata[SPY_FREEZE] == i_pwdata[SPY_RELEASE]);
        end
        IDX_DAQ_WATER: begin
          reg_mapped = 1'b1;
          reg_read_only = 1'b0;
          reg_wsel[WR_DAQ_WATER] = 1'b1;
        end
        default: begin
        end
      endcase

      // The page only moves over a frozen buffer
      if (DENSE && (index == IDX_SPY_PAGE)) begin
        reg_mapped = 1'b1;
        reg_read_only = 1'b0;
        value_bad = !SPY_EN || !i_spy_frozen;
      end

      for (int r = 0; r < N_RULES; r++) begin
        if (index == IDX_RULE0 + INDEX_W'(r)) begin
          reg_mapped = 1'b1;
          reg_read_only = 1'b0;
          reg_run_const = 1'b1;
          reg_wsel[WR_RULE0+r] = 1'b1;
          value_bad = i_pwdata[RULE_EN] && ((rule_window == '0) || (32'(rule_window) > RULE_W_MAX));
        end
      end
    end

    if (page_marker) begin
      reg_mapped = (index == IDX_MARKER_DROP) || (index == IDX_MARKER_IDLE) || (index == IDX_TAG_SEQ);
    end

    if (page_lane) begin
      reg_mapped = (32'(lane) < LANE_COUNT) && (32'(index[LCNT_SEL_W-1:0]) < N_LCNT);
    end

    if (page_rate) begin
      reg_mapped = 1'b1;
    end
  end

  // Refusals known at the setup phase
  always_comb begin
    refuse = 1'b0;
    if (i_paddr[1:0] != 2'b00) refuse = 1'b1;
    if (i_pwrite && (i_pstrb != STRB_FULL)) refuse = 1'b1;
    if (in_regs && !reg_mapped) refuse = 1'b1;
    if (in_regs && i_pwrite && (reg_read_only || value_bad)) refuse = 1'b1;
    if (in_spy && !spy_read_ok) refuse = 1'b1;

    if (in_table && i_swap_lock) refuse = 1'b1;
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign o_in_regs      = in_regs;
  assign o_in_table     = in_table;
  assign o_in_spy       = in_spy;
  assign o_page_main    = page_main;
  assign o_page_marker  = page_marker;
  assign o_page_lane    = page_lane;
  assign o_page_rate    = page_rate;
  assign o_index        = index;
  assign o_lane         = lane;
  assign o_run_const    = reg_run_const;
  assign o_spy_page_sel = DENSE && page_main && (index == IDX_SPY_PAGE);
  assign o_wsel         = reg_wsel;
  assign o_refuse       = refuse;
  assign o_spy_entry    = spy_entry;
  assign o_spy_word     = spy_word;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_wsel_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(reg_wsel));

  a_wsel_writable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (reg_wsel != '0) |-> reg_mapped && !reg_read_only);

  a_run_const_selected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reg_run_const |-> (reg_wsel != '0));

  a_one_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot({in_regs, in_table, in_spy}));
`endif

endmodule
