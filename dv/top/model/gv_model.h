// =============================================================================
// gv_model.h : transaction-level reference model of the trigger processor
// =============================================================================

#ifndef GV_MODEL_H
#define GV_MODEL_H

#include <array>
#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "gv_model_swap.h"
#include "gv_model_readout.h"
#include "gv_model_vertex.h"

namespace gv {

// =============================================================================
// Constants
// =============================================================================

// Lanes and slots. kObjLanes, kLanes and kSlots are those of the standard
// input. The 12-lane input has kLanesMax lanes and kSlotsMax slots, and its
// object lanes 8 to 11 are port lanes kDenseLane0 to 15.
constexpr int kObjLanes       = 8;
constexpr int kObjLanesDense  = 12;
constexpr int kTrackLanes     = 4;
constexpr int kTrackLane0     = 8;
constexpr int kDenseLane0     = 12;
constexpr int kLanes          = kObjLanes + kTrackLanes;
constexpr int kLanesMax       = 16;
constexpr int kFrameWords     = 8;
constexpr int kObjWords       = 7;
constexpr int kDenseWords     = 8;
constexpr int kSlots          = 56;
constexpr int kSlotsMax       = 96;
constexpr int kTracks         = kTrackLanes * 7;
constexpr int kSkewMax        = 16;
constexpr int kTrailerLast    = 23;
constexpr int kReadAt         = 25;
constexpr int kRecordAt       = 57;
constexpr int kNaturalLatency = 58;
constexpr int kLatencyMax     = 255;
constexpr int kMarkerSpacing  = 8;
constexpr int kFeatures       = 144;
constexpr int kFeatureIndices = 256;
constexpr int kTrackFeature0  = 128;
constexpr int kLeadObjects    = 10;
constexpr int kTreesPerLane   = 8;
constexpr int kLevels         = 6;
constexpr int kClasses        = 4;
constexpr int kCuts           = 64;
constexpr int kTriggers       = 64;
constexpr int kRules          = 4;
constexpr int kPairs          = 24;
constexpr int32_t kScoreMax   = 8388607;
constexpr int32_t kScoreMin   = -8388608;
constexpr uint64_t kQuietEdges = 6;

// Edges from a marker or lane word to the step of the counters it causes
constexpr uint64_t kMarkerCountDelay = 1;
constexpr uint64_t kWordCountDelay   = 2;

// Table window byte range (model-wide tables, then the lane blocks). Table
// word w is at byte address 4w, so words are numbered from byte 0.
constexpr uint32_t kTableBase  = 0x30000;
constexpr uint32_t kTableEnd   = 0x7FFFF;
constexpr uint32_t kTableWords = (kTableEnd + 1) / 4;

// First lane block word, and word offsets within a block
constexpr uint32_t kLaneBlock0  = 0x10000;
constexpr uint32_t kLaneWords   = 2048;
constexpr uint32_t kTreeWords   = 128;
constexpr uint32_t kHeapNodes   = 63;
constexpr uint32_t kLeafRow0    = 1024;
constexpr uint32_t kLeafRows    = 32;
constexpr uint32_t kClassWord   = 1280;

// Model-wide tables, as table words
constexpr uint32_t kBaseScore0  = 0xC000;
constexpr uint32_t kCut0        = 0xC040;
constexpr uint32_t kTrig0       = 0xC100;
constexpr uint32_t kPrescale0   = 0xC200;
constexpr uint32_t kTrackParam0 = 0xC300;

// Node words: split word (fa, fb, wa, wb) and threshold word (threshold, dflt)
constexpr uint32_t kSplitMask     = 0xFFFFFFFF;
constexpr uint32_t kThresholdMask = 0x81FFFFFF;
constexpr int      kThresholdBits = 25;
constexpr int32_t  kAlwaysLeft    = 16777215;
constexpr int32_t  kAlwaysRight   = -16777216;

// Cut word: 7:0 index, 8 src, 9 op
constexpr uint32_t kCutMask      = 0x3FF;
constexpr uint32_t kCutIndexMask = 0xFF;
constexpr int      kCutSrcBit    = 8;
constexpr int      kCutOpBit     = 9;

// Track selection word and the eta bound and association window words
constexpr uint32_t kTrackSelectMask = 0x03FF0077;
constexpr uint32_t kTrackValueMask  = 0xFFF;

constexpr uint32_t tableByte(uint32_t word) { return 4 * word; }
constexpr uint32_t laneWord(int lane, uint32_t offset) { return kLaneBlock0 + kLaneWords * uint32_t(lane) + offset; }
constexpr uint32_t splitWord(int lane, int tree, int heap) {
  return laneWord(lane, kTreeWords * uint32_t(tree) + 2 * uint32_t(heap));
}
constexpr uint32_t thresholdWord(int lane, int tree, int heap) { return splitWord(lane, tree, heap) + 1; }
constexpr uint32_t leafRowWord(int lane, int tree, int row) {
  return laneWord(lane, kLeafRow0 + kLeafRows * uint32_t(tree) + uint32_t(row));
}
constexpr uint32_t classWord(int lane) { return laneWord(lane, kClassWord); }

// Register byte addresses
enum Reg : uint32_t {
  kRegId          = 0x000,
  kRegBuild       = 0x004,
  kRegCtrl        = 0x008,
  kRegStatus      = 0x00C,
  kRegLatency     = 0x010,
  kRegBankSel     = 0x014,
  kRegSwapCtrl    = 0x018,
  kRegSwapStatus  = 0x01C,
  kRegVetoLo      = 0x020,
  kRegVetoHi      = 0x024,
  kRegAcceptLo    = 0x028,
  kRegAcceptHi    = 0x02C,
  kRegRule0       = 0x030,
  kRegBoundary    = 0x040,
  kRegSnapSeq     = 0x044,
  kRegSpyCtrl     = 0x048,
  kRegSpyStatus   = 0x04C,
  kRegDaqWater    = 0x050,
  kRegDaqStatus   = 0x054,
  kRegDaqDrops    = 0x058,
  kRegSpyPage     = 0x05C,
  kRegLastTag     = 0x060,
  kRegEvents      = 0x064,
  kRegAccepts     = 0x068,
  kRegMarkerDrop  = 0x100,
  kRegMarkerIdle  = 0x104,
  kRegTagSeq      = 0x108,
  kRegLaneCnt0    = 0x200,
  kRegRate0       = 0x400,
};

constexpr uint32_t kIdValue      = 0x47564254;
constexpr uint32_t kVersion      = 0x13;
constexpr uint32_t kLaneCntStride = 0x20;

enum LaneCounter { kCntAbsent = 0, kCntCrc, kCntTag, kCntSkew, kCntStray, kCntTrunc, kLaneCounters };

// =============================================================================
// Build options
// =============================================================================

struct BuildConfig {
  int  tree_lanes    = 32;
  bool pairwise_en   = true;
  bool spy_en        = true;
  bool multiclass_en = true;
  bool track_en      = true;
  int  obj_lanes     = kObjLanes;
};

// Slot map of one input: words per object lane, first slot of each type
// (jet, e/gamma, muon, tau, sum) and the slot count
struct SlotMap {
  int lane_words = kObjWords;
  int first[6]   = {0, 16, 32, 40, 48, 56};
  int slots() const { return first[5]; }
  int count(int type) const { return first[type] - first[type - 1]; }
};

const SlotMap& slotMap(int obj_lanes);
int  laneCount(int obj_lanes);
int  objLanePort(int object_lane);
int  portObjLane(int lane);
bool denseLane(int obj_lanes, int lane);

// =============================================================================
// Pure functions of the datasheet
// =============================================================================

uint16_t crc16Bits(uint16_t crc, uint64_t data, int bits);
uint16_t frameCrc(const uint64_t words[kFrameWords]);
uint16_t crc16Bytes(const uint8_t* data, size_t len);
uint32_t cutWordFromRelease11(uint32_t word);
uint64_t objectWord(bool present, int type, uint16_t pt, int eta, uint16_t phi, uint32_t quality);
uint64_t trailerWord(uint16_t tag, int lane, uint16_t crc);
uint16_t etaKey(uint16_t eta12);
uint16_t phiKey(uint16_t phi12);
uint16_t deltaPhi(uint16_t phi_a, uint16_t phi_b);
uint16_t deltaEta(uint16_t eta_a, uint16_t eta_b);
int32_t  saturateScore(int64_t value);
int32_t  signExtend(uint32_t value, int bits);
int      slotType(int slot, int obj_lanes = kObjLanes);

// Dense frame of the 12-lane input: tag nibbles in bits 19:16 of words 0-3,
// CRC nibbles in bits 19:16 of words 4-7
uint16_t denseFrameCrc(int lane, const uint64_t words[kDenseWords]);
uint16_t denseTag(const uint64_t words[kDenseWords]);
uint16_t denseCrcField(const uint64_t words[kDenseWords]);
void     denseFrame(int lane, uint16_t tag, uint64_t words[kDenseWords]);
bool     denseMatchedStandardFrame(int lane, uint16_t tag, uint16_t dense_tag, uint64_t words[kFrameWords]);

// =============================================================================
// Per-event results
// =============================================================================

struct LaneFlags {
  bool skew   = false;
  bool tag    = false;
  bool crc    = false;
  bool absent = false;
  uint32_t nibble() const { return (skew << 3) | (tag << 2) | (crc << 1) | (absent ? 1u : 0u); }
};

struct Object {
  bool     valid = false;
  uint16_t pt    = 0;
  uint16_t eta   = 0;
  uint16_t phi   = 0;
  uint32_t qual  = 0;
  int      slot  = -1;
};

struct Feature {
  bool     valid = false;
  uint16_t key   = 0;
};

// =============================================================================
// Tree nodes
// =============================================================================

struct Node {
  int     fa        = 0;
  int     fb        = 0;
  int     wa        = 0;
  int     wb        = 0;
  int32_t threshold = 0;
  bool    dflt      = false;
};

Node     decodeNode(uint32_t split, uint32_t threshold);
uint32_t nodeSplit(const Node& node);
uint32_t nodeThreshold(const Node& node);
Node     axisNode(int feature, uint16_t threshold, bool dflt);
int64_t  nodeSum(const Node& node, const Feature& a, const Feature& b);
bool     nodeRight(const Node& node, const Feature& a, const Feature& b);

// =============================================================================
// Pairwise entries
// =============================================================================

struct MassEntry {
  int64_t base  = 0;
  int64_t slope = 0;
  int64_t curve = 0;
  int     exp   = 0;
};

struct MassTable {
  std::vector<MassEntry> segment;
  std::vector<MassEntry> direct;
};

struct MassTerm {
  uint64_t mantissa = 0;
  int      exp      = 0;
};

const MassTable& sinhTable();
const MassTable& sinTable();
MassTerm massTerm(const MassTable& table, uint32_t argument);
uint16_t massCode(uint16_t pt_a, uint16_t pt_b, uint16_t deta, uint16_t dphi);
double   massValue(uint16_t code);
void     pairFeatures(const Object lead[kLeadObjects], bool pairwise_en, Feature* out);

struct EventResult {
  uint32_t  number     = 0;
  uint64_t  marker_edge = 0;
  uint64_t  record_edge = 0;
  uint64_t  decision_edge = 0;
  uint16_t  tag        = 0;
  int       bank       = 0;
  bool      run_first  = false;
  bool      seq_err    = false;
  bool      lane_good[kLanesMax] = {};
  LaneFlags flags[kLanesMax];
  uint64_t  words[kSlotsMax] = {};
  uint64_t  tracks[kTracks] = {};
  VertexResult vertex = {};
  Object    slots[kSlotsMax];
  Object    lead[kLeadObjects];
  int       counts[4] = {};
  Feature   feat[kFeatures];
  int32_t   scores[kClasses] = {};
  uint64_t  raw        = 0;
  uint64_t  prescaled  = 0;
  bool      vetoed     = false;
  uint32_t  rule_flags = 0;
  bool      accept     = false;
  uint32_t  lane_flag_word() const;
  uint32_t  track_flag_word() const;
  uint32_t  dense_flag_word() const;
  const Feature& feature(int index) const;
};

// Result of one host access. A bit clear in check_mask is not predicted.
struct HostResult {
  bool     err_known  = true;
  bool     err        = false;
  uint32_t value      = 0;
  uint32_t check_mask = 0xFFFFFFFF;
};

// =============================================================================
// Model
// =============================================================================

class Model {
 public:
  explicit Model(const BuildConfig& config);

