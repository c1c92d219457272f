// =============================================================================
// gv_csr_pkg.sv : register map constants of the APB block
// =============================================================================

package gv_csr_pkg;

  import gv_pkg::*;

  // ===========================================================================
  // Words and pages
  // ===========================================================================

  localparam int unsigned WORD_W = 32;
  localparam int unsigned PAGE_W = 8;
  localparam int unsigned INDEX_W = 6;
  localparam logic [7:0] BUILD_VERSION = 8'h13;  // major and minor, 1.3
  localparam logic [3:0] STRB_FULL = 4'hF;

  // Register pages, address bits 15:8
  localparam logic [PAGE_W-1:0] PAGE_MAIN = REG_ID[15:8];
  localparam logic [PAGE_W-1:0] PAGE_MARKER = REG_MARKER_DROP[15:8];
  localparam logic [PAGE_W-1:0] PAGE_RATE = REG_RATE0[15:8];

  // Word index of each register within its page
  localparam logic [INDEX_W-1:0] IDX_ID = REG_ID[7:2];
  localparam logic [INDEX_W-1:0] IDX_BUILD = REG_BUILD[7:2];
  localparam logic [INDEX_W-1:0] IDX_CTRL = REG_CTRL[7:2];
  localparam logic [INDEX_W-1:0] IDX_STATUS = REG_STATUS[7:2];
  localparam logic [INDEX_W-1:0] IDX_LATENCY = REG_LATENCY[7:2];
  localparam logic [INDEX_W-1:0] IDX_BANK_SEL = REG_BANK_SEL[7:2];
  localparam logic [INDEX_W-1:0] IDX_SWAP_CTRL = REG_SWAP_CTRL[7:2];
  localparam logic [INDEX_W-1:0] IDX_SWAP_STATUS = REG_SWAP_STATUS[7:2];
  localparam logic [INDEX_W-1:0] IDX_VETO_LO = REG_VETO_LO[7:2];
  localparam logic [INDEX_W-1:0] IDX_VETO_HI = REG_VETO_HI[7:2];
  localparam logic [INDEX_W-1:0] IDX_ACCEPT_LO = REG_ACCEPT_LO[7:2];
  localparam logic [INDEX_W-1:0] IDX_ACCEPT_HI = REG_ACCEPT_HI[7:2];
  localparam logic [INDEX_W-1:0] IDX_RULE0 = REG_RULE0[7:2];
  localparam logic [INDEX_W-1:0] IDX_BOUNDARY = REG_BOUNDARY[7:2];
  localparam logic [INDEX_W-1:0] IDX_SNAP_SEQ = REG_SNAP_SEQ[7:2];
  localparam logic [INDEX_W-1:0] IDX_SPY_CTRL = REG_SPY_CTRL[7:2];
  localparam logic [INDEX_W-1:0] IDX_SPY_STATUS = REG_SPY_STATUS[7:2];
  localparam logic [INDEX_W-1:0] IDX_DAQ_WATER = REG_DAQ_WATER[7:2];
  localparam logic [INDEX_W-1:0] IDX_DAQ_STATUS = REG_DAQ_STATUS[7:2];
  localparam logic [INDEX_W-1:0] IDX_DAQ_DROPS = REG_DAQ_DROPS[7:2];
  localparam logic [INDEX_W-1:0] IDX_LAST_TAG = REG_LAST_TAG[7:2];
  localparam logic [INDEX_W-1:0] IDX_EVENTS = REG_EVENTS[7:2];
  localparam logic [INDEX_W-1:0] IDX_ACCEPTS = REG_ACCEPTS[7:2];
  localparam logic [INDEX_W-1:0] IDX_MARKER_DROP = REG_MARKER_DROP[7:2];
  localparam logic [INDEX_W-1:0] IDX_MARKER_IDLE = REG_MARKER_IDLE[7:2];
  localparam logic [INDEX_W-1:0] IDX_TAG_SEQ = REG_TAG_SEQ[7:2];

  // Spy page select, only in the 12-lane input
  localparam logic [19:0] REG_SPY_PAGE = 20'h0005C;
  localparam logic [INDEX_W-1:0] IDX_SPY_PAGE = REG_SPY_PAGE[7:2];

  // Lane counter area from REG_LANE_CNT0, lane in address bits 8:5 and
  // counter in bits 4:2
  localparam int unsigned LANE_SEL_LSB = $clog2(LANE_CNT_STRIDE);
  localparam int unsigned LANE_AREA_LSB = LANE_SEL_LSB + LANE_ID_W;
  localparam int unsigned LCNT_SEL_W = LANE_SEL_LSB - 2;

  // Spy word between the track lane flags and the track words, refused
  localparam int unsigned SPY_WORD_GAP = SPY_WORD_TRACK_FLAGS + 1;

  // Page 1 of a 12-lane input entry holds the object words of slots 56 to 95
  localparam int unsigned SPY_PAGE1_SLOT0 = SPY_WORD_TAG / 2;
  localparam int unsigned SPY_PAGE1_WORDS = 2 * (SLOTS_MAX - SPY_PAGE1_SLOT0);

  // ===========================================================================
  // Write selects
  // ===========================================================================

  // Writable registers, one write select each
  localparam int unsigned WR_CTRL = 0;
  localparam int unsigned WR_LATENCY = 1;
  localparam int unsigned WR_BANK_SEL = 2;
  localparam int unsigned WR_VETO_LO = 3;
  localparam int unsigned WR_VETO_HI = 4;
  localparam int unsigned WR_ACCEPT_LO = 5;
  localparam int unsigned WR_ACCEPT_HI = 6;
  localparam int unsigned WR_RULE0 = 7;
  localparam int unsigned WR_BOUNDARY = WR_RULE0 + N_RULES;
  localparam int unsigned WR_DAQ_WATER = WR_BOUNDARY + 1;
  localparam int unsigned N_WR = WR_DAQ_WATER + 1;

  // ===========================================================================
  // Register fields
  // ===========================================================================

  localparam int unsigned CTRL_RUN_EN = 0;
  localparam int unsigned CTRL_CNT_CLR = 1;
  localparam int unsigned STATUS_RUN_EN = 0;
  localparam int unsigned STATUS_BUSY = 1;
  localparam int unsigned STATUS_BANK = 2;
  localparam int unsigned STATUS_ARMED = 3;
  localparam int unsigned STATUS_DRAIN = 4;
  localparam int unsigned STATUS_RUN_EVENT = 5;
  localparam int unsigned SWAP_ARM = 16;
  localparam int unsigned SWAP_CANCEL = 17;
  localparam int unsigned SPY_FREEZE = 0;
  localparam int unsigned SPY_RELEASE = 1;
  localparam int unsigned SPY_FREEZING = 0;
  localparam int unsigned SPY_FROZEN = 1;
  localparam int unsigned SPY_HELD_LSB = 2;
  localparam int unsigned SPY_NEWEST_LSB = 16;
  localparam int unsigned SPY_PAGE_SEL = 0;
  localparam int unsigned SWAP_ST_ARMED = 0;
  localparam int unsigned SWAP_ST_DRAIN = 1;
  localparam int unsigned SWAP_ST_DONE = 2;
  localparam int unsigned SWAP_ST_CANCELLED = 3;
  localparam int unsigned SWAP_ST_CODE_LSB = 4;
  localparam int unsigned SWAP_ST_TAG_LSB = 16;
  localparam int unsigned RULE_W_LSB = 0;
  localparam int unsigned RULE_N_LSB = 16;
  localparam int unsigned RULE_EN = 31;
  localparam int unsigned RULE_FIELD_W = 9;
  localparam int unsigned WATER_W = 6;
  localparam int unsigned WATER_HIGH_LSB = 0;
  localparam int unsigned WATER_LOW_LSB = 8;
  localparam logic [WATER_W-1:0] WATER_HIGH_RESET = 6'd24;
  localparam logic [WATER_W-1:0] WATER_LOW_RESET = 6'd8;
  localparam int unsigned DAQ_STATUS_BUSY = 8;
  localparam logic [LATENCY_W-1:0] LATENCY_RESET = LATENCY_W'(NATURAL_LATENCY);

endpackage
