// =============================================================================
// gv_ram_1rw.sv : single-port RAM wrapper
// =============================================================================

module gv_ram_1rw #(
  parameter  int unsigned DEPTH  = 256,
  parameter  int unsigned WIDTH  = 32,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,
  input  logic              i_en,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [ WIDTH-1:0] i_wdata,
  output logic [ WIDTH-1:0] o_rdata
);

  // ===========================================================================
  // Implementation choice
  // ===========================================================================

`ifdef GV_ASAP7
  localparam int unsigned FLOP_BITS_MAX = 4096;
  localparam bit USE_MACRO = (DEPTH * WIDTH > FLOP_BITS_MAX);

  // Deep arrays take 2048x39, wide ones 256x256 and the rest 256x32
  localparam bit DEEP = (DEPTH % 2048 == 0);
  localparam bit WIDE = !DEEP && (WIDTH > 128);
  localparam int unsigned MACRO_DEPTH = DEEP ? 2048 : 256;
  localparam int unsigned MACRO_WIDTH = DEEP ? 39 : WIDE ? 256 : 32;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (WIDTH == 0 || DEPTH == 0) begin : g_bad_shape
    $fatal(1, "gv_ram_1rw: empty shape %0dx%0d", DEPTH, WIDTH);
  end

  // ===========================================================================
  // Flop array
  // ===========================================================================

  // Read data holds between enabled accesses. A write also returns the old
  // word at its address (read-first), as the macro model does.
  if (!USE_MACRO) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem_r[i_addr] <= i_wdata;
        end
        rdata_r <= mem_r[i_addr];
      end
    end

    assign o_rdata = rdata_r;
  end

  // ===========================================================================
  // ASAP7 macros
  // ===========================================================================

`ifdef GV_ASAP7
  if (USE_MACRO && (DEPTH % MACRO_DEPTH == 0)) begin : g_macro
    localparam int unsigned ROWS = DEPTH / MACRO_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned PAD_W = COLUMNS * MACRO_WIDTH;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    // Spare bits of the last column are written as zero and never read
    logic [PAD_W-1:0]            wdata_pad;
    logic [ ROWS-1:0][PAD_W-1:0] rdata_row;
    logic [ROW_W-1:0]            row;
    logic [ROW_W-1:0]            row_r;

    always_comb begin
      wdata_pad = '0;
      wdata_pad[WIDTH-1:0] = i_wdata;
    end

    if (ROWS > 1) begin : g_rows
      assign row = i_addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign row = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (DEEP) begin : g_2048x39
          fakeram7_2048x39 u_macro (
            .clk    (i_clk),
            .ce_in  (i_en && (row == ROW_W'(r))),
            .we_in  (i_we),
            .addr_in(i_addr[MACRO_ADDR_W-1:0]),
            .wd_in  (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (WIDE) begin : g_256x256
          fakeram7_256x256 u_macro (
            .clk    (i_clk),
            .ce_in  (i_en && (row == ROW_W'(r))),
            .we_in  (i_we),
            .addr_in(i_addr[MACRO_ADDR_W-1:0]),
            .wd_in  (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_256x32
          fakeram7_256x32 u_macro (
            .clk    (i_clk),
            .ce_in  (i_en && (row == ROW_W'(r))),
            .we_in  (i_we),
            .addr_in(i_addr[MACRO_ADDR_W-1:0]),
            .wd_in  (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    // The row of the last enabled access selects the held read data
    always_ff @(posedge i_clk) begin
      if (i_en) begin
        row_r <= row;
      end
    end

    assign o_rdata = rdata_row[row_r][WIDTH-1:0];

    if (PAD_W > WIDTH) begin : g_spare
      logic [PAD_W-WIDTH-1:0] unused_rdata;
      assign unused_rdata = rdata_row[row_r][PAD_W-1:WIDTH];
    end
  end else if (USE_MACRO) begin : g_unsupported
    $fatal(1, "gv_ram_1rw: no ASAP7 macro for %0dx%0d", DEPTH, WIDTH);
  end
`endif

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_ctrl_known :
  assert property (@(posedge i_clk) i_en |-> !$isunknown({i_we, i_addr}));

  if (DEPTH < (1 << ADDR_W)) begin : g_addr_check
    a_addr_range :
    assert property (@(posedge i_clk) i_en |-> i_addr <= ADDR_W'(DEPTH - 1));
  end
`endif

endmodule
