// =============================================================================
// tb_gls_top.sv : top-level test of the synthesized netlist
// =============================================================================

`timescale 1ns / 1ps

module tb_gls_top;

  // ===========================================================================
  // Trace memories
  // ===========================================================================

  localparam integer MAX_CLOCKS = 16384;
  localparam integer MAX_TRANSFERS = 32768;
  localparam integer MAX_DECISIONS = 2048;
  localparam integer MAX_RECORDS = 2048;

  // Tree lanes, input lanes and record beats of the 8-lane build
  localparam integer TREE_LANES = 8;
  localparam integer LANES = 12;
  localparam integer REC_BEATS = 4;

  // Every clock, transfer, decision and record is one packed hex word a line
  localparam integer CLOCK_W = 52 + 66 * LANES;
  localparam integer TRANSFER_W = 168;
  localparam integer DECISION_W = 52;
  localparam integer RECORD_W = 64 + 128 * REC_BEATS;

  // Clock line fields: edge, flags {rst_n, marker, tready, busy}, tag, lane
  // valid and start bits, then the lane words with lane 0 lowest
  localparam integer CLOCK_DATA = 0;
  localparam integer CLOCK_START = 64 * LANES;
  localparam integer CLOCK_VALID = CLOCK_START + LANES;
  localparam integer CLOCK_TAG = CLOCK_VALID + LANES;
  localparam integer CLOCK_FLAGS = CLOCK_TAG + 16;
  localparam integer CLOCK_EDGE = CLOCK_FLAGS + 4;

  // Record line fields: event number, presentation bound, then the beats
  // with beat 0 lowest
  localparam integer RECORD_BOUND = 128 * REC_BEATS;
  localparam integer RECORD_NUMBER = RECORD_BOUND + 32;

  // Edges past the last traced edge before the watchdog stops the test
  localparam integer WATCHDOG_SLACK = 64;

  reg     [          31:0] sizes          [              0:6];
  reg     [   CLOCK_W-1:0] clocks         [   0:MAX_CLOCKS-1];
  reg     [TRANSFER_W-1:0] transfers      [0:MAX_TRANSFERS-1];
  reg     [DECISION_W-1:0] decisions      [0:MAX_DECISIONS-1];
  reg     [  RECORD_W-1:0] records        [  0:MAX_RECORDS-1];

  integer                  clock_count;
  integer                  transfer_count;
  integer                  decision_count;
  integer                  record_count;
  integer                  traffic_start;
  integer                  last_edge;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  reg                      i_clk;
  reg                      i_rst_n;
  reg                      i_evt_marker;
  reg     [          15:0] i_evt_tag;
  reg     [  64*LANES-1:0] i_lane_data;
  reg     [     LANES-1:0] i_lane_valid;
  reg     [     LANES-1:0] i_lane_start;
  wire                     o_dec_valid;
  wire                     o_dec_accept;
  wire    [          15:0] o_dec_tag;
  wire    [         127:0] o_daq_tdata;
  wire                     o_daq_tvalid;
  reg                      i_daq_tready;
  wire                     o_daq_tlast;
  wire                     o_daq_busy;
  reg                      i_apb_psel;
  reg                      i_apb_penable;
  reg                      i_apb_pwrite;
  reg     [          19:0] i_apb_paddr;
  reg     [          31:0] i_apb_pwdata;
  reg     [           3:0] i_apb_pstrb;
  reg     [           2:0] i_apb_pprot;
  wire    [          31:0] o_apb_prdata;
  wire                     o_apb_pready;
  wire                     o_apb_pslverr;

  gv_top u_dut (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_evt_marker (i_evt_marker),
    .i_evt_tag    (i_evt_tag),
    .i_lane_data  (i_lane_data),
    .i_lane_valid (i_lane_valid),
    .i_lane_start (i_lane_start),
    .o_dec_valid  (o_dec_valid),
    .o_dec_accept (o_dec_accept),
    .o_dec_tag    (o_dec_tag),
    .o_daq_tdata  (o_daq_tdata),
    .o_daq_tvalid (o_daq_tvalid),
    .i_daq_tready (i_daq_tready),
    .o_daq_tlast  (o_daq_tlast),
    .o_daq_busy   (o_daq_busy),
    .i_apb_psel   (i_apb_psel),
    .i_apb_penable(i_apb_penable),
    .i_apb_pwrite (i_apb_pwrite),
    .i_apb_paddr  (i_apb_paddr),
    .i_apb_pwdata (i_apb_pwdata),
    .i_apb_pstrb  (i_apb_pstrb),
    .i_apb_pprot  (i_apb_pprot),
    .o_apb_prdata (o_apb_prdata),
    .o_apb_pready (o_apb_pready),
    .o_apb_pslverr(o_apb_pslverr)
  );

  // The netlist is the 8-lane build, the RTL takes it here
`ifdef GV_RTL
  defparam u_dut.TREE_LANES = TREE_LANES;