  // Per-edge calls, in this order for one edge: hostRead, marker, laneWord,
  // endEdge, hostWaitState, hostWrite. reset replaces all of them at an edge
  // with reset low.
  void       reset(uint64_t edge);
  HostResult hostRead(uint64_t edge, uint32_t addr);
  void       marker(uint64_t edge, uint16_t tag);
  void       laneWord(uint64_t edge, int lane, bool start, uint64_t data);
  void       endEdge(uint64_t edge);
  HostResult hostWrite(uint64_t edge, uint32_t addr, uint32_t data, uint32_t strb);

  // Wait-state edge of a write, the edge that ends its first access clock
  void       hostWaitState(uint64_t edge, uint32_t addr, uint32_t data, uint32_t strb);

  // Results in event order
  bool              pendingResults() const { return !results_.empty(); }
  const EventResult& frontResult() const { return results_.front(); }
  void              popResult() { results_.pop_front(); }

  // Table window in word units, inactive bank, no timing
  bool tableWordMask(uint32_t word, uint32_t* mask) const;

  // State for checks and stimulus
  bool     runEnabled() const { return run_en_; }
  int      latency() const { return latency_; }
  int      bankSel() const { return bank_sel_; }
  bool     busy(uint64_t edge) const;
  bool     busyBoundary(uint64_t edge) const;
  uint64_t lastOpenEdge() const { return last_open_edge_; }
  bool     runConstantWritable(uint64_t edge) const;
  uint32_t laneCounter(int lane, int counter) const { return lane_cnt_[lane][counter]; }
  uint32_t eventsCounter() const { return events_; }
  uint32_t acceptsCounter() const { return accepts_; }
  uint32_t markerDrops() const { return marker_drop_; }
  uint32_t markerIdles() const { return marker_idle_; }
  uint32_t tagSeqCounter() const { return tag_seq_; }
  const BuildConfig& config() const { return config_; }
  int      objLanes() const { return config_.obj_lanes; }
  int      lanes() const { return laneCount(config_.obj_lanes); }
  int      slots() const { return slotMap(config_.obj_lanes).slots(); }
  int      laneWords() const { return slotMap(config_.obj_lanes).lane_words; }
  Readout&       readout() { return readout_; }
  const Readout& readout() const { return readout_; }

