// =============================================================================
// gv_readout.sv : decision record FIFO and DAQ stream
// =============================================================================

module gv_readout
  import gv_pkg::*;
(
  input  logic                            i_clk,
  input  logic                            i_rst_n,
  input  logic                            i_rec_valid,
  input  decision_rec_t                   i_rec,
  input  logic          [  EVT_NUM_W-1:0] i_rec_number,
  input  logic          [DAQ_COUNT_W-1:0] i_water_high,
  input  logic          [DAQ_COUNT_W-1:0] i_water_low,
  input  logic                            i_cnt_clr,
  output logic          [      DAQ_W-1:0] o_tdata,
  output logic                            o_tvalid,
  input  logic                            i_tready,
  output logic                            o_tlast,
  output logic                            o_busy,
  output logic                            o_held_busy,
  output logic          [DAQ_COUNT_W-1:0] o_held,
  output logic          [      CNT_W-1:0] o_drops
);

  localparam int unsigned WORDS = DAQ_RECORDS * REC_BEATS;
  localparam int unsigned WORD_ADDR_W = $clog2(WORDS);
  localparam int unsigned WORD_COUNT_W = $clog2(WORDS + 1);
  localparam int unsigned BEAT_W = $clog2(REC_BEATS);
  localparam logic [WORD_ADDR_W-1:0] WORD_LAST = WORD_ADDR_W'(WORDS - 1);
  localparam logic [BEAT_W-1:0] BEAT_LAST = BEAT_W'(REC_BEATS - 1);
  localparam logic [DAQ_COUNT_W-1:0] HELD_MAX = DAQ_COUNT_W'(DAQ_RECORDS);

  function automatic logic [WORD_ADDR_W-1:0] next_word(input logic [WORD_ADDR_W-1:0] word);
    return (word == WORD_LAST) ? '0 : word + 1'b1;
  endfunction

  // ===========================================================================
  // Held records and drops
  // ===========================================================================

  // A record is held from its arrival to the handshake of its last beat
  logic                   arrive;
  logic                   drop;
  logic                   leave;
  logic [DAQ_COUNT_W-1:0] held_r;
  logic [DAQ_COUNT_W-1:0] held_nxt;
  logic                   busy_r;
  logic [      CNT_W-1:0] drops_r;
  logic                   head_valid_r;
  logic                   head_last_r;

  assign arrive   = i_rec_valid && (held_r != HELD_MAX);
  assign drop     = i_rec_valid && (held_r == HELD_MAX);
  assign leave    = head_valid_r && head_last_r && i_tready;
  assign held_nxt = held_r + DAQ_COUNT_W'(arrive) - DAQ_COUNT_W'(leave);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
      busy_r <= 1'b0;
    end else begin
      held_r <= held_nxt;
      if (held_nxt >= i_water_high) begin
        busy_r <= 1'b1;
      end else if (held_nxt <= i_water_low) begin
        busy_r <= 1'b0;
      end
    end
  end

  // Clear wins over a drop at the same edge
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_cnt_clr) begin
      drops_r <= '0;
    end else if (drop) begin
      drops_r <= drops_r + 1'b1;
    end
  end

  assign o_held = held_r;
  assign o_busy = busy_r && i_rst_n;
  assign o_held_busy = busy_r;
  assign o_drops = drops_r;

  // ===========================================================================
  // Record write
  // ===========================================================================

  // Beat 0 is written at the arrival edge and beats 1 to 3 on the next three
  // edges. The record and its number hold until the next record, which is at
  // least 8 clocks later, so they are not copied here. The RAM is never
  // enabled in reset, where the pointers can still be out of range.
  logic                   write_more_r;
  logic [     BEAT_W-1:0] write_beat_r;
  logic [     BEAT_W-1:0] write_beat;
  logic                   ram_we;
  logic [WORD_ADDR_W-1:0] write_word_r;
  logic [      DAQ_W-1:0] ram_wdata;

  assign write_beat = write_more_r ? write_beat_r : '0;
  assign ram_we     = i_rst_n && (arrive || write_more_r);
  assign ram_wdata  = rec_beat(i_rec, i_rec_number, int'(write_beat));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_more_r <= 1'b0;
      write_beat_r <= '0;
      write_word_r <= '0;
    end else begin
      if (ram_we) begin
        write_word_r <= next_word(write_word_r);
        write_beat_r <= write_beat + 1'b1;
        write_more_r <= (write_beat != BEAT_LAST);
      end
    end
  end

  // ===========================================================================
  // Beat read
  // ===========================================================================

  // Read data is taken at the edge after its read, into the head or the
  // second place of a two-beat output queue, so nothing relies on the RAM
  // holding its output. A read is started only when the queue will have room
  // for it after this edge.
  logic                    ram_re;
  logic [ WORD_ADDR_W-1:0] read_word_r;
  logic [      BEAT_W-1:0] read_beat_r;
  logic [WORD_COUNT_W-1:0] words_r;
  logic [       DAQ_W-1:0] ram_rdata;
  logic                    fetch_r;
  logic                    fetch_last_r;

  logic                    pop;
  logic                    head_valid_nxt;
  logic                    second_valid_nxt;
  logic [       DAQ_W-1:0] head_data_r;
  logic                    second_valid_r;
  logic [       DAQ_W-1:0] second_data_r;
  logic                    second_last_r;

  assign pop = head_valid_r && i_tready;

  always_comb begin
    head_valid_nxt   = head_valid_r;
    second_valid_nxt = second_valid_r;
    if (pop) begin
      head_valid_nxt   = second_valid_r || fetch_r;
      second_valid_nxt = second_valid_r && fetch_r;
    end else if (fetch_r) begin
      head_valid_nxt   = 1'b1;
      second_valid_nxt = head_valid_r;
    end
  end

  assign ram_re = i_rst_n && (words_r != '0) && !(head_valid_nxt && second_valid_nxt);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_word_r    <= '0;
      read_beat_r    <= '0;
      words_r        <= '0;
      fetch_r        <= 1'b0;
      fetch_last_r   <= 1'b0;
      head_valid_r   <= 1'b0;
      second_valid_r <= 1'b0;
    end else begin
      words_r <= words_r + WORD_COUNT_W'(ram_we) - WORD_COUNT_W'(ram_re);
      fetch_r <= ram_re;
      if (ram_re) begin
        read_word_r  <= next_word(read_word_r);
        read_beat_r  <= (read_beat_r == BEAT_LAST) ? '0 : read_beat_r + 1'b1;
        fetch_last_r <= (read_beat_r == BEAT_LAST);
      end
      head_valid_r   <= head_valid_nxt;
      second_valid_r <= second_valid_nxt;
    end
  end

  // Output queue data
  always_ff @(posedge i_clk) begin
    if (pop && second_valid_r) begin
      head_data_r <= second_data_r;
      head_last_r <= second_last_r;
    end else if (fetch_r && (pop || !head_valid_r)) begin
      head_data_r <= ram_rdata;
      head_last_r <= fetch_last_r;
    end
    if (fetch_r && second_valid_nxt) begin
      second_data_r <= ram_rdata;
      second_last_r <= fetch_last_r;
    end
  end

  gv_ram_1r1w #(
    .DEPTH(WORDS),
    .WIDTH(DAQ_W)
  ) u_ram (
    .i_clk  (i_clk),
    .i_re   (ram_re),
    .i_raddr(read_word_r),
    .o_rdata(ram_rdata),
    .i_we   (ram_we),
    .i_waddr(write_word_r),
    .i_wdata(ram_wdata)
  );

  assign o_tvalid = head_valid_r && i_rst_n;
  assign o_tdata  = o_tvalid ? head_data_r : '0;
  assign o_tlast  = o_tvalid && head_last_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  // Stream
  a_tvalid_held :
  assert property (o_tvalid && !i_tready |=> o_tvalid);

  a_tdata_stable :
  assert property (o_tvalid && !i_tready |=> $stable(o_tdata) && $stable(o_tlast));

  a_idle_zero :
  assert property (@(posedge i_clk) disable iff (1'b0) !o_tvalid |-> (o_tdata == '0) && !o_tlast);

  a_quiet_in_reset :
  assert property (@(posedge i_clk) disable iff (1'b0) !i_rst_n |-> !o_tvalid && !o_busy);

  a_known :
  assert property (!$isunknown({o_tvalid, o_tlast, o_busy, o_held}));

  // Records and words
  a_rec_spacing :
  assert property (i_rec_valid |-> !write_more_r);

  a_rec_held :
  assert property (write_more_r |-> $stable(i_rec) && $stable(i_rec_number));

  a_held_range :
  assert property (held_r <= HELD_MAX);

  a_no_underflow :
  assert property (leave |-> (held_r != '0));

  a_read_written :
  assert property (ram_re |-> (words_r != '0));

  a_words_range :
  assert property (words_r <= WORD_COUNT_W'(WORDS));

  a_queue_room :
  assert property (fetch_r |-> !(head_valid_r && second_valid_r && !pop));

  a_queue_order :
  assert property (second_valid_r |-> head_valid_r);

  a_busy_set :
  assert property (held_nxt >= i_water_high |=> o_busy);

  a_busy_clear :
  assert property ((held_nxt <= i_water_low) && (held_nxt < i_water_high) |=> !o_busy);

  // A record that arrives with nothing held is on the port three edges later
  a_present_bound :
  assert property (arrive && (held_r == '0) |-> ##3 o_tvalid);

  // Every taken record is the oldest one held, whole and in beat order
  localparam int unsigned SHADOW_W = $clog2(DAQ_RECORDS);
  localparam int unsigned NUMBER_BEAT = 2;

  logic [DAQ_RECORDS-1:0][EVT_NUM_W-1:0] shadow_number_r;
  logic [   SHADOW_W-1:0]                shadow_in_r;
  logic [   SHADOW_W-1:0]                shadow_out_r;
  logic [     BEAT_W-1:0]                out_beat_r;
  logic [   SHADOW_W-1:0]                shadow_used;

  assign shadow_used = shadow_in_r - shadow_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_in_r  <= '0;
      shadow_out_r <= '0;
      out_beat_r   <= '0;
    end else begin
      if (arrive) begin
        shadow_number_r[shadow_in_r] <= i_rec_number;
        shadow_in_r <= shadow_in_r + 1'b1;
      end
      if (leave) shadow_out_r <= shadow_out_r + 1'b1;
      if (pop) out_beat_r <= (out_beat_r == BEAT_LAST) ? '0 : out_beat_r + 1'b1;
    end
  end

  a_last_on_final_beat :
  assert property (o_tvalid |-> (o_tlast == (out_beat_r == BEAT_LAST)));

  a_order :
  assert property (pop && (out_beat_r == BEAT_W'(NUMBER_BEAT)) |->
    (o_tdata[95:64] == shadow_number_r[shadow_out_r]));

  a_shadow_count :
  assert property ((held_r == HELD_MAX) || (DAQ_COUNT_W'(shadow_used) == held_r));
`endif

endmodule
