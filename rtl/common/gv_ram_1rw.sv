// =============================================================================
// gv_ram_1rw.sv : single-port RAM wrapper
// =============================================================================

module gv_ram_1rw #(
  parameter  int unsigned DEPTH       = 256,
  parameter  int unsigned WIDTH       = 32,
  parameter  int unsigned ADDR_COPIES = 1,
  localparam int unsigned ADDR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic                               i_clk,
  input  logic [ADDR_COPIES-1:0]             i_en,
  input  logic [ADDR_COPIES-1:0]             i_we,
  input  logic [ADDR_COPIES-1:0][ADDR_W-1:0] i_addr,
  input  logic [      WIDTH-1:0]             i_wdata,
  output logic [      WIDTH-1:0]             o_rdata
);

  // ===========================================================================
  // Implementation choice
  // ===========================================================================

`ifdef GV_ASAP7
  // Platform shapes, one-port macros without a write mask. The shapes of one
  // depth are listed from wide to narrow, and the outlines are those of the
  // platform LEF in nm. fakeram7_64x256 is left out, because columns of the
  // narrow 64-word shapes always take less placed area.
  localparam int unsigned SHAPES = 8;
  localparam int unsigned SHAPE_2048X39 = 0;
  localparam int unsigned SHAPE_256X256 = 1;
  localparam int unsigned SHAPE_256X34 = 2;
  localparam int unsigned SHAPE_256X32 = 3;
  localparam int unsigned SHAPE_128X64 = 4;
  localparam int unsigned SHAPE_64X28 = 5;
  localparam int unsigned SHAPE_64X25 = 6;
  localparam int unsigned SHAPE_64X21 = 7;

  localparam int unsigned SHAPE_DEPTH[SHAPES] = '{2048, 256, 256, 256, 128, 64, 64, 64};
  localparam int unsigned SHAPE_WIDTH[SHAPES] = '{39, 256, 34, 32, 64, 28, 25, 21};
  localparam int unsigned SHAPE_X[SHAPES] = '{20330, 33250, 8930, 8360, 16720, 14630, 13110, 5510};
  localparam int unsigned SHAPE_Y[SHAPES] = '{
    166600,
    84000,
    42000,
    42000,
    21600,
    6000,
    6000,
    11200
  };

  // Placement halo on each side of a macro, in nm
  localparam int unsigned HALO = 2000;

  localparam int unsigned COUNT_W = 8;
  typedef logic [SHAPES-1:0][COUNT_W-1:0] plan_t;

  // The macro depth is the largest shape depth that divides the array, or else
  // the smallest that holds it (top address bits tied). An array that no shape
  // divides or holds stays in flops.
  function automatic int unsigned pick_depth();
    int unsigned divide;
    int unsigned hold;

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
    return (divide != 0) ? divide : hold;
  endfunction

  localparam int unsigned MACRO_DEPTH = pick_depth();

  // Columns of that depth that cover the word with the least placed area, the
  // macro outlines with their halos, then the fewest macros, then the wider
  // shapes. Entry w of the cover tables holds the best cover of w bits.
  localparam int unsigned COVER_W = $clog2(WIDTH + 1);

  function automatic plan_t column_plan(input int unsigned depth);
    longint unsigned               cover_area [WIDTH+1];
    int unsigned                   cover_count[WIDTH+1];
    int unsigned                   cover_shape[WIDTH+1];
    longint unsigned               footprint;
    longint unsigned               area;
    logic            [COVER_W-1:0] rest;
    int unsigned                   bits;
    plan_t                         plan;

    cover_area[0]  = 0;
    cover_count[0] = 0;
    cover_shape[0] = SHAPES;
    for (int w = 1; w <= WIDTH; w++) begin
      cover_area[w]  = '1;
      cover_count[w] = 0;
      cover_shape[w] = SHAPES;
      for (int s = 0; s < SHAPES; s++) begin
        if (SHAPE_DEPTH[s] == depth) begin
          rest = (w > SHAPE_WIDTH[s]) ? COVER_W'(w - SHAPE_WIDTH[s]) : '0;
          footprint = (64'(SHAPE_X[s]) + 64'(2 * HALO)) * (64'(SHAPE_Y[s]) + 64'(2 * HALO));
          area = cover_area[rest] + footprint;
          if (area < cover_area[w] ||
              (area == cover_area[w] && cover_count[rest] + 1 < cover_count[w])) begin
            cover_area[w]  = area;
            cover_count[w] = cover_count[rest] + 1;
            cover_shape[w] = s;
          end
        end
      end
    end

    plan = '0;
    bits = WIDTH;
    while (bits > 0 && cover_shape[bits] < SHAPES) begin
      plan[cover_shape[bits]] = plan[cover_shape[bits]] + COUNT_W'(1);
      bits = (bits > SHAPE_WIDTH[cover_shape[bits]]) ? bits - SHAPE_WIDTH[cover_shape[bits]] : 0;
    end
    return plan;
  endfunction

  localparam plan_t PLAN = (MACRO_DEPTH != 0) ? column_plan(MACRO_DEPTH) : '0;
`else
  localparam int unsigned MACRO_DEPTH = 0;