  // Event evaluation from an aligned read, exposed for the self-test
  void evaluate(EventResult& result);
  void prescaleStep(EventResult& result);
  void finalStep(EventResult& result);

  // Direct table access for the self-test, bypassing the window rules
  void     pokeTable(int bank, uint32_t word, uint32_t value);
  uint32_t peekTable(int bank, uint32_t word) const;
  void     setRegisters(uint64_t veto, uint64_t accept, const uint32_t rules[kRules]);

  std::string error() const { return error_; }

  // Model swap, in gv_model_swap.cpp. hostSetup is called at the edge that
  // samples a setup phase, before hostRead.
  void     hostSetup(uint64_t edge, uint32_t addr);
  bool     swapArmed() const { return swap_.armed; }
  bool     swapDrain(uint64_t edge) const;
  uint64_t swapDrainEnd(uint64_t edge) const;
  const SwapState& swapState() const { return swap_; }

 private:
  struct Frame {
    bool     active   = false;
    uint64_t start    = 0;
    int      count    = 0;
    uint64_t words[kFrameWords] = {};
  };

  struct OpenEvent {
    uint64_t  marker_edge = 0;
    uint16_t  tag         = 0;
    int       bank        = 0;
    int       latency     = kNaturalLatency;
    bool      run_first   = false;
    bool      seq_err     = false;
    uint32_t  number      = 0;
    int       held[kLanesMax] = {};
    uint64_t  words[kLanesMax][kFrameWords] = {};
    LaneFlags flags[kLanesMax];
    bool      read_done   = false;
  };

