// =============================================================================
// tb_align_stim_pkg.sv : marker and lane stimulus builder
// =============================================================================

package tb_align_stim_pkg;

  import gv_pkg::*;
  import tb_align_model_pkg::*;

  // ===========================================================================
  // Random source, xorshift64*
  // ===========================================================================

  class tb_rng;
    logic [63:0] state;

    function new(int unsigned seed);
      state = {32'h9E3779B9, seed} ^ 64'h7F4A_7C15_0000_0000;
      if (state == '0) state = 64'd1;
      repeat (8) void'(next64());
    endfunction

    function logic [63:0] next64();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int unsigned below(int unsigned n);
      logic [63:0] r;
      r = next64();
      return 32'(r[63:32] % 64'(n));
    endfunction

    function int range(int low, int high);
      return low + int'(below(32'(high - low + 1)));
    endfunction

    function bit percent(int p);
      return int'(below(100)) < p;
    endfunction
  endclass

  // ===========================================================================
  // Edge-indexed stimulus of one scenario
  // ===========================================================================

  class tb_stim;
    cyc_t  cyc       [        $];
    int    lane_free [LANES_MAX];
    int    obj_lanes;
    int    lanes;
    logic  run_val;
    tb_rng rng;

    function new(tb_rng rng, logic run_val, int obj_lanes);
      this.rng       = rng;
      this.run_val   = run_val;
      this.obj_lanes = obj_lanes;
      lanes          = lane_total(obj_lanes);
      foreach (lane_free[l]) lane_free[l] = 0;
    endfunction

    // Make edges 0 to n-1 exist. Fields that no strobe qualifies carry noise.
    function void grow(int n);
      while (cyc.size() < n) begin
        cyc_t        x;
        logic [63:0] noise;
        noise    = rng.next64();
        x        = '0;
        x.rst_n  = 1'b1;
        x.run_en = run_val;
        x.tag    = noise[TAG_W-1:0];
        x.bank   = noise[32];
        for (int l = 0; l < lanes; l++) x.start[l] = noise[64-lanes+l];
        for (int l = 0; l < lanes; l++) x.data[l] = rng.next64();
        cyc.push_back(x);
      end
    endfunction

    function int length();
      return cyc.size();
    endfunction

    function void pad(int n);
      grow(cyc.size() + n);
    endfunction

    // RUN_EN takes value v from edge at onwards
    function void run_from(int at, logic v);
      grow(at);
      for (int k = at; k < cyc.size(); k++) cyc[k].run_en = v;
      run_val = v;
    endfunction

    function void reset_at(int at, int len);
      grow(at + len);
      for (int k = at; k < at + len; k++) cyc[k].rst_n = 1'b0;
    endfunction

    function void marker(int at, logic [TAG_W-1:0] tag, logic bank);
      grow(at + 1);
      cyc[at].marker = 1'b1;
      cyc[at].tag    = tag;
      cyc[at].bank   = bank;
    endfunction

    function void word(int lane, int at, logic start, logic [LANE_W-1:0] data);
      grow(at + 1);
      if (cyc[at].valid[lane]) $fatal(1, "stimulus: lane %0d edge %0d used twice", lane, at);
      cyc[at].valid[lane] = 1'b1;
      cyc[at].start[lane] = start;
      cyc[at].data[lane]  = data;
      if (at + 1 > lane_free[lane]) lane_free[lane] = at + 1;
    endfunction

    function logic [LANE_W-1:0] next_word();
      return rng.next64();
    endfunction

    function bit dense(int lane);
      return is_dense(obj_lanes, lane);
    endfunction

    // Frame of the lane's format with random objects, right lane and CRC
    function frame_t frame(int lane, logic [TAG_W-1:0] tag);
      if (dense(lane)) return dense_frame(lane, tag);
      return std_frame(lane, tag);
    endfunction

    function frame_t std_frame(int lane, logic [TAG_W-1:0] tag);
      frame_t f;
      for (int w = 0; w < OBJ_WORDS; w++) f[w] = next_word();
      f[OBJ_WORDS] = {tag, 4'(lane), 28'd0, 16'd0};
      return seal(f);
    endfunction

    function frame_t dense_frame(int lane, logic [TAG_W-1:0] tag);
      frame_t f;
      for (int w = 0; w < FRAME_WORDS; w++) f[w] = next_word();
      return dense_seal(dense_set_tag(f, tag), lane);
    endfunction

    function frame_t seal(frame_t f);
      f[OBJ_WORDS][15:0] = frame_crc(f);
      return f;
    endfunction

    function frame_t dense_set_tag(frame_t f, logic [TAG_W-1:0] tag);
      for (int w = 0; w < 4; w++) f[w][19:16] = tag[15-4*w-:4];
      return f;
    endfunction

    // CRC nibbles for the given lane number
    function frame_t dense_seal(frame_t f, int lane);
      logic [15:0] crc;
      crc = dense_crc(f, lane);
      for (int w = 0; w < 4; w++) f[4+w][19:16] = crc[15-4*w-:4];
      return f;
    endfunction

    // New tag and lane field of a frame for the given lane. A dense frame has
    // no lane field and is sealed for lane_field instead.
    function frame_t retag(int lane, frame_t f, logic [TAG_W-1:0] tag, logic [3:0] lane_field);
      if (dense(lane)) return dense_seal(dense_set_tag(f, tag), int'(lane_field));
      f[OBJ_WORDS][63:44] = {tag, lane_field};
      return seal(f);
    endfunction

    // Nibble n of the tag changed, sealed again or not
    function frame_t tag_nibble(int lane, frame_t f, int n, bit reseal);
      f[n][19:16] = f[n][19:16] ^ 4'(rng.range(1, 15));
      if (reseal) f = dense_seal(f, lane);
      return f;
    endfunction

    // Standard frame that also passes the dense CRC of its lane, with dense_tag
    // in bits 19:16 of words 0 to 3. Bits 15:0 of words 0 and 1 are solved for
    // over GF(2), because both CRCs are affine in them. The polynomial has the
    // factor x + 1, so the dense check of a sealed standard frame keeps the
    // parity of the lane number. Only a lane number with an even count of ones
    // can match.
    function frame_t std_dense_match(int lane, logic [TAG_W-1:0] tag, logic [TAG_W-1:0] dense_tag);
      frame_t        base;
      frame_t        f;
      logic   [15:0] target;
      logic   [15:0] basis     [16];
      logic   [31:0] basis_mask[16];
      logic   [15:0] v;
      logic   [31:0] m;
      base   = seal(dense_set_tag(std_frame(lane, tag), dense_tag));
      target = dense_crc(base, lane) ^ dense_crc_field(base);
      foreach (basis[b]) basis[b] = '0;
      for (int i = 0; i < 32; i++) begin
        f = base;
        f[i/16][i%16] = !f[i/16][i%16];
        f = seal(f);
        v = dense_crc(f, lane) ^ dense_crc_field(f) ^ target;
        m = 32'(1) << i;
        for (int b = 15; b >= 0; b--) begin
          if (v[b]) begin
            if (basis[b] == '0) begin
              basis[b]      = v;
              basis_mask[b] = m;
              break;
            end
            v = v ^ basis[b];
            m = m ^ basis_mask[b];
          end
        end
      end
      v = target;
      m = '0;
      for (int b = 15; b >= 0; b--) begin
        if (v[b]) begin
          if (basis[b] == '0) $fatal(1, "stimulus: no dense match for lane %0d", lane);
          v = v ^ basis[b];
          m = m ^ basis_mask[b];
        end
      end
      f = base;
      for (int i = 0; i < 32; i++) if (m[i]) f[i/16][i%16] = !f[i/16][i%16];
      f = seal(f);
      if (dense_crc(f, lane) != dense_crc_field(f) || frame_crc(f) != f[OBJ_WORDS][15:0])
        $fatal(1, "stimulus: dense match failed on lane %0d", lane);
      return f;
    endfunction

    // One CRC nibble of a dense frame changed
    function frame_t crc_nibble(frame_t f);
      int n;
      n = rng.range(4, 7);
      f[n][19:16] = f[n][19:16] ^ 4'(rng.range(1, 15));
      return f;
    endfunction

    // Release 1.1 trailer: lane number in bits 47:45, so the field reads 2n
    function frame_t legacy(frame_t f, int lane);
      f[OBJ_WORDS][47:44] = {3'(lane), 1'b0};
      return seal(f);
    endfunction

    function frame_t flip(frame_t f);
      int w;
      int b;
      w = rng.range(0, FRAME_WORDS - 1);
      b = rng.range(0, LANE_W - 1);
      f[w][b] = !f[w][b];
      return f;
    endfunction

    // Words go out from max(start, lane free), with gaps idle edges spread
    // over the frame, and stop before edge limit. Returns the trailer edge.
    function int place(int lane, int start, frame_t f, int gaps, int limit = 32'h7FFF_FFFF);
      int at;
      int gap_after[FRAME_WORDS];
      foreach (gap_after[w]) gap_after[w] = 0;
      repeat (gaps) gap_after[rng.below(FRAME_WORDS-1)]++;
      at = (start > lane_free[lane]) ? start : lane_free[lane];
      for (int w = 0; w < FRAME_WORDS; w++) begin
        if (at < limit) word(lane, at, w == 0, f[w]);
        if (w < FRAME_WORDS - 1) at += 1 + gap_after[w];
      end
      return at;
    endfunction

    // Fragment of n words with no trailer
    function void fragment(int lane, int at, int n);
      for (int w = 0; w < n; w++) word(lane, at + w, w == 0, next_word());
    endfunction
  endclass

endpackage
