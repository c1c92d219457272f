// =============================================================================
// gv_pkg.sv : shared types, field layouts and constants
// =============================================================================

package gv_pkg;

  // ===========================================================================
  // Input lanes and frames
  // ===========================================================================

  // The object lane count is a build parameter of gv_top (OBJ_LANES). The
  // 12-lane input sends dense frames of eight object words and puts its object
  // lanes 8 to 11 on lanes 12 to 15, so the track lanes keep numbers 8 to 11.
  // Types that cross units are sized for the largest build, and the lanes and
  // slots that a build does not have are tied to zero.
  localparam int unsigned OBJ_LANES_STD = 8;
  localparam int unsigned OBJ_LANES_DENSE = 12;
  localparam int unsigned TRACK_LANES = 4;
  localparam int unsigned TRACK_LANE0 = 8;
  localparam int unsigned DENSE_LANE0 = 12;
  localparam int unsigned LANES_MAX = 16;
  localparam int unsigned LANE_ID_W = 4;
  localparam int unsigned LANE_W = 64;
  localparam int unsigned FRAME_WORDS = 8;
  localparam int unsigned OBJ_WORDS = 7;
  localparam int unsigned DENSE_WORDS = 8;
  localparam int unsigned SLOTS_MAX = OBJ_LANES_DENSE * DENSE_WORDS;
  localparam int unsigned N_TRACKS = TRACK_LANES * OBJ_WORDS;

  // Frame format of a lane receiver
  typedef enum logic {
    FRAME_STD   = 1'b0,
    FRAME_DENSE = 1'b1
  } frame_e;

  // Lane count of a build, object lanes and track lanes
  function automatic int unsigned lane_count(input int unsigned obj_lanes);
    return obj_lanes == OBJ_LANES_DENSE ? LANES_MAX : OBJ_LANES_STD + TRACK_LANES;
  endfunction

  // Object words per object lane and frame
  function automatic int unsigned lane_words(input int unsigned obj_lanes);
    return obj_lanes == OBJ_LANES_DENSE ? DENSE_WORDS : OBJ_WORDS;
  endfunction

  function automatic int unsigned slot_count(input int unsigned obj_lanes);
    return obj_lanes * lane_words(obj_lanes);
  endfunction

  // Port lane of object lane k
  function automatic int unsigned obj_lane_port(input int unsigned k);
    return k < TRACK_LANE0 ? k : k + TRACK_LANES;
  endfunction

  function automatic frame_e lane_format(input int unsigned obj_lanes, input int unsigned lane);
    return (obj_lanes == OBJ_LANES_DENSE && (lane < TRACK_LANE0 || lane >= DENSE_LANE0)) ?
        FRAME_DENSE : FRAME_STD;
  endfunction
  localparam int unsigned FRAME_SLOTS = 4;
  localparam int unsigned OPEN_EVENTS = 4;
  localparam int unsigned TAG_W = 16;
  localparam int unsigned CRC_W = 16;
  localparam logic [15:0] CRC_POLY = 16'h1021;
  localparam logic [15:0] CRC_INIT = 16'hFFFF;
  localparam int unsigned CYCLE_W = 12;

  // Event timing, in clock edges after the marker edge
  localparam int unsigned MARKER_SPACING = 8;
  localparam int unsigned SKEW_MAX = 16;
  localparam int unsigned TRAILER_LAST = 23;
  localparam int unsigned READ_AT = 25;
  localparam int unsigned UNPACK_AT = 26;
  localparam int unsigned TRACK_USE_AT = 26;
  localparam int unsigned BIN_SUM_AT = 28;
  localparam int unsigned WINDOW_AT = 29;
  localparam int unsigned PEAK_AT = 31;
  localparam int unsigned ASSOC_AT = 32;
  localparam int unsigned VERTEX_AT = 33;
  localparam int unsigned SORT_AT = 29;
  localparam int unsigned START_AT = 33;
  localparam int unsigned FEAT_AT = 34;
  localparam int unsigned LEAF_AT = 53;
  localparam int unsigned SCORE_AT = 55;
  localparam int unsigned MENU_AT = 56;
  localparam int unsigned FINAL_AT = 57;
  localparam int unsigned NATURAL_LATENCY = 58;
  localparam int unsigned LATENCY_MAX = 255;
  localparam int unsigned LATENCY_W = 8;

  // Object word types
  typedef enum logic [2:0] {
    OBJ_NONE  = 3'd0,
    OBJ_JET   = 3'd1,
    OBJ_EGAM  = 3'd2,
    OBJ_MUON  = 3'd3,
    OBJ_TAU   = 3'd4,
    OBJ_SUM   = 3'd5,
    OBJ_TRACK = 3'd6
  } obj_type_e;

  typedef struct packed {
    logic        present;
    logic [2:0]  otype;
    logic [15:0] pt;
    logic [11:0] eta;
    logic [11:0] phi;
    logic [19:0] qual;
  } obj_word_t;

  typedef struct packed {
    logic [15:0]          tag;
    logic [LANE_ID_W-1:0] lane;
    logic [27:0]          reserved;
    logic [15:0]          crc;
  } trailer_t;

  // Track word quality field: z0 in 0.1 mm codes, stubs, chi2 class, charge
  localparam int unsigned Z0_W = 12;
  localparam int unsigned STUBS_W = 3;
  localparam int unsigned CHI2_W = 3;

  typedef struct packed {
    logic                   reserved;
    logic                   charge_neg;
    logic [CHI2_W-1:0]      chi2;
    logic [STUBS_W-1:0]     stubs;
    logic signed [Z0_W-1:0] z0;
  } track_qual_t;

  // Fixed slot map, slot = words per lane * object lane + word, with the
  // types in this order and the eight sums last
  localparam int unsigned N_SUMS = 8;
  localparam int unsigned N_JETS_MAX = 32;
  localparam int unsigned N_EGAM_MAX = 24;
  localparam int unsigned N_MUON_MAX = 16;
  localparam int unsigned N_TAU_MAX = 16;

  function automatic int unsigned jet_count(input int unsigned obj_lanes);
    return obj_lanes == OBJ_LANES_DENSE ? 32 : 16;
  endfunction

  function automatic int unsigned egam_count(input int unsigned obj_lanes);
    return obj_lanes == OBJ_LANES_DENSE ? 24 : 16;
  endfunction

  function automatic int unsigned muon_count(input int unsigned obj_lanes);
    return obj_lanes == OBJ_LANES_DENSE ? 16 : 8;
  endfunction

  function automatic int unsigned tau_count(input int unsigned obj_lanes);
    return obj_lanes == OBJ_LANES_DENSE ? 16 : 8;
  endfunction

  function automatic int unsigned slot_egam0(input int unsigned obj_lanes);
    return jet_count(obj_lanes);
  endfunction

  function automatic int unsigned slot_muon0(input int unsigned obj_lanes);
    return slot_egam0(obj_lanes) + egam_count(obj_lanes);
  endfunction

  function automatic int unsigned slot_tau0(input int unsigned obj_lanes);
    return slot_muon0(obj_lanes) + muon_count(obj_lanes);
  endfunction

  function automatic int unsigned slot_sum0(input int unsigned obj_lanes);
    return slot_tau0(obj_lanes) + tau_count(obj_lanes);
  endfunction

  // Energy sum slots
  localparam int unsigned SUM_ET = 0;
  localparam int unsigned SUM_HT = 1;
  localparam int unsigned SUM_MET = 2;
  localparam int unsigned SUM_MHT = 3;
  localparam int unsigned SUM_ETEM = 4;
  localparam int unsigned SUM_HTFWD = 5;
  localparam int unsigned SUM_USER0 = 6;
  localparam int unsigned SUM_USER1 = 7;

  // Per-lane, per-event flags
  typedef struct packed {
    logic skew;
    logic tag;
    logic crc;
    logic absent;
  } lane_flags_t;

  // Vertex summary for the decision record, zero until the feature hold
  localparam int unsigned Z_BINS = 64;
  localparam int unsigned Z_BIN_W = 6;
  localparam int unsigned TRACK_WEIGHT_W = 10;
  localparam int unsigned BIN_SUM_W = 15;
  localparam int unsigned WINDOW_SUM_W = 17;
  localparam int unsigned TRACK_COUNT_W = 5;

  typedef struct packed {
    logic signed [Z0_W-1:0]   z_pv;
    logic [WINDOW_SUM_W-1:0]  peak;
    logic [TRACK_COUNT_W-1:0] assoc_count;
  } vertex_sum_t;

  // Event side band, travels with every event
  typedef struct packed {
    logic                        valid;
    logic [TAG_W-1:0]            tag;
    logic                        bank;
    logic                        seq_err;
    logic                        run_first;
    lane_flags_t [LANES_MAX-1:0] lane_flags;
    vertex_sum_t                 vertex;
  } evt_info_t;

  // Aligned read, one clock per event
  typedef struct packed {
    evt_info_t                        info;
    logic [LANES_MAX-1:0]             lane_good;
    logic [SLOTS_MAX-1:0][LANE_W-1:0] words;
    logic [N_TRACKS-1:0][LANE_W-1:0]  tracks;
  } aligned_evt_t;

  // ===========================================================================
  // Objects and sorting
  // ===========================================================================

  typedef struct packed {
    logic        valid;
    logic [15:0] pt;
    logic [11:0] eta;
    logic [11:0] phi;
    logic [19:0] qual;
  } obj_t;

  localparam int unsigned LEAD_JETS = 4;
  localparam int unsigned LEAD_EGAM = 2;
  localparam int unsigned LEAD_MUON = 2;
  localparam int unsigned LEAD_TAU = 2;
  localparam int unsigned LEAD_OBJS = 10;

  // Leading object order in the sorted list
  localparam int unsigned LEAD_J0 = 0;
  localparam int unsigned LEAD_E0 = 4;
  localparam int unsigned LEAD_M0 = 6;
  localparam int unsigned LEAD_T0 = 8;

  typedef struct packed {
    obj_t [N_JETS_MAX-1:0] jet;
    obj_t [N_EGAM_MAX-1:0] egam;
    obj_t [N_MUON_MAX-1:0] muon;
    obj_t [N_TAU_MAX-1:0]  tau;
    obj_t [N_SUMS-1:0]     sums;
  } unpacked_evt_t;

  typedef struct packed {
    obj_t [LEAD_OBJS-1:0] lead;
    logic [5:0]           n_jet;
    logic [4:0]           n_egam;
    logic [4:0]           n_muon;
    logic [4:0]           n_tau;
    obj_t [N_SUMS-1:0]    sums;
  } sorted_evt_t;

  // ===========================================================================
  // Feature vector
  // ===========================================================================

  localparam int unsigned N_FEAT = 144;
  localparam int unsigned FEAT_IDX_W = 8;
  localparam int unsigned KEY_W = 16;
  localparam int unsigned LEVELS = 6;

  localparam int unsigned F_RAW0 = 0;
  localparam int unsigned F_COUNT0 = 40;
  localparam int unsigned F_SUM0 = 44;
  localparam int unsigned F_DERIVED0 = 52;
  localparam int unsigned F_PAIR0 = 56;
  localparam int unsigned F_TRACK0 = 128;
  localparam int unsigned N_TRACK_FEAT = 16;

  // Track entry offsets from F_TRACK0. Offsets 14 and 15 are never valid.
  localparam int unsigned TF_ZPV = 0;
  localparam int unsigned TF_PEAK = 1;
  localparam int unsigned TF_ASSOC_N = 2;
  localparam int unsigned TF_ASSOC_PT = 3;
  localparam int unsigned TF_USABLE_N = 4;
  localparam int unsigned TF_USABLE_PT = 5;
  localparam int unsigned TF_LEAD0 = 6;
  localparam int unsigned TF_LEAD1 = 10;
  localparam int unsigned LEAD_PT = 0;
  localparam int unsigned LEAD_ETA = 1;
  localparam int unsigned LEAD_PHI = 2;
  localparam int unsigned LEAD_DZ = 3;

  localparam int unsigned F_HT_LEAD = 52;
  localparam int unsigned F_PT_LEPTON = 53;
  localparam int unsigned F_MET_PHI = 54;
  localparam int unsigned F_MHT_PHI = 55;

  // Raw entry of leading object o: 4 * o + field
  localparam int unsigned RAW_PT = 0;
  localparam int unsigned RAW_ETA = 1;
  localparam int unsigned RAW_PHI = 2;
  localparam int unsigned RAW_QUAL = 3;

  // Pairwise entry of pair p: F_PAIR0 + 3 * p + field
  localparam int unsigned PAIR_DETA = 0;
  localparam int unsigned PAIR_DPHI = 1;
  localparam int unsigned PAIR_MASS = 2;
  localparam int unsigned PAIR_FIELDS = 3;
  localparam int unsigned N_PAIRS = 24;

  typedef struct packed {
    logic             valid;
    logic [KEY_W-1:0] key;
  } feat_t;

  typedef feat_t [N_FEAT-1:0] feat_vec_t;
  typedef feat_t [N_TRACK_FEAT-1:0] track_feat_t;

  // Track selection and association of one bank
  localparam int unsigned ETA_REGIONS = 4;
  localparam int unsigned ETA_BOUND_W = 12;
  localparam int unsigned ASSOC_WIN_W = 12;

  typedef struct packed {
    logic [STUBS_W-1:0]                      min_stubs;
    logic [CHI2_W-1:0]                       max_chi2;
    logic [TRACK_WEIGHT_W-1:0]               weight_clip;
    logic [ETA_REGIONS-2:0][ETA_BOUND_W-1:0] eta_bound;
    logic [ETA_REGIONS-1:0][ASSOC_WIN_W-1:0] assoc_window;
  } track_params_t;

  typedef struct packed {
    logic [3:0] a;
    logic [3:0] b;
  } pair_t;

  // Pair table, leading object indices (j0-j3 0-3, e0-e1 4-5, m0-m1 6-7, t0-t1 8-9)
  localparam pair_t [N_PAIRS-1:0] PAIRS = {
    pair_t'{a: 4'd6, b: 4'd8},  // 23 m0 t0
    pair_t'{a: 4'd4, b: 4'd8},  // 22 e0 t0
    pair_t'{a: 4'd5, b: 4'd6},  // 21 e1 m0
    pair_t'{a: 4'd4, b: 4'd7},  // 20 e0 m1
    pair_t'{a: 4'd4, b: 4'd6},  // 19 e0 m0
    pair_t'{a: 4'd1, b: 4'd8},  // 18 j1 t0
    pair_t'{a: 4'd0, b: 4'd8},  // 17 j0 t0
    pair_t'{a: 4'd1, b: 4'd7},  // 16 j1 m1
    pair_t'{a: 4'd1, b: 4'd6},  // 15 j1 m0
    pair_t'{a: 4'd0, b: 4'd7},  // 14 j0 m1
    pair_t'{a: 4'd0, b: 4'd6},  // 13 j0 m0
    pair_t'{a: 4'd1, b: 4'd5},  // 12 j1 e1
    pair_t'{a: 4'd1, b: 4'd4},  // 11 j1 e0
    pair_t'{a: 4'd0, b: 4'd5},  // 10 j0 e1
    pair_t'{a: 4'd0, b: 4'd4},  //  9 j0 e0
    pair_t'{a: 4'd8, b: 4'd9},  //  8 t0 t1
    pair_t'{a: 4'd6, b: 4'd7},  //  7 m0 m1
    pair_t'{a: 4'd4, b: 4'd5},  //  6 e0 e1
    pair_t'{a: 4'd2, b: 4'd3},  //  5 j2 j3
    pair_t'{a: 4'd1, b: 4'd3},  //  4 j1 j3
    pair_t'{a: 4'd1, b: 4'd2},  //  3 j1 j2
    pair_t'{a: 4'd0, b: 4'd3},  //  2 j0 j3
    pair_t'{a: 4'd0, b: 4'd2},  //  1 j0 j2
    pair_t'{a: 4'd0, b: 4'd1}  //  0 j0 j1
  };

  // Mass code: value = (512 + mant) / 512 * 2^(exp - MASS_BIAS), exp 0 is zero
  localparam int unsigned MASS_EXP_W = 7;
  localparam int unsigned MASS_MANT_W = 9;
  localparam int MASS_BIAS = 64;

  // Mass-squared terms: 32-LSB segments with base, slope and curve, value
  // M * 2^(K - 47) with an 18-bit mantissa M and a 6-bit exponent K
  localparam int unsigned MASS_ARG_W = 12;
  localparam int unsigned MASS_OFS_W = 5;
  localparam int unsigned MASS_SEG_W = MASS_ARG_W - MASS_OFS_W;
  localparam int unsigned MASS_SINH_SEGS = 128;
  localparam int unsigned MASS_SIN_SEGS = 65;
  localparam int unsigned MASS_BASE_W = 17;
  localparam int unsigned MASS_SLOPE_W = 20;
  localparam int unsigned MASS_CURVE_W = 15;
  localparam int unsigned MASS_KEXP_W = 6;
  localparam int unsigned MASS_EXTRA_W = 8;
  localparam int unsigned MASS_TERM_W = 18;
  localparam int unsigned MASS_NORM_W = 16;
  localparam int unsigned MASS_CODE_OFS = 4;

  typedef struct packed {
    logic [MASS_BASE_W-1:0]         base;
    logic [MASS_SLOPE_W-1:0]        slope;
    logic signed [MASS_CURVE_W-1:0] curve;
    logic [MASS_KEXP_W-1:0]         exp;
  } mass_seg_t;

  // ===========================================================================
  // Trees, leaves and scores
  // ===========================================================================

  localparam int unsigned TREES_PER_LANE = 8;
  localparam int unsigned TREE_W = 3;
  localparam int unsigned NODE_ADDR_W = 8;
  localparam int unsigned LEAF_W = 16;
  localparam int unsigned N_CLASS = 4;
  localparam int unsigned CLASS_W = 2;
  localparam int unsigned SCORE_W = 24;
  localparam int unsigned LANE_SUM_W = 19;
  localparam int unsigned FLOP_LEVELS = 3;

  // Oblique node: right when wa * ka + wb * kb >= thr. A zero weight leaves its
  // feature unused, and a used invalid feature takes the default direction.
  localparam int unsigned WEIGHT_W = 8;
  localparam int unsigned NODE_THR_W = 25;
  localparam int unsigned NODE_SUM_W = 26;
  localparam int unsigned PAIR_ADDR_W = NODE_ADDR_W - 1;

  typedef struct packed {
    logic                         dflt_right;
    logic [FEAT_IDX_W-1:0]        fidx_a;
    logic [FEAT_IDX_W-1:0]        fidx_b;
    logic signed [WEIGHT_W-1:0]   weight_a;
    logic signed [WEIGHT_W-1:0]   weight_b;
    logic signed [NODE_THR_W-1:0] thr;
  } node_t;

  // Sibling pair: nodes 2n (left) and 2n + 1 (right) of one level
  typedef struct packed {
    node_t right;
    node_t left;
  } node_pair_t;

  // Host words of a node in the table window
  localparam int unsigned NODE_WORD_SPLIT = 0;
  localparam int unsigned NODE_WORD_THR = 1;

  // Field positions in the host words
  localparam int unsigned WORD_FIDX_A = 0;
  localparam int unsigned WORD_FIDX_B = 8;
  localparam int unsigned WORD_WEIGHT_A = 16;
  localparam int unsigned WORD_WEIGHT_B = 24;
  localparam int unsigned WORD_THR = 0;
  localparam int unsigned WORD_DFLT = 31;

  function automatic logic [31:0] node_word(input node_t node, input logic half);
    logic [31:0] word;
    word = '0;
    if (half == 1'(NODE_WORD_THR)) begin
      word[WORD_THR+:NODE_THR_W] = node.thr;
      word[WORD_DFLT]            = node.dflt_right;
    end else begin
      word[WORD_FIDX_A+:FEAT_IDX_W] = node.fidx_a;
      word[WORD_FIDX_B+:FEAT_IDX_W] = node.fidx_b;
      word[WORD_WEIGHT_A+:WEIGHT_W] = node.weight_a;
      word[WORD_WEIGHT_B+:WEIGHT_W] = node.weight_b;
    end
    return word;
  endfunction

  function automatic node_t node_merge(input node_t node, input logic half,
                                       input logic [31:0] word);
    node_t merged;
    merged = node;
    if (half == 1'(NODE_WORD_THR)) begin
      merged.thr        = word[WORD_THR+:NODE_THR_W];
      merged.dflt_right = word[WORD_DFLT];
    end else begin
      merged.fidx_a   = word[WORD_FIDX_A+:FEAT_IDX_W];
      merged.fidx_b   = word[WORD_FIDX_B+:FEAT_IDX_W];
      merged.weight_a = word[WORD_WEIGHT_A+:WEIGHT_W];
      merged.weight_b = word[WORD_WEIGHT_B+:WEIGHT_W];
    end
    return merged;
  endfunction

  typedef struct packed {
    logic signed [LEAF_W-1:0] right;
    logic signed [LEAF_W-1:0] left;
  } leaf_row_t;

  // Lane result at LEAF_AT: sums of trees 0-6 per class, and tree 7 alone
  typedef struct packed {
    logic [N_CLASS-1:0][LANE_SUM_W-1:0] class_sum;
    logic [LEAF_W-1:0]                  last_leaf;
    logic [CLASS_W-1:0]                 last_class;
  } lane_sum_t;

  typedef logic [N_CLASS-1:0][SCORE_W-1:0] scores_t;

  // ===========================================================================
  // Menu, prescales and final decision
  // ===========================================================================

  localparam int unsigned N_CUTS = 64;
  localparam int unsigned N_TRIG = 64;
  localparam int unsigned PRESCALE_W = 16;
  localparam int unsigned N_RULES = 4;
  localparam int unsigned RULE_W_MAX = 256;

  typedef struct packed {
    logic                  src_feat;
    logic [FEAT_IDX_W-1:0] idx;
    logic                  op_lt;
    logic [SCORE_W-1:0]    thr;
  } cut_t;

  typedef struct packed {
    logic              mode_or;
    logic [N_CUTS-1:0] mask;
  } trig_t;

  typedef struct packed {
    logic       enable;
    logic [8:0] window;
    logic [8:0] max_accepts;
  } rule_t;

  // Decision record, four 128-bit beats
  typedef struct packed {
    logic [TAG_W-1:0]            tag;
    lane_flags_t [LANES_MAX-1:0] lane_flags;
    vertex_sum_t                 vertex;
    logic [N_RULES-1:0]          rule_veto;
    logic                        seq_err;
    logic                        bank;
    logic                        vetoed;
    logic                        accept;
    logic [N_TRIG-1:0]           raw;
    logic [N_TRIG-1:0]           prescaled;
    scores_t                     scores;
  } decision_rec_t;

  localparam int unsigned REC_BEATS = 4;
  localparam int unsigned DAQ_W = 128;
  localparam int unsigned EVT_NUM_W = 32;

  // ===========================================================================
  // Readout, rate counters and spy buffer
  // ===========================================================================

  localparam int unsigned DAQ_RECORDS = 32;
  localparam int unsigned DAQ_COUNT_W = 6;
  localparam int unsigned RATE_AT = 56;
  localparam int unsigned SPY_ENTRIES = 512;
  localparam int unsigned SPY_ENTRY_W = 9;
  localparam int unsigned SPY_HELD_W = 11;
  localparam int unsigned SPY_WORD_W = 8;
  localparam int unsigned SPY_WORDS = 188;
  localparam int unsigned SPY_WORD_TAG = 112;
  localparam int unsigned SPY_WORD_FLAGS = 113;
  localparam int unsigned SPY_WORD_REC0 = 114;
  localparam int unsigned SPY_WORD_TRACK_FLAGS = 130;
  localparam int unsigned SPY_WORD_TRACK0 = 132;
  localparam int unsigned SPY_STRIDE = 'h400;

  // Input half of a spy entry, taken from the aligned read
  typedef struct packed {
    logic                             seq_err;
    logic                             bank;
    logic [TAG_W-1:0]                 tag;
    lane_flags_t [LANES_MAX-1:0]      lane_flags;
    logic [SLOTS_MAX-1:0][LANE_W-1:0] words;
    logic [N_TRACKS-1:0][LANE_W-1:0]  tracks;
  } spy_in_t;

  // ===========================================================================
  // Host table window
  // ===========================================================================

  localparam int unsigned TBL_ADDR_W = 18;

  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic [TBL_ADDR_W-1:0] addr;
    logic [31:0]           wdata;
  } tbl_req_t;

  typedef struct packed {
    logic        valid;
    logic        err;
    logic [31:0] rdata;
  } tbl_rsp_t;

  // Table word addresses, the byte address divided by 4. Lane l's block starts at
  // TBL_LANE0 + TBL_LANE_WORDS * l, and the offsets below are within a block.
  localparam int unsigned TBL_LANE0 = 'h10000;
  localparam int unsigned TBL_LANE_WORDS = 2048;
  localparam int unsigned TBL_NODE0 = 0;
  localparam int unsigned TBL_TREE_WORDS = 128;
  localparam int unsigned TBL_LEAF0 = 1024;
  localparam int unsigned TBL_CLASS = 1280;
  localparam int unsigned TBL_GLOBAL0 = 'hC000;
  localparam int unsigned TBL_BASE_SCORE0 = 'hC000;
  localparam int unsigned TBL_CUT0 = 'hC040;
  localparam int unsigned TBL_TRIG0 = 'hC100;
  localparam int unsigned TBL_PRESCALE0 = 'hC200;
  localparam int unsigned TBL_TRACK0 = 'hC300;
  localparam int unsigned TBL_TRACK_WORDS = 8;
  localparam int unsigned TBL_TRACK_SELECT = 0;
  localparam int unsigned TBL_TRACK_BOUND0 = 1;
  localparam int unsigned TBL_TRACK_WINDOW0 = 4;

  // Field positions of the track selection word
  localparam int unsigned WORD_MIN_STUBS = 0;
  localparam int unsigned WORD_MAX_CHI2 = 4;
  localparam int unsigned WORD_WEIGHT_CLIP = 16;

  // Field positions of the cut word
  localparam int unsigned WORD_CUT_INDEX = 0;
  localparam int unsigned WORD_CUT_SRC = 8;
  localparam int unsigned WORD_CUT_OP = 9;

  // A model-wide table word, decoded from its word address
  typedef struct packed {
    logic                   mapped;
    logic                   base;
    logic                   cut_thr;
    logic                   cut_cfg;
    logic                   trig_lo;
    logic                   trig_hi;
    logic                   trig_mode;
    logic                   prescale;
    logic                   track;
    logic [NODE_ADDR_W-1:0] addr;
  } tbl_global_t;

  // ===========================================================================
  // Register map, byte addresses
  // ===========================================================================

  localparam int unsigned APB_ADDR_W = 20;
  localparam logic [19:0] REG_ID = 20'h00000;
  localparam logic [19:0] REG_BUILD = 20'h00004;
  localparam logic [19:0] REG_CTRL = 20'h00008;
  localparam logic [19:0] REG_STATUS = 20'h0000C;
  localparam logic [19:0] REG_LATENCY = 20'h00010;
  localparam logic [19:0] REG_BANK_SEL = 20'h00014;
  localparam logic [19:0] REG_SWAP_CTRL = 20'h00018;
  localparam logic [19:0] REG_SWAP_STATUS = 20'h0001C;
  localparam logic [19:0] REG_VETO_LO = 20'h00020;
  localparam logic [19:0] REG_VETO_HI = 20'h00024;
  localparam logic [19:0] REG_ACCEPT_LO = 20'h00028;
  localparam logic [19:0] REG_ACCEPT_HI = 20'h0002C;
  localparam logic [19:0] REG_RULE0 = 20'h00030;
  localparam logic [19:0] REG_BOUNDARY = 20'h00040;
  localparam logic [19:0] REG_SNAP_SEQ = 20'h00044;
  localparam logic [19:0] REG_SPY_CTRL = 20'h00048;
  localparam logic [19:0] REG_SPY_STATUS = 20'h0004C;
  localparam logic [19:0] REG_DAQ_WATER = 20'h00050;
  localparam logic [19:0] REG_DAQ_STATUS = 20'h00054;
  localparam logic [19:0] REG_DAQ_DROPS = 20'h00058;
  localparam logic [19:0] REG_LAST_TAG = 20'h00060;
  localparam logic [19:0] REG_EVENTS = 20'h00064;
  localparam logic [19:0] REG_ACCEPTS = 20'h00068;
  localparam logic [19:0] REG_MARKER_DROP = 20'h00100;
  localparam logic [19:0] REG_MARKER_IDLE = 20'h00104;
  localparam logic [19:0] REG_TAG_SEQ = 20'h00108;
  localparam logic [19:0] REG_LANE_CNT0 = 20'h00200;
  localparam int unsigned LANE_CNT_STRIDE = 'h20;
  localparam logic [19:0] REG_RATE0 = 20'h00400;
  localparam logic [19:0] TABLE_BASE = 20'h10000;
  localparam logic [19:0] TABLE_END = 20'h7FFFF;
  localparam logic [19:0] SPY_BASE = 20'h80000;
  localparam logic [19:0] SPY_END = 20'hFFFFF;

  localparam logic [31:0] ID_VALUE = 32'h4756_4254;

  // Lane error counters, word offsets within a lane's block
  localparam int unsigned LCNT_ABSENT = 0;
  localparam int unsigned LCNT_CRC = 1;
  localparam int unsigned LCNT_TAG = 2;
  localparam int unsigned LCNT_SKEW = 3;
  localparam int unsigned LCNT_STRAY = 4;
  localparam int unsigned LCNT_TRUNC = 5;
  localparam int unsigned N_LCNT = 6;
  localparam int unsigned CNT_W = 32;

  // Swap refusal codes
  typedef enum logic [2:0] {
    SWAP_OK        = 3'd0,
    SWAP_NOT_AHEAD = 3'd1,
    SWAP_NO_MARKER = 3'd2,
    SWAP_BUSY      = 3'd3,
    SWAP_NOT_ARMED = 3'd4,
    SWAP_BAD_CMD   = 3'd5
  } swap_code_e;

  // Swap command, valid at the completing edge of a SWAP_CTRL write
  typedef struct packed {
    logic             arm;
    logic             cancel;
    logic [TAG_W-1:0] tag;
  } swap_cmd_t;

  // Swap state as seen by the registers
  typedef struct packed {
    logic             armed;
    logic             drain;
    logic             done;
    logic             cancelled;
    swap_code_e       code;
    logic [TAG_W-1:0] tag;
  } swap_state_t;

  // ===========================================================================
  // Functions
  // ===========================================================================

  // CRC-16 over one 64-bit word, MSB first
  function automatic logic [15:0] crc16_word(input logic [15:0] crc_in, input logic [63:0] data);
    logic [15:0] crc;
    crc = crc_in;
    for (int i = 63; i >= 0; i--) begin
      crc = {crc[14:0], 1'b0} ^ ((crc[15] ^ data[i]) ? CRC_POLY : 16'h0000);
    end
    return crc;
  endfunction

  // CRC-16 over trailer bits 63:16, MSB first
  function automatic logic [15:0] crc16_trailer(input logic [15:0] crc_in, input logic [47:0] data);
    logic [15:0] crc;
    crc = crc_in;
    for (int i = 47; i >= 0; i--) begin
      crc = {crc[14:0], 1'b0} ^ ((crc[15] ^ data[i]) ? CRC_POLY : 16'h0000);
    end
    return crc;
  endfunction

  // Record beat b of a decision record, with its event number
  function automatic logic [DAQ_W-1:0] rec_beat(
    input decision_rec_t rec, input logic [EVT_NUM_W-1:0] number, input int unsigned beat);
    logic [DAQ_W-1:0] data;
    data = '0;
    case (beat)
      0: begin
        data[127:112] = rec.tag;
        data[111:80]  = rec.lane_flags[TRACK_LANE0-1:0];
        data[79:76]   = rec.rule_veto;
        data[75]      = rec.seq_err;
        data[74]      = rec.bank;
        data[73]      = rec.vetoed;
        data[72]      = rec.accept;
        data[63:0]    = rec.raw;
      end
      1: begin
        data[63:0]   = rec.prescaled;
        data[95:64]  = 32'(signed'(rec.scores[0]));
        data[127:96] = 32'(signed'(rec.scores[1]));
      end
      2: begin
        data[31:0]  = 32'(signed'(rec.scores[2]));
        data[63:32] = 32'(signed'(rec.scores[3]));
        data[95:64] = number;
      end
      default: begin
        data[15:0]  = rec.lane_flags[DENSE_LANE0-1:TRACK_LANE0];
        data[27:16] = rec.vertex.z_pv;
        data[48:32] = rec.vertex.peak;
        data[60:56] = rec.vertex.assoc_count;
        data[79:64] = rec.lane_flags[LANES_MAX-1:DENSE_LANE0];
      end
    endcase
    return data;
  endfunction

  // Order-preserving keys
  function automatic logic [KEY_W-1:0] eta_key(input logic [11:0] eta);
    return {4'b0000, ~eta[11], eta[10:0]};
  endfunction

  function automatic logic [KEY_W-1:0] phi_key(input logic [11:0] phi);
    return {4'b0000, phi};
  endfunction

  function automatic logic [KEY_W-1:0] z0_key(input logic [Z0_W-1:0] z0);
    return {4'b0000, ~z0[Z0_W-1], z0[Z0_W-2:0]};
  endfunction

  // z0 bin of 64 codes, bin 0 from -2048
  function automatic logic [Z_BIN_W-1:0] z0_bin(input logic [Z0_W-1:0] z0);
    return {~z0[Z0_W-1], z0[Z0_W-2:Z0_W-Z_BIN_W]};
  endfunction

  // Centre code of a z0 bin, -2016 to 2016
  function automatic logic [Z0_W-1:0] bin_centre(input logic [Z_BIN_W-1:0] bin);
    return {~bin[Z_BIN_W-1], bin[Z_BIN_W-2:0], 1'b1, 5'd0};
  endfunction

  // Wrapped |delta-phi| in phi LSB, 0 to 2048
  function automatic logic [11:0] dphi_abs(input logic [11:0] phi_a, input logic [11:0] phi_b);
    logic [11:0] diff;
    diff = phi_a - phi_b;
    return diff[11] ? (12'd0 - diff) : diff;
  endfunction

  // |delta-eta| in eta LSB, 0 to 4095
  function automatic logic [11:0] deta_abs(input logic [11:0] eta_a, input logic [11:0] eta_b);
    logic signed [12:0] diff;
    diff = $signed({eta_a[11], eta_a}) - $signed({eta_b[11], eta_b});
    return diff[12] ? 12'(-diff) : diff[11:0];
  endfunction

  // Model-wide table decode. Words below TBL_GLOBAL0 map to nothing here,
  // because every offset then wraps past its table.
  function automatic tbl_global_t tbl_global(input logic [TBL_ADDR_W-1:0] word,
                                             input int unsigned base_n);
    localparam int unsigned INDEX_W = $clog2(N_TRIG);
    tbl_global_t                  dec;
    logic        [TBL_ADDR_W-1:0] base_rel;
    logic        [TBL_ADDR_W-1:0] cut_rel;
    logic        [TBL_ADDR_W-1:0] trig_rel;
    logic        [TBL_ADDR_W-1:0] prescale_rel;
    logic        [TBL_ADDR_W-1:0] track_rel;

    base_rel     = word - TBL_ADDR_W'(TBL_BASE_SCORE0);
    cut_rel      = word - TBL_ADDR_W'(TBL_CUT0);
    trig_rel     = word - TBL_ADDR_W'(TBL_TRIG0);
    prescale_rel = word - TBL_ADDR_W'(TBL_PRESCALE0);
    track_rel    = word - TBL_ADDR_W'(TBL_TRACK0);

    dec          = '0;
    if (32'(base_rel) < N_CLASS) begin
      dec.mapped = 1'b1;
      dec.base   = (32'(base_rel) < base_n);
      dec.addr   = base_rel[NODE_ADDR_W-1:0];
    end else if (32'(cut_rel) < 2 * N_CUTS) begin
      dec.mapped  = 1'b1;
      dec.cut_thr = !cut_rel[0];
      dec.cut_cfg = cut_rel[0];
      dec.addr    = NODE_ADDR_W'(cut_rel[INDEX_W:1]);
    end else if (32'(trig_rel) < 4 * N_TRIG) begin
      dec.trig_lo   = (trig_rel[1:0] == 2'd0);
      dec.trig_hi   = (trig_rel[1:0] == 2'd1);
      dec.trig_mode = (trig_rel[1:0] == 2'd2);
      dec.mapped    = dec.trig_lo || dec.trig_hi || dec.trig_mode;
      dec.addr      = NODE_ADDR_W'(trig_rel[INDEX_W+1:2]);
    end else if (32'(prescale_rel) < N_TRIG) begin
      dec.mapped   = 1'b1;
      dec.prescale = 1'b1;
      dec.addr     = NODE_ADDR_W'(prescale_rel[INDEX_W-1:0]);
    end else if (32'(track_rel) < TBL_TRACK_WORDS) begin
      dec.mapped = 1'b1;
      dec.track  = 1'b1;
      dec.addr   = NODE_ADDR_W'(track_rel[$clog2(TBL_TRACK_WORDS)-1:0]);
    end
    return dec;
  endfunction

  // Carry-save tree of 3:2 compressors over a number of operands. Every level
  // turns each group of three rows into two, and the rows of all levels are
  // numbered in one array, level after level.
  function automatic int unsigned csa_level_rows(input int unsigned operands,
                                                 input int unsigned level);
    int unsigned rows;
    rows = operands;
    for (int unsigned l = 0; l < level; l++) rows -= rows / 3;
    return rows;
  endfunction

  function automatic int unsigned csa_depth(input int unsigned operands);
    int unsigned depth;
    depth = 0;
    while (csa_level_rows(operands, depth) > 2) depth++;
    return depth;
  endfunction

  function automatic int unsigned csa_level_offset(input int unsigned operands,
                                                   input int unsigned level);
    int unsigned offset;
    offset = 0;
    for (int unsigned l = 0; l < level; l++) offset += csa_level_rows(operands, l);
    return offset;
  endfunction

endpackage