  struct Decision {
    uint64_t marker_edge = 0;
    uint64_t edge        = 0;
    bool     accept      = false;
  };

  // Counts caused by the markers and words of one edge. EVENTS, MARKER_DROP,
  // MARKER_IDLE and TAG_SEQ take them kMarkerCountDelay edges later, STRAY
  // and TRUNC kWordCountDelay edges later, after a read and before a clear
  // completing at that edge.
  struct CounterStep {
    uint64_t     edge        = 0;
    uint32_t     events      = 0;
    uint32_t     marker_drop = 0;
    uint32_t     marker_idle = 0;
    uint32_t     tag_seq     = 0;
    uint32_t     lane[kLanesMax][kLaneCounters] = {};
  };

  uint32_t tableWord(int bank, uint32_t word);
  void     attribute(uint64_t edge, int lane, const Frame& frame);
  void     readEvent(OpenEvent& event, uint64_t edge);
  void     countStray(uint64_t edge, int lane, int counter);
  void     incrementLane(int lane, int counter, uint32_t* step = nullptr);
  CounterStep& stepAt(uint64_t edge);
  CounterStep  unstepped(uint64_t edge) const;
  HostResult registerRead(uint64_t edge, uint32_t addr);
  HostResult registerWrite(uint64_t edge, uint32_t addr, uint32_t data);
  bool     isRunConstant(uint32_t addr) const;
  int        swapBank(uint64_t edge, uint16_t tag, bool in_sequence);
  void       swapEndEdge(uint64_t edge);
  void       swapReset();
  void       swapRunDisabled();
  void       swapArm(uint16_t tag);
  void       swapCompletingEdge(uint64_t edge);
  uint32_t   swapStatusBits(uint64_t edge) const;
  HostResult swapRead(uint64_t edge, uint32_t addr) const;
  HostResult swapWrite(uint64_t edge, uint32_t data);

