// =============================================================================
// tb_csr.sv : register file unit testbench
// =============================================================================

module tb_csr;
  import gv_pkg::*;
  import tb_rng_pkg::*;

  parameter int unsigned TREE_LANES = 32;
  parameter bit PAIRWISE_EN = 1'b1;
  parameter bit SPY_EN = 1'b1;
  parameter bit MULTICLASS_EN = 1'b1;
  parameter bit TRACK_EN = 1'b1;
  parameter int unsigned OBJ_LANES = 8;

  // The 12-lane input adds lanes 12 to 15 and the SPY_PAGE register
  localparam bit DENSE = (OBJ_LANES == 12);
  localparam int unsigned LANES = DENSE ? 16 : 12;

  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned RANDOM_OPS = 6000;
  localparam int unsigned MAX_WAITS = 8;
  localparam int unsigned RANDOM_WRITE_REGS = DENSE ? 29 : 28;  // main page, MARKER_DROP, MARKER_IDLE
  localparam int unsigned MARKER_COUNTERS = 3;
  localparam int unsigned N_PULSES = 5 + LANES * N_LCNT;
  localparam int unsigned RX_LANES = TRACK_EN ? LANES : LANES - 4;  // lanes that count errors

  // Without track lanes, lanes 8 to 11 count nothing
  function automatic bit lane_counted(input int lane);
    return lane < LANES && (TRACK_EN || lane < 8 || lane >= 12);
  endfunction

  // Transfer classes
  localparam int unsigned XFER_REG = 0;
  localparam int unsigned XFER_TABLE = 1;
  localparam int unsigned XFER_LOCAL = 2;
  localparam int unsigned XFER_SWAP = 3;  // SWAP_CTRL write, one wait state

  // ===========================================================================
  // Clock and DUT
  // ===========================================================================

  logic                                      clk;
  logic                                      rst_n;
  logic                                      run_en;
  logic        [  LATENCY_W-1:0]             latency;
  logic                                      bank_sel;
  logic        [     N_TRIG-1:0]             veto_mask;
  logic        [     N_TRIG-1:0]             accept_mask;
  rule_t       [    N_RULES-1:0]             rule;
  tbl_req_t                                  tbl_req;
  tbl_rsp_t                                  tbl_rsp;
  logic                                      busy;
  logic                                      open;
  logic        [      TAG_W-1:0]             open_tag;
  logic                                      accept;
  logic                                      marker_drop;
  logic                                      marker_idle;
  logic                                      tag_seq;
  logic        [      LANES-1:0][N_LCNT-1:0] lane_inc;
  logic        [DAQ_COUNT_W-1:0]             water_high;
  logic        [DAQ_COUNT_W-1:0]             water_low;
  logic                                      cnt_clr;
  logic        [DAQ_COUNT_W-1:0]             daq_held;
  logic                                      daq_busy;
  logic        [      CNT_W-1:0]             daq_drops;
  logic                                      run_stop;
  swap_cmd_t                                 swap_cmd;
  logic                                      swap_refuse;
  swap_state_t                               swap_state;

  initial clk = 1'b0;
  always #5 clk = !clk;

  tb_apb_driver #(.MAX_WAITS(MAX_WAITS)) bus (clk);

  tb_csr_dut #(
    .TREE_LANES   (TREE_LANES),
    .OBJ_LANES    (OBJ_LANES),
    .PAIRWISE_EN  (PAIRWISE_EN),
    .SPY_EN       (SPY_EN),
    .MULTICLASS_EN(MULTICLASS_EN),
    .TRACK_EN     (TRACK_EN)
  ) dut (
    .clk        (clk),
    .rst_n      (rst_n),
    .apb        (bus),
    .run_en     (run_en),
    .latency    (latency),
    .bank_sel   (bank_sel),
    .veto_mask  (veto_mask),
    .accept_mask(accept_mask),
    .rule       (rule),
    .tbl_req    (tbl_req),
    .tbl_rsp    (tbl_rsp),
    .busy       (busy),
    .open       (open),
    .open_tag   (open_tag),
    .accept     (accept),
    .marker_drop(marker_drop),
    .marker_idle(marker_idle),
    .tag_seq    (tag_seq),
    .lane_inc   (lane_inc),
    .water_high (water_high),
    .water_low  (water_low),
    .cnt_clr    (cnt_clr),
    .daq_held   (daq_held),
    .daq_busy   (daq_busy),
    .daq_drops  (daq_drops),
    .run_stop   (run_stop),
    .swap_cmd   (swap_cmd),
    .swap_refuse(swap_refuse),
    .swap_state (swap_state)
  );

  // The swap unit is not in this bench. Its stand-in refuses every arm and
  // cancel and stays idle, and the swap bench covers the rest.
  assign swap_refuse = swap_cmd.arm || swap_cmd.cancel;
  assign swap_state  = '0;

  // ===========================================================================
  // Reference model of the register map
  // ===========================================================================

  bit            m_run_en;
  bit     [ 7:0] m_latency;
  bit            m_bank;
  bit     [63:0] m_veto;
  bit     [63:0] m_accept;
  bit     [31:0] m_rule              [ 4];
  bit     [31:0] m_boundary;
  bit     [31:0] m_water;
  bit            m_run_event;
  bit            m_last_valid;
  bit     [15:0] m_last_tag;
  bit     [31:0] m_events;
  bit     [31:0] m_accepts;
  bit     [31:0] m_marker            [ 3];
  bit     [31:0] m_lane              [16] [6];

  // Boundaries and spy state. No raw fire, aligned read or record reaches the
  // unit here, so RATE stays zero, no entry is held and a captured open leaves
  // the spy's flight 24 edges later.
  bit     [31:0] m_snap;
  longint        m_next_boundary;
  bit            m_spy_freezing;
  bit            m_spy_frozen;
  bit            m_spy_page;
  bit            spy_frozen_at_setup;
  bit            m_spy_mark;
  longint        m_spy_last_open;

  function automatic bit [31:0] build_word();
    return {
      8'h13, 8'd58, 3'd0, DENSE, TRACK_EN, MULTICLASS_EN, SPY_EN, PAIRWISE_EN, 8'(TREE_LANES)
    };
  endfunction

  function automatic void model_reset();
    m_run_en = 1'b0;
    m_latency = 8'd58;
    m_bank = 1'b0;
    m_veto = '0;
    m_accept = '0;
    foreach (m_rule[r]) m_rule[r] = '0;
    m_boundary = '0;
    m_water = 32'h0000_0818;
    m_run_event = 1'b0;
    m_last_valid = 1'b0;
    m_last_tag = '0;
    m_events = '0;
    m_accepts = '0;
    foreach (m_marker[c]) m_marker[c] = '0;
    foreach (m_lane[l, c]) m_lane[l][c] = '0;
    m_snap = '0;
    m_next_boundary = -1;
    m_spy_freezing = 1'b0;
    m_spy_frozen = 1'b0;
    m_spy_page = 1'b0;
    m_spy_mark = 1'b1;
    m_spy_last_open = -100;
  endfunction

  function automatic bit [31:0] spy_status();
    return {30'd0, m_spy_frozen, m_spy_freezing};
  endfunction

  function automatic bit is_run_const(input bit [19:0] addr);
    return (addr == 20'h010) || (addr == 20'h014) || (addr >= 20'h020 && addr <= 20'h03C);
  endfunction

  // Register read, 0 when refused
  function automatic bit model_read(input bit [19:0] addr, input bit busy_now,
                                    output bit [31:0] data);
    data = '0;
    if (addr[1:0] != 2'b00) return 1'b0;
    // Lane l at 0x200 + 0x20 l, l = 0 to 11 (15 in the 12-lane input), six counters each
    if (addr >= 20'h200 && addr < 20'h400) begin
      if ((addr & 20'h1F) >= 20'h18 || addr >= 20'(32'h200 + 32 * LANES)) return 1'b0;
      data = m_lane[4'((addr-20'h200)>>5)][3'((addr&20'h1F)>>2)];
      return 1'b1;
    end
    if (addr >= 20'h400 && addr < 20'h500) return 1'b1;
    if (addr >= 20'h030 && addr <= 20'h03C) begin
      data = m_rule[2'((addr-20'h030)>>2)];
      return 1'b1;
    end
    case (addr)
      20'h000: data = 32'h4756_4254;
      20'h004: data = build_word();
      20'h008: data = 32'(m_run_en);
      20'h00C: data = {26'd0, m_run_event || (open && m_run_en), 2'b00, m_bank, busy_now, m_run_en};
      20'h010: data = 32'(m_latency);
      20'h014: data = 32'(m_bank);
      20'h018, 20'h01C, 20'h048: data = '0;
      20'h044: data = m_snap;
      20'h04C: data = spy_status();
      20'h054: data = {23'd0, daq_busy, 2'd0, daq_held};
      20'h058: data = daq_drops;
      20'h020: data = m_veto[31:0];
      20'h024: data = m_veto[63:32];
      20'h028: data = m_accept[31:0];
      20'h02C: data = m_accept[63:32];
      20'h040: data = m_boundary;
      20'h050: data = m_water;
      20'h060: data = {15'd0, m_last_valid, m_last_tag};
      20'h064: data = m_events;
      20'h068: data = m_accepts;
      20'h100: data = m_marker[0];
      20'h104: data = m_marker[1];
      20'h108: data = m_marker[2];
      20'h05C: begin
        if (!DENSE) return 1'b0;
        data = 32'(m_spy_page);
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // Register write check, against the state at the completing edge
  function automatic bit model_write_ok(input bit [19:0] addr, input bit [31:0] data,
                                        input bit [3:0] strb, input bit busy_now);
    bit [8:0] window;
    window = data[8:0];
    if (strb != 4'hF || addr[1:0] != 2'b00) return 1'b0;
    if (is_run_const(addr) && (m_run_en || busy_now)) return 1'b0;
    if (addr >= 20'h030 && addr <= 20'h03C) return !(data[31] && (window == 0 || window > 256));
    case (addr)
      20'h008, 20'h014, 20'h020, 20'h024, 20'h028, 20'h02C, 20'h040, 20'h050: return 1'b1;
      20'h010: return (data >= 58) && (data <= 255);
      20'h018: return !data[16] && !data[17];
      20'h048: begin
        if (!SPY_EN || data[0] == data[1]) return 1'b0;
        return data[0] ? !(m_spy_freezing || m_spy_frozen) : m_spy_frozen;
      end
      // FROZEN as held at the setup edge
      20'h05C: return DENSE && SPY_EN && spy_frozen_at_setup;
      default: return 1'b0;
    endcase
  endfunction

  // Accepted write, applied at the completing edge
  function automatic void model_write(input bit [19:0] addr, input bit [31:0] data,
                                      output bit clear, inout bit run_en_next);
    clear = 1'b0;
    if (addr >= 20'h030 && addr <= 20'h03C) m_rule[2'((addr-20'h030)>>2)] = data & 32'h81FF_01FF;
    case (addr)
      20'h008: begin
        run_en_next = data[0];
        clear = data[1];
      end
      20'h010: m_latency = data[7:0];
      20'h014: m_bank = data[0];
      20'h020: m_veto[31:0] = data;
      20'h024: m_veto[63:32] = data;
      20'h028: m_accept[31:0] = data;
      20'h02C: m_accept[63:32] = data;
      20'h040: begin
        m_boundary = data;
        m_next_boundary = (data == 0) ? -1 : cycle + longint'(data);
      end
      20'h048: begin
        if (data[0]) m_spy_freezing = 1'b1;
        if (data[1]) begin
          m_spy_frozen = 1'b0;
          m_spy_page   = 1'b0;
        end
      end
      20'h05C: m_spy_page = data[0];
      20'h050: m_water = data & 32'h0000_3F3F;
      default: ;
    endcase
  endfunction

  function automatic int unsigned classify(input bit write, input bit [19:0] addr,
                                           input bit [3:0] strb);
    if (write && addr == 20'h018) return XFER_SWAP;
    if (addr >= 20'h10000 && addr <= 20'h7FFFF) begin
      if (addr[1:0] != 2'b00 || (write && strb != 4'hF)) return XFER_LOCAL;
      return XFER_TABLE;
    end
    if (addr >= 20'h80000) return XFER_LOCAL;
    return XFER_REG;
  endfunction

  // ===========================================================================
  // Table window responder, three clocks from request to response. The design
  // registers the response, so a table access completes one clock later.
  // ===========================================================================

  bit [31:0] tbl_mem  [bit [17:0]];
  bit        rsp_valid[4];
  bit        rsp_err  [4];
  bit [31:0] rsp_rdata[4];

  function automatic bit tbl_refused(input bit [17:0] word);
    return (word % 64) == 63;
  endfunction

  function automatic bit [31:0] tbl_read(input bit [17:0] word);
    if (tbl_mem.exists(word)) return tbl_mem[word];
    return {~word[15:0], word[15:0]};
  endfunction

  // ===========================================================================
  // Per-edge checker
  // ===========================================================================

  int unsigned xfer_class;
  bit          req_expected;
  bit          req_expected_next;
  bit          pulse_auto;
  int unsigned pulse_percent;
  bit          busy_auto;
  bit          busy_plan;
  bit          busy_in_setup;
  bit          busy_in_access;
  bit          model_valid;
  longint      cycle;
  int unsigned count_done;
  int unsigned count_refused;
  int unsigned count_table;
  int unsigned count_run_const;

  function automatic void fail(input string what, input string expected, input string seen);
    $fatal(1, "[cycle %0d] %s\n  stimulus: %s\n  expected: %s\n  seen:     %s", cycle, what,
           bus.describe(), expected, seen);
  endfunction

  function automatic void set_pulses(input bit [N_PULSES-1:0] level, input bit [15:0] tag);
    open = level[0];
    accept = level[1];
    marker_drop = level[2];
    marker_idle = level[3];
    tag_seq = level[4];
    lane_inc = level[N_PULSES-1:5];
    open_tag = tag;
  endfunction

  function automatic void drive_pulses();
    bit [N_PULSES-1:0] level;
    if (pulse_auto) begin
      for (int i = 0; i < N_PULSES; i++) level[i] = chance(pulse_percent);
      set_pulses(level, 16'(rnd()));
    end
    if (busy_auto && chance(10)) busy = !busy;

    // Readout status at its reset value unless the pulses run
    daq_held  = pulse_auto ? DAQ_COUNT_W'(rnd() % 33) : '0;
    daq_busy  = pulse_auto && chance(50);
    daq_drops = pulse_auto ? rnd() : '0;

    if (busy_plan) busy = bus.penable ? busy_in_access : busy_in_setup;
  endfunction

  function automatic void check_outputs();
    rule_t [N_RULES-1:0] rule_exp;
    if (!model_valid) return;
    for (int r = 0; r < N_RULES; r++) begin
      rule_exp[r].enable = m_rule[r][31];
      rule_exp[r].window = m_rule[r][8:0];
      rule_exp[r].max_accepts = m_rule[r][24:16];
    end
    if (run_en !== m_run_en) fail("o_run_en", $sformatf("%b", m_run_en), $sformatf("%b", run_en));
    if (latency !== m_latency)
      fail("o_latency", $sformatf("%0d", m_latency), $sformatf("%0d", latency));
    if (bank_sel !== m_bank) fail("o_bank_sel", $sformatf("%b", m_bank), $sformatf("%b", bank_sel));
    if (veto_mask !== m_veto)
      fail("o_veto_mask", $sformatf("%h", m_veto), $sformatf("%h", veto_mask));
    if (accept_mask !== m_accept) begin
      fail("o_accept_mask", $sformatf("%h", m_accept), $sformatf("%h", accept_mask));
    end
    if (rule !== rule_exp) fail("o_rule", $sformatf("%h", rule_exp), $sformatf("%h", rule));
    if (water_high !== m_water[5:0] || water_low !== m_water[13:8]) begin
      fail("DAQ water outputs", $sformatf("%h", m_water), $sformatf("%h %h", water_low, water_high
           ));
    end
    if ($isunknown(tbl_req.valid)) fail("unknown table request", "known", "x");
  endfunction

  // Table request at this edge, answered by the responder
  function automatic void check_request(output bit taken, output bit err, output bit [31:0] rdata);
    bit [17:0] word;
    taken = 1'b0;
    err   = 1'b0;
    rdata = '0;
    // A request registered just before reset is still presented in the first
    // reset clock, and the window ignores it there
    if (tbl_req.valid && !req_expected) fail("unexpected table request", "none", "valid");
    if (!tbl_req.valid && req_expected && rst_n) fail("missing table request", "valid", "none");
    if (!tbl_req.valid || !rst_n) return;
    word = 18'(bus.addr >> 2);
    if (tbl_req.write !== bus.write || tbl_req.addr !== word ||
        (bus.write && tbl_req.wdata !== bus.wdata)) begin
      fail("table request fields", $sformatf(
           "write %b addr 0x%05h wdata 0x%08h", bus.write, word, bus.wdata), $sformatf(
           "write %b addr 0x%05h wdata 0x%08h", tbl_req.write, tbl_req.addr, tbl_req.wdata));
    end
    taken = 1'b1;
    err   = tbl_refused(word);
    if (bus.write) begin
      if (!err) tbl_mem[word] = bus.wdata;
      rdata = rnd();
    end else begin
      rdata = err ? rnd() : tbl_read(word);
    end
  endfunction

  // Checks just before an edge, then the model update at that edge
  function automatic void edge_update();
    bit        req_taken;
    bit        req_err;
    bit [31:0] req_rdata;
    bit        write_now;
    bit        cmd_due;
    bit        stop_due;
    bit        clear;
    bit        run_en_next;
    bit        ok;
    bit [31:0] data;
    bit        spy_running;
    bit        spy_command;

    bus.sample(cycle, rst_n);
    if (bus.psel && !bus.penable) spy_frozen_at_setup = m_spy_frozen;
    check_outputs();
    check_request(req_taken, req_err, req_rdata);
    write_now = 1'b0;
    cmd_due   = 1'b0;
    stop_due  = 1'b0;

    // Completion
    if (bus.psel && bus.penable && rst_n) begin
      if (xfer_class == XFER_REG && !bus.pready)
        fail("register access wait state", "PREADY 1", "PREADY 0");
      if (xfer_class == XFER_SWAP && bus.pready !== (bus.access_index == 1)) begin
        fail($sformatf("SWAP_CTRL write, access clock %0d", bus.access_index), $sformatf(
             "PREADY %b", bus.access_index == 1), $sformatf("PREADY %b", bus.pready));
      end
      if (xfer_class == XFER_TABLE && bus.pready !== rsp_valid[3]) begin
        fail("table completion not with the response", $sformatf("PREADY %b", rsp_valid[3]),
             $sformatf("PREADY %b", bus.pready));
      end
      if (bus.pready) begin
        if (xfer_class == XFER_TABLE) begin
          ok   = !rsp_err[3];
          data = (ok && !bus.write) ? rsp_rdata[3] : '0;
        end else if (xfer_class == XFER_LOCAL) begin
          ok   = 1'b0;
          data = '0;
        end else if (bus.write) begin
          ok = model_write_ok(bus.addr, bus.wdata, bus.strb, busy || open);
          data = '0;
          write_now = ok;
          cmd_due = (bus.addr == 20'h018) && (bus.strb == 4'hF);
          stop_due = ok && (bus.addr == 20'h008) && m_run_en && !bus.wdata[0];
        end else begin
          ok = model_read(bus.addr, busy || open, data);
        end
        if (bus.pslverr !== !ok || bus.prdata !== data) begin
          fail("completion", $sformatf("PSLVERR %b PRDATA 0x%08h", !ok, data), $sformatf(
               "PSLVERR %b PRDATA 0x%08h", bus.pslverr, bus.prdata));
        end
        count_done++;
        if (bus.pslverr) count_refused++;
        if (xfer_class == XFER_TABLE) count_table++;
        if (write_now && is_run_const(bus.addr)) count_run_const++;
      end
    end

    if (rst_n && cnt_clr !== (write_now && bus.addr == 20'h008 && bus.wdata[1])) begin
      fail("CNT_CLR strobe", $sformatf("%b", !cnt_clr), $sformatf("%b", cnt_clr));
    end

    // Swap command and run stop, at the completing edge only
    if (rst_n && model_valid) begin
      if (swap_cmd.arm !== (cmd_due && bus.wdata[16]) ||
          swap_cmd.cancel !== (cmd_due && bus.wdata[17]) ||
          (cmd_due && swap_cmd.tag !== bus.wdata[15:0])) begin
        fail("swap command", $sformatf(
             "arm %b cancel %b tag 0x%04h",
             cmd_due && bus.wdata[16],
             cmd_due && bus.wdata[17],
             bus.wdata[15:0]
             ), $sformatf("arm %b cancel %b tag 0x%04h", swap_cmd.arm, swap_cmd.cancel, swap_cmd.tag
             ));
      end
      if (run_stop !== stop_due) begin
        fail("run stop", $sformatf("%b", stop_due), $sformatf("%b", run_stop));
      end
    end

    // Model update at the edge
    if (!rst_n) begin
      model_reset();
      model_valid = 1'b1;
      rsp_valid = '{default: 1'b0};
      req_expected_next = 1'b0;
    end else begin
      run_en_next = m_run_en;
      clear = 1'b0;
      spy_running = !(m_spy_freezing || m_spy_frozen);
      if (m_next_boundary == cycle) begin
        m_snap++;
        m_next_boundary = cycle + longint'(m_boundary);
      end
      if (open && m_spy_mark) m_spy_last_open = cycle;
      spy_command = write_now && (bus.addr == 20'h048);
      if (write_now) model_write(bus.addr, bus.wdata, clear, run_en_next);
      if (!spy_command && m_spy_freezing && m_spy_last_open < cycle - 23) begin
        m_spy_freezing = 1'b0;
        m_spy_frozen   = 1'b1;
      end
      m_spy_mark = spy_running || (spy_command && bus.wdata[1]);
      m_run_event = run_en_next && (m_run_event || (open && m_run_en));
      m_run_en = run_en_next;
      if (open) begin
        m_last_valid = 1'b1;
        m_last_tag   = open_tag;
      end
      if (clear) begin
        m_events  = '0;
        m_accepts = '0;
        foreach (m_marker[c]) m_marker[c] = '0;
        foreach (m_lane[l, c]) m_lane[l][c] = '0;
      end else begin
        m_events += 32'(open);
        m_accepts += 32'(accept);
        if (marker_drop && m_marker[0] != '1) m_marker[0]++;
        if (marker_idle && m_marker[1] != '1) m_marker[1]++;
        if (tag_seq && m_marker[2] != '1) m_marker[2]++;
        foreach (m_lane[l, c]) begin
          if (lane_counted(l) && lane_inc[l][c] && m_lane[l][c] != '1) m_lane[l][c]++;
        end
      end
      rsp_valid[3] = rsp_valid[2];
      rsp_err[3]   = rsp_err[2];
      rsp_rdata[3] = rsp_rdata[2];
      rsp_valid[2] = rsp_valid[1];
      rsp_err[2]   = rsp_err[1];
      rsp_rdata[2] = rsp_rdata[1];
      rsp_valid[1] = rsp_valid[0];
      rsp_err[1]   = rsp_err[0];
      rsp_rdata[1] = rsp_rdata[0];
      rsp_valid[0] = req_taken;
      rsp_err[0]   = req_err;
      rsp_rdata[0] = req_rdata;
    end
    req_expected = req_expected_next;
    req_expected_next = 1'b0;
    cycle++;
  endfunction

  // Stimulus changes one unit after the falling edge, checks run one unit before the rising edge
  always @(bus.drive_point) begin
    drive_pulses();
    tbl_rsp.valid = rsp_valid[2];
    tbl_rsp.err   = rsp_err[2];
    tbl_rsp.rdata = rsp_rdata[2];
  end

  always @(bus.check_point) edge_update();

  // ===========================================================================
  // Operation list
  // ===========================================================================

  typedef enum int unsigned {
    OP_READ,
    OP_WRITE,
    OP_IDLE,
    OP_RESET,
    OP_ABANDON,
    OP_PULSES,
    OP_AUTO,
    OP_BUSY,
    OP_BUSY_PLAN,
    OP_PRELOAD
  } op_kind_e;

  typedef struct {
    op_kind_e          kind;
    bit                write;
    bit [19:0]         addr;
    bit [31:0]         data;
    bit [3:0]          strb;
    bit                check;
    bit                refused;
    bit [31:0]         expected;
    int unsigned       count;
    bit [N_PULSES-1:0] pulses;
    bit [15:0]         tag;
    bit                access_open;
  } op_t;

  op_t        ops           [$];
  bit  [31:0] preload_error;
  bit  [31:0] preload_event;

  function automatic op_t new_op(input op_kind_e kind);
    op_t op;
    op.kind = kind;
    op.write = 1'b0;
    op.addr = '0;
    op.data = '0;
    op.strb = 4'hF;
    op.check = 1'b0;
    op.refused = 1'b0;
    op.expected = '0;
    op.count = 0;
    op.pulses = '0;
    op.tag = '0;
    op.access_open = 1'b0;
    return op;
  endfunction

  // Read, model check only
  function automatic void rd(input bit [19:0] addr);
    op_t op = new_op(OP_READ);
    op.addr = addr;
    ops.push_back(op);
  endfunction

  // Read with the value also given literally
  function automatic void rd_expect(input bit [19:0] addr, input bit [31:0] expected,
                                    input bit refused = 1'b0);
    op_t op = new_op(OP_READ);
    op.addr = addr;
    op.check = 1'b1;
    op.expected = expected;
    op.refused = refused;
    ops.push_back(op);
  endfunction

  function automatic void wr(input bit [19:0] addr, input bit [31:0] data,
                             input bit refused = 1'b0);
    op_t op = new_op(OP_WRITE);
    op.write = 1'b1;
    op.addr = addr;
    op.data = data;
    op.check = 1'b1;
    op.refused = refused;
    ops.push_back(op);
  endfunction

  function automatic void wr_strb(input bit [19:0] addr, input bit [31:0] data,
                                  input bit [3:0] strb);
    op_t op = new_op(OP_WRITE);
    op.write = 1'b1;
    op.addr = addr;
    op.data = data;
    op.strb = strb;
    op.check = 1'b1;
    op.refused = 1'b1;
    ops.push_back(op);
  endfunction

  // Write with an open pulse at its completing edge only
  function automatic void wr_with_open(input bit [19:0] addr, input bit [31:0] data,
                                       input bit [15:0] tag);
    op_t op = new_op(OP_WRITE);
    op.write = 1'b1;
    op.addr = addr;
    op.data = data;
    op.check = 1'b1;
    op.tag = tag;
    op.access_open = 1'b1;
    ops.push_back(op);
  endfunction

  function automatic void any_access(input bit write, input bit [19:0] addr, input bit [31:0] data,
                                     input bit [3:0] strb);
    op_t op = new_op(write ? OP_WRITE : OP_READ);
    op.write = write;
    op.addr  = addr;
    op.data  = data;
    op.strb  = strb;
    ops.push_back(op);
  endfunction

  function automatic void idle(input int unsigned cycles);
    op_t op = new_op(OP_IDLE);
    op.count = cycles;
    ops.push_back(op);
  endfunction

  // Reset for some cycles, leaving it at the edge where the next operation starts
  function automatic void reset_for(input int unsigned cycles);
    op_t op = new_op(OP_RESET);
    op.count = cycles;
    ops.push_back(op);
  endfunction

  // Setup phase, some access cycles, then reset with the access still driven
  function automatic void abandon(input bit write, input bit [19:0] addr, input bit [31:0] data,
                                  input int unsigned access_cycles);
    op_t op = new_op(OP_ABANDON);
    op.write = write;
    op.addr  = addr;
    op.data  = data;
    op.count = access_cycles;
    ops.push_back(op);
  endfunction

  function automatic void pulses(input bit [N_PULSES-1:0] value, input bit [15:0] tag = '0);
    op_t op = new_op(OP_PULSES);
    op.pulses = value;
    op.tag = tag;
    ops.push_back(op);
  endfunction

  function automatic void pulses_off();
    pulses('0);
  endfunction

  function automatic void pulses_all(input bit [15:0] tag = '0);
    pulses('1, tag);
  endfunction

  function automatic void random_pulses(input int unsigned percent);
    op_t op = new_op(OP_AUTO);
    op.count = percent;
    ops.push_back(op);
  endfunction

  function automatic void set_busy(input bit value);
    op_t op = new_op(OP_BUSY);
    op.data = 32'(value);
    ops.push_back(op);
  endfunction

  // Busy level in the setup and the access phases
  function automatic void plan_busy(input bit enable, input bit in_setup, input bit in_access);
    op_t op = new_op(OP_BUSY_PLAN);
    op.check = enable;
    op.data  = {30'd0, in_setup, in_access};
    ops.push_back(op);
  endfunction

  // Counters preloaded near their limits
  function automatic void preload(input bit [31:0] error_value, input bit [31:0] event_value);
    op_t op = new_op(OP_PRELOAD);
    op.data = error_value;
    op.expected = event_value;
    ops.push_back(op);
  endfunction

  // ===========================================================================
  // APB master and operation executor
  // ===========================================================================

  task automatic step();
    @(negedge clk);
  endtask

  // Setup phase, then the access phase is driven
  task automatic setup_phase(input op_t op);
    xfer_class = classify(op.write, op.addr, op.strb);
    req_expected_next = (xfer_class == XFER_TABLE);
    bus.start(op.write, op.addr, op.data, op.strb, -1, rnd());
  endtask

  task automatic transfer(input op_t op);
    setup_phase(op);
    if (op.access_open) set_pulses(N_PULSES'(1), op.tag);
    step();
    if (op.access_open) set_pulses('0, '0);
    bus.finish(rnd());
    if (xfer_class == XFER_REG && bus.waits != 0)
      fail("register wait states", "0", $sformatf("%0d", bus.waits));
    if (xfer_class == XFER_SWAP && bus.waits != 1)
      fail("SWAP_CTRL write wait states", "1", $sformatf("%0d", bus.waits));
    if (xfer_class == XFER_TABLE && bus.waits != 4)
      fail("table wait states", "4", $sformatf("%0d", bus.waits));
    if (xfer_class == XFER_LOCAL && (bus.waits < 1 || bus.waits > 4)) begin
      fail("window refusal wait states", "1 to 4", $sformatf("%0d", bus.waits));
    end
    if (op.check && (bus.err !== op.refused || (!op.write && bus.rdata !== op.expected))) begin
      fail("transfer result", $sformatf(
           "PSLVERR %b PRDATA 0x%08h", op.refused, op.write ? 32'h0 : op.expected), $sformatf(
           "PSLVERR %b PRDATA 0x%08h", bus.err, bus.rdata));
    end
  endtask

  task automatic run_op(input op_t op);
    case (op.kind)
      OP_READ, OP_WRITE: transfer(op);
      OP_IDLE: repeat (op.count) step();
      OP_RESET: begin
        rst_n = 1'b0;
        bus.release_bus(rnd());
        repeat (op.count) step();
        rst_n = 1'b1;
      end
      OP_ABANDON: begin
        setup_phase(op);
        repeat (op.count) begin
          step();
          if (bus.done) fail("transfer completed before the reset", "no PREADY", "PREADY");
        end
        rst_n = 1'b0;
        repeat (2) step();
        bus.release_bus(rnd());
        repeat (3) step();
        rst_n = 1'b1;
      end
      OP_PULSES: begin
        pulse_auto = 1'b0;
        set_pulses(op.pulses, op.tag);
      end
      OP_AUTO: begin
        pulse_auto = op.count != 0;
        pulse_percent = op.count;
        busy_auto = op.count != 0;
        if (op.count == 0) begin
          set_pulses('0, '0);
          busy = 1'b0;
        end
      end
      OP_BUSY: busy = op.data[0];
      OP_BUSY_PLAN: begin
        busy_plan = op.check;
        busy_in_setup = op.data[1];
        busy_in_access = op.data[0];
        if (!op.check) busy = 1'b0;
      end
      OP_PRELOAD: begin
        // The design's own counters are preloaded, because 2^32 pulses are out of reach here
        preload_error = op.data;
        preload_event = op.expected;
        force dut.u_csr.u_counters.marker_cnt_r = {MARKER_COUNTERS{preload_error}};
        force dut.u_csr.u_counters.lane_cnt_r = {(RX_LANES * N_LCNT) {preload_error}};
        force dut.u_csr.u_counters.events_r = preload_event;
        force dut.u_csr.u_counters.accepts_r = preload_event;
        foreach (m_marker[c]) m_marker[c] = op.data;
        foreach (m_lane[l, c]) m_lane[l][c] = lane_counted(l) ? op.data : '0;
        m_events  = op.expected;
        m_accepts = op.expected;
        step();
        release dut.u_csr.u_counters.marker_cnt_r;
        release dut.u_csr.u_counters.lane_cnt_r;
        release dut.u_csr.u_counters.events_r;
        release dut.u_csr.u_counters.accepts_r;
      end
      default: fail("operation list", "known operation", $sformatf("%0d", op.kind));
    endcase
  endtask

  // ===========================================================================
  // Directed tests
  // ===========================================================================


  bit [19:0] mapped_regs[$];

  function automatic void list_registers();
    for (bit [19:0] a = 20'h000; a <= 20'h068; a += 4) begin
      if (a != 20'h05C || DENSE) mapped_regs.push_back(a);
    end
    mapped_regs.push_back(20'h100);
    mapped_regs.push_back(20'h104);
    mapped_regs.push_back(20'h108);
    for (int l = 0; l < LANES; l++) begin
      for (int c = 0; c < 6; c++) mapped_regs.push_back(20'(32'h200 + 32 * l + 4 * c));
    end
    for (int i = 0; i < 64; i++) mapped_regs.push_back(20'(32'h400 + 4 * i));
  endfunction

  function automatic void read_all();
    foreach (mapped_regs[i]) rd(mapped_regs[i]);
  endfunction

  // Reset values from the register table
  function automatic void test_reset_values();
    bit [31:0] expected;
    foreach (mapped_regs[i]) begin
      case (mapped_regs[i])
        20'h000: expected = 32'h4756_4254;
        20'h004: expected = build_word();
        20'h010: expected = 32'd58;
        20'h050: expected = 32'h0000_0818;
        default: expected = '0;
      endcase
      rd_expect(mapped_regs[i], expected);
    end
  endfunction

  function automatic void test_read_write();
    // CTRL: RUN_EN stored, CNT_CLR reads 0, other bits ignored
    wr(20'h008, 32'hFFFF_FFFD);
    rd_expect(20'h008, 32'h1);
    wr(20'h008, 32'hFFFF_FFFE);
    rd_expect(20'h008, 32'h0);

    wr(20'h010, 32'd255);
    rd_expect(20'h010, 32'd255);
    wr(20'h010, 32'd58);
    rd_expect(20'h010, 32'd58);
    wr(20'h010, 32'd100);
    rd_expect(20'h010, 32'd100);

    wr(20'h014, 32'hFFFF_FFFF);
    rd_expect(20'h014, 32'h1);
    rd_expect(20'h00C, 32'h4);
    wr(20'h014, 32'h0);

    wr(20'h020, 32'hDEAD_BEEF);
    wr(20'h024, 32'h0123_4567);
    wr(20'h028, 32'h89AB_CDEF);
    wr(20'h02C, 32'hFFFF_FFFF);
    rd_expect(20'h020, 32'hDEAD_BEEF);
    rd_expect(20'h024, 32'h0123_4567);
    rd_expect(20'h028, 32'h89AB_CDEF);
    rd_expect(20'h02C, 32'hFFFF_FFFF);

    // Rules: fields 8:0, 24:16 and 31
    wr(20'h030, 32'h7FFF_FFFF);
    rd_expect(20'h030, 32'h01FF_01FF);
    wr(20'h034, 32'h8003_0100);
    rd_expect(20'h034, 32'h8003_0100);
    wr(20'h038, 32'h8001_0001);
    rd_expect(20'h038, 32'h8001_0001);
    wr(20'h03C, 32'h0000_0000);
    rd_expect(20'h03C, 32'h0000_0000);

    wr(20'h040, 32'hFFFF_FFFF);
    rd_expect(20'h040, 32'hFFFF_FFFF);
    wr(20'h040, 32'h0000_1000);
    rd_expect(20'h040, 32'h0000_1000);

    wr(20'h050, 32'hFFFF_FFFF);
    rd_expect(20'h050, 32'h0000_3F3F);
    wr(20'h050, 32'h0000_0818);

    // SWAP_CTRL without a command is accepted and reads the armed tag (none)
    wr(20'h018, 32'h0000_ABCD);
    rd_expect(20'h018, 32'h0);
    rd_expect(20'h01C, 32'h0);
    rd_expect(20'h048, 32'h0);
    rd_expect(20'h04C, 32'h0);
  endfunction

  function automatic void test_refusals();
    bit [19:0] unmapped [$];
    bit [19:0] read_only[$];

    // Partial strobes and unaligned addresses, registers and table window
    for (int s = 0; s < 15; s++) wr_strb(20'h040, 32'h5555_AAAA, 4'(s));
    wr_strb(20'h10000, 32'h1, 4'h7);
    wr_strb(20'h10000, 32'h1, 4'h0);
    wr(20'h041, 32'h1, 1'b1);
    wr(20'h042, 32'h1, 1'b1);
    wr(20'h043, 32'h1, 1'b1);
    wr(20'h10002, 32'h1, 1'b1);
    rd_expect(20'h041, 32'h0, 1'b1);
    rd_expect(20'h003, 32'h0, 1'b1);
    rd_expect(20'h10001, 32'h0, 1'b1);
    rd_expect(20'h040, 32'h0000_1000);

    // Unmapped addresses
    unmapped = '{
      20'h06C,
      20'h0FC,
      20'h10C,
      20'h1FC,
      20'h218,
      20'h21C,
      20'h2F8,
      20'h2FC,
      20'h318,
      20'h31C,
      20'h378,
      20'h37C,
      20'h398,
      20'h3F8,
      20'h3FC,
      20'h500,
      20'h800,
      20'hFFFC,
      20'hC1000,
      20'hEFFFC,
      20'hC0000,
      20'hFFFFC
    };
    if (!DENSE) unmapped = {unmapped, 20'h05C, 20'h380, 20'h394, 20'h3E0, 20'h3F4};
    foreach (unmapped[i]) begin
      rd_expect(unmapped[i], 32'h0, 1'b1);
      wr(unmapped[i], 32'hFFFF_FFFF, 1'b1);
    end

    // Read-only registers
    read_only = '{
      20'h000,
      20'h004,
      20'h00C,
      20'h01C,
      20'h044,
      20'h04C,
      20'h054,
      20'h058,
      20'h060,
      20'h064,
      20'h068,
      20'h100,
      20'h104,
      20'h108,
      20'h200,
      20'h214,
      20'h2F4,
      20'h300,
      20'h374,
      20'h400,
      20'h4FC
    };
    if (DENSE) read_only = {read_only, 20'h380, 20'h394, 20'h3E0, 20'h3F4};
    foreach (read_only[i]) wr(read_only[i], 32'hFFFF_FFFF, 1'b1);

    // LATENCY range
    wr(20'h010, 32'd57, 1'b1);
    wr(20'h010, 32'd56, 1'b1);
    wr(20'h010, 32'd0, 1'b1);
    wr(20'h010, 32'd256, 1'b1);
    wr(20'h010, 32'h0000_013C, 1'b1);
    wr(20'h010, 32'hFFFF_FFFF, 1'b1);
    wr(20'h010, 32'd58);
    rd_expect(20'h010, 32'd58);
    wr(20'h010, 32'd255);
    rd_expect(20'h010, 32'd255);

    // Enabled rules need W from 1 to 256
    wr(20'h030, 32'h8000_0000, 1'b1);
    wr(20'h034, 32'h8005_0101, 1'b1);
    wr(20'h038, 32'h81FF_01FF, 1'b1);
    wr(20'h03C, 32'h8000_0200, 1'b1);
    wr(20'h030, 32'h0005_0000);
    wr(20'h034, 32'h8005_0100);
    wr(20'h038, 32'h8000_0001);
    wr(20'h03C, 32'h0000_01FF);
    rd_expect(20'h030, 32'h0005_0000);
    rd_expect(20'h034, 32'h8005_0100);
    rd_expect(20'h038, 32'h8000_0001);
    rd_expect(20'h03C, 32'h0000_01FF);

    // Spy commands, with nothing in flight the freeze ends at the next edge
    wr(20'h048, 32'h2, 1'b1);
    wr(20'h048, 32'h1, !SPY_EN);
    rd_expect(20'h04C, SPY_EN ? 32'h2 : 32'h0);
    wr(20'h048, 32'h1, 1'b1);
    wr(20'h048, 32'h3, 1'b1);
    rd_expect(20'h80000, 32'h0, 1'b1);

    // Spy page, accepted only while frozen, cleared by the release
    wr(20'h05C, 32'hFFFF_FFFF, !(DENSE && SPY_EN));
    rd_expect(20'h05C, (DENSE && SPY_EN) ? 32'h1 : 32'h0, !DENSE);
    rd_expect(20'h80000, 32'h0, 1'b1);
    wr(20'h048, 32'h2, !SPY_EN);
    rd_expect(20'h04C, 32'h0);
    rd_expect(20'h05C, 32'h0, !DENSE);
    wr(20'h05C, 32'h1, 1'b1);
    rd_expect(20'h05C, 32'h0, !DENSE);
    wr(20'h048, 32'h0, 1'b1);
    wr(20'h018, 32'h0001_0005, 1'b1);
    wr(20'h018, 32'h0002_0000, 1'b1);
    wr(20'h018, 32'h0003_0000, 1'b1);
    rd_expect(20'h01C, 32'h0);

    // Every SWAP_CTRL write waits one clock, refused for its strobes or not,
    // back to back too. Reads and misaligned writes complete at once.
    wr_strb(20'h018, 32'h0001_0005, 4'h7);
    wr_strb(20'h018, 32'h0000_0005, 4'h0);
    wr(20'h019, 32'h0001_0005, 1'b1);
    wr(20'h01B, 32'h0000_0005, 1'b1);
    rd_expect(20'h018, 32'h0);
    wr(20'h018, 32'h0000_1234);
    wr(20'h018, 32'h0001_1234, 1'b1);
    rd_expect(20'h018, 32'h0);

    // Spy window, refused while not frozen
    rd_expect(20'h80000, 32'h0, 1'b1);
    rd_expect(20'h8020C, 32'h0, 1'b1);
    rd_expect(20'hBFFFC, 32'h0, 1'b1);
    rd_expect(20'hFFEEC, 32'h0, 1'b1);
    wr(20'h80400, 32'h1, 1'b1);
  endfunction

  function automatic void write_run_constants(input bit refused, input bit [31:0] salt);
    wr(20'h010, 32'(60 + salt % 190), refused);
    wr(20'h014, salt & 32'h1, refused);
    wr(20'h020, salt ^ 32'h1111_1111, refused);
    wr(20'h024, salt ^ 32'h2222_2222, refused);
    wr(20'h028, salt ^ 32'h4444_4444, refused);
    wr(20'h02C, salt ^ 32'h8888_8888, refused);
    for (int r = 0; r < 4; r++) begin
      wr(20'(32'h030 + 4 * r), 32'h8000_0000 | (salt & 32'h01FF_0000) | 32'(r + 1), refused);
    end
  endfunction

  function automatic void test_run_constants();
    // Refused while the run is enabled
    wr(20'h008, 32'h1);
    write_run_constants(1'b1, 32'h0000_00A5);
    wr(20'h040, 32'h0000_0100);
    wr(20'h050, 32'h0000_0410);
    wr(20'h008, 32'h0);
    write_run_constants(1'b0, 32'h0003_0011);

    // Refused while busy
    set_busy(1'b1);
    write_run_constants(1'b1, 32'h0007_0022);
    rd_expect(20'h00C, 32'h6);
    set_busy(1'b0);
    write_run_constants(1'b0, 32'h0009_0032);

    // Busy counts at the completing edge only
    plan_busy(1'b1, 1'b0, 1'b1);
    write_run_constants(1'b1, 32'h000B_0044);
    plan_busy(1'b1, 1'b1, 1'b0);
    write_run_constants(1'b0, 32'h000D_0055);
    plan_busy(1'b0, 1'b0, 1'b0);

    // Back to back: the disable completes before the next setup
    wr(20'h008, 32'h1);
    wr(20'h010, 32'd70, 1'b1);
    wr(20'h008, 32'h0);
    wr(20'h010, 32'd70);
    rd_expect(20'h010, 32'd70);
  endfunction

  function automatic void test_status();
    pulses_off();
    wr(20'h014, 32'h0);

    // An open in the run sets bit 5, and the disable clears it
    wr(20'h008, 32'h1);
    rd_expect(20'h00C, 32'h1);
    pulses(1, 16'h1234);
    idle(1);
    pulses_off();
    rd_expect(20'h00C, 32'h21);
    rd_expect(20'h060, 32'h0001_1234);
    wr(20'h008, 32'h0);
    rd_expect(20'h00C, 32'h0);

    // An open at the edge after the disable belongs to the old run
    wr(20'h008, 32'h1);
    pulses(1, 16'h1235);
    wr(20'h008, 32'h0);
    pulses(1, 16'h1236);
    idle(1);
    pulses_off();
    rd_expect(20'h00C, 32'h0);
    rd_expect(20'h060, 32'h0001_1236);

    // An open at the enabling edge sees the old RUN_EN
    wr_with_open(20'h008, 32'h1, 16'h2000);
    rd_expect(20'h00C, 32'h1);
    rd_expect(20'h060, 32'h0001_2000);
    pulses(1, 16'h2001);
    idle(1);
    pulses_off();
    rd_expect(20'h00C, 32'h21);
    wr(20'h008, 32'h1);
    rd_expect(20'h00C, 32'h21);
    wr_with_open(20'h008, 32'h0, 16'h2002);
    rd_expect(20'h00C, 32'h0);
  endfunction

  function automatic void test_counters();
    bit [N_PULSES-1:0] value;

    // Known counts per source
    pulses_off();
    wr(20'h008, 32'h2);
    for (int n = 0; n < 8; n++) begin
      value = '0;
      value[0] = n < 5;
      value[1] = n < 3;
      value[2] = n < 2;
      value[3] = n < 4;
      value[4] = n < 1;
      for (int i = 5; i < N_PULSES; i++) value[i] = ((i + n) % 3) == 0;
      pulses(value, 16'(32'h0100 + n));
      idle(1);
    end
    pulses_off();
    rd_expect(20'h064, 32'd5);
    rd_expect(20'h068, 32'd3);
    rd_expect(20'h100, 32'd2);
    rd_expect(20'h104, 32'd4);
    rd_expect(20'h108, 32'd1);
    rd_expect(20'h060, 32'h0001_0104);
    read_all();

    // Clear against an increment at the same edge
    pulses_all(16'h0200);
    wr(20'h008, 32'h2);
    pulses_off();
    rd_expect(20'h064, 32'h0);
    rd_expect(20'h068, 32'h0);
    rd_expect(20'h100, 32'h0);
    rd_expect(20'h2B4, 32'h0);
    rd_expect(20'h060, 32'h0001_0200);
    read_all();

    // An increment right after a clear counts
    pulses_all(16'h0201);
    wr(20'h008, 32'h2);
    idle(1);
    pulses_off();
    rd_expect(20'h064, 32'h1);
    rd_expect(20'h200, 32'h1);
    rd_expect(20'h360, TRACK_EN ? 32'h1 : 32'h0);
    if (DENSE) rd_expect(20'h3E0, 32'h1);

    // Clear together with a run enable
    pulses_all(16'h0202);
    wr(20'h008, 32'h3);
    pulses_off();
    rd_expect(20'h064, 32'h0);
    rd_expect(20'h008, 32'h1);
    wr(20'h008, 32'h0);

    // Saturation of the error counters and wrap of the others
    preload(32'hFFFF_FFFD, 32'hFFFF_FFFE);
    pulses_all();
    idle(2);
    pulses_off();
    rd_expect(20'h100, 32'hFFFF_FFFF);
    rd_expect(20'h064, 32'h0000_0000);
    pulses_all();
    idle(2);
    pulses_off();
    rd_expect(20'h100, 32'hFFFF_FFFF);
    rd_expect(20'h104, 32'hFFFF_FFFF);
    rd_expect(20'h108, 32'hFFFF_FFFF);
    rd_expect(20'h200, 32'hFFFF_FFFF);
    rd_expect(20'h2F4, 32'hFFFF_FFFF);
    rd_expect(20'h300, TRACK_EN ? 32'hFFFF_FFFF : 32'h0);
    rd_expect(20'h374, TRACK_EN ? 32'hFFFF_FFFF : 32'h0);
    if (DENSE) begin
      rd_expect(20'h380, 32'hFFFF_FFFF);
      rd_expect(20'h3F4, 32'hFFFF_FFFF);
    end
    rd_expect(20'h064, 32'h0000_0002);
    rd_expect(20'h068, 32'h0000_0002);
    read_all();
    wr(20'h008, 32'h2);
    read_all();
  endfunction

  function automatic void test_table();
    // Writes then reads, both window ends
    wr(20'h10000, 32'h0080_1234);
    wr(20'h10004, 32'hA5A5_5A5A);
    wr(20'h7FFF8, 32'h0000_FFFF);
    wr(20'h20000, 32'h0102_0304);
    wr(20'h40000, 32'h0506_0708);
    rd_expect(20'h10000, 32'h0080_1234);
    rd_expect(20'h10004, 32'hA5A5_5A5A);
    rd_expect(20'h7FFF8, 32'h0000_FFFF);
    rd_expect(20'h20000, 32'h0102_0304);
    rd_expect(20'h40000, 32'h0506_0708);
    rd(20'h10008);
    rd(20'h3FFF4);
    rd(20'h7FFF4);

    // Error responses pass through with zero data
    rd_expect(20'h100FC, 32'h0, 1'b1);
    wr(20'h100FC, 32'h1, 1'b1);
    wr(20'h3FFFC, 32'h1, 1'b1);
    rd_expect(20'h3FFFC, 32'h0, 1'b1);
    wr(20'h7FFFC, 32'h1, 1'b1);
    rd_expect(20'h7FFFC, 32'h0, 1'b1);

    // Back to back table and register accesses
    for (int i = 0; i < 16; i++) begin
      wr(20'(32'h18000 + 4 * i), 32'(i * 32'h0101_0101));
      rd(20'h000);
    end
    for (int i = 0; i < 16; i++) rd_expect(20'(32'h18000 + 4 * i), 32'(i * 32'h0101_0101));
  endfunction

  function automatic void test_reset_mid_transfer();
    wr(20'h10100, 32'h1111_1111);
    wr(20'h10104, 32'h2222_2222);

    // Table write reset before its request is taken: the old word stays
    abandon(1'b1, 20'h10100, 32'hDEAD_0001, 0);
    rd_expect(20'h10100, 32'h1111_1111);

    // Table read reset while waiting, and with its response at the reset edge
    abandon(1'b0, 20'h10104, 32'h0, 1);
    rd_expect(20'h000, 32'h4756_4254);
    abandon(1'b0, 20'h10104, 32'h0, 2);
    rd_expect(20'h10104, 32'h2222_2222);

    // Register write reset in its access phase
    wr(20'h040, 32'h0000_0055);
    abandon(1'b1, 20'h040, 32'h0000_0077, 0);
    rd_expect(20'h040, 32'h0);
    wr(20'h008, 32'h1);
    abandon(1'b0, 20'h00C, 32'h0, 0);
    rd_expect(20'h008, 32'h0);

    // Refused window access reset during its wait state
    abandon(1'b0, 20'h80000, 32'h0, 1);
    rd(20'h10104);
  endfunction

  function automatic void test_random();
    bit [31:0]   data;
    bit [19:0]   addr;
    bit [3:0]    strb;
    int unsigned kind;

    random_pulses(15);
    for (int n = 0; n < RANDOM_OPS; n++) begin
      kind = rnd() % 100;
      data = rnd();
      strb = chance(90) ? 4'hF : 4'(rnd());
      if (kind < 30) begin
        rd(mapped_regs[rnd()%mapped_regs.size()]);
      end else if (kind < 55) begin
        addr = mapped_regs[rnd()%RANDOM_WRITE_REGS];
        if (addr == 20'h010 && chance(70)) data = 32'(40 + rnd() % 230);
        if (addr >= 20'h030 && addr <= 20'h03C) data = (data & 32'h81FF_0000) | 32'(rnd() % 300);
        if (addr == 20'h018) data = data & 32'h0003_FFFF;
        if (addr == 20'h008) data = data & 32'h0000_0001;
        any_access(1'b1, addr, data, strb);
      end else if (kind < 65) begin
        any_access(1'b1, 20'h008, {30'd0, chance(10), chance(30)}, 4'hF);
      end else if (kind < 80) begin
        addr = 20'(32'h10000 + 4 * (rnd() % 32'h1C000));
        if (chance(50)) addr = 20'(32'h10000 + 4 * (rnd() % 64));
        any_access(chance(50), addr, data, strb);
      end else if (kind < 92) begin
        addr = 20'(rnd());
        if (chance(60)) addr = {8'h00, addr[11:0]};
        if (chance(70)) addr[1:0] = 2'b00;
        any_access(chance(50), addr, data, strb);
      end else if (kind < 99) begin
        idle(1 + rnd() % 4);
      end else begin
        reset_for(1 + rnd() % 3);
      end
      if (chance(20)) idle(1 + rnd() % 3);
    end
    random_pulses(0);
    read_all();
  endfunction

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    rng_seed(32'h9E37_79B9);
    rst_n = 1'b0;
    busy = 1'b0;
    busy_auto = 1'b0;
    busy_plan = 1'b0;
    pulse_auto = 1'b0;
    pulse_percent = 0;
    model_valid = 1'b0;
    cycle = 0;
    req_expected = 1'b0;
    req_expected_next = 1'b0;
    rsp_valid = '{default: 1'b0};
    rsp_err = '{default: 1'b0};
    rsp_rdata = '{default: 32'h0};
    tbl_rsp = '0;
    set_pulses('0, '0);
    bus.init();
    bus.release_bus(rnd());
    list_registers();

    // The first access has its setup phase at the first edge after reset
    reset_for(4);
    rd_expect(20'h000, 32'h4756_4254);
    if (TREE_LANES == 32 && PAIRWISE_EN && SPY_EN && MULTICLASS_EN && TRACK_EN && !DENSE)
      rd_expect(20'h004, 32'h133A_0F20);
    if (TREE_LANES == 8 && !PAIRWISE_EN && !SPY_EN && !MULTICLASS_EN && TRACK_EN && !DENSE)
      rd_expect(20'h004, 32'h133A_0808);
    if (TREE_LANES == 32 && PAIRWISE_EN && SPY_EN && MULTICLASS_EN && !TRACK_EN && !DENSE)
      rd_expect(20'h004, 32'h133A_0720);
    if (TREE_LANES == 32 && PAIRWISE_EN && SPY_EN && MULTICLASS_EN && TRACK_EN && DENSE)
      rd_expect(20'h004, 32'h133A_1F20);
    test_reset_values();
    test_read_write();
    test_refusals();
    test_run_constants();
    test_status();
    test_counters();
    test_table();
    test_reset_mid_transfer();
    test_random();

    // Reset values again at the end
    reset_for(2);
    test_reset_values();

    @(negedge clk);
    while (ops.size() != 0) run_op(ops.pop_front());

    $display("%0d transfers, %0d refused, %0d table, %0d run-constant writes accepted", count_done,
             count_refused, count_table, count_run_const);
    bus.pass(cycle);
  end

  initial bus.watchdog(WATCHDOG_CYCLES);

endmodule
