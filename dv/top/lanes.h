// =============================================================================
// lanes.h : marker and lane stimulus for the top-level testbench
// =============================================================================

#ifndef GV_TB_LANES_H
#define GV_TB_LANES_H

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <deque>
#include <functional>
#include <random>
#include <vector>

#include "model/gv_model.h"

namespace gvtb {

// =============================================================================
// Random numbers
// =============================================================================

class Random {
 public:
  explicit Random(uint64_t seed) : engine_(seed) {}
  uint64_t bits() { return engine_(); }
  int range(int lo, int hi) { return lo + int(engine_() % uint64_t(hi - lo + 1)); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(engine_) < p; }
  double exponential(double mean) { return std::exponential_distribution<double>(1.0 / mean)(engine_); }
  double uniform(double hi) { return std::uniform_real_distribution<double>(0.0, hi)(engine_); }
  double normal(double mean, double sigma) { return std::normal_distribution<double>(mean, sigma)(engine_); }

 private:
  std::mt19937_64 engine_;
};

// =============================================================================
// Lane driver
// =============================================================================

struct LaneItem {
  int64_t  earliest = 0;  // absolute edge, or -1 to follow the previous word
  int      gap      = 0;  // idle clocks after the previous word
  bool     start    = false;
  uint64_t data     = 0;
};

class LaneDriver {
 public:
  void push(const LaneItem& item) { queue_.push_back(item); }
  bool empty() const { return queue_.empty(); }
  size_t backlog() const { return queue_.size(); }

  // Word for the coming edge, if one is due
  bool next(uint64_t edge, LaneItem* item) {
    if (queue_.empty()) return false;
    const LaneItem& head = queue_.front();
    int64_t ready = have_sent_ ? int64_t(last_sent_) + 1 + head.gap : 0;
    if (head.earliest >= 0) ready = std::max<int64_t>(ready, head.earliest);
    if (int64_t(edge) < ready) return false;
    *item = head;
    queue_.pop_front();
    have_sent_ = true;
    last_sent_ = edge;
    return true;
  }

  void clear() { queue_.clear(); }

 private:
  std::deque<LaneItem> queue_;
  bool                 have_sent_ = false;
  uint64_t             last_sent_ = 0;
};

// =============================================================================
// Track words
// =============================================================================

// Tracks of one event: a hard-scatter vertex with tracks close to it in z0
// among pileup tracks spread uniformly over the z0 range. The tracks fill
// random track numbers, so a lane holds anything from none to seven.
struct TrackConfig {
  double p_vertex    = 0.92;  // events with a hard-scatter vertex
  int    hs_min      = 1;     // hard-scatter tracks of such an event
  int    hs_max      = 14;
  double hs_spread   = 5.0;   // z0 sigma of hard-scatter tracks, in z0 codes
  int    pileup_max  = 22;    // pileup tracks, 0 to this many
  double p_no_tracks = 0.04;  // events with no track word present
  double p_full      = 0.08;  // events with all 28 track words present
  double p_unusable  = 0.06;  // track words of another type, or not present
  double p_edge_z    = 0.06;  // vertex within the first or last z0 bin
};

struct GeneratedTracks {
  uint64_t marker_edge   = 0;
  uint16_t tag           = 0;
  bool     vertex        = false;  // a hard-scatter vertex was generated
  int      z0            = 0;      // its z0, in z0 codes
  int      hs_tracks     = 0;
  int      pileup_tracks = 0;
  uint64_t words[gv::kTracks] = {};
};

inline int clampZ0(double z0) { return std::max(-2048, std::min(2047, int(std::lround(z0)))); }

// One track word of random fields, for scripted frames
inline uint64_t randomTrackWord(Random& random) {
  const bool present = random.chance(0.8);
  const uint16_t pt = uint16_t(random.chance(0.1) ? random.range(0, 65535) : random.range(0, 400));
  uint64_t word = gv::trackWord(present, pt, random.range(-700, 700), uint16_t(random.range(0, 4095)),
                                random.range(-2048, 2047), random.range(0, 7), random.range(0, 7), random.chance(0.5));
  if (random.chance(0.06)) word = (word & ~(7ull << 60)) | (uint64_t(random.range(0, 7)) << 60);
  return word;
}

class TrackGenerator {
 public:
  explicit TrackGenerator(uint64_t seed) : random_(seed * 6364136223846793005ull + 1442695040888963407ull) {}