  BuildConfig config_;

  // Tables, both banks, in window word order
  std::vector<uint32_t> table_[2];
  std::vector<uint8_t>  known_[2];

  // Registers
  bool     run_en_      = false;
  int      latency_     = kNaturalLatency;
  int      bank_sel_    = 0;
  uint64_t veto_mask_   = 0;
  uint64_t accept_mask_ = 0;
  uint32_t rules_[kRules] = {};

  // Run state
  bool     have_open_       = false;
  uint64_t last_open_edge_  = 0;
  bool     run_start_pending_ = false;
  bool     run_has_event_   = false;
  bool     have_run_tag_    = false;
  uint16_t last_run_tag_    = 0;
  bool     have_last_tag_   = false;
  uint16_t last_tag_        = 0;
  uint64_t last_activity_edge_ = 0;

  // Final stage state
  uint32_t prescale_count_[kTriggers] = {};
  bool     have_prev_bank_  = false;
  int      prev_bank_       = 0;
  std::deque<bool> rule_history_[kRules];

  // Lanes and events
  Frame                 frame_[kLanesMax];
  std::deque<OpenEvent> events_in_flight_;
  std::deque<Decision>  decisions_;
  std::deque<EventResult> results_;

  // Counters
  uint32_t events_      = 0;
  uint32_t accepts_     = 0;
  uint32_t marker_drop_ = 0;
  uint32_t marker_idle_ = 0;
  uint32_t tag_seq_     = 0;
  uint32_t     lane_cnt_[kLanesMax][kLaneCounters] = {};
  std::deque<CounterStep> steps_;

  Readout readout_;

  std::string error_;

  SwapState           swap_;
  std::deque<BankUse> bank_use_;
};

}  // namespace gv

#endif
