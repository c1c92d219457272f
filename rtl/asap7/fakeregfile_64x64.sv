// =============================================================================
// fakeregfile_64x64.sv : simulation model of the ASAP7 64x64 register file
// =============================================================================

module fakeregfile_64x64 (
  input  logic        rclk,
  input  logic        ren_in,
  input  logic [ 5:0] raddr_in,
  output logic [63:0] rdata_out,
  input  logic        wclk,
  input  logic        wen_in,
  input  logic [ 5:0] waddr_in,
  input  logic [63:0] wdata_in,
  input  logic [63:0] wmask_in
);

  localparam int unsigned WORDS = 64;
  localparam int unsigned BITS = 64;

  logic [BITS-1:0] mem_r[WORDS];

`ifdef FORMAL
  // Left undriven, so a proof takes any value
  logic [BITS-1:0] idle_data;
`endif

  // Write mask bits are taken as active high
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_r[waddr_in] <= (mem_r[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // The macro library defines rdata_out only after a read, and not on a read
  // of the word being written. This model returns random data in both cases,
  // so no reader relies on a hold or on the old word.
  always_ff @(posedge rclk) begin
    if (ren_in && !(wen_in && waddr_in == raddr_in)) begin
      rdata_out <= mem_r[raddr_in];
    end else begin
`ifdef FORMAL
      rdata_out <= idle_data;
`else
      rdata_out <= BITS'({$urandom, $urandom});
`endif
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_read_known :
  assert property (@(posedge rclk) ren_in |-> !$isunknown(raddr_in));

  a_write_known :
  assert property (@(posedge wclk) wen_in |-> !$isunknown(waddr_in));
`endif

endmodule
