// =============================================================================
// gv_cover_spy_page.sv : cover points of the paged spy entry
// =============================================================================

module gv_cover_spy_page
  import gv_pkg::*;
(
  input logic                  i_clk,
  input logic                  i_rst_n,
  input logic                  i_psel,
  input logic                  i_penable,
  input logic                  i_pwrite,
  input logic [APB_ADDR_W-1:0] i_paddr,
  input logic [          31:0] i_pwdata,
  input logic                  i_pready,
  input logic                  i_pslverr
);

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // ===========================================================================
  // Page seen from the host port
  // ===========================================================================

  // SPY_PAGE exists in the 12-lane input only
  localparam logic [APB_ADDR_W-1:0] SPY_PAGE_ADDR = APB_ADDR_W'('h05C);

  logic done;
  logic page_write;
  logic spy_read;
  logic page_r;

  assign done       = i_psel && i_penable && i_pready;
  assign page_write = done && i_pwrite && (i_paddr == SPY_PAGE_ADDR);
  assign spy_read   = done && !i_pwrite && (i_paddr >= SPY_BASE);

  // The page follows accepted writes and returns to 0 at an accepted release
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      page_r <= 1'b0;
    end else if (page_write && !i_pslverr) begin
      page_r <= i_pwdata[0];
    end else if (done && i_pwrite && (i_paddr == REG_SPY_CTRL) && (i_pwdata[1:0] == 2'b10) && !i_pslverr) begin
      page_r <= 1'b0;
    end
  end

  // ===========================================================================
  // Points
  // ===========================================================================

  c_page_select :
  cover property (page_write && !i_pslverr && i_pwdata[0]);

  c_page_refused :
  cover property (page_write && i_pslverr);

  c_page1_read :
  cover property (spy_read && page_r && !i_pslverr);

  c_page1_word_past :
  cover property (spy_read && page_r && i_pslverr && (i_paddr[9:2] >= 8'd80));

  c_release_on_page1 :
  cover property (done && i_pwrite && (i_paddr == REG_SPY_CTRL) && (i_pwdata[1:0] == 2'b10) && !i_pslverr &&
                  page_r);

endmodule

bind gv_top gv_cover_spy_page u_cover_spy_page (
  .i_clk    (i_clk),
  .i_rst_n  (i_rst_n),
  .i_psel   (i_apb_psel),
  .i_penable(i_apb_penable),
  .i_pwrite (i_apb_pwrite),
  .i_paddr  (i_apb_paddr),
  .i_pwdata (i_apb_pwdata),
  .i_pready (o_apb_pready),
  .i_pslverr(o_apb_pslverr)
);