  void setConfig(const TrackConfig& config) { config_ = config; }
  const TrackConfig& config() const { return config_; }

  void make(bool empty, GeneratedTracks* out) {
    for (auto& word : out->words) word = 0;
    out->vertex = false;
    out->hs_tracks = out->pileup_tracks = 0;
    if (empty) {
      for (auto& word : out->words) word = random_.chance(0.5) ? random_.bits() & ~(1ull << 63) : 0;
      return;
    }
    if (random_.chance(config_.p_no_tracks)) {
      for (auto& word : out->words)
        if (random_.chance(0.3)) word = random_.bits() & ~(1ull << 63);
      return;
    }

    // Vertex position, now and then in the first or last bin
    out->vertex = random_.chance(config_.p_vertex);
    if (out->vertex) {
      out->z0 = random_.range(-1800, 1800);
      if (random_.chance(config_.p_edge_z)) out->z0 = random_.chance(0.5) ? random_.range(-2048, -1985) : random_.range(1984, 2047);
      out->hs_tracks = random_.range(config_.hs_min, config_.hs_max);
    }
    out->pileup_tracks = random_.range(0, config_.pileup_max);
    int total = out->hs_tracks + out->pileup_tracks;
    if (random_.chance(config_.p_full) || total > gv::kTracks) {
      total = gv::kTracks;
      out->pileup_tracks = std::max(0, total - out->hs_tracks);
      out->hs_tracks = total - out->pileup_tracks;
    }

    // Random track numbers, so that lanes fill unevenly
    int order[gv::kTracks];
    for (int t = 0; t < gv::kTracks; ++t) order[t] = t;
    for (int t = gv::kTracks - 1; t > 0; --t) std::swap(order[t], order[random_.range(0, t)]);
    for (int k = 0; k < total; ++k) out->words[order[k]] = track(k < out->hs_tracks, out->z0);
  }

 private:
  uint64_t track(bool hard, int vertex_z0) {
    uint16_t pt;
    const int pick = random_.range(0, 99);
    if (pick < 4) pt = 0;
    else if (pick < 90) pt = uint16_t(std::min(65535.0, random_.exponential(hard ? 60.0 : 12.0)));
    else if (pick < 97) pt = uint16_t(random_.range(900, 1200));
    else pt = uint16_t(random_.range(1200, 65535));
    const int z0 = hard ? clampZ0(random_.normal(vertex_z0, config_.hs_spread)) : random_.range(-2048, 2047);
    int eta = random_.range(-640, 640);
    if (random_.chance(0.05)) eta = random_.range(-2048, 2047);
    const uint16_t phi = uint16_t(random_.range(0, 4095));
    const int stubs = hard ? random_.range(4, 7) : random_.range(2, 7);
    const int chi2 = hard ? random_.range(0, 3) : random_.range(0, 7);
    uint64_t word = gv::trackWord(true, pt, eta, phi, z0, stubs, chi2, random_.chance(0.5));
    if (random_.chance(config_.p_unusable)) {
      if (random_.chance(0.5)) word &= ~(1ull << 63);
      else word = (word & ~(7ull << 60)) | (uint64_t(random_.range(0, 5)) << 60);
    }
    return word;
  }