`endif

  // Falling edges drive, rising edges are the design's edges
  initial i_clk = 1'b1;
  always #2 i_clk = ~i_clk;

  // ===========================================================================
  // Failure report
  // ===========================================================================

  integer edge_number;
  integer trace_edge;
  reg     traffic_on;
  reg     failed;
  reg     passed;

  // Only the first mismatch is reported, and the edge loop stops after it
  task automatic fail(input string text);
    begin
      if (!failed) begin
        $display("MISMATCH at edge %0d (trace edge %0d): %0s", edge_number, trace_edge, text);
        $display("TEST FAILED");
      end
      failed = 1'b1;
    end
  endtask

  // ===========================================================================
  // Trace files
  // ===========================================================================

  task automatic load(input string path, input integer words, input integer limit,
                      input integer kind);
    integer fd;
    begin
      if (words < 1 || words > limit)
        fail($sformatf("%0s: %0d lines, limit %0d", path, words, limit));
      fd = $fopen(path, "r");
      if (fd == 0) fail($sformatf("cannot open %0s", path));
      $fclose(fd);
      case (kind)
        0: begin
          $readmemh(path, clocks, 0, words - 1);
          if ((^clocks[words-1]) === 1'bx) fail($sformatf("%0s is short", path));
        end
        1: begin
          $readmemh(path, transfers, 0, words - 1);
          if ((^transfers[words-1]) === 1'bx) fail($sformatf("%0s is short", path));
        end
        2: begin
          $readmemh(path, decisions, 0, words - 1);
          if ((^decisions[words-1]) === 1'bx) fail($sformatf("%0s is short", path));
        end
        default: begin
          $readmemh(path, records, 0, words - 1);
          if ((^records[words-1]) === 1'bx) fail($sformatf("%0s is short", path));
        end
      endcase
    end
  endtask

  task automatic load_trace;
    string  dir;
    integer fd;
    begin
      if (!$value$plusargs("trace=%s", dir)) fail("no +trace=DIR");
      fd = $fopen({dir, "/sizes.memh"}, "r");
      if (fd == 0) fail($sformatf("cannot open %0s/sizes.memh", dir));
      $fclose(fd);
      $readmemh({dir, "/sizes.memh"}, sizes);
      if ((^sizes[6]) === 1'bx) fail("sizes.memh is short");
      clock_count    = sizes[0];
      transfer_count = sizes[1];
      decision_count = sizes[2];
      record_count   = sizes[3];
      traffic_start  = sizes[4];
      last_edge      = sizes[5];
      load({dir, "/clocks.memh"}, clock_count, MAX_CLOCKS, 0);
      load({dir, "/transfers.memh"}, transfer_count, MAX_TRANSFERS, 1);
      load({dir, "/decisions.memh"}, decision_count, MAX_DECISIONS, 2);
      load({dir, "/records.memh"}, record_count, MAX_RECORDS, 3);
      $display("trace: %0d clock lines, %0d transfers, %0d decisions, %0d records, %0d events",
               clock_count, transfer_count, decision_count, record_count, sizes[6]);
    end
  endtask

  // ===========================================================================
  // Inputs of one edge
  // ===========================================================================

  integer               clock_index;
  reg                   busy_expected;
  reg     [CLOCK_W-1:0] clock_line;
  reg     [       31:0] clock_edge;

  // Edges that no clock line lists are idle, with the reset released. Lines
  // of the traffic part wait until the configuration is done.
  task automatic drive_inputs;
    begin
      clock_line = '0;
      clock_edge = (clock_index < clock_count) ? clocks[clock_index][CLOCK_EDGE+:32] : 32'd0;
      if (clock_index < clock_count && (traffic_on || clock_edge < traffic_start)) begin
        if (clock_edge < trace_edge) begin
          fail($sformatf("the edge %0d of the trace has passed", clock_edge));
        end
        if (clock_edge == trace_edge) begin
          clock_line  = clocks[clock_index];
          clock_index = clock_index + 1;
        end else begin
          clock_line[CLOCK_FLAGS+:4] = 4'b1010;
        end
      end else begin
        clock_line[CLOCK_FLAGS+:4] = 4'b1010;
      end
      i_rst_n       = clock_line[CLOCK_FLAGS+3];
      i_evt_marker  = clock_line[CLOCK_FLAGS+2];
      i_daq_tready  = clock_line[CLOCK_FLAGS+1];
      busy_expected = clock_line[CLOCK_FLAGS];
      i_evt_tag     = clock_line[CLOCK_TAG+:16];
      i_lane_valid  = clock_line[CLOCK_VALID+:LANES];
      i_lane_start  = clock_line[CLOCK_START+:LANES];
      i_lane_data   = clock_line[CLOCK_DATA+:64*LANES];
    end
  endtask

  // ===========================================================================
  // Host transfers
  // ===========================================================================

  localparam integer APB_IDLE = 0;
  localparam integer APB_SETUP = 1;
  localparam integer APB_ACCESS = 2;

  integer        apb_phase;
  integer        transfer_index;
  integer        waits;

  reg            transfer_write;
  reg            transfer_err_known;
  reg            transfer_err;
  reg     [ 3:0] transfer_waits_min;
  reg     [ 3:0] transfer_waits_max;
  reg     [19:0] transfer_addr;
  reg     [31:0] transfer_wdata;
  reg     [ 3:0] transfer_strb;
  reg     [ 2:0] transfer_prot;
  reg     [31:0] transfer_rdata;
  reg     [31:0] transfer_mask;
  string         transfer_name;

  task automatic start_transfer(input reg [TRANSFER_W-1:0] line);
    begin
      transfer_write     = line[134];
      transfer_err_known = line[133];
      transfer_err       = line[132];
      transfer_waits_min = line[131:128];
      transfer_waits_max = line[127:124];
      transfer_addr      = line[123:104];
      transfer_wdata     = line[103:72];
      transfer_strb      = line[71:68];
      transfer_prot      = line[66:64];
      transfer_rdata     = line[63:32];
      transfer_mask      = line[31:0];
      transfer_name      = $sformatf("%0s of 0x%05x", line[134] ? "write" : "read", line[123:104]);
      apb_phase          = APB_SETUP;
      waits              = 0;
    end
  endtask

  // The data of a write, and a new word at every clock of a read, where APB
  // leaves PWDATA free. The words of consecutive edges differ by the multiplier.
  function automatic [31:0] apb_wdata(input integer edge_at);
    begin
      if (apb_phase == APB_IDLE) apb_wdata = 32'd0;
      else if (transfer_write) apb_wdata = transfer_wdata;
      else apb_wdata = edge_at * 32'h9E3779B9;
    end
  endfunction

  // Configuration transfers run back to back. Transfers of the traffic part
  // start at their traced setup edge, because their wait states are fixed.
  task automatic drive_apb;
    reg [TRANSFER_W-1:0] next;
    begin
      if (apb_phase == APB_IDLE && transfer_index < transfer_count && i_rst_n) begin
        next = transfers[transfer_index];
        if (next[135]) begin
          if (traffic_on && next[167:136] < trace_edge) begin
            fail($sformatf("transfer %0d missed its setup edge", transfer_index));
          end
          if (traffic_on && next[167:136] == trace_edge) start_transfer(next);
        end else begin
          if (traffic_on)
            fail($sformatf("configuration transfer %0d pending in traffic", transfer_index));
          start_transfer(next);
        end
      end
      i_apb_psel    = apb_phase != APB_IDLE;
      i_apb_penable = apb_phase == APB_ACCESS;
      i_apb_pwrite  = (apb_phase != APB_IDLE) ? transfer_write : 1'b0;
      i_apb_paddr   = (apb_phase != APB_IDLE) ? transfer_addr : 20'd0;
      i_apb_pwdata  = apb_wdata(edge_number);
      i_apb_pstrb   = (apb_phase != APB_IDLE && transfer_write) ? transfer_strb : 4'd0;
      i_apb_pprot   = (apb_phase != APB_IDLE) ? transfer_prot : 3'd0;
    end
  endtask

  task automatic check_apb;
    begin
      if (!i_rst_n && (o_apb_pready !== 1'b0 || o_apb_pslverr !== 1'b0)) begin
        fail($sformatf("PREADY %b PSLVERR %b while i_rst_n is low", o_apb_pready, o_apb_pslverr));
      end
      if (o_apb_pready !== 1'b1 && o_apb_pready !== 1'b0) fail("o_apb_pready unknown");
      if (!o_apb_pready && o_apb_pslverr !== 1'b0) fail("o_apb_pslverr while PREADY is low");
      if ((!o_apb_pready || (i_apb_psel && i_apb_penable && i_apb_pwrite)) && o_apb_prdata !== 32'd0) begin
        fail($sformatf("o_apb_prdata 0x%08x while PREADY is low or on a write", o_apb_prdata));
      end

      if (apb_phase == APB_SETUP) begin
        apb_phase = APB_ACCESS;
      end else if (apb_phase == APB_ACCESS && !o_apb_pready) begin
        waits = waits + 1;
        if (waits > transfer_waits_max) begin
          fail($sformatf("%0s: more than %0d wait states", transfer_name, transfer_waits_max));
        end
      end else if (apb_phase == APB_ACCESS) begin
        if (waits < transfer_waits_min) begin
          fail($sformatf(
               "%0s: %0d wait states, at least %0d due", transfer_name, waits, transfer_waits_min));
        end
        if (transfer_err_known && o_apb_pslverr !== transfer_err) begin
          fail($sformatf("%0s: PSLVERR %b, expected %b", transfer_name, o_apb_pslverr, transfer_err
               ));
        end
        if (!transfer_write && !o_apb_pslverr && (o_apb_prdata & transfer_mask) !== transfer_rdata) begin
          fail($sformatf(
               "%0s: PRDATA 0x%08x, expected 0x%08x under mask 0x%08x",
               transfer_name,
               o_apb_prdata,
               transfer_rdata,
               transfer_mask
               ));
        end
        apb_phase      = APB_IDLE;
        transfer_index = transfer_index + 1;
      end
    end
  endtask

  // Control outputs from the edge after the first edge of reset on
  task automatic check_known;
    begin
      if ((^{o_dec_valid, o_dec_accept, o_dec_tag}) === 1'bx) begin
        fail($sformatf("decision port unknown: %b %b %b", o_dec_valid, o_dec_accept, o_dec_tag));
      end
      if ((^{o_daq_tvalid, o_daq_tlast, o_daq_busy}) === 1'bx) begin
        fail($sformatf("DAQ control unknown: %b %b %b", o_daq_tvalid, o_daq_tlast, o_daq_busy));
      end
      if ((^{o_apb_pready, o_apb_pslverr}) === 1'bx) begin
        fail($sformatf("APB control unknown: %b %b", o_apb_pready, o_apb_pslverr));
      end
    end
  endtask

  // ===========================================================================
  // Decision port
  // ===========================================================================

  integer decision_index;

  task automatic check_decision;
    reg [DECISION_W-1:0] due;
    reg [          17:0] expected;
    begin
      due      = (decision_index < decision_count) ? decisions[decision_index] : '0;
      expected = '0;
      if (traffic_on && decision_index < decision_count && due[51:20] == trace_edge) begin
        expected       = {1'b1, due[16], due[15:0]};
        decision_index = decision_index + 1;
      end
      if ({o_dec_valid, o_dec_accept, o_dec_tag} !== expected) begin
        fail($sformatf(
             "decision port %b %b 0x%04x, expected %b %b 0x%04x (valid, accept, tag)",
             o_dec_valid,
             o_dec_accept,
             o_dec_tag,
             expected[17],
             expected[16],
             expected[15:0]
             ));
      end
    end
  endtask

  // ===========================================================================
  // DAQ port
  // ===========================================================================

  integer         record_index;
  integer         beat;
  reg             stalled;
  reg     [128:0] held;

  task automatic check_daq;
    reg [RECORD_W-1:0] front;
    reg [       127:0] expected;
    begin
      if (o_daq_busy !== busy_expected) begin
        fail($sformatf("o_daq_busy %b, expected %b", o_daq_busy, busy_expected));
      end
      if (o_daq_tvalid !== 1'b1 && {o_daq_tvalid, o_daq_tlast, o_daq_tdata} !== '0) begin
        fail($sformatf(
             "o_daq_tvalid %b, o_daq_tlast %b, o_daq_tdata 0x%032x",
             o_daq_tvalid,
             o_daq_tlast,
             o_daq_tdata
             ));
      end
      if (!i_rst_n) begin
        if (o_daq_tvalid) fail("o_daq_tvalid while i_rst_n is low");
        beat    = 0;
        stalled = 1'b0;
      end else begin
        if (stalled && (!o_daq_tvalid || {o_daq_tlast, o_daq_tdata} !== held)) begin
          fail("o_daq_tvalid, o_daq_tlast or o_daq_tdata changed while stalled");
        end
        stalled = o_daq_tvalid && !i_daq_tready;
        held    = {o_daq_tlast, o_daq_tdata};

        // Front record and its presentation bound
        front   = (record_index < record_count) ? records[record_index] : '0;
        if (o_daq_tvalid && record_index >= record_count)
          fail("o_daq_tvalid with no record expected");
        if (traffic_on && record_index < record_count && beat == 0 && front[RECORD_BOUND+:32] != 0 &&
            trace_edge >= front[RECORD_BOUND+:32] && !o_daq_tvalid) begin
          fail($sformatf(
               "record of event %0d not presented by edge %0d",
               front[RECORD_NUMBER+:32],
               front[RECORD_BOUND+:32]
               ));
        end

        // Handshake
        if (o_daq_tvalid && i_daq_tready) begin
          expected = front[128*beat+:128];
          if (o_daq_tlast !== (beat == REC_BEATS - 1)) begin
            fail(
              $sformatf(
              "o_daq_tlast %b on beat %0d of event %0d", o_daq_tlast, beat, front[RECORD_NUMBER+:32]
              ));
          end
          if (o_daq_tdata !== expected) begin
            fail($sformatf(
                 "event %0d beat %0d: 0x%032x, expected 0x%032x",
                 front[RECORD_NUMBER+:32],
                 beat,
                 o_daq_tdata,
                 expected
                 ));
          end
          beat = beat + 1;
          if (beat == REC_BEATS) begin
            beat         = 0;
            record_index = record_index + 1;
          end
        end
      end
    end
  endtask

  // ===========================================================================
  // SRAM preload
  // ===========================================================================

  // With GV_PRELOAD the configuration's table writes to the RAM levels (3 to
  // 5) and the leaf rows are collected into images and left out of the
  // configuration. The include file holds one loop per macro, from the
  // design's hierarchy, that copies its rows and columns of an image.
  localparam integer IMAGE_TABLES = 4;
  localparam integer IMAGE_WORDS = 256;
  localparam integer RAM_IMAGE_WORDS = TREE_LANES * 2 * IMAGE_TABLES * IMAGE_WORDS;

  // Table window of section 14.5
  localparam integer LANE_BASE = 'h40000;
  localparam integer LANE_STRIDE = 'h2000;
  localparam integer LEAF_OFFSET = 1024;
  localparam integer CLASS_OFFSET = 1280;
  localparam integer REG_BANK_SEL = 'h14;
  localparam integer REG_SWAP_CTRL = 'h18;

  // Image word: sibling pair {right, left} of 58-bit nodes {dflt, fa, fb, wa,
  // wb, threshold}, as gv_lane_tables stores it, or a leaf row in bits 31:0
  localparam integer NODE_W = 58;
  reg     [127:0] ram_image         [0:RAM_IMAGE_WORDS-1];
  reg             transfer_preloaded[  0:MAX_TRANSFERS-1];
  reg             preload;
  integer         preloaded;
  integer         preload_macros;
  integer         preload_writes;

  // Image index of a lane table word, or -1 for a word that stays on APB
  function automatic integer image_index(input reg [19:0] addr, input integer bank);
    integer offset;
    integer lane;
    integer heap;
    integer level;
    integer node;
    begin
      image_index = -1;
      offset      = (addr - LANE_BASE) / 4;
      lane        = offset / 2048;
      offset      = offset % 2048;
      heap        = (offset % 128) / 2;
      level       = (heap >= 31) ? 5 : (heap >= 15) ? 4 : (heap >= 7) ? 3 : 0;
      node        = heap + 1 - (1 << level);
      if (addr >= LANE_BASE && addr < LANE_BASE + TREE_LANES * LANE_STRIDE && addr[1:0] == 2'b00) begin
        if (offset < LEAF_OFFSET && level >= 3 && heap < 63) begin
          image_index = ((lane * 2 + bank) * IMAGE_TABLES + level - 3) * IMAGE_WORDS +
                        (offset / 128) * (1 << (level - 1)) + node / 2;
        end else if (offset >= LEAF_OFFSET && offset < CLASS_OFFSET) begin
          image_index = ((lane * 2 + bank) * IMAGE_TABLES + 3) * IMAGE_WORDS + offset - LEAF_OFFSET;
        end
      end
    end
  endfunction

  // Node word merged into its side of the pair, as the host write does
  function automatic logic [127:0] merge_word(input reg [127:0] image, input reg [19:0] addr,
                                              input reg [31:0] data);
    reg     [NODE_W-1:0] node;
    reg                  right;
    integer              offset;
    integer              heap;
    begin
      offset = ((addr - LANE_BASE) / 4) % 2048;
      heap   = (offset % 128) / 2;
      right  = ((heap + 1) % 2) == 1;
      node   = right ? image[NODE_W+:NODE_W] : image[0+:NODE_W];
      if (offset >= LEAF_OFFSET) begin
        merge_word = {96'd0, data};
      end else begin
        if (offset % 2 == 1) begin
          node[57]   = data[31];
          node[24:0] = data[24:0];
        end else begin
          node[56:49] = data[7:0];
          node[48:41] = data[15:8];
          node[40:33] = data[23:16];
          node[32:25] = data[31:24];
        end
        merge_word = image;
        if (right) merge_word[NODE_W+:NODE_W] = node;
        else merge_word[0+:NODE_W] = node;
      end
    end
  endfunction

  // The host window addresses the inactive bank. A configuration that reads a
  // preloaded table or runs a swap would see the preload at the wrong time,
  // so the preload refuses it. Refused table writes stay on APB.
  task automatic collect_images;
    reg     [TRANSFER_W-1:0] line;
    reg                      bank_sel;
    reg                      accepted;
    integer                  index;
    integer                  slot;
    begin
      for (index = 0; index < RAM_IMAGE_WORDS; index = index + 1) ram_image[index] = '0;
      for (index = 0; index < MAX_TRANSFERS; index = index + 1) transfer_preloaded[index] = 1'b0;
      bank_sel       = 1'b0;
      preload_writes = 0;
      index          = 0;
      while (index < transfer_count && !transfers[index][135]) begin
        line     = transfers[index];
        accepted = line[133] && !line[132];
        slot     = image_index(line[123:104], !bank_sel);
        if (line[134] && line[123:104] == REG_BANK_SEL) begin
          if (!line[133]) fail($sformatf("transfer %0d: BANK_SEL write of unknown outcome", index));
          if (accepted) bank_sel = line[72];
        end else if (line[134] && line[123:104] == REG_SWAP_CTRL && !(line[133] && line[132])) begin
          fail($sformatf("transfer %0d: SWAP_CTRL write in the configuration", index));
        end else if (slot >= 0 && !line[134]) begin
          fail($sformatf("transfer %0d: read of a preloaded table", index));
        end else if (slot >= 0 && accepted && line[71:68] == 4'hF) begin
          ram_image[slot]           = merge_word(ram_image[slot], line[123:104], line[103:72]);
          transfer_preloaded[index] = 1'b1;
          preload_writes            = preload_writes + 1;
        end else if (slot >= 0 && !line[133]) begin
          fail($sformatf("transfer %0d: table write of unknown outcome", index));
        end
        index = index + 1;
      end
    end
  endtask

  task automatic collect_preload;
    begin
      preload        = 1'b0;
      preloaded      = 0;
      preload_macros = 0;
      preload_writes = 0;
`ifdef GV_PRELOAD
      preload = 1'b1;
      collect_images();
