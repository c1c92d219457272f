// =============================================================================
// gv_model.cpp : model host window, markers, alignment and counters
// =============================================================================

#include "gv_model.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>

namespace gv {

// =============================================================================
// Datasheet functions
// =============================================================================

uint16_t crc16Bits(uint16_t crc, uint64_t data, int bits) {
  for (int i = bits - 1; i >= 0; --i) {
    const bool feedback = ((crc >> 15) & 1) ^ ((data >> i) & 1);
    crc = static_cast<uint16_t>(crc << 1);
    if (feedback) crc ^= 0x1021;
  }
  return crc;
}

uint16_t frameCrc(const uint64_t words[kFrameWords]) {
  uint16_t crc = 0xFFFF;
  for (int w = 0; w < kObjWords; ++w) crc = crc16Bits(crc, words[w], 64);
  return crc16Bits(crc, words[kObjWords] >> 16, 48);
}

uint16_t crc16Bytes(const uint8_t* data, size_t len) {
  uint16_t crc = 0xFFFF;
  for (size_t i = 0; i < len; ++i) crc = crc16Bits(crc, data[i], 8);
  return crc;
}

uint64_t objectWord(bool present, int type, uint16_t pt, int eta, uint16_t phi, uint32_t quality) {
  return (uint64_t(present ? 1 : 0) << 63) | (uint64_t(type & 7) << 60) | (uint64_t(pt) << 44) |
         (uint64_t(uint32_t(eta) & 0xFFF) << 32) | (uint64_t(phi & 0xFFF) << 20) |
         uint64_t(quality & 0xFFFFF);
}

uint64_t trailerWord(uint16_t tag, int lane, uint16_t crc) {
  return (uint64_t(tag) << 48) | (uint64_t(lane & 0xF) << 44) | crc;
}

// A release 1.1 cut word (6:0 index, 7 src, 8 op) in the layout of this release
uint32_t cutWordFromRelease11(uint32_t word) {
  return (word & 0x7F) | (((word >> 7) & 1) << kCutSrcBit) | (((word >> 8) & 1) << kCutOpBit);
}

uint16_t etaKey(uint16_t eta12) {
  return static_cast<uint16_t>(((~eta12 >> 11) & 1) << 11 | (eta12 & 0x7FF));
}

uint16_t phiKey(uint16_t phi12) { return phi12 & 0xFFF; }

uint16_t deltaPhi(uint16_t phi_a, uint16_t phi_b) {
  const int d = (int(phi_a) - int(phi_b)) & 0xFFF;
  return static_cast<uint16_t>(d > 2048 ? 4096 - d : d);
}

uint16_t deltaEta(uint16_t eta_a, uint16_t eta_b) {
  const int a = signExtend(eta_a, 12);
  const int b = signExtend(eta_b, 12);
  return static_cast<uint16_t>(std::abs(a - b));
}

int32_t saturateScore(int64_t value) {
  if (value > kScoreMax) return kScoreMax;
  if (value < kScoreMin) return kScoreMin;
  return static_cast<int32_t>(value);
}

int32_t signExtend(uint32_t value, int bits) {
  const uint32_t mask = (bits == 32) ? 0xFFFFFFFFu : ((1u << bits) - 1);
  value &= mask;
  if (bits < 32 && (value >> (bits - 1)) & 1) value |= ~mask;
  return static_cast<int32_t>(value);
}

// =============================================================================
// Slot maps and dense frames
// =============================================================================

const SlotMap& slotMap(int obj_lanes) {
  static const SlotMap standard;
  static const SlotMap dense = [] {
    SlotMap map;
    map.lane_words = kDenseWords;
    const int first[6] = {0, 32, 56, 72, 88, 96};
    for (int t = 0; t < 6; ++t) map.first[t] = first[t];
    return map;
  }();
  return obj_lanes == kObjLanesDense ? dense : standard;
}

int laneCount(int obj_lanes) { return obj_lanes == kObjLanesDense ? kLanesMax : kLanes; }

int objLanePort(int object_lane) { return object_lane < kTrackLane0 ? object_lane : object_lane + kTrackLanes; }

// Object lane of a port lane, -1 for a track lane
int portObjLane(int lane) {
  if (lane < kTrackLane0) return lane;
  if (lane >= kDenseLane0) return lane - kTrackLanes;
  return -1;
}

bool denseLane(int obj_lanes, int lane) { return obj_lanes == kObjLanesDense && portObjLane(lane) >= 0; }

int slotType(int slot, int obj_lanes) {
  const SlotMap& map = slotMap(obj_lanes);
  for (int type = 1; type < 5; ++type)
    if (slot < map.first[type]) return type;
  return 5;
}

// The lane number goes in first, then words 0-3 whole and words 4-7 without
// their CRC nibble
uint16_t denseFrameCrc(int lane, const uint64_t words[kDenseWords]) {
  uint16_t crc = crc16Bits(0xFFFF, uint64_t(lane & 0xF), 4);
  for (int w = 0; w < kDenseWords; ++w) {
    if (w < 4) {
      crc = crc16Bits(crc, words[w], 64);
    } else {
      crc = crc16Bits(crc, words[w] >> 20, 44);
      crc = crc16Bits(crc, words[w] & 0xFFFF, 16);
    }
  }
  return crc;
}

namespace {

uint16_t nibbles(const uint64_t* words) {
  uint16_t value = 0;
  for (int w = 0; w < 4; ++w) value = uint16_t(value << 4 | ((words[w] >> 16) & 0xF));
  return value;
}

}  // namespace

uint16_t denseTag(const uint64_t words[kDenseWords]) { return nibbles(words); }
uint16_t denseCrcField(const uint64_t words[kDenseWords]) { return nibbles(words + 4); }

// A standard frame whose dense reading passes the CRC with the tag
// dense_tag, for the directed wrong-format cases. The tag nibbles go in the
// quality bits 19:16 of words 0-3 and the CRC nibbles in those of words 4-6.
// Word 7 bits 19:16 are reserved and stay zero, so a solution needs a dense
// CRC ending in nibble 0, searched over the eta and phi of word 0. False when
// the search finds none.
bool denseMatchedStandardFrame(int lane, uint16_t tag, uint16_t dense_tag, uint64_t words[kFrameWords]) {
  constexpr uint64_t kNibble = 0xFull << 16;
  constexpr uint64_t kFree = 0xFFFFFFull << 20;
  for (int w = 0; w < kObjWords; ++w) words[w] &= ~kNibble;
  for (int w = 0; w < 4; ++w) words[w] |= uint64_t((dense_tag >> (12 - 4 * w)) & 0xF) << 16;
  for (uint64_t free = 0; free < (1u << 24); ++free) {
    words[0] = (words[0] & ~kFree) | (free << 20);
    for (uint32_t crc_nibbles = 0; crc_nibbles < 0x1000; ++crc_nibbles) {
      for (int w = 0; w < 3; ++w) words[4 + w] = (words[4 + w] & ~kNibble) | (uint64_t((crc_nibbles >> (8 - 4 * w)) & 0xF) << 16);
      words[kObjWords] = trailerWord(tag, lane, 0);
      words[kObjWords] = trailerWord(tag, lane, frameCrc(words));
      if (denseFrameCrc(lane, words) == uint16_t(crc_nibbles << 4)) return true;
    }
  }
  return false;
}

// Fills the tag and CRC nibbles of eight object words in place
void denseFrame(int lane, uint16_t tag, uint64_t words[kDenseWords]) {
  constexpr uint64_t kNibble = 0xFull << 16;
  for (int w = 0; w < 4; ++w) words[w] = (words[w] & ~kNibble) | (uint64_t((tag >> (12 - 4 * w)) & 0xF) << 16);
  const uint16_t crc = denseFrameCrc(lane, words);
  for (int w = 0; w < 4; ++w)
    words[4 + w] = (words[4 + w] & ~kNibble) | (uint64_t((crc >> (12 - 4 * w)) & 0xF) << 16);
}

// Object lanes 0-7, as in record beat 0
uint32_t EventResult::lane_flag_word() const {
  uint32_t word = 0;
  for (int l = 0; l < kObjLanes; ++l) word |= flags[l].nibble() << (4 * l);
  return word;
}

// Track lanes 8-11, as in record beat 3
uint32_t EventResult::track_flag_word() const {
  uint32_t word = 0;
  for (int l = 0; l < kTrackLanes; ++l) word |= flags[kTrackLane0 + l].nibble() << (4 * l);
  return word;
}

// Object lanes 8-11 of the 12-lane input (port lanes 12-15), as in record beat 3
uint32_t EventResult::dense_flag_word() const {
  uint32_t word = 0;
  for (int l = 0; l < kLanesMax - kDenseLane0; ++l) word |= flags[kDenseLane0 + l].nibble() << (4 * l);
  return word;
}

// Indices 144 to 255 select an entry that is never valid
const Feature& EventResult::feature(int index) const {
  static const Feature never;
  return index >= 0 && index < kFeatures ? feat[index] : never;
}

// =============================================================================
// Construction and reset
// =============================================================================

Model::Model(const BuildConfig& config) : config_(config), readout_(config.spy_en, config.obj_lanes == kObjLanesDense) {
  if (config_.obj_lanes != kObjLanes && config_.obj_lanes != kObjLanesDense) {
    std::fprintf(stderr, "model: OBJ_LANES %d is not a build of the datasheet\n", config_.obj_lanes);
    std::abort();
  }
  for (int b = 0; b < 2; ++b) {
    table_[b].assign(kTableWords, 0);
    known_[b].assign(kTableWords, 0);
  }
  reset(0);
}

void Model::reset(uint64_t edge) {
  run_en_      = false;
  latency_     = kNaturalLatency;
  bank_sel_    = 0;
  veto_mask_   = 0;
  accept_mask_ = 0;
  for (auto& rule : rules_) rule = 0;
  readout_.reset(edge);

  have_open_         = false;
  run_start_pending_ = false;
  run_has_event_     = false;
  have_run_tag_      = false;
  have_last_tag_     = false;
  last_tag_          = 0;

  for (auto& count : prescale_count_) count = 0;
  have_prev_bank_ = false;
  for (auto& history : rule_history_) history.clear();

  for (auto& frame : frame_) frame = Frame();
  events_in_flight_.clear();
  decisions_.clear();
  results_.clear();

  events_      = 0;
  accepts_     = 0;
  marker_drop_ = 0;
  marker_idle_ = 0;
  tag_seq_     = 0;
  for (auto& lane : lane_cnt_)
    for (auto& counter : lane) counter = 0;
  steps_.clear();
  last_activity_edge_ = edge;
  swapReset();
}

// =============================================================================
// Table window
// =============================================================================

bool Model::tableWordMask(uint32_t word, uint32_t* mask) const {
  *mask = 0;
  if (word >= kLaneBlock0 && word < kTableWords) {
    const uint32_t lane = (word - kLaneBlock0) / kLaneWords;
    const uint32_t offset = (word - kLaneBlock0) % kLaneWords;
    if (lane >= uint32_t(config_.tree_lanes)) return false;
    if (offset < kLeafRow0) {
      if (offset % kTreeWords >= 2 * kHeapNodes) return false;
      *mask = (offset % 2 == 0) ? kSplitMask : kThresholdMask;
      return true;
    }
    if (offset < kClassWord) {
      *mask = 0xFFFFFFFF;
      return true;
    }
    if (offset == kClassWord) {
      *mask = config_.multiclass_en ? 0xFFFF : 0;
      return true;
    }
    return false;
  }
  if (word >= kBaseScore0 && word < kBaseScore0 + kClasses) {
    *mask = (config_.multiclass_en || word == kBaseScore0) ? 0xFFFFFF : 0;
    return true;
  }
  if (word >= kCut0 && word < kCut0 + 2 * kCuts) {
    *mask = ((word - kCut0) % 2 == 0) ? 0xFFFFFF : kCutMask;
    return true;
  }
  if (word >= kTrig0 && word < kTrig0 + 4 * kTriggers) {
    switch ((word - kTrig0) % 4) {
      case 0:
      case 1: *mask = 0xFFFFFFFF; return true;
      case 2: *mask = 0x1; return true;
      default: return false;
    }
  }
  if (word >= kPrescale0 && word < kPrescale0 + kTriggers) {
    *mask = 0xFFFF;
    return true;
  }
  if (word >= kTrackParam0 && word < kTrackParam0 + kTrackParamWords) {
    *mask = !config_.track_en ? 0 : (word == kTrackParam0 ? kTrackSelectMask : kTrackValueMask);
    return true;
  }
  return false;
}

void Model::pokeTable(int bank, uint32_t word, uint32_t value) {
  uint32_t mask = 0;
  tableWordMask(word, &mask);
  table_[bank][word] = value & mask;
  known_[bank][word] = 1;
}

uint32_t Model::peekTable(int bank, uint32_t word) const { return table_[bank][word]; }

uint32_t Model::tableWord(int bank, uint32_t word) {
  if (!known_[bank][word] && error_.empty()) {
    char text[96];
    snprintf(text, sizeof text, "event used table word 0x%05x of bank %d that was never loaded", word, bank);
    error_ = text;
  }
  return table_[bank][word];
}

void Model::setRegisters(uint64_t veto, uint64_t accept, const uint32_t rules[kRules]) {
  veto_mask_ = veto;
  accept_mask_ = accept;
  for (int r = 0; r < kRules; ++r) rules_[r] = rules[r];
}

// =============================================================================
// Markers
// =============================================================================

void Model::marker(uint64_t edge, uint16_t tag) {
  last_activity_edge_ = edge;
  swapCompletingEdge(edge);
  if (!run_en_) {
    if (marker_idle_ != 0xFFFFFFFF) {
      ++marker_idle_;
      ++stepAt(edge).marker_idle;
    }
    return;
  }
  if (have_open_ && edge - last_open_edge_ < uint64_t(kMarkerSpacing)) {
    if (marker_drop_ != 0xFFFFFFFF) {
      ++marker_drop_;
      ++stepAt(edge).marker_drop;
    }
    return;
  }

  OpenEvent event;
  event.marker_edge = edge;
  event.tag         = tag;
  event.bank        = bank_sel_;
  event.latency     = latency_;
  event.number      = readout_.open(edge);
  event.run_first   = run_start_pending_;
  event.seq_err     = !event.run_first && have_run_tag_ && tag != uint16_t(last_run_tag_ + 1);
  if (event.seq_err && tag_seq_ != 0xFFFFFFFF) {
    ++tag_seq_;
    ++stepAt(edge).tag_seq;
  }
  event.bank = swapBank(edge, tag, !event.run_first && !event.seq_err);

  run_start_pending_ = false;
  run_has_event_     = true;
  have_run_tag_      = true;
  last_run_tag_      = tag;
  have_last_tag_     = true;
  last_tag_          = tag;
  have_open_         = true;
  last_open_edge_    = edge;
  ++events_;
  ++stepAt(edge).events;
  events_in_flight_.push_back(event);
}

// =============================================================================
// Frame assembly and attribution
// =============================================================================

void Model::incrementLane(int lane, int counter, uint32_t* step) {
  uint32_t& count = lane_cnt_[lane][counter];
  if (count == 0xFFFFFFFF) return;
  ++count;
  if (step != nullptr) ++*step;
}

Model::CounterStep& Model::stepAt(uint64_t edge) {
  while (!steps_.empty() && steps_.front().edge + kWordCountDelay < edge) steps_.pop_front();
  if (steps_.empty() || steps_.back().edge != edge) {
    steps_.emplace_back();
    steps_.back().edge = edge;
  }
  return steps_.back();
}

// Counts whose registers step at edge or later
Model::CounterStep Model::unstepped(uint64_t edge) const {
  CounterStep total;
  for (const auto& step : steps_) {
    if (step.edge + kMarkerCountDelay >= edge) {
      total.events += step.events;
      total.marker_drop += step.marker_drop;
      total.marker_idle += step.marker_idle;
      total.tag_seq += step.tag_seq;
    }
    if (step.edge + kWordCountDelay < edge) continue;
    for (int l = 0; l < kLanesMax; ++l)
      for (int c = 0; c < kLaneCounters; ++c) total.lane[l][c] += step.lane[l][c];
  }
  return total;
}

// STRAY and TRUNC count only with RUN_EN 1 as it stands before any write at
// the edge of the word that causes them. For a frame under rule 2 that word is
// the trailer. The count steps the register kWordCountDelay edges later.
void Model::countStray(uint64_t edge, int lane, int counter) {
  if (run_en_) incrementLane(lane, counter, &stepAt(edge).lane[lane][counter]);
}

void Model::laneWord(uint64_t edge, int lane, bool start, uint64_t data) {
  if (lane < 0 || lane >= lanes()) return;
  if (portObjLane(lane) < 0 && !config_.track_en) return;
  last_activity_edge_ = edge;
  Frame& frame = frame_[lane];

  if (start) {
    if (frame.active) countStray(edge, lane, kCntTrunc);
    frame = Frame();
    frame.active = true;
    frame.start = edge;
  } else if (!frame.active) {
    countStray(edge, lane, kCntStray);
    return;
  }

  frame.words[frame.count++] = data;
  if (frame.count < kFrameWords) return;

  const Frame complete = frame;
  frame = Frame();
  attribute(edge, lane, complete);
}

void Model::attribute(uint64_t edge, int lane, const Frame& frame) {
  const uint64_t trailer = frame.words[kObjWords];
  const bool dense = denseLane(config_.obj_lanes, lane);
  const uint16_t tag = dense ? denseTag(frame.words) : uint16_t(trailer >> 48);
  const int lane_field = dense ? lane : int((trailer >> 44) & 0xF);
  const bool crc_ok = dense ? denseFrameCrc(lane, frame.words) == denseCrcField(frame.words)
                            : frameCrc(frame.words) == uint16_t(trailer & 0xFFFF);
  const uint64_t s = frame.start;

  auto is_open = [&](const OpenEvent& e) {
    return !e.read_done && e.marker_edge <= edge && edge <= e.marker_edge + kTrailerLast;
  };
  auto in_window = [&](const OpenEvent& e) { return e.marker_edge <= s && s <= e.marker_edge + kSkewMax; };

  // Corrupt frame
  if (!crc_ok) {
    for (auto& e : events_in_flight_)
      if (is_open(e) && in_window(e)) e.flags[lane].crc = true;
    return;
  }

  OpenEvent* target = nullptr;
  if (lane_field == lane) {
    for (auto& e : events_in_flight_) {
      if (is_open(e) && e.tag == tag) {
        target = &e;
        break;
      }
    }
  }

  // Wrong lane or unknown tag
  if (target == nullptr) {
    for (auto& e : events_in_flight_)
      if (is_open(e) && in_window(e)) e.flags[lane].tag = true;
    countStray(edge, lane, kCntStray);
    return;
  }

  // Frame for an open event
  if (s < target->marker_edge) {
    target->flags[lane].skew = true;
  } else if (s <= target->marker_edge + kSkewMax) {
    if (!target->held[lane]) {
      target->held[lane] = 1;
      for (int w = 0; w < kFrameWords; ++w) target->words[lane][w] = frame.words[w];
    } else {
      target->flags[lane].tag = true;
    }
  } else if (error_.empty()) {
    error_ = "frame attributed with its start after the window and its trailer before the close";
  }
}

// =============================================================================
// Edge processing
// =============================================================================

void Model::endEdge(uint64_t edge) {
  swapEndEdge(edge);
  for (auto& e : events_in_flight_) {
    if (e.marker_edge + kTrailerLast == edge) {
      for (int l = 0; l < lanes(); ++l)
        if (frame_[l].active) e.flags[l].skew = true;
    }
  }

  while (!events_in_flight_.empty() && events_in_flight_.front().marker_edge + kReadAt == edge) {
    readEvent(events_in_flight_.front(), edge);
    events_in_flight_.pop_front();
  }

  // A decision stays in the list through its own edge, because STATUS.BUSY
  // held at that edge is still 1 for a write completing there
  while (!decisions_.empty() && decisions_.front().edge < edge) decisions_.pop_front();
  for (const auto& decision : decisions_) {
    if (decision.edge != edge) break;
    if (decision.accept) ++accepts_;
    last_activity_edge_ = edge;
  }

  readout_.endEdge(edge);
}

void Model::readEvent(OpenEvent& event, uint64_t edge) {
  event.read_done = true;
  last_activity_edge_ = edge;

  EventResult result;
  result.number        = event.number;
  result.marker_edge   = event.marker_edge;
  result.record_edge   = event.marker_edge + kRecordAt;
  result.decision_edge = event.marker_edge + event.latency;
  result.tag           = event.tag;
  result.bank          = event.bank;
  result.run_first     = event.run_first;
  result.seq_err       = event.seq_err;

  const int lane_words = laneWords();
  for (int l = 0; l < lanes(); ++l) {
    const int object_lane = portObjLane(l);
    if (object_lane < 0 && !config_.track_en) continue;
    const bool good = event.held[l] && !event.flags[l].tag;
    result.lane_good[l] = good;
    if (good) {
      // Bits 19:16 of a dense word carry the tag and CRC, and read as zero
      const uint64_t keep = denseLane(config_.obj_lanes, l) ? ~(0xFull << 16) : ~0ull;
      if (object_lane >= 0) {
        for (int w = 0; w < lane_words; ++w) result.words[lane_words * object_lane + w] = event.words[l][w] & keep;
      } else {
        for (int w = 0; w < kObjWords; ++w) result.tracks[kObjWords * (l - kTrackLane0) + w] = event.words[l][w];
      }
      continue;
    }
    LaneFlags flags = event.flags[l];
    flags.absent = !flags.skew && !flags.tag && !flags.crc;
    result.flags[l] = flags;
    if (flags.absent) incrementLane(l, kCntAbsent);
    if (flags.crc) incrementLane(l, kCntCrc);
    if (flags.tag) incrementLane(l, kCntTag);
    if (flags.skew) incrementLane(l, kCntSkew);
  }

  evaluate(result);
  prescaleStep(result);
  finalStep(result);
  readout_.read(result);

  Decision decision;
  decision.marker_edge = event.marker_edge;
  decision.edge        = result.decision_edge;
  decision.accept      = result.accept;
  decisions_.push_back(decision);
  results_.push_back(result);
}

bool Model::busy(uint64_t edge) const {
  for (const auto& e : events_in_flight_)
    if (e.marker_edge < edge) return true;
  for (const auto& d : decisions_)
    if (d.marker_edge < edge && edge <= d.edge) return true;
  return false;
}

bool Model::busyBoundary(uint64_t edge) const {
  for (const auto& e : events_in_flight_)
    if (e.marker_edge + 1 >= edge) return true;
  for (const auto& d : decisions_)
    if (d.edge + 1 >= edge && d.edge <= edge + 1) return true;
  return false;
}

bool Model::runConstantWritable(uint64_t edge) const { return !run_en_ && !busy(edge) && !swapDrain(edge); }

// =============================================================================
// Host accesses
// =============================================================================

bool Model::isRunConstant(uint32_t addr) const {
  return addr == kRegLatency || addr == kRegBankSel || (addr >= kRegVetoLo && addr <= kRegRule0 + 12);
}

HostResult Model::hostRead(uint64_t edge, uint32_t addr) {
  HostResult result;
  if (addr & 3) {
    result.err = true;
    return result;
  }
  if (addr >= kTableBase && addr <= kTableEnd) {
    const uint32_t word = addr / 4;
    uint32_t mask = 0;
    if (!tableWordMask(word, &mask) || swap_.table_blocked) {
      result.err = true;
      return result;
    }
    const int bank = 1 - bank_sel_;
    result.value = table_[bank][word];
    result.check_mask = known_[bank][word] ? 0xFFFFFFFF : ~mask;
    return result;
  }
  if (addr >= kSpyBase && addr <= kSpyEnd) return readout_.spyRead(edge, addr);
  return registerRead(edge, addr);
}

HostResult Model::registerRead(uint64_t edge, uint32_t addr) {
  HostResult result;
  const bool quiet = edge > last_activity_edge_ + kQuietEdges;
  const uint32_t counter_mask = quiet ? 0xFFFFFFFF : 0;

  const CounterStep pending = unstepped(edge);
  if (addr == kRegSwapCtrl || addr == kRegSwapStatus) return swapRead(edge, addr);
  if (readout_.registerRead(edge, addr, &result)) return result;

  if (addr >= kRegLaneCnt0 && addr < kRegLaneCnt0 + uint32_t(lanes()) * kLaneCntStride) {
    const uint32_t lane = (addr - kRegLaneCnt0) / kLaneCntStride;
    const uint32_t index = ((addr - kRegLaneCnt0) % kLaneCntStride) / 4;
    if (index >= uint32_t(kLaneCounters)) {
      result.err = true;
      return result;
    }
    result.value = lane_cnt_[lane][index] - pending.lane[lane][index];

    // STRAY and TRUNC step at a stated edge, so they are checked under traffic
    // too. The flag counters are given only a latest edge.
    const bool exact = index == kCntStray || index == kCntTrunc;
    result.check_mask = (quiet || exact) ? 0xFFFFFFFF : 0;
    return result;
  }

  switch (addr) {
    case kRegId: result.value = kIdValue; break;
    case kRegBuild:
      result.value = uint32_t(config_.tree_lanes & 0xFF) | (config_.pairwise_en << 8) | (config_.spy_en << 9) |
                     (config_.multiclass_en << 10) | (config_.track_en << 11) |
                     (uint32_t(config_.obj_lanes == kObjLanesDense) << 12) | (uint32_t(kNaturalLatency) << 16) |
                     (kVersion << 24);
      break;
    case kRegCtrl: result.value = run_en_ ? 1 : 0; break;
    case kRegStatus: {
      const bool busy_now = busy(edge);
      result.value = (run_en_ ? 1u : 0u) | (busy_now ? 2u : 0u) | (uint32_t(bank_sel_) << 2) |
                     (run_en_ && run_has_event_ ? 0x20u : 0u) | swapStatusBits(edge);
      result.check_mask = 0x3D;
      if (!busyBoundary(edge)) result.check_mask |= 0x02;
      break;
    }
    case kRegLatency: result.value = uint32_t(latency_); break;
    case kRegBankSel: result.value = uint32_t(bank_sel_); break;
    case kRegVetoLo: result.value = uint32_t(veto_mask_); break;
    case kRegVetoHi: result.value = uint32_t(veto_mask_ >> 32); break;
    case kRegAcceptLo: result.value = uint32_t(accept_mask_); break;
    case kRegAcceptHi: result.value = uint32_t(accept_mask_ >> 32); break;
    case kRegRule0:
    case kRegRule0 + 4:
    case kRegRule0 + 8:
    case kRegRule0 + 12: result.value = rules_[(addr - kRegRule0) / 4] & 0x81FF01FF; break;
    case kRegSwapCtrl:
    case kRegSwapStatus: result.check_mask = 0; break;
    case kRegLastTag:
      result.value = have_last_tag_ ? (0x10000u | last_tag_) : 0;
      result.check_mask = counter_mask;
      break;
    case kRegEvents: result.value = events_ - pending.events; result.check_mask = counter_mask; break;
    case kRegAccepts: result.value = accepts_; result.check_mask = counter_mask; break;
    case kRegMarkerDrop: result.value = marker_drop_ - pending.marker_drop; result.check_mask = counter_mask; break;
    case kRegMarkerIdle: result.value = marker_idle_ - pending.marker_idle; result.check_mask = counter_mask; break;
    case kRegTagSeq: result.value = tag_seq_ - pending.tag_seq; result.check_mask = counter_mask; break;
    default: result.err = true; break;
  }
  return result;
}

HostResult Model::hostWrite(uint64_t edge, uint32_t addr, uint32_t data, uint32_t strb) {
  HostResult result;
  result.check_mask = 0;
  if ((addr & 3) || strb != 0xF) {
    result.err = true;
    return result;
  }
  if (addr >= kTableBase && addr <= kTableEnd) {
    const uint32_t word = addr / 4;
    uint32_t mask = 0;
    if (!tableWordMask(word, &mask) || swap_.table_blocked) {
      result.err = true;
      return result;
    }
    const int bank = 1 - bank_sel_;
    table_[bank][word] = data & mask;
    known_[bank][word] = 1;
    return result;
  }
  if (addr >= kSpyBase && addr <= kSpyEnd) {
    result.err = true;
    return result;
  }
  return registerWrite(edge, addr, data);
}

HostResult Model::registerWrite(uint64_t edge, uint32_t addr, uint32_t data) {
  HostResult result;
  result.check_mask = 0;
  if (addr == kRegSwapCtrl) return swapWrite(edge, data);
  if (addr == kRegCtrl && !(data & 1) && run_en_) swapRunDisabled();

  if (isRunConstant(addr)) {
    if (!runConstantWritable(edge)) {
      result.err = true;
      return result;
    }
    if (addr == kRegLatency) {
      const uint32_t value = data & 0xFF;
      if (value < uint32_t(kNaturalLatency) || (data >> 8) != 0) {
        result.err = true;
        return result;
      }
      latency_ = int(value);
    } else if (addr == kRegBankSel) {
      bank_sel_ = int(data & 1);
    } else if (addr == kRegVetoLo) {
      veto_mask_ = (veto_mask_ & 0xFFFFFFFF00000000ull) | data;
    } else if (addr == kRegVetoHi) {
      veto_mask_ = (veto_mask_ & 0xFFFFFFFFull) | (uint64_t(data) << 32);
    } else if (addr == kRegAcceptLo) {
      accept_mask_ = (accept_mask_ & 0xFFFFFFFF00000000ull) | data;
    } else if (addr == kRegAcceptHi) {
      accept_mask_ = (accept_mask_ & 0xFFFFFFFFull) | (uint64_t(data) << 32);
    } else {
      const uint32_t window = data & 0x1FF;
      const bool enable = (data >> 31) & 1;
      if (enable && (window == 0 || window > 256)) {
        result.err = true;
        return result;
      }
      rules_[(addr - kRegRule0) / 4] = data & 0x81FF01FF;
    }
    return result;
  }

  if (readout_.registerWrite(edge, addr, data, &result)) return result;
  switch (addr) {
    case kRegCtrl: {
      const bool enable = data & 1;
      if (enable && !run_en_) {
        run_start_pending_ = true;
        run_has_event_ = false;
        have_run_tag_ = false;
      }
      run_en_ = enable;
      // The clear wins over the counts that step at this edge, and the later
      // ones step the cleared registers
      if (data & 2) {
        const CounterStep now = unstepped(edge + 1);
        events_ = now.events;
        accepts_ = 0;
        marker_drop_ = now.marker_drop;
        marker_idle_ = now.marker_idle;
        tag_seq_ = now.tag_seq;
        for (int l = 0; l < kLanesMax; ++l)
          for (int c = 0; c < kLaneCounters; ++c) lane_cnt_[l][c] = now.lane[l][c];
        readout_.countClear();
      }
      break;
    }
    case kRegSwapCtrl: result.err_known = false; break;
    default: result.err = true; break;
  }
  return result;
}

}  // namespace gv