  Random      random_;
  TrackConfig config_;
};

// =============================================================================
// Lane map of the build
// =============================================================================

#ifndef GV_OBJ_LANES
#define GV_OBJ_LANES 8
#endif

// The 12-lane input puts object lanes 8 to 11 on port lanes 12 to 15, so the
// track lanes keep numbers 8 to 11 in every build
constexpr int  kObjLanesBuild = GV_OBJ_LANES;
constexpr bool kDenseBuild    = GV_OBJ_LANES == 12;
constexpr int  kPortLanes     = kDenseBuild ? 16 : 12;
constexpr int  kLaneWords     = kDenseBuild ? 8 : 7;
constexpr int  kBuildSlots    = kObjLanesBuild * kLaneWords;
constexpr int  kSlotsMax      = 96;
constexpr int  kTrackPort0    = 8;
constexpr int  kDensePort0    = 12;

constexpr int  objLanePort(int k) { return k < kTrackPort0 ? k : k + 4; }
constexpr bool trackLane(int lane) { return lane >= kTrackPort0 && lane < kTrackPort0 + 4; }
constexpr bool denseLane(int lane) { return kDenseBuild && !trackLane(lane); }

// Object lane of a port lane, -1 for a track lane
constexpr int objLaneOf(int lane) { return lane < kTrackPort0 ? lane : trackLane(lane) ? -1 : lane - 4; }

// Slot types of the build: 1 jet, 2 e/gamma, 3 muon, 4 tau, 5 sum
inline int buildSlotType(int slot) {
  const int dense_bounds[5] = {32, 56, 72, 88, 96};
  const int std_bounds[5]   = {16, 32, 40, 48, 56};
  const int* bounds = kDenseBuild ? dense_bounds : std_bounds;
  for (int t = 0; t < 5; ++t)
    if (slot < bounds[t]) return t + 1;
  return 0;
}

using EventObjects = std::array<uint64_t, kSlotsMax>;

// =============================================================================
// Dense frames
// =============================================================================

// Bits 19:16 of words 0 to 3 carry the tag and of words 4 to 7 the CRC, most
// significant nibble first
constexpr uint64_t kNibbleMask  = 0xFull << 16;
constexpr int      kDenseWords  = 8;

inline uint16_t crcStep(uint16_t crc, uint64_t data, int bits) {
  for (int i = bits - 1; i >= 0; --i) {
    const bool feedback = ((crc >> 15) ^ (data >> i)) & 1;
    crc = uint16_t(crc << 1);
    if (feedback) crc = uint16_t(crc ^ 0x1021);
  }
  return crc;
}

inline uint16_t denseCrc(int lane, const uint64_t words[kDenseWords]) {
  uint16_t crc = crcStep(0xFFFF, uint64_t(lane), 4);
  for (int w = 0; w < kDenseWords; ++w) {
    if (w < 4) {
      crc = crcStep(crc, words[w], 64);
    } else {
      crc = crcStep(crc, words[w] >> 20, 44);
      crc = crcStep(crc, words[w] & 0xFFFF, 16);
    }
  }
  return crc;
}

inline uint64_t withNibble(uint64_t word, unsigned nibble) { return (word & ~kNibbleMask) | (uint64_t(nibble & 15) << 16); }
inline unsigned nibbleOf(uint64_t word) { return unsigned(word >> 16) & 15; }
inline uint16_t denseTag(const uint64_t words[kDenseWords]) {
  uint16_t tag = 0;
  for (int w = 0; w < 4; ++w) tag = uint16_t((tag << 4) | nibbleOf(words[w]));
  return tag;
}
inline uint16_t denseCrcField(const uint64_t words[kDenseWords]) {
  uint16_t crc = 0;
  for (int w = 4; w < 8; ++w) crc = uint16_t((crc << 4) | nibbleOf(words[w]));
  return crc;
}

// Tag nibbles, then the CRC of the lane number given (the sender's own
// unless a wrong-lane fault asks for another)
inline void denseFrame(int crc_lane, uint16_t tag, uint64_t words[kDenseWords]) {
  for (int w = 0; w < 4; ++w) words[w] = withNibble(words[w], unsigned(tag >> (12 - 4 * w)));
  for (int w = 4; w < 8; ++w) words[w] &= ~kNibbleMask;
  const uint16_t crc = denseCrc(crc_lane, words);
  for (int w = 4; w < 8; ++w) words[w] = withNibble(words[w], unsigned(crc >> (28 - 4 * w)));
}

// Standard frame of seven object words and a trailer
inline void standardFrame(int lane_field, uint16_t tag, uint64_t words[gv::kFrameWords]) {
  words[gv::kObjWords] = gv::trailerWord(tag, lane_field, 0);
  words[gv::kObjWords] = gv::trailerWord(tag, lane_field, gv::frameCrc(words));
}

// A standard frame whose dense reading also passes the CRC, with dense tag
// dense_tag. Bits 19:16 of the trailer are reserved and zero, so the dense
// CRC must end in nibble 0, and the CRC nibbles of words 4 to 6 feed the
// trailer's own CRC. Quality bits 15:0 of word 0 and the three nibbles are
// drawn until the dense CRC agrees, about 2^16 draws.
//
// The generator has the factor x + 1, so the parity of a CRC is the parity of
// its message and initial value. Worked through both CRCs, such a frame can
// pass only on a lane whose number has even parity (0, 3, 5, 6, 12, 15), and
// the search gives up at once on the others.
constexpr bool matchableLane(int lane) { return (__builtin_popcount(unsigned(lane)) & 1) == 0; }

inline bool matchedStandardFrame(int lane, uint16_t trailer_tag, uint16_t dense_tag, Random& random,
                                 uint64_t words[gv::kFrameWords]) {
  if (!matchableLane(lane)) return false;
  for (int w = 0; w < 4; ++w) words[w] = withNibble(words[w], unsigned(dense_tag >> (12 - 4 * w)));
  for (int attempt = 0; attempt < (1 << 22); ++attempt) {
    const uint64_t draw = random.bits();
    words[0] = (words[0] & ~uint64_t(0xFFFF)) | (draw & 0xFFFF);
    const unsigned crc_high = unsigned(draw >> 16) & 0xFFF;
    for (int w = 4; w < 7; ++w) words[w] = withNibble(words[w], crc_high >> (24 - 4 * w));
    standardFrame(lane, trailer_tag, words);
    if (denseCrc(lane, words) == uint16_t(crc_high << 4)) return true;
  }
  return false;
}

// =============================================================================
// Traffic generator
// =============================================================================

enum class Content { kPhysics, kEmpty };

struct TrafficConfig {
  Content content        = Content::kPhysics;
  int     min_spacing    = 8;
  int     max_spacing    = 8;
  double  full_rate      = 1.0;   // share of events at spacing 8
  double  fault_event    = 0.0;   // share of events with lane faults
  double  p_crc          = 0.0;
  double  p_tag          = 0.0;
  double  p_lane_field   = 0.0;
  double  p_late         = 0.0;
  double  p_early        = 0.0;
  double  p_missing      = 0.0;
  double  p_truncate     = 0.0;
  double  p_no_start     = 0.0;
  double  p_orphan       = 0.0;
  double  p_gaps         = 0.0;
  double  p_duplicate    = 0.0;
  double  p_crc_nibble   = 0.0;   // dense lanes only, the kinds below too
  double  p_tag_nibble   = 0.0;
  double  p_std_frame    = 0.0;
  double  p_tag_jump     = 0.0;   // marker tag out of sequence
  double  p_close_marker = 0.0;   // extra marker less than 8 clocks after an event
  double  p_exchange     = 0.0;   // events with two object lanes' frames exchanged
  int     max_fault_lanes = 2;
  int     tag_nibble_word = -1;   // word of a wrong tag nibble, -1 for any
  bool    std_frames     = false; // every dense lane sends standard frames
  // Share of lane field faults sent as a release 1.1 trailer would carry the
  // lane number (bits 47:45), which reads as 2n in the 4-bit field
  double  release11_share = 0.25;
  // A late frame takes the place of the frames it overlaps, so the lane is
  // back on time after it even at full occupancy
  bool    late_replaces  = false;
};

struct FaultStats {
  int crc = 0, tag = 0, lane_field = 0, late = 0, early = 0, missing = 0, truncate = 0, no_start = 0,
      orphan = 0, gaps = 0, duplicate = 0, tag_jump = 0, close_marker = 0, crc_nibble = 0, std_frame = 0,
      exchange = 0, directed = 0;
  int tag_nibble[4] = {};
};

// One lane's frame of one event, as it will be sent
struct LaneFrame {
  int64_t  first     = 0;
  int      count     = gv::kFrameWords;
  bool     start     = true;
  bool     gaps      = false;
  bool     duplicate = false;
  bool     faulty    = false;
  int      orphans   = 0;
  uint64_t words[gv::kFrameWords] = {};
};

// Called for every clean frame of a dense lane, before it is queued. A hook
// that rewrites the words returns true.
using FrameHook = std::function<bool(uint16_t tag, int lane, uint64_t* words)>;

class Traffic {
 public:
  static constexpr int kLookahead = 64;