`endif

  if (WIDTH == 0 || DEPTH == 0 || ADDR_COPIES == 0) begin : g_bad_shape
    $fatal(1, "gv_ram_1rw: empty shape %0dx%0d or no address", DEPTH, WIDTH);
  end

  // Every copy carries the same address. The flop array and the row select use
  // the first, and the macro columns are shared out evenly among them.

  // ===========================================================================
  // Flop array
  // ===========================================================================

  // Read data is only defined in the clock after a read. Simulation returns
  // random data after an idle or write clock, as the macro models do, so no
  // reader can rely on a hold.
  if (MACRO_DEPTH == 0) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en[0] && i_we[0]) begin
        mem_r[i_addr[0]] <= i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_en[0] && !i_we[0]) begin
        rdata_r <= mem_r[i_addr[0]];
      end
`ifndef SYNTHESIS
      if (!i_en[0] || i_we[0]) begin
        rdata_r <= WIDTH'({
          $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
        });
      end
`endif
    end

    assign o_rdata = rdata_r;

    if (ADDR_COPIES > 1) begin : g_unused_copies
      logic unused_copies;
      assign unused_copies = ^{i_en[ADDR_COPIES-1:1], i_we[ADDR_COPIES-1:1], i_addr[ADDR_COPIES-1:1]};
    end
  end

  // ===========================================================================
  // ASAP7 macros
  // ===========================================================================

`ifdef GV_ASAP7
  // Column c of the plan, its shape and its lowest word bit. Columns run from
  // the first shape of the table to the last.
  function automatic int unsigned column_shape(input int unsigned column);
    int unsigned first;
    first = 0;
    for (int s = 0; s < SHAPES; s++) begin
      if (column >= first && column < first + int'(PLAN[s])) begin
        return s;
      end
      first += int'(PLAN[s]);
    end
    return SHAPES;
  endfunction

  function automatic int unsigned column_low(input int unsigned column);
    int unsigned low;
    low = 0;
    for (int unsigned c = 0; c < column; c++) begin
      low += SHAPE_WIDTH[column_shape(c)];
    end
    return low;
  endfunction

  function automatic int unsigned column_count();
    int unsigned count;
    count = 0;
    for (int s = 0; s < SHAPES; s++) begin
      count += int'(PLAN[s]);
    end
    return count;
  endfunction

  if (MACRO_DEPTH != 0) begin : g_macro
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLUMNS = column_count();
    localparam int unsigned PAD_W = column_low(COLUMNS);
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned LOW_W = (ADDR_W < MACRO_ADDR_W) ? ADDR_W : MACRO_ADDR_W;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    // Spare bits of the last column are written as zero and never read
    logic [      PAD_W-1:0]                   wdata_pad;
    logic [       ROWS-1:0][       PAD_W-1:0] rdata_row;
    logic [ADDR_COPIES-1:0][MACRO_ADDR_W-1:0] macro_addr;
    logic [      ROW_W-1:0]                   row;
    logic [      ROW_W-1:0]                   row_r;

    if (ADDR_COPIES > COLUMNS) begin : g_bad_copies
      $fatal(1, "gv_ram_1rw: %0d address copies for %0d columns", ADDR_COPIES, COLUMNS);
    end

    // Write data passes a gate on the write enable of its column's copy. A
    // flop's clock-to-Q alone is shorter than the macro's data hold at the
    // fast corner, and the gate also keeps the data pins still on read and
    // idle clocks.
    for (genvar c = 0; c < COLUMNS; c++) begin : g_wdata
      localparam int unsigned COPY = c * ADDR_COPIES / COLUMNS;
      localparam int unsigned LOW = column_low(c);
      localparam int unsigned HIGH = (c + 1 < COLUMNS) ? column_low(c + 1) : PAD_W;
      localparam int unsigned USED = (HIGH < WIDTH) ? HIGH - LOW : (LOW < WIDTH) ? WIDTH - LOW : 0;

      if (USED > 0) begin : g_used
        assign wdata_pad[LOW+:USED] = (i_en[COPY] && i_we[COPY]) ? i_wdata[LOW+:USED] : '0;
      end
      if (HIGH - LOW > USED) begin : g_pad
        assign wdata_pad[LOW+USED+:HIGH-LOW-USED] = '0;
      end
    end

    // Address bits above a shallow array are tied low
    for (genvar a = 0; a < ADDR_COPIES; a++) begin : g_addr
      assign macro_addr[a] = MACRO_ADDR_W'(i_addr[a][LOW_W-1:0]);
    end

    if (ROWS > 1) begin : g_rows
      assign row = i_addr[0][ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign row = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic [ADDR_COPIES-1:0] row_en;

      for (genvar a = 0; a < ADDR_COPIES; a++) begin : g_copy
        assign row_en[a] = i_en[a] && (row == ROW_W'(r));
      end

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        localparam int unsigned SHAPE = column_shape(c);
        localparam int unsigned MACRO_WIDTH = SHAPE_WIDTH[SHAPE];
        localparam int unsigned LOW = column_low(c);
        localparam int unsigned COPY = c * ADDR_COPIES / COLUMNS;

        logic [MACRO_WIDTH-1:0] wdata;
        logic [MACRO_WIDTH-1:0] rdata;

        assign wdata = wdata_pad[LOW+:MACRO_WIDTH];
        assign rdata_row[r][LOW+:MACRO_WIDTH] = rdata;

        case (SHAPE)
          SHAPE_2048X39: begin : g_2048x39
            fakeram7_2048x39 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en[COPY]),
              .we_in  (i_we[COPY]),
              .addr_in(macro_addr[COPY]),
              .wd_in  (wdata),
              .rd_out (rdata)
            );
          end
          SHAPE_256X256: begin : g_256x256
            fakeram7_256x256 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en[COPY]),
              .we_in  (i_we[COPY]),
              .addr_in(macro_addr[COPY]),
              .wd_in  (wdata),
              .rd_out (rdata)
            );
          end
          SHAPE_256X34: begin : g_256x34
            fakeram7_256x34 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en[COPY]),
              .we_in  (i_we[COPY]),
              .addr_in(macro_addr[COPY]),
              .wd_in  (wdata),
              .rd_out (rdata)
            );
          end
          SHAPE_256X32: begin : g_256x32
            fakeram7_256x32 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en[COPY]),
              .we_in  (i_we[COPY]),
              .addr_in(macro_addr[COPY]),
              .wd_in  (wdata),
              .rd_out (rdata)
            );
          end
          SHAPE_128X64: begin : g_128x64
            fakeram7_128x64 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en[COPY]),
              .we_in  (i_we[COPY]),
              .addr_in(macro_addr[COPY]),
              .wd_in  (wdata),
              .rd_out (rdata)
            );
          end
          SHAPE_64X28: begin : g_64x28
            fakeram7_64x28 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en[COPY]),
              .we_in  (i_we[COPY]),
              .addr_in(macro_addr[COPY]),
              .wd_in  (wdata),
              .rd_out (rdata)
            );
          end
          SHAPE_64X25: begin : g_64x25
            fakeram7_64x25 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en[COPY]),
              .we_in  (i_we[COPY]),
              .addr_in(macro_addr[COPY]),
              .wd_in  (wdata),
              .rd_out (rdata)
            );
          end
          SHAPE_64X21: begin : g_64x21
            fakeram7_64x21 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en[COPY]),
              .we_in  (i_we[COPY]),
              .addr_in(macro_addr[COPY]),
              .wd_in  (wdata),
              .rd_out (rdata)
            );
          end
        endcase
      end
    end

    // Row of the last access
    always_ff @(posedge i_clk) begin
      if (i_en[0]) begin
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
  assert property (@(posedge i_clk) i_en[0] |-> !$isunknown({i_we, i_addr}));

  if (DEPTH < (1 << ADDR_W)) begin : g_addr_check
    a_addr_range :
    assert property (@(posedge i_clk) i_en[0] |-> i_addr[0] <= ADDR_W'(DEPTH - 1));
  end
`endif

endmodule
