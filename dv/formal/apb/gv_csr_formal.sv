// =============================================================================
// gv_csr_formal.sv : proof harness of APB refusals
// =============================================================================

module gv_csr_formal
  import gv_pkg::*;
  import gv_csr_pkg::*;
#(
  localparam int unsigned LANES = lane_count(OBJ_LANES_STD)
) (
  input logic                                      i_clk,
  input logic                                      i_rst_n,
  input logic                                      i_psel,
  input logic                                      i_penable,
  input logic                                      i_pwrite,
  input logic        [ APB_ADDR_W-1:0]             i_paddr,
  input logic        [           31:0]             i_pwdata,
  input logic        [            3:0]             i_pstrb,
  input logic        [            2:0]             i_pprot,
  input logic                                      i_rsp_err,
  input logic        [           31:0]             i_rsp_rdata,
  input logic                                      i_busy,
  input logic                                      i_open,
  input logic        [      TAG_W-1:0]             i_open_tag,
  input logic                                      i_accept,
  input logic                                      i_marker_drop,
  input logic                                      i_marker_idle,
  input logic                                      i_tag_seq,
  input logic        [      LANES-1:0][N_LCNT-1:0] i_lane_inc,
  input logic        [DAQ_COUNT_W-1:0]             i_daq_held,
  input logic                                      i_daq_busy,
  input logic        [      CNT_W-1:0]             i_daq_drops,
  input logic                                      i_swap_refuse,
  input logic                                      i_swap_commit,
  input swap_state_t                               i_swap_state
);

  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  // ===========================================================================
  // Unit
  // ===========================================================================

  // The rate counters, the event and error counters and the spy buffer are
  // black boxes with free outputs, so the refusal rules are proved for any
  // counter value and spy state.
  logic      [           31:0] prdata;
  logic                        pready;
  logic                        pslverr;
  logic                        run_en;
  logic      [  LATENCY_W-1:0] latency;
  logic                        bank_sel;
  logic      [     N_TRIG-1:0] veto_mask;
  logic      [     N_TRIG-1:0] accept_mask;
  rule_t     [    N_RULES-1:0] rule;
  tbl_req_t                    tbl_req;
  tbl_rsp_t                    tbl_rsp;
  logic      [DAQ_COUNT_W-1:0] water_high;
  logic      [DAQ_COUNT_W-1:0] water_low;
  logic                        cnt_clr;
  logic                        run_stop;
  swap_cmd_t                   swap_cmd;
  logic                        swap_refuse;
  logic                        swap_commit;
  logic      [            2:0] rsp_due_r;
  logic      [            1:0] spy_due_r;

  // Table responses three edges and spy responses two edges after each
  // request, swap refusals only with a command and commits only in a run
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_due_r <= '0;
      spy_due_r <= '0;
    end else begin
      rsp_due_r <= {rsp_due_r[1:0], tbl_req.valid};
      spy_due_r <= {spy_due_r[0], u_dut.spy_req_r};
    end
  end

  always @(posedge i_clk) begin
    assume (u_dut.spy_rsp_valid == spy_due_r[1]);
  end

  assign tbl_rsp.valid = rsp_due_r[2];
  assign tbl_rsp.err   = i_rsp_err;
  assign tbl_rsp.rdata = i_rsp_rdata;
  assign swap_refuse   = i_swap_refuse && (swap_cmd.arm || swap_cmd.cancel);
  assign swap_commit   = i_swap_commit && run_en;

  gv_csr u_dut (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_psel       (i_psel),
    .i_penable    (i_penable),
    .i_pwrite     (i_pwrite),
    .i_paddr      (i_paddr),
    .i_pwdata     (i_pwdata),
    .i_pstrb      (i_pstrb),
    .i_pprot      (i_pprot),
    .o_prdata     (prdata),
    .o_pready     (pready),
    .o_pslverr    (pslverr),
    .o_run_en     (run_en),
    .o_latency    (latency),
    .o_bank_sel   (bank_sel),
    .o_veto_mask  (veto_mask),
    .o_accept_mask(accept_mask),
    .o_rule       (rule),
    .o_tbl_req    (tbl_req),
    .i_tbl_rsp    (tbl_rsp),
    .i_busy       (i_busy),
    .i_open       (i_open),
    .i_open_tag   (i_open_tag),
    .i_accept     (i_accept),
    .i_marker_drop(i_marker_drop),
    .i_marker_idle(i_marker_idle),
    .i_tag_seq    (i_tag_seq),
    .i_lane_inc   (i_lane_inc),
    .i_raw_valid  (1'b0),
    .i_raw        ('0),
    .i_spy_valid  (1'b0),
    .i_spy_in     ('0),
    .i_rec_valid  (1'b0),
    .i_rec        ('0),
    .i_rec_number ('0),
    .o_water_high (water_high),
    .o_water_low  (water_low),
    .o_cnt_clr    (cnt_clr),
    .i_daq_held   (i_daq_held),
    .i_daq_busy   (i_daq_busy),
    .i_daq_drops  (i_daq_drops),
    .o_run_stop   (run_stop),
    .o_swap_cmd   (swap_cmd),
    .i_swap_refuse(swap_refuse),
    .i_swap_commit(swap_commit),
    .i_swap_state (i_swap_state)
  );

  // ===========================================================================
  // APB host
  // ===========================================================================

  // A transfer holds its select, address, direction and data from its setup
  // phase to its completion
  logic                  access_r;
  logic                  write_r;
  logic [APB_ADDR_W-1:0] addr_r;
  logic [          31:0] wdata_r;
  logic [           3:0] strb_r;
  logic [           2:0] prot_r;
  logic                  requested_r;
  logic                  setup;
  logic                  done;

  assign setup = i_psel && !i_penable;
  assign done  = i_psel && i_penable && pready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      access_r    <= 1'b0;
      requested_r <= 1'b0;
    end else begin
      access_r <= setup || (access_r && !done);
      if (setup) requested_r <= 1'b0;
      if (tbl_req.valid) requested_r <= 1'b1;
    end
    if (setup) begin
      write_r <= i_pwrite;
      addr_r  <= i_paddr;
      wdata_r <= i_pwdata;
      strb_r  <= i_pstrb;
      prot_r  <= i_pprot;
    end
  end

  always @(posedge i_clk) begin
    if (first_r) assume (!i_rst_n);
    if (access_r) begin
      assume (i_psel && i_penable);
      assume ((i_pwrite == write_r) && (i_paddr == addr_r) && (i_pprot == prot_r));
      if (write_r) assume ((i_pwdata == wdata_r) && (i_pstrb == strb_r));
    end else begin
      assume (!i_penable);
    end
  end

  // ===========================================================================
  // Refusals from the address alone
  // ===========================================================================

  logic bad_shape;
  logic unmapped_space;
  logic unmapped_word;
  logic read_only_write;

  assign bad_shape = (addr_r[1:0] != 2'b00) || (write_r && (strb_r != 4'hF));
  assign unmapped_space = ((addr_r > TABLE_END) && (addr_r < SPY_BASE)) || (addr_r > SPY_END);

  // Lane counters of lanes 12 to 15 and counter offsets 0x18 and 0x1C, and spy
  // word 131 and words 188 to 255 of an entry
  assign unmapped_word =
      ((addr_r[19:9] == 11'd1) && ((addr_r[8:5] >= 4'd12) || (addr_r[4:2] >= 3'd6))) ||
      ((addr_r >= SPY_BASE) && ((addr_r[9:2] >= 8'd188) || (addr_r[9:2] == 8'd131)));
  assign read_only_write = write_r && ((addr_r == REG_ID) || (addr_r == REG_BUILD) ||
      (addr_r == REG_STATUS) || (addr_r == REG_SWAP_STATUS) || (addr_r == REG_EVENTS) ||
      (addr_r == REG_DAQ_DROPS) || (addr_r == REG_RATE0) || (addr_r >= SPY_BASE));

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic                    past_valid_r;
  logic                    refused_r;
  logic                    commit_r;
  logic                    run_en_r;
  logic  [  LATENCY_W-1:0] latency_r;
  logic                    bank_sel_r;
  logic  [     N_TRIG-1:0] veto_r;
  logic  [     N_TRIG-1:0] accept_r;
  rule_t [    N_RULES-1:0] rule_r;
  logic  [DAQ_COUNT_W-1:0] water_high_r;
  logic  [DAQ_COUNT_W-1:0] water_low_r;
  logic  [           31:0] boundary_r;

  always_ff @(posedge i_clk) begin
    past_valid_r <= i_rst_n && !first_r;
    refused_r    <= done && pslverr;
    commit_r     <= swap_commit;
    run_en_r     <= run_en;
    latency_r    <= latency;
    bank_sel_r   <= bank_sel;
    veto_r       <= veto_mask;
    accept_r     <= accept_mask;
    rule_r       <= rule;
    water_high_r <= water_high;
    water_low_r  <= water_low;
    boundary_r   <= u_dut.boundary_r;
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) assert (!pready && !pslverr);

    if (!first_r && i_rst_n) begin
      // A refused access, and every write, returns zero
      if (pslverr) assert (pready && (prdata == '0));
      if (!pready || write_r) assert (prdata == '0);

      // A refused access changes nothing at its completing edge
      if (done && pslverr) begin
        assert (u_dut.wr_en == '0);
        assert (!cnt_clr && !run_stop);
        assert (!u_dut.spy_freeze && !u_dut.spy_release && !u_dut.spy_req_r);
        if (!swap_refuse) assert (!swap_cmd.arm && !swap_cmd.cancel);
        if (!u_dut.tbl_done) assert (!requested_r);
      end

      // Refusals that the address, the strobes and the direction decide
      if (done && (bad_shape || unmapped_space || unmapped_word || read_only_write))
        assert (pslverr);

      // Transfer state, one phase at a time and only inside a transfer
      assert ($countones({u_dut.reg_ready_r, u_dut.hold_r, u_dut.tbl_wait_r}) <= 1);
      if (u_dut.reg_ready_r || u_dut.hold_r || u_dut.tbl_wait_r) assert (access_r);
      if (access_r && !setup) assert (u_dut.reg_ready_r || u_dut.hold_r || u_dut.tbl_wait_r);
      if (access_r) assert (u_dut.write_r == write_r);
      if (access_r && (bad_shape || unmapped_space || unmapped_word || read_only_write)) begin
        assert (u_dut.refuse_r);
      end
      if (u_dut.tbl_wait_r) assert (!u_dut.refuse_r);
      if (u_dut.tbl_valid_r || (rsp_due_r != '0) || u_dut.spy_req_r || (spy_due_r != '0)) begin
        assert (u_dut.tbl_wait_r);
      end
    end

    if (past_valid_r && i_rst_n && refused_r) begin
      assert (run_en == run_en_r);
      assert (latency == latency_r);
      assert ((bank_sel == bank_sel_r) || commit_r);
      assert ((veto_mask == veto_r) && (accept_mask == accept_r) && (rule == rule_r));
      assert ((water_high == water_high_r) && (water_low == water_low_r));
      assert (u_dut.boundary_r == boundary_r);
    end
  end

  // Reachability of refusals of each kind and of served accesses
  always @(posedge i_clk) begin
    if (!first_r && i_rst_n) begin
      cover (done && pslverr && !write_r && (addr_r == REG_EVENTS + 20'd1));
      cover (done && pslverr && write_r && (addr_r == REG_LATENCY) && u_dut.run_en_r);
      cover (done && pslverr && write_r && (addr_r == REG_SWAP_CTRL) && swap_refuse);
      cover (done && pslverr && (addr_r >= TABLE_BASE) && (addr_r <= TABLE_END) && !requested_r);
      cover (done && pslverr && u_dut.tbl_done);
      cover (done && !pslverr && write_r && (addr_r == REG_VETO_LO));
      cover (done && !pslverr && !write_r && u_dut.tbl_done && (prdata != '0));
    end
  end

endmodule
