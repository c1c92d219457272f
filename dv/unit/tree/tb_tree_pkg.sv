// =============================================================================
// tb_tree_pkg.sv : table model, tree walk and checks
// =============================================================================

package tb_tree_pkg;
  import gv_pkg::*;

  localparam int NODE_SLOTS = 64;
  localparam int LEAF_ROWS = 32;
  localparam int EVT_SLOTS = 8;

  // Lane result (marker + 53) and leaf row read, in clocks after the tree start
  localparam int VALID_AFTER = 20;
  localparam int LEAF_READ_AT = 11;

  localparam int HOLD = MARKER_SPACING;
  localparam int RSP_AFTER = 3;
  localparam int REQ_SPACING = 4;
  localparam int QUIET_AFTER = 4;
  localparam int POOL = 4;
  localparam int NOISE_VECS = 16;
  localparam int HOT_FEATS = 16;
  localparam int LEAF_MAX = 32767;
  localparam int LEAF_MIN = -32768;

  // Table window, in words of the byte address divided by 4
  localparam int WIN_FIRST = 'h4000;
  localparam int WIN_LANE0 = 'h10000;
  localparam int WIN_LANE_WORDS = 2048;
  localparam int WIN_LANE_SLOTS = 32;
  localparam int WIN_TREE_WORDS = 128;
  localparam int WIN_LEAF0 = 1024;
  localparam int WIN_CLASS = 1280;
  localparam int WIN_GLOBAL0 = 'hC000;
  localparam int WIN_BASE0 = 'hC000;
  localparam int WIN_CUT0 = 'hC040;
  localparam int WIN_TRIG0 = 'hC100;
  localparam int WIN_PRESCALE0 = 'hC200;
  // Track parameter words, mapped but never accessed by this bench
  localparam int WIN_TRACK0 = 'hC300;
  localparam int WIN_TRACK_WORDS = 8;
  localparam int WIN_GLOBAL_END = 'h10000;
  localparam int WIN_END = WIN_LANE0 + WIN_LANE_SLOTS * WIN_LANE_WORDS;

  // Node words, with the bits that a word keeps
  localparam bit [31:0] SPLIT_BITS = 32'hFFFF_FFFF;
  localparam bit [31:0] THR_BITS = 32'h81FF_FFFF;

  // Threshold values of the node compare
  localparam int THR_LOW = -16777216;
  localparam int THR_HIGH = 16777215;
  localparam int SUM_LOW = -16776960;
  localparam int SUM_HIGH = 16645890;

  typedef enum int {
    W_NODE,
    W_LEAF,
    W_CLASS,
    W_BASE,
    W_CUT_THR,
    W_CUT_CTL,
    W_TRIG_LO,
    W_TRIG_HI,
    W_TRIG_MODE,
    W_PRESCALE,
    W_REFUSED,
    W_TRACK,
    W_KINDS
  } word_kind_e;

  typedef struct {
    word_kind_e kind;
    int         lane;
    int         index;
    int         sub;
    int         half;
  } word_loc_t;

  // One node, decoded from its two words
  typedef struct {
    int fa;
    int fb;
    int wa;
    int wb;
    int thr;
    bit dflt;
  } node_fields_t;

  typedef enum int {
    N_AXIS,
    N_OBLIQUE,
    N_MIXED
  } tree_style_e;

  typedef enum int {
    V_RANDOM,
    V_EDGE,
    V_INVALID,
    V_EXTREME
  } vec_mode_e;

  typedef struct {
    bit          write;
    int          addr;
    logic [31:0] data;
  } host_op_t;

  // ===========================================================================
  // Bench state, reference model and per-edge checks
  // ===========================================================================

  class tree_bench #(
    int unsigned TREE_LANES    = 4,
    bit          MULTICLASS_EN = 1'b1,
    int unsigned FULL_EVENTS   = 2000
  );

    string name;

    // Outputs of the units, sampled at the current edge
    tbl_rsp_t s_tbl_rsp;
    logic s_evt_bank;
    logic [TREE_LANES-1:0][LEVELS-1:0] s_rd_en;
    logic [TREE_LANES-1:0][LEVELS-1:0] s_rd_bank;
    logic [TREE_LANES-1:0][LEVELS-1:0][NODE_ADDR_W-1:0] s_rd_addr;
    logic [TREE_LANES-1:0] s_leaf_rd_en;
    logic [TREE_LANES-1:0] s_leaf_rd_bank;
    logic [TREE_LANES-1:0][NODE_ADDR_W-1:0] s_leaf_rd_addr;
    logic [TREE_LANES-1:0][1:0][TREES_PER_LANE-1:0][CLASS_W-1:0] s_class;
    logic [1:0][N_CLASS-1:0][SCORE_W-1:0] s_base;
    cut_t [1:0][N_CUTS-1:0] s_cut;
    trig_t [1:0][N_TRIG-1:0] s_trig;
    logic [1:0][N_TRIG-1:0][PRESCALE_W-1:0] s_prescale;
    logic [TREE_LANES-1:0] s_lane_valid;
    lane_sum_t [TREE_LANES-1:0] s_lane_sum;

    // Inputs of the units for the next edge
    logic d_rst_n;
    logic d_bank_sel;
    logic last_bank_sel;
    logic last_rst_n;
    tbl_req_t d_tbl_req;
    logic [TAG_W-1:0] d_evt_tag;
    logic d_start_early;
    logic d_start_bank;
    feat_vec_t [LEVELS-1:0] d_feat;

    // ===========================================================================
    // Random source
    // ===========================================================================

    longint unsigned rng_state;

    function int unsigned rnd32();
      rng_state = rng_state ^ (rng_state << 13);
      rng_state = rng_state ^ (rng_state >> 7);
      rng_state = rng_state ^ (rng_state << 17);
      return rng_state[63:32];
    endfunction

    function int rnd_range(input int low, input int high);
      return low + int'(rnd32() % 32'(high - low + 1));
    endfunction

    function bit chance(input int percent);
      return int'(rnd32() % 100) < percent;
    endfunction

    // ===========================================================================
    // Table model, both banks
    // ===========================================================================

    logic [31:0] m_node       [2] [TREE_LANES] [TREES_PER_LANE] [NODE_SLOTS] [2];
    logic [31:0] m_leaf       [2] [TREE_LANES] [TREES_PER_LANE] [ LEAF_ROWS];
    logic [15:0] m_class      [2] [TREE_LANES];
    logic [23:0] m_base       [2] [   N_CLASS];
    logic [23:0] m_cut_thr    [2] [    N_CUTS];
    logic [ 9:0] m_cut_ctl    [2] [    N_CUTS];
    logic [31:0] m_trig_lo    [2] [    N_TRIG];
    logic [31:0] m_trig_hi    [2] [    N_TRIG];
    logic        m_trig_mode  [2] [    N_TRIG];
    logic [15:0] m_prescale   [2] [    N_TRIG];

    // Depth each tree was built with, -1 once a single node was overwritten
    int          m_depth      [2] [TREE_LANES] [TREES_PER_LANE];
    bit          bank_known   [2];
    int          unknown_words[2];

    // Nodes rewritten word by word, by bank, lane, tree and heap index
    bit          m_merged     [2] [TREE_LANES] [TREES_PER_LANE] [NODE_SLOTS];

    function word_loc_t decode(input int word);
      word_loc_t loc;
      int        offset;
      loc.kind  = W_REFUSED;
      loc.lane  = 0;
      loc.index = 0;
      loc.sub   = 0;
      loc.half  = 0;
      if (word >= WIN_LANE0 && word < WIN_END) begin
        loc.lane = (word - WIN_LANE0) / WIN_LANE_WORDS;
        offset   = (word - WIN_LANE0) % WIN_LANE_WORDS;
        if (loc.lane >= int'(TREE_LANES)) return loc;
        if (offset < WIN_LEAF0) begin
          loc.index = offset / WIN_TREE_WORDS;
          loc.sub   = (offset % WIN_TREE_WORDS) / 2;
          loc.half  = offset % 2;
          if (loc.sub < NODE_SLOTS - 1) loc.kind = W_NODE;
        end else if (offset < WIN_CLASS) begin
          loc.index = (offset - WIN_LEAF0) / LEAF_ROWS;
          loc.sub   = (offset - WIN_LEAF0) % LEAF_ROWS;
          loc.kind  = W_LEAF;
        end else if (offset == WIN_CLASS) begin
          loc.kind = W_CLASS;
        end
      end else if (word >= WIN_BASE0 && word < WIN_BASE0 + int'(N_CLASS)) begin
        loc.kind  = W_BASE;
        loc.index = word - WIN_BASE0;
      end else if (word >= WIN_CUT0 && word < WIN_CUT0 + 2 * int'(N_CUTS)) begin
        loc.index = (word - WIN_CUT0) / 2;
        loc.kind  = ((word - WIN_CUT0) % 2 == 0) ? W_CUT_THR : W_CUT_CTL;
      end else if (word >= WIN_TRIG0 && word < WIN_TRIG0 + 4 * int'(N_TRIG)) begin
        loc.index = (word - WIN_TRIG0) / 4;
        case ((word - WIN_TRIG0) % 4)
          0:       loc.kind = W_TRIG_LO;
          1:       loc.kind = W_TRIG_HI;
          2:       loc.kind = W_TRIG_MODE;
          default: loc.kind = W_REFUSED;
        endcase
      end else if (word >= WIN_PRESCALE0 && word < WIN_PRESCALE0 + int'(N_TRIG)) begin
        loc.kind  = W_PRESCALE;
        loc.index = word - WIN_PRESCALE0;
      end else if (word >= WIN_TRACK0 && word < WIN_TRACK0 + WIN_TRACK_WORDS) begin
        loc.kind  = W_TRACK;
        loc.index = word - WIN_TRACK0;
      end
      return loc;
    endfunction

    function logic [31:0] model_read(input bit bank, input int word);
      word_loc_t loc;
      loc = decode(word);
      case (loc.kind)
        W_NODE:      return m_node[bank][loc.lane][loc.index][loc.sub][loc.half];
        W_LEAF:      return m_leaf[bank][loc.lane][loc.index][loc.sub];
        W_CLASS:     return {16'h0000, m_class[bank][loc.lane]};
        W_BASE:      return {8'h00, m_base[bank][loc.index]};
        W_CUT_THR:   return {8'h00, m_cut_thr[bank][loc.index]};
        W_CUT_CTL:   return {22'h0, m_cut_ctl[bank][loc.index]};
        W_TRIG_LO:   return m_trig_lo[bank][loc.index];
        W_TRIG_HI:   return m_trig_hi[bank][loc.index];
        W_TRIG_MODE: return {31'h0, m_trig_mode[bank][loc.index]};
        W_PRESCALE:  return {16'h0000, m_prescale[bank][loc.index]};
        default:     return 32'h0;
      endcase
    endfunction

    // Class words and base scores 1 to 3 ignore writes without multi-class
    function void model_write(input bit bank, input int word, input logic [31:0] data);
      word_loc_t loc;
      loc = decode(word);
      case (loc.kind)
        W_NODE: begin
          m_node[bank][loc.lane][loc.index][loc.sub][loc.half] =
            data & (loc.half == 1 ? THR_BITS : SPLIT_BITS);
        end
        W_LEAF:      m_leaf[bank][loc.lane][loc.index][loc.sub] = data;
        W_CLASS:     if (MULTICLASS_EN) m_class[bank][loc.lane] = data[15:0];
        W_BASE:      if (MULTICLASS_EN || loc.index == 0) m_base[bank][loc.index] = data[23:0];
        W_CUT_THR:   m_cut_thr[bank][loc.index] = data[23:0];
        W_CUT_CTL:   m_cut_ctl[bank][loc.index] = data[9:0];
        W_TRIG_LO:   m_trig_lo[bank][loc.index] = data;
        W_TRIG_HI:   m_trig_hi[bank][loc.index] = data;
        W_TRIG_MODE: m_trig_mode[bank][loc.index] = data[0];
        W_PRESCALE:  m_prescale[bank][loc.index] = data[15:0];
        default:     ;
      endcase
    endfunction

    function void init_model();
      for (int b = 0; b < 2; b++) begin
        for (int l = 0; l < int'(TREE_LANES); l++) begin
          m_class[b][l] = '0;
          for (int t = 0; t < int'(TREES_PER_LANE); t++) begin
            m_depth[b][l][t] = -1;
            for (int h = 0; h < NODE_SLOTS; h++) begin
              m_node[b][l][t][h][0] = '0;
              m_node[b][l][t][h][1] = '0;
              m_merged[b][l][t][h]  = 1'b0;
            end
            for (int r = 0; r < LEAF_ROWS; r++) m_leaf[b][l][t][r] = '0;
          end
        end
        for (int c = 0; c < int'(N_CLASS); c++) m_base[b][c] = '0;
        for (int j = 0; j < int'(N_CUTS); j++) begin
          m_cut_thr[b][j] = '0;
          m_cut_ctl[b][j] = '0;
        end
        for (int i = 0; i < int'(N_TRIG); i++) begin
          m_trig_lo[b][i]   = '0;
          m_trig_hi[b][i]   = '0;
          m_trig_mode[b][i] = 1'b0;
          m_prescale[b][i]  = '0;
        end
      end
    endfunction

    function int node_word(input int lane, input int tree, input int heap, input int half);
      return WIN_LANE0 + lane * WIN_LANE_WORDS + WIN_TREE_WORDS * tree + 2 * heap + half;
    endfunction

    function int leaf_word(input int lane, input int tree, input int row);
      return WIN_LANE0 + lane * WIN_LANE_WORDS + WIN_LEAF0 + LEAF_ROWS * tree + row;
    endfunction

    function int class_word(input int lane);
      return WIN_LANE0 + lane * WIN_LANE_WORDS + WIN_CLASS;
    endfunction

    function node_fields_t node_fields(input bit bank, input int lane, input int tree,
                                       input int heap);
      node_fields_t nd;
      logic [31:0] split;
      logic [31:0] thr;
      split   = m_node[bank][lane][tree][heap][0];
      thr     = m_node[bank][lane][tree][heap][1];
      nd.fa   = int'(split[7:0]);
      nd.fb   = int'(split[15:8]);
      nd.wa   = int'($signed(split[23:16]));
      nd.wb   = int'($signed(split[31:24]));
      nd.thr  = int'($signed(thr[24:0]));
      nd.dflt = thr[31];
      return nd;
    endfunction

    // ===========================================================================
    // Event slots and the reference walk
    // ===========================================================================

    bit               slot_live          [ EVT_SLOTS];
    int               slot_start         [ EVT_SLOTS];
    bit               slot_bank          [ EVT_SLOTS];
    feat_vec_t        slot_vec           [ EVT_SLOTS];
    lane_sum_t        slot_exp           [ EVT_SLOTS] [TREE_LANES];
    int               slot_path          [ EVT_SLOTS] [TREE_LANES] [TREES_PER_LANE] [LEVELS];
    int               slot_leaf_idx      [ EVT_SLOTS] [TREE_LANES] [TREES_PER_LANE];
    logic      [15:0] slot_leaf          [ EVT_SLOTS] [TREE_LANES] [TREES_PER_LANE];
    int               slot_next;

    // Coverage tallies
    longint           cov_equal;
    longint           cov_below;
    longint           cov_above;
    longint           cov_dflt_left;
    longint           cov_dflt_right;
    longint           cov_unused_invalid;
    longint           cov_limit_equal;
    longint           cov_always_left;
    longint           cov_always_right;
    longint           cov_weight_min;
    longint           cov_weight_max;
    longint           cov_zero_weights;
    longint           cov_axis;
    longint           cov_oblique;
    longint           cov_merged_visits;
    longint           cov_past_vector;
    longint           cov_track_group;
    int               cov_merge_words    [    LEVELS];
    int               cov_merge_reads;
    longint           cov_depth          [LEVELS + 1];
    longint           cov_leaf_extreme;
    int               cov_events;
    int               cov_bank_events    [         2];
    int               cov_back_to_back;
    int               cov_invalid_events;
    int               cov_mid_resets;
    int               cov_abandoned;
    int               cov_first_access;
    int               cov_first_start;
    int               cov_window_checks;
    int               cov_reads          [   W_KINDS];
    int               cov_writes         [   W_KINDS];
    int               cov_ignored;
    int               cov_traffic_writes;
    longint           cov_port_checks;

    function void init_coverage();
      cov_equal          = 0;
      cov_below          = 0;
      cov_above          = 0;
      cov_dflt_left      = 0;
      cov_dflt_right     = 0;
      cov_unused_invalid = 0;
      cov_limit_equal    = 0;
      cov_always_left    = 0;
      cov_always_right   = 0;
      cov_weight_min     = 0;
      cov_weight_max     = 0;
      cov_zero_weights   = 0;
      cov_axis           = 0;
      cov_oblique        = 0;
      cov_merged_visits  = 0;
      cov_past_vector    = 0;
      cov_track_group    = 0;
      cov_merge_reads    = 0;
      for (int k = 0; k < int'(LEVELS); k++) cov_merge_words[k] = 0;
      cov_leaf_extreme   = 0;
      cov_events         = 0;
      cov_back_to_back   = 0;
      cov_invalid_events = 0;
      cov_mid_resets     = 0;
      cov_abandoned      = 0;
      cov_first_access   = 0;
      cov_first_start    = 0;
      cov_window_checks  = 0;
      cov_ignored        = 0;
      cov_traffic_writes = 0;
      cov_port_checks    = 0;
      for (int d = 0; d <= int'(LEVELS); d++) cov_depth[d] = 0;
      for (int b = 0; b < 2; b++) cov_bank_events[b] = 0;
      for (int k = 0; k < int'(W_KINDS); k++) begin
        cov_reads[k]  = 0;
        cov_writes[k] = 0;
      end
    endfunction

    // Entry of a feature index, indices past the vector select a never-valid entry
    function feat_t entry(input int slot, input int index);
      feat_t none;
      none.valid = 1'b0;
      none.key   = '0;
      if (index >= int'(N_FEAT)) return none;
      return slot_vec[slot][index];
    endfunction

    function void eval_event(input int slot);
      bit     bank;
      longint acc  [N_CLASS];
      bank = slot_bank[slot];
      for (int l = 0; l < int'(TREE_LANES); l++) begin
        for (int c = 0; c < int'(N_CLASS); c++) acc[c] = 0;
        for (int t = 0; t < int'(TREES_PER_LANE); t++) begin
          int          n;
          int          leaf_idx;
          logic [15:0] leaf;
          logic [31:0] row;
          int          cls;
          n = 0;
          for (int k = 0; k < int'(LEVELS); k++) begin
            int           heap;
            node_fields_t nd;
            feat_t        fa;
            feat_t        fb;
            bit           used_a;
            bit           used_b;
            bit           right;
            longint       sum;
            heap = (1 << k) - 1 + n;
            nd = node_fields(bank, l, t, heap);
            fa = entry(slot, nd.fa);
            fb = entry(slot, nd.fb);
            slot_path[slot][l][t][k] = n;
            if ((nd.wa != 0 && nd.fa >= int'(N_FEAT)) || (nd.wb != 0 && nd.fb >= int'(N_FEAT))) begin
              cov_past_vector++;
            end
            if ((nd.wa != 0 && nd.fa >= int'(F_TRACK0) && nd.fa < int'(N_FEAT) && fa.valid) ||
                (nd.wb != 0 && nd.fb >= int'(F_TRACK0) && nd.fb < int'(N_FEAT) && fb.valid)) begin
              cov_track_group++;
            end
            used_a = (nd.wa != 0);
            used_b = (nd.wb != 0);
            sum = longint'(nd.wa) * longint'(fa.key) + longint'(nd.wb) * longint'(fb.key);
            if ((used_a && !fa.valid) || (used_b && !fb.valid)) begin
              right = nd.dflt;
              if (right) cov_dflt_right++;
              else cov_dflt_left++;
            end else begin
              right = (sum >= longint'(nd.thr));
              if (sum == longint'(nd.thr)) cov_equal++;
              if (sum + 1 == longint'(nd.thr)) cov_below++;
              if (sum == longint'(nd.thr) + 1) cov_above++;
              if ((!used_a && !fa.valid) || (!used_b && !fb.valid)) cov_unused_invalid++;
              if (sum == longint'(nd.thr) && (nd.thr == SUM_LOW || nd.thr == SUM_HIGH)) begin
                cov_limit_equal++;
              end
              if (nd.thr == THR_HIGH) cov_always_left++;
              if (nd.thr == THR_LOW && (used_a || used_b)) cov_always_right++;
            end
            if (nd.wa == -128 || nd.wb == -128) cov_weight_min++;
            if (nd.wa == 127 || nd.wb == 127) cov_weight_max++;
            if (!used_a && !used_b) cov_zero_weights++;
            if (nd.wa == 1 && nd.wb == 0) cov_axis++;
            if (used_a && used_b) cov_oblique++;
            if (m_merged[bank][l][t][heap]) cov_merged_visits++;
            n = 2 * n + int'(right);
          end
          leaf_idx                  = n;
          row                       = m_leaf[bank][l][t][leaf_idx/2];
          leaf                      = (leaf_idx % 2 == 1) ? row[31:16] : row[15:0];
          slot_leaf_idx[slot][l][t] = leaf_idx;
          slot_leaf[slot][l][t]     = leaf;
          if ($signed(leaf) == 16'sh7FFF || $signed(leaf) == -16'sh8000) cov_leaf_extreme++;

          // Padded levels always go right, so the low path bits must all be set
          if (m_depth[bank][l][t] >= 0) begin
            int pad;
            pad = int'(LEVELS) - m_depth[bank][l][t];
            if ((leaf_idx & ((1 << pad) - 1)) != (1 << pad) - 1) begin
              $fatal(1, "%s: testbench error, padded tree %0d of lane %0d left the right spine",
                     name, t, l);
            end
            cov_depth[m_depth[bank][l][t]]++;
          end

          cls = int'(m_class[bank][l][2*t+:2]);
          if (t < int'(TREES_PER_LANE) - 1) begin
            acc[cls] += longint'($signed(leaf));
          end else begin
            slot_exp[slot][l].last_leaf  = leaf;
            slot_exp[slot][l].last_class = CLASS_W'(cls);
          end
        end
        for (int c = 0; c < int'(N_CLASS); c++) begin
          slot_exp[slot][l].class_sum[c] = LANE_SUM_W'(acc[c]);
        end
      end
    endfunction

    // ===========================================================================
    // Stimulus pools
    // ===========================================================================

    logic      [15:0] thr_pool[    N_FEAT] [POOL];
    int               hot_feat[ HOT_FEATS];
    feat_vec_t        noise   [NOISE_VECS];

    function logic [15:0] extreme_key();
      case (rnd_range(
        0, 3
      ))
        0:       return 16'h0000;
        1:       return 16'h0001;
        2:       return 16'hFFFE;
        default: return 16'hFFFF;
      endcase
    endfunction

    function feat_vec_t make_vec(input vec_mode_e mode);
      feat_vec_t vec;
      int        density;
      density = rnd_range(0, 3) == 0 ? 50 : (rnd_range(0, 2) == 0 ? 100 : 90);
      for (int f = 0; f < int'(N_FEAT); f++) begin
        logic [15:0] key;
        bit          valid;
        case (mode)
          V_INVALID: begin
            valid = 1'b0;
          end
          V_EDGE, V_EXTREME: begin
            valid = 1'b1;
          end
          default: begin
            valid = chance(density);
          end
        endcase
        if (mode == V_EXTREME) begin
          key = extreme_key();
        end else if (mode == V_EDGE || chance(60)) begin
          key = thr_pool[f][rnd_range(0, POOL-1)] + 16'(rnd_range(-1, 1));
        end else if (chance(75)) begin
          key = 16'(rnd32());
        end else begin
          key = extreme_key();
        end
        vec[f].valid = valid;
        vec[f].key   = valid ? key : 16'h0000;
      end
      return vec;
    endfunction

    function void init_pools();
      for (int f = 0; f < int'(N_FEAT); f++) begin
        for (int i = 0; i < POOL; i++) thr_pool[f][i] = 16'(rnd32());
      end
      for (int i = 0; i < HOT_FEATS; i++) hot_feat[i] = rnd_range(0, int'(N_FEAT) - 1);
      for (int i = 0; i < NOISE_VECS; i++) begin
        for (int f = 0; f < int'(N_FEAT); f++) begin
          noise[i][f].valid = rnd32() % 2 == 0;
          noise[i][f].key   = 16'(rnd32());
        end
      end
    endfunction

    // ===========================================================================
    // Host queue and pending response
    // ===========================================================================

    host_op_t        host_q           [$];
    int              host_gap_max;
    int              next_req_edge;
    int              last_req_edge;
    bit              pend_valid;
    int              pend_due;
    bit              pend_write;
    int              pend_addr;
    bit              pend_bank;
    bit              pend_err;
    logic     [31:0] pend_rdata;
    bit              pend_check;
    logic     [31:0] pend_wdata;
    bit              unknown_map[int];
    host_op_t        restore_q        [$];

    function void push_write(input int addr, input logic [31:0] data);
      host_op_t op;
      op.write = 1'b1;
      op.addr  = addr;
      op.data  = data;
      host_q.push_back(op);
    endfunction

    function void push_read(input int addr);
      host_op_t op;
      op.write = 1'b0;
      op.addr  = addr;
      op.data  = rnd32();
      host_q.push_back(op);
    endfunction

    // ===========================================================================
    // Table content generators
    // ===========================================================================

    function logic [15:0] pick_leaf(input int style);
      case (style)
        0:       return 16'(LEAF_MAX);
        1:       return 16'(LEAF_MIN);
        2:       return 16'(rnd_range(-64, 64));
        default: return 16'(rnd32());
      endcase
    endfunction

    function int pick_depth();
      if (chance(35)) return int'(LEVELS);
      return rnd_range(0, int'(LEVELS) - 1);
    endfunction

    function int pick_weight();
      case (rnd_range(
        0, 9
      ))
        0:       return -128;
        1:       return 127;
        2:       return 1;
        3:       return -1;
        4:       return 0;
        default: return rnd_range(-128, 127);
      endcase
    endfunction

    // Threshold near the sum of pool keys, at a limit or at random
    function int pick_thr(input int fa, input int fb, input int wa, input int wb);
      int pick;
      pick = rnd_range(0, 99);
      if (pick < 55) begin
        return wa * int'(thr_pool[fa][rnd_range(0, POOL-1)]) +
          wb * int'(thr_pool[fb][rnd_range(0, POOL-1)]) + rnd_range(-1, 1);
      end
      if (pick < 62) return SUM_LOW;
      if (pick < 69) return SUM_HIGH;
      if (pick < 74) return THR_LOW;
      if (pick < 79) return THR_HIGH;
      if (pick < 84) return (wa + wb) * 65535 + rnd_range(-1, 1);
      return rnd_range(SUM_LOW, SUM_HIGH);
    endfunction

    // Indices 144 to 255 select the never-valid entry
    function int pick_feat();
      if (chance(60)) return hot_feat[rnd_range(0, HOT_FEATS-1)];
      if (chance(5)) return rnd_range(int'(N_FEAT), (1 << FEAT_IDX_W) - 1);
      return rnd_range(0, int'(N_FEAT) - 1);
    endfunction

    // Both words of one node, as the host writes them with random unused bits
    function void make_node(input tree_style_e style, input bit padded, output logic [31:0] split,
                            output logic [31:0] thr_word);
      int fa;
      int fb;
      int wa;
      int wb;
      int thr;
      bit dflt;
      fa   = pick_feat();
      fb   = pick_feat();
      dflt = 1'(rnd32());
      if (padded) begin
        // Always right, whatever the weights and the valid bits
        wa   = chance(60) ? 0 : pick_weight();
        wb   = chance(60) ? 0 : pick_weight();
        dflt = 1'b1;
        thr  = chance(50) ? THR_LOW : rnd_range(THR_LOW, SUM_LOW);
      end else if (style == N_AXIS || (style == N_MIXED && chance(40))) begin
        wa = 1;
        wb = 0;
        if (chance(70)) fb = 0;
        if (chance(60)) thr = int'(thr_pool[fa][rnd_range(0, POOL-1)]);
        else if (chance(60)) thr = int'(rnd32() % 65536);
        else thr = int'(extreme_key());
      end else begin
        wa = pick_weight();
        wb = pick_weight();
        if (chance(15)) begin
          wa = chance(50) ? -128 : 127;
          wb = wa;
        end
        thr = pick_thr(fa, fb, wa, wb);
        if (thr < THR_LOW) thr = THR_LOW;
        if (thr > THR_HIGH) thr = THR_HIGH;
      end
      split    = {8'(wb), 8'(wa), 8'(fb), 8'(fa)};
      thr_word = {dflt, 6'(rnd32()), 25'(thr)};
    endfunction

    function tree_style_e pick_style();
      case (rnd_range(
        0, 2
      ))
        0:       return N_AXIS;
        1:       return N_OBLIQUE;
        default: return N_MIXED;
      endcase
    endfunction

    // One tree of the window bank, padded below its depth
    function void gen_tree(input bit bank, input int lane, input int tree, input int depth,
                           input int leaf_style);
      logic        [15:0] value  [64];
      logic        [15:0] leaves [64];
      bit                 filler;
      int                 pad;
      tree_style_e        style;
      filler = chance(25);
      pad    = int'(LEVELS) - depth;
      style  = pick_style();
      for (int k = 0; k < int'(LEVELS); k++) begin
        for (int n = 0; n < (1 << k); n++) begin
          logic [31:0] split;
          logic [31:0] thr_word;
          int          heap;
          heap = (1 << k) - 1 + n;
          make_node(style, k >= depth, split, thr_word);
          if (chance(50)) begin
            push_write(node_word(lane, tree, heap, 0), split);
            push_write(node_word(lane, tree, heap, 1), thr_word);
          end else begin
            push_write(node_word(lane, tree, heap, 1), thr_word);
            push_write(node_word(lane, tree, heap, 0), split);
          end
          m_merged[bank][lane][tree][heap] = 1'b0;
        end
      end
      for (int p = 0; p < (1 << depth); p++) value[p] = pick_leaf(leaf_style);
      for (int leaf = 0; leaf < 64; leaf++) begin
        int reach;
        reach = (1 << pad) - 1;
        if (filler && (leaf & reach) != reach) leaves[leaf] = 16'(rnd32());
        else leaves[leaf] = value[leaf>>pad];
      end
      for (int row = 0; row < LEAF_ROWS; row++) begin
        push_write(leaf_word(lane, tree, row), {leaves[2*row+1], leaves[2*row]});
      end
      m_depth[bank][lane][tree] = depth;
    endfunction

    // Single words of the two nodes of a sibling pair (one root at level 0) in
    // random order, each followed by reads of every word of the pair. The new
    // contents keep the tree's padding.
    function void gen_merge(input bit bank, input int lane, input int tree, input int level,
                            input int writes);
      int          first;
      int          nodes;
      tree_style_e style;
      nodes = (level == 0) ? 1 : 2;
      first = (level == 0) ? 0 : (1 << level) - 1 + 2 * rnd_range(0, (1 << (level - 1)) - 1);
      style = pick_style();
      for (int i = 0; i < writes; i++) begin
        logic [31:0] split;
        logic [31:0] thr_word;
        int          heap;
        int          half;
        int          order    [4];
        heap = first + rnd_range(0, nodes - 1);
        half = rnd_range(0, 1);
        make_node(style, m_depth[bank][lane][tree] >= 0 && level >= m_depth[bank][lane][tree],
                  split, thr_word);
        push_write(node_word(lane, tree, heap, half), half == 1 ? thr_word : split);
        m_merged[bank][lane][tree][heap] = 1'b1;
        cov_merge_words[level]++;
        for (int w = 0; w < 4; w++) order[w] = w;
        for (int w = 3; w > 0; w--) begin
          int swap;
          int keep;
          swap        = rnd_range(0, w);
          keep        = order[w];
          order[w]    = order[swap];
          order[swap] = keep;
        end
        for (int w = 0; w < 4; w++) begin
          if (order[w] / 2 < nodes) begin
            push_read(node_word(lane, tree, first + order[w] / 2, order[w] % 2));
            cov_merge_reads++;
          end
        end
      end
    endfunction

    function logic [15:0] gen_classes();
      logic [15:0] word;
      int          same;
      same = rnd_range(0, int'(N_CLASS) - 1);
      for (int t = 0; t < int'(TREES_PER_LANE); t++) begin
        word[2*t+:2] = chance(30) ? CLASS_W'(same) : CLASS_W'(rnd32());
      end
      if (chance(20)) word = {8{2'(same)}};
      return word;
    endfunction

    function logic [23:0] gen_base();
      case (rnd_range(
        0, 4
      ))
        0:       return 24'h7FFFFF;
        1:       return 24'h800000;
        default: return 24'(rnd32());
      endcase
    endfunction

    function void gen_lane(input bit bank, input int lane);
      int style;
      case (rnd_range(
        0, 9
      ))
        0:       style = 0;
        1:       style = 1;
        2:       style = 2;
        default: style = -1;
      endcase
      for (int t = 0; t < int'(TREES_PER_LANE); t++) begin
        gen_tree(bank, lane, t, pick_depth(), style >= 0 ? style : rnd_range(2, 3));
      end
      push_write(class_word(lane), {16'(rnd32()), gen_classes()});
    endfunction

    function void gen_global(input int word);
      word_loc_t loc;
      loc = decode(word);
      case (loc.kind)
        W_BASE:  push_write(word, {8'(rnd32()), gen_base()});
        default: push_write(word, rnd32());
      endcase
    endfunction

    function void gen_bank(input bit bank);
      for (int l = 0; l < int'(TREE_LANES); l++) gen_lane(bank, l);
      for (int w = WIN_GLOBAL0; w < WIN_PRESCALE0 + int'(N_TRIG); w++) begin
        if (decode(w).kind != W_REFUSED) gen_global(w);
      end
    endfunction

    function void gen_readback();
      for (int l = 0; l < int'(TREE_LANES); l++) begin
        for (int t = 0; t < int'(TREES_PER_LANE); t++) begin
          for (int h = 0; h < NODE_SLOTS - 1; h++) begin
            push_read(node_word(l, t, h, 0));
            push_read(node_word(l, t, h, 1));
          end
          for (int r = 0; r < LEAF_ROWS; r++) push_read(leaf_word(l, t, r));
        end
        push_read(class_word(l));
      end
      for (int w = WIN_GLOBAL0; w < WIN_PRESCALE0 + int'(N_TRIG); w++) begin
        if (decode(w).kind != W_REFUSED) push_read(w);
      end
    endfunction

    // Words of the table window that must be refused, sampled from every range
    function int refused_word();
      int lane;
      lane = rnd_range(0, int'(TREE_LANES) - 1);
      case (rnd_range(
        0, 8
      ))
        0: return node_word(lane, rnd_range(0, 7), NODE_SLOTS - 1, rnd_range(0, 1));
        1: return WIN_LANE0 + lane * WIN_LANE_WORDS + rnd_range(WIN_CLASS + 1, WIN_LANE_WORDS - 1);
        2: return rnd_range(WIN_FIRST, WIN_GLOBAL0 - 1);
        3: return rnd_range(WIN_BASE0 + int'(N_CLASS), WIN_CUT0 - 1);
        4: return rnd_range(WIN_CUT0 + 2 * int'(N_CUTS), WIN_TRIG0 - 1);
        5: return WIN_TRIG0 + 4 * rnd_range(0, int'(N_TRIG) - 1) + 3;
        6: return rnd_range(WIN_PRESCALE0 + int'(N_TRIG), WIN_GLOBAL_END - 1);
        7: begin
          if (TREE_LANES >= WIN_LANE_SLOTS) return WIN_GLOBAL_END - 1;
          return rnd_range(WIN_LANE0 + int'(TREE_LANES) * WIN_LANE_WORDS, WIN_END - 1);
        end
        default: begin
          if (TREE_LANES >= WIN_LANE_SLOTS) return WIN_FIRST;
          lane = rnd_range(int'(TREE_LANES), WIN_LANE_SLOTS - 1);
          return WIN_LANE0 + lane * WIN_LANE_WORDS + rnd_range(0, WIN_CLASS);
        end
      endcase
    endfunction

    // Every boundary of the refused ranges, then random ones, each read and written
    function void gen_refused_sweep();
      int words[$];
      for (int t = 0; t < int'(TREES_PER_LANE); t++) begin
        for (int half = 0; half < 2; half++) begin
          words.push_back(node_word(0, t, NODE_SLOTS - 1, half));
          words.push_back(node_word(int'(TREE_LANES) - 1, t, NODE_SLOTS - 1, half));
        end
      end
      words.push_back(WIN_LANE0 + WIN_CLASS + 1);
      words.push_back(WIN_LANE0 + WIN_LANE_WORDS - 1);
      words.push_back(WIN_LANE0 + (int'(TREE_LANES) - 1) * WIN_LANE_WORDS + WIN_CLASS + 1);
      words.push_back(WIN_LANE0 + int'(TREE_LANES) * WIN_LANE_WORDS - 1);
      if (TREE_LANES < WIN_LANE_SLOTS) begin
        words.push_back(WIN_LANE0 + int'(TREE_LANES) * WIN_LANE_WORDS);
        words.push_back(WIN_LANE0 + int'(TREE_LANES) * WIN_LANE_WORDS + WIN_CLASS);
        words.push_back(WIN_END - 1);
      end
      words.push_back(WIN_FIRST);
      words.push_back(WIN_GLOBAL0 - 1);
      words.push_back(WIN_BASE0 + int'(N_CLASS));
      words.push_back(WIN_CUT0 - 1);
      words.push_back(WIN_CUT0 + 2 * int'(N_CUTS));
      words.push_back(WIN_TRIG0 - 1);
      words.push_back(WIN_TRIG0 + 3);
      words.push_back(WIN_TRIG0 + 4 * int'(N_TRIG) - 1);
      words.push_back(WIN_PRESCALE0 + int'(N_TRIG));
      words.push_back(WIN_GLOBAL_END - 1);
      for (int i = 0; i < 40; i++) words.push_back(refused_word());
      foreach (words[i]) begin
        push_read(words[i]);
        push_write(words[i], rnd32());
        push_read(words[i]);
      end
    endfunction

    function int random_valid_word();
      int word;
      do begin
        if (chance(80)) begin
          word = WIN_LANE0 + rnd_range(0, int'(TREE_LANES) * WIN_LANE_WORDS - 1);
        end else begin
          word = rnd_range(WIN_GLOBAL0, WIN_PRESCALE0 + int'(N_TRIG) - 1);
        end
      end while (decode(
        word
      ).kind == W_REFUSED);
      return word;
    endfunction

    // A random word in a node breaks the padding of its tree
    function void push_random_write(input bit bank, input int word);
      word_loc_t loc;
      loc = decode(word);
      if (loc.kind == W_NODE) m_depth[bank][loc.lane][loc.index] = -1;
      push_write(word, rnd32());
    endfunction

    // Host work that runs beside the events, always on the window bank
    function void host_job(input bit bank);
      int pick;
      int word;
      pick = rnd_range(0, 99);
      if (pick < 20) begin
        gen_tree(bank, rnd_range(0, int'(TREE_LANES) - 1), rnd_range(0, 7), pick_depth(), rnd_range(
                 0, 9) < 2 ? rnd_range(0, 1) : rnd_range(2, 3));
      end else if (pick < 30) begin
        gen_merge(bank, rnd_range(0, int'(TREE_LANES) - 1), rnd_range(0, 7), rnd_range(
                  0, int'(LEVELS) - 1), rnd_range(1, 4));
      end else if (pick < 45) begin
        for (int i = 0; i < 4; i++) push_read(random_valid_word());
      end else if (pick < 60) begin
        word = refused_word();
        push_read(word);
        push_write(word, rnd32());
      end else if (pick < 75) begin
        for (int i = 0; i < 4; i++) begin
          word = rnd_range(WIN_GLOBAL0, WIN_PRESCALE0 + int'(N_TRIG) - 1);
          if (decode(word).kind != W_REFUSED) begin
            gen_global(word);
            push_read(word);
          end
        end
      end else if (pick < 85) begin
        word = class_word(rnd_range(0, int'(TREE_LANES) - 1));
        push_write(word, {16'(rnd32()), gen_classes()});
        push_read(word);
      end else begin
        word = random_valid_word();
        push_random_write(bank, word);
        push_read(word);
      end
    endfunction

    // ===========================================================================
    // Per-edge check and drive
    // ===========================================================================

    int cyc;
    bit checks_on;
    bit bank_sel_want;
    int rst_from;
    int rst_to;

    function int slot_started(input int edge_start);
      for (int s = 0; s < EVT_SLOTS; s++) begin
        if (slot_live[s] && slot_start[s] == edge_start) return s;
      end
      return -1;
    endfunction

    function bit any_live();
      for (int s = 0; s < EVT_SLOTS; s++) if (slot_live[s]) return 1'b1;
      return 1'b0;
    endfunction

    // The node that chose the next step of a walk, and the features it saw
    function void show_node(input int slot, input int lane, input int tree, input int level);
      node_fields_t nd;
      feat_t        fa;
      feat_t        fb;
      int           heap;
      heap = (1 << level) - 1 + slot_path[slot][lane][tree][level];
      nd   = node_fields(slot_bank[slot], lane, tree, heap);
      fa   = entry(slot, nd.fa);
      fb   = entry(slot, nd.fb);
      $display(
        "    level %0d node %0d (word %05h): fa %0d wa %0d fb %0d wb %0d threshold %0d dflt %0d",
        level, slot_path[slot][lane][tree][level], node_word(lane, tree, heap, 0), nd.fa, nd.wa,
        nd.fb, nd.wb, nd.thr, nd.dflt);
      $display("      entry a valid %0d key %0d, entry b valid %0d key %0d, sum %0d", fa.valid,
               fa.key, fb.valid, fb.key,
               longint'(nd.wa) * longint'(fa.key) + longint'(nd.wb) * longint'(fb.key));
    endfunction

    function void fail_lane(input int slot, input int lane);
      $display("%s: lane %0d result at edge %0d, start edge %0d, bank %0d, o_valid %0d", name,
               lane, cyc, slot_start[slot], slot_bank[slot], s_lane_valid[lane]);
      for (int t = 0; t < int'(TREES_PER_LANE); t++) begin
        $display("  tree %0d depth %0d class %0d path %0d.%0d.%0d.%0d.%0d.%0d leaf %0d value %0d",
                 t, m_depth[slot_bank[slot]][lane][t], m_class[slot_bank[slot]][lane][2*t+:2],
                 slot_path[slot][lane][t][0], slot_path[slot][lane][t][1],
                 slot_path[slot][lane][t][2], slot_path[slot][lane][t][3],
                 slot_path[slot][lane][t][4], slot_path[slot][lane][t][5],
                 slot_leaf_idx[slot][lane][t], $signed(slot_leaf[slot][lane][t]));
        for (int k = 0; k < int'(LEVELS); k++) show_node(slot, lane, t, k);
      end
      $display(
        "  expected sums %0d %0d %0d %0d last leaf %0d class %0d",
        $signed(slot_exp[slot][lane].class_sum[0]), $signed(slot_exp[slot][lane].class_sum[1]),
        $signed(slot_exp[slot][lane].class_sum[2]), $signed(slot_exp[slot][lane].class_sum[3]),
        $signed(slot_exp[slot][lane].last_leaf), slot_exp[slot][lane].last_class);
      $display("  seen     sums %0d %0d %0d %0d last leaf %0d class %0d",
               $signed(s_lane_sum[lane].class_sum[0]), $signed(s_lane_sum[lane].class_sum[1]),
               $signed(s_lane_sum[lane].class_sum[2]), $signed(s_lane_sum[lane].class_sum[3]),
               $signed(s_lane_sum[lane].last_leaf), s_lane_sum[lane].last_class);
      $fatal(1, "%s: lane result mismatch", name);
    endfunction

    function void check_tables(input bit bank);
      for (int c = 0; c < int'(N_CLASS); c++) begin
        if (s_base[bank][c] !== m_base[bank][c]) begin
          $fatal(1, "%s: edge %0d o_base[%0d][%0d] expected %06h seen %06h", name, cyc, bank, c,
                 m_base[bank][c], s_base[bank][c]);
        end
      end
      for (int j = 0; j < int'(N_CUTS); j++) begin
        cut_t expect_cut;
        expect_cut.src_feat = m_cut_ctl[bank][j][8];
        expect_cut.idx      = m_cut_ctl[bank][j][7:0];
        expect_cut.op_lt    = m_cut_ctl[bank][j][9];
        expect_cut.thr      = m_cut_thr[bank][j];
        if (s_cut[bank][j] !== expect_cut) begin
          $fatal(1, "%s: edge %0d o_cut[%0d][%0d] expected %h seen %h", name, cyc, bank, j,
                 expect_cut, s_cut[bank][j]);
        end
      end
      for (int i = 0; i < int'(N_TRIG); i++) begin
        trig_t expect_trig;
        expect_trig.mode_or = m_trig_mode[bank][i];
        expect_trig.mask    = {m_trig_hi[bank][i], m_trig_lo[bank][i]};
        if (s_trig[bank][i] !== expect_trig) begin
          $fatal(1, "%s: edge %0d o_trig[%0d][%0d] expected %h seen %h", name, cyc, bank, i,
                 expect_trig, s_trig[bank][i]);
        end
        if (s_prescale[bank][i] !== m_prescale[bank][i]) begin
          $fatal(1, "%s: edge %0d o_prescale[%0d][%0d] expected %04h seen %04h", name, cyc, bank,
                 i, m_prescale[bank][i], s_prescale[bank][i]);
        end
      end
      for (int l = 0; l < int'(TREE_LANES); l++) begin
        if (s_class[l][bank] !== m_class[bank][l]) begin
          $fatal(1, "%s: edge %0d o_class lane %0d bank %0d expected %04h seen %04h", name, cyc, l,
                 bank, m_class[bank][l], s_class[l][bank]);
        end
      end
    endfunction

    function void check_edge();
      int slot;
      if (!checks_on) return;

      // Event bank without an armed swap, registered from the edge before
      if (d_rst_n && last_rst_n && s_evt_bank !== last_bank_sel) begin
        $fatal(1, "%s: edge %0d o_evt_bank %0d with i_bank_sel %0d at the edge before", name, cyc,
               s_evt_bank, last_bank_sel);
      end
      last_rst_n    = d_rst_n;
      last_bank_sel = d_bank_sel;

      // Host response, exactly three clocks after the request
      if (s_tbl_rsp.valid !== (pend_valid && pend_due == cyc)) begin
        $fatal(1, "%s: edge %0d o_tbl_rsp.valid %0d, expected %0d (request %s word %04h)", name,
               cyc, s_tbl_rsp.valid, pend_valid && pend_due == cyc, pend_write ? "write" : "read",
               pend_addr);
      end
      if (pend_valid && pend_due == cyc) begin
        if (s_tbl_rsp.err !== pend_err) begin
          $fatal(1, "%s: edge %0d %s of word %04h bank %0d: err expected %0d seen %0d", name, cyc,
                 pend_write ? "write" : "read", pend_addr, pend_bank, pend_err, s_tbl_rsp.err);
        end
        if (!pend_write && !pend_err && pend_check && s_tbl_rsp.rdata !== pend_rdata) begin
          $fatal(1, "%s: edge %0d read of word %04h bank %0d: expected %08h seen %08h", name, cyc,
                 pend_addr, pend_bank, pend_rdata, s_tbl_rsp.rdata);
        end
        pend_valid = 1'b0;
      end

      // Lane results
      slot = slot_started(cyc - VALID_AFTER);
      for (int l = 0; l < int'(TREE_LANES); l++) begin
        if (s_lane_valid[l] !== (slot >= 0)) begin
          if (slot >= 0) fail_lane(slot, l);
          $fatal(1, "%s: edge %0d lane %0d o_valid with no event started at edge %0d", name, cyc,
                 l, cyc - VALID_AFTER);
        end
        if (slot >= 0 && s_lane_sum[l] !== slot_exp[slot][l]) fail_lane(slot, l);
      end
      if (slot >= 0) begin
        slot_live[slot] = 1'b0;
        cov_events++;
        cov_bank_events[slot_bank[slot]]++;
      end

      // Read ports: the root of tree t at start + t, the pair of level k at
      // start + t + 2k addressed by the parent, the leaf row at start + t + 11
      for (int s = 0; s < EVT_SLOTS; s++) begin
        if (!slot_live[s]) continue;
        for (int k = 0; k <= int'(LEVELS); k++) begin
          int t;
          t = cyc - slot_start[s] - ((k == int'(LEVELS)) ? LEAF_READ_AT : 2 * k);
          if (t < 0 || t >= int'(TREES_PER_LANE)) continue;
          for (int l = 0; l < int'(TREE_LANES); l++) begin
            logic [NODE_ADDR_W-1:0] addr;
            logic                   seen_en;
            logic                   seen_bank;
            logic [NODE_ADDR_W-1:0] seen_addr;
            if (k == 0) begin
              addr = NODE_ADDR_W'(t);
            end else if (k < int'(LEVELS)) begin
              addr = NODE_ADDR_W'((t << (k - 1)) | (slot_path[s][l][t][k-1]));
            end else begin
              addr = NODE_ADDR_W'((t << (int'(LEVELS) - 1)) | slot_path[s][l][t][LEVELS-1]);
            end
            if (k < int'(LEVELS)) begin
              seen_en   = s_rd_en[l][k];
              seen_bank = s_rd_bank[l][k];
              seen_addr = s_rd_addr[l][k];
            end else begin
              seen_en   = s_leaf_rd_en[l];
              seen_bank = s_leaf_rd_bank[l];
              seen_addr = s_leaf_rd_addr[l];
            end
            cov_port_checks++;
            if (seen_en !== 1'b1 || seen_bank !== slot_bank[s] || seen_addr !== addr) begin
              $display("%s: edge %0d lane %0d %s %0d tree %0d, event started at edge %0d", name,
                       cyc, l, k < int'(LEVELS) ? "level" : "leaf row after level", k, t,
                       slot_start[s]);
              $display("  expected en 1 bank %0d addr %02h, seen en %0d bank %0d addr %02h",
                       slot_bank[s], addr, seen_en, seen_bank, seen_addr);
              if (k > 0) show_node(s, l, t, k - 1);
              $fatal(1, "%s: tree read port mismatch", name);
            end
          end
        end
      end

      // Model-wide outputs, the active bank always and the window bank when quiet
      if (d_rst_n) begin
        if (bank_known[d_bank_sel] && unknown_words[d_bank_sel] == 0) check_tables(d_bank_sel);
        if (bank_known[!d_bank_sel] && unknown_words[!d_bank_sel] == 0 && !pend_valid &&
            cyc - last_req_edge >= QUIET_AFTER) begin
          check_tables(!d_bank_sel);
        end
      end
    endfunction

    function void issue(input int edge_now, input bit window);
      host_op_t  op;
      word_loc_t loc;
      op  = host_q.pop_front();
      loc = decode(op.addr);
      if (op.write && loc.kind != W_REFUSED) begin
        for (int s = 0; s < EVT_SLOTS; s++) begin
          if (slot_live[s] && slot_bank[s] == window) begin
            $fatal(1, "%s: testbench error, host write to bank %0d under an event", name, window);
          end
        end
      end
      pend_valid = 1'b1;
      pend_due   = edge_now + RSP_AFTER;
      pend_write = op.write;
      pend_addr  = op.addr;
      pend_bank  = window;
      pend_err   = (loc.kind == W_REFUSED);
      pend_check = bank_known[window] && !unknown_map.exists({window, op.addr[30:0]});
      pend_rdata = model_read(window, op.addr);
      pend_wdata = op.data;
      if (op.write) begin
        model_write(window, op.addr, op.data);
        cov_writes[int'(loc.kind)]++;
        if (!MULTICLASS_EN && (loc.kind == W_CLASS || (loc.kind == W_BASE && loc.index != 0))) begin
          cov_ignored++;
        end
        if (unknown_map.exists({window, op.addr[30:0]})) begin
          unknown_map.delete({window, op.addr[30:0]});
          unknown_words[window]--;
        end
        if (any_live()) cov_traffic_writes++;
      end else if (pend_check) begin
        cov_reads[int'(loc.kind)]++;
      end
      if (edge_now == rst_to + 1) cov_first_access++;
      d_tbl_req.valid = 1'b1;
      d_tbl_req.write = op.write;
      d_tbl_req.addr  = TBL_ADDR_W'(op.addr);
      d_tbl_req.wdata = op.data;
      last_req_edge   = edge_now;
      next_req_edge   = edge_now + REQ_SPACING + rnd_range(0, host_gap_max);
    endfunction

    // Values present at edge e, assigned just after edge e - 1
    function void drive_edge(input int e);
      bit        rst_next;
      bit        sel_next;
      int        slot;
      feat_vec_t copies   [LEVELS];

      rst_next = !(e >= rst_from && e <= rst_to);
      if (e == rst_from) begin
        // Events whose result is not out by the reset edge are discarded
        for (int s = 0; s < EVT_SLOTS; s++) begin
          if (slot_live[s] && slot_start[s] + VALID_AFTER > e) slot_live[s] = 1'b0;
        end
        if (pend_valid && pend_due > e) begin
          pend_valid = 1'b0;
          cov_abandoned++;
          if (pend_write && decode(
              pend_addr
            ).kind != W_REFUSED && !unknown_map.exists(
              {pend_bank, pend_addr[30:0]}
            )) begin
            host_op_t op;
            unknown_map[{pend_bank, pend_addr[30:0]}] = 1'b1;
            unknown_words[pend_bank]++;
            op.write = 1'b1;
            op.addr  = pend_addr;
            op.data  = pend_wdata;
            restore_q.push_back(op);
          end
        end
        bank_sel_want = 1'b0;
        next_req_edge = rst_to + 1;
        if (host_q.size() == 0) push_read(random_valid_word());
      end
      sel_next = bank_sel_want;
      d_rst_n = rst_next;
      d_bank_sel = sel_next;
      d_evt_tag = TAG_W'(rnd32());

      // Early start pulse, one clock ahead of the start
      slot = slot_started(e + 1);
      if (slot >= 0) begin
        d_start_early = 1'b1;
        d_start_bank  = slot_bank[slot];
        if (e == rst_to + 1) cov_first_start++;
      end else begin
        d_start_early = 1'b0;
        d_start_bank  = 1'(rnd32());
      end

      // Copy k holds the event from start + 1 + 2k to start + 8 + 2k
      for (int k = 0; k < int'(LEVELS); k++) begin
        copies[k] = noise[rnd_range(0, NOISE_VECS-1)];
        for (int s = 0; s < EVT_SLOTS; s++) begin
          if (slot_live[s] && e - slot_start[s] - 2 * k >= 1 && e - slot_start[s] - 2 * k <= HOLD) begin
            copies[k] = slot_vec[s];
          end
        end
      end
      for (int k = 0; k < int'(LEVELS); k++) d_feat[k] = copies[k];

      // Host request
      if (rst_next && !pend_valid && e >= next_req_edge && restore_q.size() != 0) begin
        host_q.push_front(restore_q.pop_front());
      end
      if (rst_next && !pend_valid && e >= next_req_edge && host_q.size() != 0) begin
        issue(e, !sel_next);
      end else begin
        d_tbl_req.valid = 1'b0;
        d_tbl_req.write = 1'(rnd32());
        d_tbl_req.addr  = TBL_ADDR_W'(rnd32());
        d_tbl_req.wdata = rnd32();
      end
    endfunction


    function void add_event(input int edge_start, input bit bank, input vec_mode_e mode);
      int slot;
      slot = slot_next;
      slot_next = (slot_next + 1) % EVT_SLOTS;
      if (slot_live[slot]) $fatal(1, "%s: testbench error, event slots exhausted", name);
      slot_live[slot]  = 1'b1;
      slot_start[slot] = edge_start;
      slot_bank[slot]  = bank;
      slot_vec[slot]   = make_vec(mode);
      if (mode == V_INVALID) cov_invalid_events++;
      eval_event(slot);
    endfunction

    function vec_mode_e pick_mode();
      int pick;
      pick = rnd_range(0, 99);
      if (pick < 5) return V_INVALID;
      if (pick < 12) return V_EXTREME;
      if (pick < 35) return V_EDGE;
      return V_RANDOM;
    endfunction

    // =========================================================================
    // Construction, per-edge step and summary
    // =========================================================================

    function new(input string label, input int unsigned seed, input int unsigned salt);
      name      = label;
      rng_state = {32'h9E37_79B9 ^ salt, seed} ^ 64'h2545_F491_4F6C_DD1D;
      if (rng_state == 0) rng_state = 1;
      cyc           = 0;
      checks_on     = 1'b0;
      bank_sel_want = 1'b0;
      rst_from      = 1;
      rst_to        = 4;
      slot_next     = 0;
      host_gap_max  = 3;
      next_req_edge = 0;
      last_req_edge = -100;
      pend_valid    = 1'b0;
      for (int s = 0; s < EVT_SLOTS; s++) slot_live[s] = 1'b0;
      for (int b = 0; b < 2; b++) begin
        bank_known[b]    = 1'b0;
        unknown_words[b] = 0;
      end
      init_pools();
      init_model();
      init_coverage();
      d_rst_n       = 1'b0;
      d_bank_sel    = 1'b0;
      last_rst_n    = 1'b0;
      last_bank_sel = 1'b0;
      d_start_early = 1'b0;
      d_start_bank  = 1'b0;
      d_tbl_req     = '0;
      d_evt_tag     = '0;
      for (int k = 0; k < int'(LEVELS); k++) d_feat[k] = '0;
    endfunction

    // Check the edge that just happened, then set the inputs for the next one
    function void edge_step();
      cyc = cyc + 1;
      check_edge();
      drive_edge(cyc + 1);
    endfunction

    function void check_coverage();
      string missing;
      missing = "";
      if (cov_equal == 0) missing = {missing, " key-equal"};
      if (cov_below == 0) missing = {missing, " key-below"};
      if (cov_above == 0) missing = {missing, " key-above"};
      if (cov_dflt_left == 0) missing = {missing, " default-left"};
      if (cov_dflt_right == 0) missing = {missing, " default-right"};
      if (cov_unused_invalid == 0) missing = {missing, " unused-invalid"};
      if (cov_limit_equal == 0) missing = {missing, " sum-limit-equal"};
      if (cov_always_left == 0) missing = {missing, " always-left"};
      if (cov_always_right == 0) missing = {missing, " always-right"};
      if (cov_weight_min == 0) missing = {missing, " weight-min"};
      if (cov_weight_max == 0) missing = {missing, " weight-max"};
      if (cov_zero_weights == 0) missing = {missing, " zero-weights"};
      if (cov_axis == 0) missing = {missing, " axis-node"};
      if (cov_oblique == 0) missing = {missing, " oblique-node"};
      if (cov_merged_visits == 0) missing = {missing, " merged-node-evaluated"};
      if (cov_past_vector == 0) missing = {missing, " index-past-vector"};
      if (cov_track_group == 0) missing = {missing, " track-group-entry"};
      for (int k = 0; k < int'(LEVELS); k++) begin
        if (cov_merge_words[k] == 0) missing = {missing, $sformatf(" merge-level-%0d", k)};
      end
      for (int d = 0; d <= int'(LEVELS); d++) begin
        if (cov_depth[d] == 0) missing = {missing, $sformatf(" depth-%0d", d)};
      end
      if (cov_leaf_extreme == 0) missing = {missing, " extreme-leaf"};
      if (cov_bank_events[0] == 0 || cov_bank_events[1] == 0) missing = {missing, " both-banks"};
      if (cov_back_to_back < 2 * int'(FULL_EVENTS)) missing = {missing, " back-to-back"};
      if (cov_invalid_events == 0) missing = {missing, " all-invalid"};
      if (cov_mid_resets < 5) missing = {missing, " mid-event-reset"};
      if (cov_abandoned < 2) missing = {missing, " abandoned-request"};
      if (cov_first_access == 0) missing = {missing, " access-after-reset"};
      if (cov_first_start == 0) missing = {missing, " start-after-reset"};
      if (cov_window_checks == 0) missing = {missing, " window-switch"};
      if (cov_traffic_writes == 0) missing = {missing, " writes-under-events"};
      for (int k = 0; k < int'(W_REFUSED); k++) begin
        if (cov_reads[k] == 0) missing = {missing, $sformatf(" read-kind-%0d", k)};
      end
      if (cov_writes[W_REFUSED] == 0) missing = {missing, " refused-write"};
      if (!MULTICLASS_EN && cov_ignored == 0) missing = {missing, " ignored-write"};
      if (missing != "") $fatal(1, "%s: scenario not reached:%s", name, missing);
      $display("%s: %0d events (%0d back to back, bank 0 %0d, bank 1 %0d), %0d resets in traffic",
               name, cov_events, cov_back_to_back, cov_bank_events[0], cov_bank_events[1],
               cov_mid_resets);
      $display("%s: %0d abandoned requests, %0d writes beside events, %0d ignored writes", name,
               cov_abandoned, cov_traffic_writes, cov_ignored);
      $display(
        "%s: %0d read port checks, read-back words node %0d leaf %0d class %0d base %0d cut %0d/%0d trig %0d/%0d/%0d prescale %0d refused %0d",
        name, cov_port_checks, cov_reads[W_NODE], cov_reads[W_LEAF], cov_reads[W_CLASS],
        cov_reads[W_BASE], cov_reads[W_CUT_THR], cov_reads[W_CUT_CTL], cov_reads[W_TRIG_LO],
        cov_reads[W_TRIG_HI], cov_reads[W_TRIG_MODE], cov_reads[W_PRESCALE], cov_reads[W_REFUSED]);
      $display("%s: compares sum=thr %0d, sum=thr-1 %0d, sum=thr+1 %0d, default left %0d right %0d",
               name, cov_equal, cov_below, cov_above, cov_dflt_left, cov_dflt_right);
      $display(
        "%s: unused invalid %0d, sum at a limit %0d, always left %0d, always right %0d, weight -128 %0d, 127 %0d",
        name, cov_unused_invalid, cov_limit_equal, cov_always_left, cov_always_right,
        cov_weight_min, cov_weight_max);
      $display(
        "%s: nodes axis %0d oblique %0d zero %0d, merged words %0d %0d %0d %0d %0d %0d, reads %0d, merged nodes evaluated %0d",
        name, cov_axis, cov_oblique, cov_zero_weights, cov_merge_words[0], cov_merge_words[1],
        cov_merge_words[2], cov_merge_words[3], cov_merge_words[4], cov_merge_words[5],
        cov_merge_reads, cov_merged_visits);
      $display("%s: used indices past the vector %0d, valid track group entries used %0d", name,
               cov_past_vector, cov_track_group);
    endfunction

  endclass

endpackage
