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
  // Platform shapes, one-port macros without a write mask
  localparam int unsigned SHAPES = 6;
  localparam int unsigned SHAPE_2048X39 = 0;
  localparam int unsigned SHAPE_256X256 = 1;
  localparam int unsigned SHAPE_256X32 = 2;
  localparam int unsigned SHAPE_128X64 = 3;
  localparam int unsigned SHAPE_64X28 = 4;
  localparam int unsigned SHAPE_64X25 = 5;
  localparam int unsigned SHAPE_NONE = SHAPES;

  localparam int unsigned SHAPE_DEPTH[SHAPES] = '{2048, 256, 256, 128, 64, 64};
  localparam int unsigned SHAPE_WIDTH[SHAPES] = '{39, 256, 32, 64, 28, 25};

  // The macro depth is the largest shape depth that divides the array, or else
  // the smallest that holds it (top address bits tied). Of the shapes of that
  // depth, the widest that is no wider than the array is taken, or else the
  // narrowest. An array that no shape divides or holds stays in flops.
  function automatic int unsigned pick_shape();
    int unsigned divide;
    int unsigned hold;
    int unsigned depth;
    int unsigned pick;
    bit          pick_fits;
    bit          fits;

    divide = 0;
    hold   = 0;
    for (int s = 0; s < SHAPES; s++) begin
      if (DEPTH % SHAPE_DEPTH[s] == 0 && SHAPE_DEPTH[s] > divide) begin
        divide = SHAPE_DEPTH[s];
      end
      if (SHAPE_DEPTH[s] >= DEPTH && (hold == 0 || SHAPE_DEPTH[s] < hold)) begin
        hold = SHAPE_DEPTH[s];
      end
    end
    depth     = (divide != 0) ? divide : hold;

    pick      = SHAPE_NONE;
    pick_fits = 1'b0;
    for (int s = 0; s < SHAPES; s++) begin
      fits = (SHAPE_WIDTH[s] <= WIDTH);
      if (SHAPE_DEPTH[s] == depth) begin
        if (pick == SHAPE_NONE || (fits && !pick_fits) ||
            (fits && SHAPE_WIDTH[s] > SHAPE_WIDTH[pick]) ||
            (!fits && !pick_fits && SHAPE_WIDTH[s] < SHAPE_WIDTH[pick])) begin
          pick      = s;
          pick_fits = fits;
        end
      end
    end
    return pick;
  endfunction

  localparam int unsigned SHAPE = pick_shape();
`else
  localparam int unsigned SHAPE_NONE = 0;
  localparam int unsigned SHAPE = SHAPE_NONE;
`endif

  if (WIDTH == 0 || DEPTH == 0) begin : g_bad_shape
    $fatal(1, "gv_ram_1rw: empty shape %0dx%0d", DEPTH, WIDTH);
  end

  // ===========================================================================
  // Flop array
  // ===========================================================================

  // Read data is only defined in the clock after a read. Simulation returns
  // random data after an idle or write clock, as the macro models do, so no
  // reader can rely on a hold.
  if (SHAPE == SHAPE_NONE) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem_r[i_addr] <= i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        rdata_r <= mem_r[i_addr];
      end
`ifndef SYNTHESIS
      if (!i_en || i_we) begin
        rdata_r <= WIDTH'({
          $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
        });
      end
`endif
    end

    assign o_rdata = rdata_r;
  end

  // ===========================================================================
  // ASAP7 macros
  // ===========================================================================

`ifdef GV_ASAP7
  if (SHAPE != SHAPE_NONE) begin : g_macro
    localparam int unsigned MACRO_DEPTH = SHAPE_DEPTH[SHAPE];
    localparam int unsigned MACRO_WIDTH = SHAPE_WIDTH[SHAPE];
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned PAD_W = COLUMNS * MACRO_WIDTH;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned LOW_W = (ADDR_W < MACRO_ADDR_W) ? ADDR_W : MACRO_ADDR_W;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    // Spare bits of the last column are written as zero and never read
    logic [       PAD_W-1:0]            wdata_pad;
    logic [        ROWS-1:0][PAD_W-1:0] rdata_row;
    logic [MACRO_ADDR_W-1:0]            macro_addr;
    logic [       ROW_W-1:0]            row;
    logic [       ROW_W-1:0]            row_r;
    logic                               write_en;

    // Write data passes a gate on the write enable. A flop's clock-to-Q alone
    // is shorter than the macro's data hold at the fast corner, and the gate
    // also keeps the data pins still on read and idle clocks.
    assign write_en = i_en && i_we;

    always_comb begin
      wdata_pad = '0;
      wdata_pad[WIDTH-1:0] = write_en ? i_wdata : '0;
    end

    // Address bits above a shallow array are tied low
    assign macro_addr = MACRO_ADDR_W'(i_addr[LOW_W-1:0]);

    if (ROWS > 1) begin : g_rows
      assign row = i_addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign row = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_en;

      assign row_en = i_en && (row == ROW_W'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic [MACRO_WIDTH-1:0] wdata;
        logic [MACRO_WIDTH-1:0] rdata;

        assign wdata = wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH] = rdata;

        case (SHAPE)
          SHAPE_2048X39: begin : g_2048x39
            fakeram7_2048x39 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata),
              .rd_out (rdata)
            );
          end
          SHAPE_256X256: begin : g_256x256
            fakeram7_256x256 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata),
              .rd_out (rdata)
            );
          end
          SHAPE_256X32: begin : g_256x32
            fakeram7_256x32 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata),
              .rd_out (rdata)
            );
          end
          SHAPE_128X64: begin : g_128x64
            fakeram7_128x64 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata),
              .rd_out (rdata)
            );
          end
          SHAPE_64X28: begin : g_64x28
            fakeram7_64x28 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata),
              .rd_out (rdata)
            );
          end
          SHAPE_64X25: begin : g_64x25
            fakeram7_64x25 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata),
              .rd_out (rdata)
            );
          end
        endcase
      end
    end

    // Row of the last access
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
