// =============================================================================
// gv_model_bank_window.sv : host table window decode and response
// =============================================================================

module gv_model_bank_window
  import gv_pkg::*;
#(
  parameter int unsigned TREE_LANES    = 32,
  parameter bit          MULTICLASS_EN = 1'b1
) (
  input  logic                                       i_clk,
  input  logic                                       i_rst_n,
  input  logic                                       i_bank_sel,
  input  tbl_req_t                                   i_tbl_req,
  output tbl_rsp_t                                   o_tbl_rsp,
  output logic                                       o_table_write,
  output logic                                       o_table_read,
  input  logic     [           1:0][           31:0] i_table_rdata,
  output logic     [TREE_LANES-1:0][     LEVELS-1:0] o_host_node_en,
  output logic     [TREE_LANES-1:0]                  o_host_leaf_en,
  output logic     [TREE_LANES-1:0]                  o_host_class_en,
  output logic     [TREE_LANES-1:0]                  o_host_write,
  output logic     [TREE_LANES-1:0]                  o_host_bank,
  output logic     [TREE_LANES-1:0][NODE_ADDR_W-1:0] o_host_addr,
  output logic     [TREE_LANES-1:0]                  o_host_node_word,
  output logic     [TREE_LANES-1:0][           31:0] o_host_wdata,
  input  logic     [TREE_LANES-1:0][           31:0] i_host_rdata
);

  localparam int unsigned WORD_W = 32;
  localparam int unsigned LANE_OFF_W = $clog2(TBL_LANE_WORDS);
  localparam int unsigned LANE_IDX_W = TBL_ADDR_W - LANE_OFF_W;
  localparam int unsigned TREE_OFF_W = $clog2(TBL_TREE_WORDS);
  localparam int unsigned BASE_N = MULTICLASS_EN ? N_CLASS : 1;

  // ===========================================================================
  // Window decode
  // ===========================================================================

  logic        [ TBL_ADDR_W-1:0] word;
  logic        [ TBL_ADDR_W-1:0] lane_word;
  logic                          in_lanes;
  logic        [ LANE_IDX_W-1:0] word_lane;
  logic        [ LANE_OFF_W-1:0] word_off;
  logic        [NODE_ADDR_W-1:0] leaf_row;
  logic        [     TREE_W-1:0] node_tree;
  logic        [     LEVELS-1:0] heap_next;
  logic                          node_half;
  logic                          lane_ok;
  tbl_global_t                   global_decode;

  logic                          decode_mapped;
  logic        [ TREE_LANES-1:0] decode_lane;
  logic        [     LEVELS-1:0] decode_node;
  logic                          decode_leaf;
  logic                          decode_class;
  logic        [NODE_ADDR_W-1:0] decode_addr;

  // Lane block, tree slot, heap index and node word
  assign word          = i_tbl_req.addr;
  assign in_lanes      = (32'(word) >= TBL_LANE0);
  assign lane_word     = word - TBL_ADDR_W'(TBL_LANE0);
  assign word_lane     = lane_word[LANE_OFF_W+:LANE_IDX_W];
  assign word_off      = lane_word[LANE_OFF_W-1:0];
  assign leaf_row      = NODE_ADDR_W'(word_off - LANE_OFF_W'(TBL_LEAF0));
  assign node_tree     = word_off[TREE_OFF_W+:TREE_W];
  assign heap_next     = word_off[1+:LEVELS] + LEVELS'(1);
  assign node_half     = word_off[0];
  assign lane_ok       = in_lanes && (32'(word_lane) < TREE_LANES);

  // The model-wide tables decode their own words from the same request
  assign global_decode = tbl_global(word, BASE_N);

  always_comb begin
    for (int l = 0; l < TREE_LANES; l++) begin
      decode_lane[l] = in_lanes && (32'(word_lane) == l);
    end
  end

  always_comb begin
    decode_mapped = 1'b0;
    decode_node   = '0;
    decode_leaf   = 1'b0;
    decode_class  = 1'b0;
    decode_addr   = '0;

    if (in_lanes) begin
      if (32'(word_off) < TBL_LEAF0) begin
        // Level k holds the heap indices with h + 1 = 2^k + n. Index 63 matches no
        // level and is refused.
        for (int k = 0; k < LEVELS; k++) begin
          if ((heap_next >> k) == LEVELS'(1)) begin
            decode_node[k] = lane_ok;
            decode_mapped  = lane_ok;
            decode_addr    = (NODE_ADDR_W'(node_tree) << k) | NODE_ADDR_W'(heap_next ^ (1 << k));
          end
        end
      end else if (32'(word_off) < TBL_CLASS) begin
        decode_mapped = lane_ok;
        decode_leaf   = lane_ok;
        decode_addr   = leaf_row;
      end else if (32'(word_off) == TBL_CLASS) begin
        decode_mapped = lane_ok;
        decode_class  = lane_ok && MULTICLASS_EN;
      end
    end else begin
      decode_mapped = global_decode.mapped;
      decode_addr   = global_decode.addr;
    end
  end

  // ===========================================================================
  // Request register
  // ===========================================================================

  logic                  req_valid_r;
  logic                  req_write_r;
  logic                  req_err_r;
  logic [TREE_LANES-1:0] req_lane_r;
  logic [    LEVELS-1:0] req_node_r;
  logic                  req_leaf_r;
  logic                  req_class_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
    end else begin
      req_valid_r <= i_tbl_req.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_tbl_req.valid) begin
      req_write_r <= i_tbl_req.write;
      req_err_r   <= !decode_mapped;
      req_lane_r  <= decode_lane;
      req_node_r  <= decode_node;
      req_leaf_r  <= decode_leaf;
      req_class_r <= decode_class;
    end
  end

  assign o_table_write = req_valid_r && req_write_r;
  assign o_table_read  = req_valid_r && !req_write_r;

  // ===========================================================================
  // Lane requests
  // ===========================================================================

  logic [TREE_LANES-1:0] lane_req;
  logic [TREE_LANES-1:0] lane_read;

  for (genvar l = 0; l < TREE_LANES; l++) begin : g_lane
    // Each lane takes its own copy of the request, loaded only when the request
    // addresses it. One shared register cannot drive the write ports of every
    // lane in one clock. A stale copy is never used, because its lane's enables
    // are low.
    logic                   host_write_r;
    logic                   host_bank_r;
    logic [NODE_ADDR_W-1:0] host_addr_r;
    logic                   host_node_word_r;
    logic [     WORD_W-1:0] host_wdata_r;

    // The lane tables keep their own copy of the request for the merge write.
    // This copy also holds through the clock after the lane request, which
    // a_lane_req_held checks.
    always_ff @(posedge i_clk) begin
      if (i_tbl_req.valid && decode_lane[l]) begin
        host_write_r     <= i_tbl_req.write;
        host_bank_r      <= !i_bank_sel;
        host_addr_r      <= decode_addr;
        host_node_word_r <= node_half;
        host_wdata_r     <= i_tbl_req.wdata;
      end
    end

    assign lane_req[l]         = req_valid_r && req_lane_r[l];
    assign lane_read[l]        = lane_req[l] && !req_write_r;

    assign o_host_node_en[l]   = lane_req[l] ? req_node_r : '0;
    assign o_host_leaf_en[l]   = lane_req[l] && req_leaf_r;
    assign o_host_class_en[l]  = lane_req[l] && req_class_r;
    assign o_host_write[l]     = host_write_r;
    assign o_host_bank[l]      = host_bank_r;
    assign o_host_addr[l]      = host_addr_r;
    assign o_host_node_word[l] = host_node_word_r;
    assign o_host_wdata[l]     = host_wdata_r;
  end

  // ===========================================================================
  // Response
  // ===========================================================================

  // The read data of the lanes and banks is merged into a register here, so
  // that no table read reaches the register block through logic. This costs
  // the window one clock. A node write has finished its merge by then.
  logic              read_valid_r;
  logic              read_err_r;
  logic              rsp_valid_r;
  logic              rsp_err_r;
  logic [WORD_W-1:0] rsp_rdata_r;
  logic [WORD_W-1:0] rdata;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
      read_err_r   <= 1'b0;
      rsp_valid_r  <= 1'b0;
      rsp_err_r    <= 1'b0;
    end else begin
      read_valid_r <= req_valid_r;
      read_err_r   <= req_valid_r && req_err_r;
      rsp_valid_r  <= read_valid_r;
      rsp_err_r    <= read_err_r;
    end
  end

  // Lane and bank read data is already zero outside its own read, so all merge by OR
  always_comb begin
    rdata = i_table_rdata[0] | i_table_rdata[1];
    for (int l = 0; l < TREE_LANES; l++) begin
      rdata = rdata | i_host_rdata[l];
    end
  end

  always_ff @(posedge i_clk) begin
    rsp_rdata_r <= rdata;
  end

  always_comb begin
    o_tbl_rsp.valid = rsp_valid_r;
    o_tbl_rsp.err   = rsp_err_r;
    o_tbl_rsp.rdata = rsp_rdata_r;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Lane reads seen one clock late, for the read data check
  logic [TREE_LANES-1:0] lane_read_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_read_r <= '0;
    end else begin
      lane_read_r <= lane_read;
    end
  end

  a_rsp_follows_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tbl_req.valid |-> ##3 o_tbl_rsp.valid);

  a_rsp_has_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tbl_rsp.valid |-> $past(
    i_tbl_req.valid, 3
  ));

  // A node write needs its lane for the request clock and the next
  a_req_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tbl_req.valid |=> !i_tbl_req.valid);

  a_one_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tbl_req.valid |-> $onehot0(
    {
      decode_node,
      decode_leaf,
      decode_class,
      global_decode.base,
      global_decode.cut_thr,
      global_decode.cut_cfg,
      global_decode.trig_lo,
      global_decode.trig_hi,
      global_decode.trig_mode,
      global_decode.prescale,
      global_decode.track
    }
  ));

  a_one_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(lane_req));

  for (genvar l = 0; l < TREE_LANES; l++) begin : g_check_lane
    a_lane_req_apart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) lane_req[l] |=> !lane_req[l]);

    a_lane_req_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) lane_req[l] |=> $stable(
      {o_host_write[l], o_host_bank[l], o_host_addr[l], o_host_node_word[l], o_host_wdata[l]}
    ));

    a_lane_rdata_quiet :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !lane_read_r[l] |-> (i_host_rdata[l] == '0));
  end
`endif

endmodule