  Traffic(uint64_t seed, const TrafficConfig& config) : random_(seed), config_(config), tracks_(seed) {
    // Lane skews cover both ends of the window
    for (int l = 0; l < kPortLanes; ++l) skew_[l] = random_.range(0, gv::kSkewMax);
    skew_[0] = 0;
    skew_[kPortLanes - 1] = gv::kSkewMax;
    std::shuffle(skew_ + 1, skew_ + kPortLanes - 1, std::mt19937(uint32_t(seed)));
    // Tags start close to the wrap so that every run crosses 0xFFFF
    tag_ = uint16_t(0xFFFF - random_.range(0, 200));
  }

  void setConfig(const TrafficConfig& config) { config_ = config; }
  int  skew(int lane) const { return skew_[lane]; }
  void setSkew(int lane, int value) { skew_[lane] = value; }

  // Events are queued from a start edge until the budget runs out
  void start(uint64_t first_marker_edge, int events) {
    next_marker_ = first_marker_edge;
    remaining_ = events;
    running_ = events > 0;
  }
  void stop() { running_ = false; remaining_ = 0; }
  void setNextTag(uint16_t tag) { tag_ = uint16_t(tag - 1); }
  uint16_t lastTag() const { return tag_; }
  bool running() const { return running_; }
  uint64_t nextMarker() const { return next_marker_; }
  int generated() const { return generated_; }
  const FaultStats& faults() const { return faults_; }
  FaultStats& faults() { return faults_; }