`endif
    end
  endtask

  // The macros are loaded when the configuration ends. Before the first reset
  // edge the lane tables can write a RAM from their unknown request state,
  // which a load at time 0 would not survive.
  task automatic preload_rams;
    integer index;
    begin
`ifdef GV_PRELOAD
      `include "preload.svh"
      if (preloaded == 0 || preloaded != preload_macros)
        fail($sformatf("%0d macros preloaded, expected %0d", preloaded, preload_macros));
      $display("preload: %0d macros from %0d table writes", preloaded, preload_writes);
`endif
    end
  endtask

  task automatic skip_preloaded;
    begin
      while (preload && apb_phase == APB_IDLE && transfer_index < transfer_count &&
             transfer_preloaded[transfer_index]) begin
        transfer_index = transfer_index + 1;
      end
    end
  endtask

  // Configuration ends when every transfer before the traffic is done
  function automatic logic configured();
    begin
      configured = i_rst_n === 1'b1 && apb_phase == APB_IDLE &&
                   (clock_index == clock_count || clocks[clock_index][CLOCK_EDGE+:32] >= traffic_start) &&
                   (transfer_index == transfer_count || transfers[transfer_index][135]);
    end
  endfunction

  // ===========================================================================
  // Edges
  // ===========================================================================

  initial begin
    edge_number    = 0;
    trace_edge     = 0;
    clock_index    = 0;
    transfer_index = 0;
    decision_index = 0;
    record_index   = 0;
    apb_phase      = APB_IDLE;
    waits          = 0;
    beat           = 0;
    stalled        = 1'b0;
    held           = '0;
    failed         = 1'b0;
    passed         = 1'b0;
    traffic_on     = 1'b0;
    i_rst_n        = 1'b0;
    load_trace();
    collect_preload();

    // The traffic part starts at the edge after the configuration, which
    // becomes its first traced edge whatever the configuration took here
    while (!failed && !passed) begin
      @(negedge i_clk);
      skip_preloaded();
      if (traffic_on) begin
        trace_edge = trace_edge + 1;
      end else if (edge_number > 0 && configured()) begin
        preload_rams();
        traffic_on = 1'b1;
        trace_edge = traffic_start;
        $display("configuration done at edge %0d, traffic from trace edge %0d", edge_number,
                 trace_edge);
      end else begin
        trace_edge = edge_number;
      end
      drive_inputs();
      drive_apb();
      #1;

      // The first edge of reset is still unknown
      if (edge_number > 0) begin
        check_known();
        check_apb();
        check_decision();
        check_daq();
      end

      if (!failed && traffic_on && clock_index == clock_count && transfer_index == transfer_count &&
          decision_index == decision_count && record_index == record_count &&
          apb_phase == APB_IDLE && trace_edge >= last_edge) begin
        $display("edges %0d, transfers %0d, decisions %0d, records %0d", edge_number + 1,
                 transfer_index, decision_index, record_index);
        $display("TEST PASSED");
        passed = 1'b1;
      end
      if (traffic_on && trace_edge > last_edge + WATCHDOG_SLACK)
        fail("watchdog: cycle limit reached");
      if (!traffic_on && edge_number > 8 * transfer_count + WATCHDOG_SLACK)
        fail("watchdog: configuration too long");
      edge_number = edge_number + 1;

      // Progress of a long netlist run
      if (!passed && !failed && edge_number % 2000 == 0) $display("edge %0d", edge_number);
    end
    $finish;
  end

endmodule
