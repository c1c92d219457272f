// =============================================================================
// gv_ram_shapes.sv : the RAM wrappers at the ASAP7 shapes that the RAM
// mutant proofs compare
// =============================================================================

// One wrapper instance per shape, each on its own slice of the shared inputs.
// The shapes are the single-port and two-port shapes of the ASAP7 mapping
// that the block and the RAM unit tests use, less those at which the mutant of
// their proof does not elaborate.

module gv_ram_1rw_shapes #(
  localparam int SN = 7
) (
  input  logic                  i_clk,
  input  logic [SN-1:0]         i_en,
  input  logic [SN-1:0]         i_we,
  input  logic [  10:0]         i_addr,
  input  logic [1375:0]         i_wdata,
  output logic [SN-1:0][1375:0] o_rdata
);

  // Tree level 5 pairs, the RAM unit test's row, column, odd-width and mixed
  // column arrays, and the spy input arrays with and without the track lanes.
  // The pairs of levels 3 and 4, the 256 x 32 leaf rows and the spy records
  // fill their macro columns exactly.
  localparam int unsigned DEPTHS[SN] = '{128, 192, 512, 2048, 2048, 256, 64};
  localparam int unsigned WIDTHS[SN] = '{116, 24, 48, 1376, 928, 33, 300};

  for (genvar s = 0; s < SN; s++) begin : g_shape
    localparam int unsigned ADDR_W = $clog2(DEPTHS[s]);
    logic [WIDTHS[s]-1:0] rdata;

    gv_ram_1rw #(
      .DEPTH(DEPTHS[s]),
      .WIDTH(WIDTHS[s])
    ) u_ram (
      .i_clk  (i_clk),
      .i_en   (i_en[s]),
      .i_we   (i_we[s]),
      .i_addr (i_addr[ADDR_W-1:0]),
      .i_wdata(i_wdata[WIDTHS[s]-1:0]),
      .o_rdata(rdata)
    );

    assign o_rdata[s] = 1376'(rdata);
  end

endmodule

module gv_ram_1r1w_shapes #(
  localparam int SN = 3
) (
  input  logic                 i_clk,
  input  logic [SN-1:0]        i_re,
  input  logic [   6:0]        i_raddr,
  input  logic [SN-1:0]        i_we,
  input  logic [   6:0]        i_waddr,
  input  logic [ 127:0]        i_wdata,
  output logic [SN-1:0][127:0] o_rdata
);

  // The readout FIFO and the RAM unit test's deep and shallow arrays
  localparam int unsigned DEPTHS[SN] = '{128, 128, 64};
  localparam int unsigned WIDTHS[SN] = '{128, 96, 128};

  for (genvar s = 0; s < SN; s++) begin : g_shape
    localparam int unsigned ADDR_W = $clog2(DEPTHS[s]);
    logic [WIDTHS[s]-1:0] rdata;

    gv_ram_1r1w #(
      .DEPTH(DEPTHS[s]),
      .WIDTH(WIDTHS[s])
    ) u_ram (
      .i_clk  (i_clk),
      .i_re   (i_re[s]),
      .i_raddr(i_raddr[ADDR_W-1:0]),
      .o_rdata(rdata),
      .i_we   (i_we[s]),
      .i_waddr(i_waddr[ADDR_W-1:0]),
      .i_wdata(i_wdata[WIDTHS[s]-1:0])
    );

    assign o_rdata[s] = 128'(rdata);
  end

endmodule