  // Object words taken in turn from a list of events instead of drawn
  void setObjects(const std::vector<EventObjects>& events) { objects_ = events; }
  void setFrameHook(FrameHook hook) { frame_hook_ = std::move(hook); }

  // Track words: the generator's knobs, words taken in turn from a list of
  // events instead, and a hook that sees every event's tracks as generated
  void setTrackConfig(const TrackConfig& config) { tracks_.setConfig(config); }
  const TrackConfig& trackConfig() const { return tracks_.config(); }
  void setTracks(const std::vector<std::array<uint64_t, gv::kTracks>>& events) { forced_tracks_ = events; }
  void setTrackHook(std::function<void(const GeneratedTracks&)> hook) { track_hook_ = std::move(hook); }

  // Queue markers and frames whose marker is within the lookahead
  void generate(uint64_t edge, std::deque<std::pair<uint64_t, uint16_t>>& markers, LaneDriver* lanes) {
    while (running_ && next_marker_ <= edge + kLookahead) {
      makeEvent(next_marker_, markers, lanes);
      ++generated_;
      if (--remaining_ <= 0) running_ = false;
      int spacing = 8;
      if (!random_.chance(config_.full_rate)) spacing = random_.range(config_.min_spacing, config_.max_spacing);
      next_marker_ += uint64_t(spacing);
    }
  }

