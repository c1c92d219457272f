// =============================================================================
// gv_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

module gv_ram_1r1w #(
  parameter  int unsigned DEPTH  = 128,
  parameter  int unsigned WIDTH  = 64,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,
  input  logic              i_re,
  input  logic [ADDR_W-1:0] i_raddr,
  output logic [ WIDTH-1:0] o_rdata,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_waddr,
  input  logic [ WIDTH-1:0] i_wdata
);

  // ===========================================================================
  // Implementation choice
  // ===========================================================================

`ifdef GV_ASAP7
  localparam int unsigned FLOP_BITS_MAX = 4096;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam bit USE_MACRO = (DEPTH * WIDTH > FLOP_BITS_MAX);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (WIDTH == 0 || DEPTH == 0) begin : g_bad_shape
    $fatal(1, "gv_ram_1r1w: empty shape %0dx%0d", DEPTH, WIDTH);
  end

  // ===========================================================================
  // Flop array
  // ===========================================================================

  // Read data is only defined in the clock after a read of a word that is
  // not written in the same clock. Simulation returns random data otherwise,
  // as the macro models do, so no reader can rely on a hold.
  if (!USE_MACRO) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rdata_r <= mem_r[i_raddr];
      end
`ifndef SYNTHESIS
      if (!i_re || (i_we && i_waddr == i_raddr)) begin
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
  // A depth up to 128 takes the next macro depth, and the words above DEPTH
  // are never addressed
  if (USE_MACRO && DEPTH <= 128) begin : g_macro
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned PAD_W = COLUMNS * MACRO_WIDTH;
    localparam int unsigned MACRO_DEPTH = (DEPTH <= 64) ? 64 : 128;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);

    // Spare bits of the last column are written as zero and never read
    logic [       PAD_W-1:0] wdata_pad;
    logic [       PAD_W-1:0] rdata_pad;
    logic [MACRO_ADDR_W-1:0] raddr_pad;
    logic [MACRO_ADDR_W-1:0] waddr_pad;

    // Write data passes a gate on the write enable, so the path from a source
    // flop meets the data hold of the macro at the fast corner
    always_comb begin
      wdata_pad = '0;
      wdata_pad[WIDTH-1:0] = i_we ? i_wdata : '0;
    end

    assign raddr_pad = MACRO_ADDR_W'(i_raddr);
    assign waddr_pad = MACRO_ADDR_W'(i_waddr);

    for (genvar c = 0; c < COLUMNS; c++) begin : g_column
      if (MACRO_DEPTH == 128) begin : g_128
        fakeregfile_128x64 u_macro (
          .rclk     (i_clk),
          .ren_in   (i_re),
          .raddr_in (raddr_pad),
          .rdata_out(rdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
          .wclk     (i_clk),
          .wen_in   (i_we),
          .waddr_in (waddr_pad),
          .wdata_in (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
          .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end else begin : g_64
        fakeregfile_64x64 u_macro (
          .rclk     (i_clk),
          .ren_in   (i_re),
          .raddr_in (raddr_pad),
          .rdata_out(rdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
          .wclk     (i_clk),
          .wen_in   (i_we),
          .waddr_in (waddr_pad),
          .wdata_in (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
          .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end
    end

    assign o_rdata = rdata_pad[WIDTH-1:0];

    if (PAD_W > WIDTH) begin : g_spare
      logic [PAD_W-WIDTH-1:0] unused_rdata;
      assign unused_rdata = rdata_pad[PAD_W-1:WIDTH];
    end
  end else if (USE_MACRO) begin : g_unsupported
    $fatal(1, "gv_ram_1r1w: no ASAP7 macro for %0dx%0d", DEPTH, WIDTH);
  end
`endif

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_read_known :
  assert property (@(posedge i_clk) i_re |-> !$isunknown(i_raddr));

  a_write_known :
  assert property (@(posedge i_clk) i_we |-> !$isunknown(i_waddr));

  if (DEPTH < (1 << ADDR_W)) begin : g_addr_check
    a_raddr_range :
    assert property (@(posedge i_clk) i_re |-> i_raddr <= ADDR_W'(DEPTH - 1));

    a_waddr_range :
    assert property (@(posedge i_clk) i_we |-> i_waddr <= ADDR_W'(DEPTH - 1));
  end
`endif

endmodule
