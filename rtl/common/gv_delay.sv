// =============================================================================
// gv_delay.sv : fixed pipeline delay with reset valid
// =============================================================================

module gv_delay #(
  parameter int unsigned WIDTH      = 8,
  parameter int unsigned DEPTH      = 1,
  parameter bit          RESET_DATA = 1'b0
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic             i_valid,
  input  logic [WIDTH-1:0] i_data,
  output logic             o_valid,
  output logic [WIDTH-1:0] o_data
);

  if (WIDTH == 0) begin : g_bad_width
    $fatal(1, "gv_delay: WIDTH must be at least 1");
  end

  if (DEPTH == 0) begin : g_wire
    // Unused at zero depth
    logic unused_ctrl;

    assign unused_ctrl = i_clk ^ i_rst_n;
    assign o_valid     = i_valid;
    assign o_data      = i_data;
  end else begin : g_pipe
    logic [DEPTH-1:0]            valid_r;
    logic [DEPTH-1:0][WIDTH-1:0] data_r;

    // Valid stages
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r <= '0;
      end else begin
        valid_r[0] <= i_valid;
        for (int s = 1; s < DEPTH; s++) begin
          valid_r[s] <= valid_r[s-1];
        end
      end
    end

    // Data stages, optionally reset
    if (RESET_DATA) begin : g_data_reset
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          data_r <= '0;
        end else begin
          data_r[0] <= i_data;
          for (int s = 1; s < DEPTH; s++) begin
            data_r[s] <= data_r[s-1];
          end
        end
      end
    end else begin : g_data
      always_ff @(posedge i_clk) begin
        data_r[0] <= i_data;
        for (int s = 1; s < DEPTH; s++) begin
          data_r[s] <= data_r[s-1];
        end
      end
    end

    assign o_valid = valid_r[DEPTH-1];
    assign o_data  = data_r[DEPTH-1];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  if (DEPTH > 0) begin : g_check
    a_valid_out :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##DEPTH o_valid);

    a_valid_source :
    assert property (@(posedge i_clk) i_rst_n && o_valid |-> $past(i_valid, DEPTH));

    a_data_out :
    assert property (@(posedge i_clk) i_rst_n && o_valid |-> o_data == $past(i_data, DEPTH));
  end
`endif

endmodule