 private:
  uint64_t objectFor(int slot) {
    const int type = buildSlotType(slot);
    if (config_.content == Content::kEmpty) {
      uint64_t word = random_.bits() & ~(1ull << 63);
      if (random_.chance(0.5)) word = gv::objectWord(false, type, 0, 0, 0, 0);
      return word;
    }
    const double present_rate[6] = {0, 0.75, 0.45, 0.4, 0.35, 0.9};
    const bool present = random_.chance(present_rate[type]);
    int word_type = type;
    if (random_.chance(0.04)) word_type = random_.range(0, 7);

    uint16_t pt;
    const int pick = random_.range(0, 99);
    if (pick < 8) pt = uint16_t(random_.range(0, 15));
    else if (pick < 83) pt = uint16_t(std::min(65535.0, random_.exponential(type == 5 ? 400.0 : 150.0)));
    else if (pick < 96) pt = uint16_t(random_.range(0, 4000));
    else pt = uint16_t(random_.range(60000, 65535));
    if (last_pt_type_ == type && random_.chance(0.1)) pt = last_pt_;
    last_pt_type_ = type;
    last_pt_ = pt;

    int eta = random_.range(-1300, 1300);
    if (random_.chance(0.05)) eta = random_.range(-2048, 2047);
    uint16_t phi = uint16_t(random_.range(0, 4095));
    if (random_.chance(0.1)) phi = uint16_t(random_.chance(0.5) ? random_.range(0, 8) : random_.range(4088, 4095));
    const uint32_t quality = uint32_t(random_.bits() & 0xFFFFF);
    return gv::objectWord(present, word_type, pt, eta, phi, quality);
  }

  void makeEvent(uint64_t marker_edge, std::deque<std::pair<uint64_t, uint16_t>>& markers, LaneDriver* lanes) {
    uint16_t tag = uint16_t(tag_ + 1);
    if (config_.p_tag_jump > 0 && random_.chance(config_.p_tag_jump)) {
      tag = uint16_t(tag + random_.range(1, 300));
      ++faults_.tag_jump;
    }
    tag_ = tag;
    markers.emplace_back(marker_edge, tag);

    // Extra marker inside the spacing, dropped by the block
    if (config_.p_close_marker > 0 && random_.chance(config_.p_close_marker) && config_.max_spacing > 8) {
      markers.emplace_back(marker_edge + uint64_t(random_.range(1, 7)), uint16_t(random_.bits()));
      ++faults_.close_marker;
    }

    GeneratedTracks tracks;
    tracks.marker_edge = marker_edge;
    tracks.tag = tag;
    if (forced_tracks_.empty()) {
      tracks_.make(config_.content == Content::kEmpty, &tracks);
    } else {
      const auto& words = forced_tracks_[track_event_ % forced_tracks_.size()];
      for (int t = 0; t < gv::kTracks; ++t) tracks.words[t] = words[size_t(t)];
    }
    ++track_event_;
    if (track_hook_) track_hook_(tracks);

    const bool faulty = config_.fault_event > 0 && random_.chance(config_.fault_event);
    bool fault_lane[kPortLanes] = {};
    const int faulty_lanes = faulty ? random_.range(1, std::max(1, config_.max_fault_lanes)) : 0;
    for (int k = 0; k < faulty_lanes; ++k) fault_lane[random_.range(0, kPortLanes - 1)] = true;

    // Frames of every lane. With an exchange they are queued after the last
    // one is made, otherwise each at once, which keeps the draws in order.
    const bool swap = kDenseBuild && config_.p_exchange > 0 && random_.chance(config_.p_exchange);
    LaneFrame frames[kPortLanes];
    bool sent[kPortLanes] = {};
    for (int l = 0; l < kPortLanes; ++l) {
      if (replaced_[l] > 0) {
        --replaced_[l];
        ++faults_.missing;
        continue;
      }
      const int object_lane = objLaneOf(l);
      const int words = object_lane < 0 ? gv::kObjWords : kLaneWords;
      for (int w = 0; w < words; ++w) {
        const int slot = kLaneWords * object_lane + w;
        if (object_lane < 0) frames[l].words[w] = tracks.words[gv::kObjWords * (l - kTrackPort0) + w];
        else if (objects_.empty()) frames[l].words[w] = objectFor(slot);
        else frames[l].words[w] = objects_[object_event_ % objects_.size()][size_t(slot)];
      }
      sent[l] = planFrame(marker_edge, tag, l, fault_lane[l], &frames[l]);
      if (sent[l] && !swap) pushFrame(l, frames[l], lanes[l]);
    }
    ++object_event_;
    if (!swap) return;
    exchange(frames, sent);
    for (int l = 0; l < kPortLanes; ++l)
      if (sent[l]) pushFrame(l, frames[l], lanes[l]);
  }

  // Two object lanes with clean frames trade their words; each lane keeps its timing
  void exchange(LaneFrame* frames, const bool* sent) {
    int candidates[kPortLanes];
    int count = 0;
    for (int l = 0; l < kPortLanes; ++l)
      if (denseLane(l) && sent[l] && !frames[l].faulty) candidates[count++] = l;
    if (count < 2) return;
    const int a = random_.range(0, count - 1);
    const int b = (a + random_.range(1, count - 1)) % count;
    for (int w = 0; w < gv::kFrameWords; ++w) std::swap(frames[candidates[a]].words[w], frames[candidates[b]].words[w]);
    ++faults_.exchange;
  }

  // Words and timing of one frame. Returns false for a missing frame.
  bool planFrame(uint64_t marker_edge, uint16_t tag, int lane, bool fault, LaneFrame* frame) {
    const bool dense = denseLane(lane);
    uint16_t frame_tag = tag;
    int lane_field = lane;
    bool corrupt = false;
    int crc_nibble = -1;
    int tag_nibble = -1;
    bool standard = dense && config_.std_frames;
    frame->first = int64_t(marker_edge) + skew_[lane];

    // A lane that none of the fault kinds applies to stays clean
    const int kinds = 14;
    const double weights[kinds] = {config_.p_crc,        config_.p_tag,        config_.p_lane_field,
                                   config_.p_late,       config_.p_early,      config_.p_missing,
                                   config_.p_truncate,   config_.p_no_start,   config_.p_orphan,
                                   config_.p_gaps,       config_.p_duplicate,  dense ? config_.p_crc_nibble : 0,
                                   dense ? config_.p_tag_nibble : 0,           dense ? config_.p_std_frame : 0};
    double total = 0;
    for (double w : weights) total += w;
    if (total == 0) fault = false;

    if (fault) {
      frame->faulty = true;
      double pick = random_.uniform(total);
      int last = kinds - 1;
      while (last > 0 && weights[last] == 0) --last;
      int kind = 0;
      while (kind < last && pick >= weights[kind]) pick -= weights[kind++];
      switch (kind) {
        case 0: corrupt = true; ++faults_.crc; break;
        case 1:
          frame_tag = uint16_t(tag + (random_.chance(0.3) ? 1 : random_.range(2, 60000)));
          ++faults_.tag;
          break;
        case 2:
          // Another lane's number, or one past the last lane. A dense frame
          // has no lane field and carries the other number in its CRC.
          lane_field = (lane + random_.range(1, 15)) & 15;
          if (!dense && (lane & 7) != 0 && random_.chance(config_.release11_share)) lane_field = (lane & 7) << 1;
          ++faults_.lane_field;
          break;
        case 3:
          frame->first = int64_t(marker_edge) + gv::kSkewMax + random_.range(1, 10);
          if (config_.late_replaces) replaced_[lane] = int(frame->first - int64_t(marker_edge) - skew_[lane] + 7) / 8;
          ++faults_.late;
          break;
        case 4: frame->first = int64_t(marker_edge) - random_.range(1, 6); ++faults_.early; break;
        case 5: ++faults_.missing; return false;
        case 6: frame->count = random_.range(1, 7); ++faults_.truncate; break;
        case 7: frame->start = false; ++faults_.no_start; break;
        case 8: frame->orphans = random_.range(1, 2); ++faults_.orphan; break;
        case 9: frame->gaps = true; ++faults_.gaps; break;
        case 10: frame->duplicate = true; ++faults_.duplicate; break;
        case 11: crc_nibble = random_.range(4, 7); ++faults_.crc_nibble; break;
        case 12:
          tag_nibble = config_.tag_nibble_word >= 0 ? config_.tag_nibble_word : random_.range(0, 3);
          ++faults_.tag_nibble[tag_nibble];
          break;
        default: standard = true; ++faults_.std_frame; break;
      }
    }

    uint64_t* words = frame->words;
    if (!dense || standard) {
      standardFrame(lane_field, frame_tag, words);
    } else {
      denseFrame(lane_field, frame_tag, words);
      if (tag_nibble >= 0) retag(lane_field, frame_tag, tag_nibble, words);
      if (crc_nibble >= 0) words[crc_nibble] ^= uint64_t(random_.range(1, 15)) << 16;
      if (frame_hook_ && !fault && frame_hook_(tag, lane, words)) ++faults_.directed;
    }
    if (corrupt) {
      const int w = random_.range(0, gv::kObjWords);
      words[w] ^= 1ull << random_.range(0, 63);
    }
    return true;
  }

  // One tag nibble changed so that the tag is at least five away from the
  // sent one, beyond every open event's tag, and the CRC made to match again
  void retag(int crc_lane, uint16_t tag, int word, uint64_t* words) {
    const int shift = 12 - 4 * word;
    const unsigned nibble = (tag >> shift) & 15;
    unsigned changed = nibble;
    while (true) {
      changed = unsigned(random_.range(0, 15));
      const int distance = std::abs(int(changed) - int(nibble));
      if (shift > 0 ? changed != nibble : distance >= 5) break;
    }
    denseFrame(crc_lane, uint16_t((tag & ~(15u << shift)) | (changed << shift)), words);
  }

  void pushFrame(int lane, const LaneFrame& frame, LaneDriver& driver) {
    for (int k = 0; k < frame.orphans; ++k) {
      LaneItem item;
      item.earliest = -1;
      item.data = random_.bits();
      driver.push(item);
    }
    const int copies = frame.duplicate ? 2 : 1;
    int budget = gv::kSkewMax - skew_[lane];
    for (int c = 0; c < copies; ++c) {
      for (int w = 0; w < frame.count; ++w) {
        LaneItem item;
        item.earliest = (w == 0) ? std::max<int64_t>(frame.first, 0) : -1;
        item.start = (w == 0) && frame.start;
        item.data = frame.words[w];
        if (frame.gaps && w > 0 && budget > 0) {
          item.gap = random_.range(0, std::min(budget, 3));
          budget -= item.gap;
        }
        driver.push(item);
      }
    }
  }

  Random        random_;
  TrafficConfig config_;
  int           skew_[kPortLanes] = {};
  int           replaced_[kPortLanes] = {};
  uint16_t      tag_ = 0;
  uint64_t      next_marker_ = 0;
  int           remaining_ = 0;
  bool          running_ = false;
  int           generated_ = 0;
  int           last_pt_type_ = -1;
  uint16_t      last_pt_ = 0;
  FaultStats    faults_;
  std::vector<EventObjects> objects_;
  size_t        object_event_ = 0;
  FrameHook     frame_hook_;
  TrackGenerator tracks_;
  std::vector<std::array<uint64_t, gv::kTracks>> forced_tracks_;
  size_t        track_event_ = 0;
  std::function<void(const GeneratedTracks&)> track_hook_;
};

}  // namespace gvtb

#endif
