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
  double  p_tag_jump     = 0.0;   // marker tag out of sequence
  double  p_close_marker = 0.0;   // extra marker less than 8 clocks after an event
  int     max_fault_lanes = 2;
  // Share of lane field faults sent as a release 1.1 trailer would carry the
  // lane number (bits 47:45), which reads as 2n in the 4-bit field
  double  release11_share = 0.25;
  // A late frame takes the place of the frames it overlaps, so the lane is
  // back on time after it even at full occupancy
  bool    late_replaces  = false;
};

struct FaultStats {
  int crc = 0, tag = 0, lane_field = 0, late = 0, early = 0, missing = 0, truncate = 0, no_start = 0,
      orphan = 0, gaps = 0, duplicate = 0, tag_jump = 0, close_marker = 0;
};

class Traffic {
 public:
  static constexpr int kLookahead = 64;

  Traffic(uint64_t seed, const TrafficConfig& config) : random_(seed), config_(config), tracks_(seed) {
    // Lane skews cover both ends of the window
    for (int l = 0; l < gv::kLanes; ++l) skew_[l] = random_.range(0, gv::kSkewMax);
    skew_[0] = 0;
    skew_[gv::kLanes - 1] = gv::kSkewMax;
    std::shuffle(skew_ + 1, skew_ + gv::kLanes - 1, std::mt19937(uint32_t(seed)));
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

  // Object words taken in turn from a list of events instead of drawn
  void setObjects(const std::vector<std::array<uint64_t, gv::kSlots>>& events) { objects_ = events; }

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
    const int type = gv::slotType(slot);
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
    bool fault_lane[gv::kLanes] = {};
    const int faulty_lanes = faulty ? random_.range(1, std::max(1, config_.max_fault_lanes)) : 0;
    for (int k = 0; k < faulty_lanes; ++k) fault_lane[random_.range(0, gv::kLanes - 1)] = true;

    for (int l = 0; l < gv::kLanes; ++l) {
      if (replaced_[l] > 0) {
        --replaced_[l];
        ++faults_.missing;
        continue;
      }
      uint64_t words[gv::kFrameWords];
      for (int w = 0; w < gv::kObjWords; ++w) {
        const int slot = gv::kObjWords * l + w;
        if (l >= gv::kTrackLane0) words[w] = tracks.words[slot - gv::kSlots];
        else if (objects_.empty()) words[w] = objectFor(slot);
        else words[w] = objects_[object_event_ % objects_.size()][size_t(slot)];
      }
      makeFrame(marker_edge, tag, l, words, fault_lane[l], lanes[l]);
    }
    ++object_event_;
  }

  void makeFrame(uint64_t marker_edge, uint16_t tag, int lane, uint64_t* words, bool fault, LaneDriver& driver) {
    uint16_t trailer_tag = tag;
    int lane_field = lane;
    int64_t first = int64_t(marker_edge) + skew_[lane];
    int count = gv::kFrameWords;
    bool start = true;
    bool gaps = false;
    bool duplicate = false;
    bool corrupt = false;
    int orphans = 0;

    if (fault) {
      const int kinds = 11;
      const double weights[kinds] = {config_.p_crc,      config_.p_tag,      config_.p_lane_field,
                                     config_.p_late,     config_.p_early,    config_.p_missing,
                                     config_.p_truncate, config_.p_no_start, config_.p_orphan,
                                     config_.p_gaps,     config_.p_duplicate};
      double total = 0;
      for (double w : weights) total += w;
      double pick = random_.uniform(total);
      int kind = 0;
      while (kind < kinds - 1 && pick >= weights[kind]) pick -= weights[kind++];
      switch (kind) {
        case 0: corrupt = true; ++faults_.crc; break;
        case 1:
          trailer_tag = uint16_t(tag + (random_.chance(0.3) ? 1 : random_.range(2, 60000)));
          ++faults_.tag;
          break;
        case 2:
          // Another lane's number, or one past the last lane
          lane_field = (lane + random_.range(1, 15)) & 15;
          if ((lane & 7) != 0 && random_.chance(config_.release11_share)) lane_field = (lane & 7) << 1;
          ++faults_.lane_field;
          break;
        case 3:
          first = int64_t(marker_edge) + gv::kSkewMax + random_.range(1, 10);
          if (config_.late_replaces) replaced_[lane] = int(first - int64_t(marker_edge) - skew_[lane] + 7) / 8;
          ++faults_.late;
          break;
        case 4: first = int64_t(marker_edge) - random_.range(1, 6); ++faults_.early; break;
        case 5: ++faults_.missing; return;
        case 6: count = random_.range(1, 7); ++faults_.truncate; break;
        case 7: start = false; ++faults_.no_start; break;
        case 8: orphans = random_.range(1, 2); ++faults_.orphan; break;
        case 9: gaps = true; ++faults_.gaps; break;
        default: duplicate = true; ++faults_.duplicate; break;
      }
    }

    words[gv::kObjWords] = gv::trailerWord(trailer_tag, lane_field, 0);
    words[gv::kObjWords] = gv::trailerWord(trailer_tag, lane_field, gv::frameCrc(words));
    if (corrupt) {
      const int w = random_.range(0, gv::kObjWords);
      words[w] ^= 1ull << random_.range(0, 63);
    }

    for (int k = 0; k < orphans; ++k) {
      LaneItem item;
      item.earliest = -1;
      item.data = random_.bits();
      driver.push(item);
    }
    const int copies = duplicate ? 2 : 1;
    int budget = gv::kSkewMax - skew_[lane];
    for (int c = 0; c < copies; ++c) {
      for (int w = 0; w < count; ++w) {
        LaneItem item;
        item.earliest = (w == 0) ? std::max<int64_t>(first, 0) : -1;
        item.start = (w == 0) && start;
        item.data = words[w];
        if (gaps && w > 0 && budget > 0) {
          item.gap = random_.range(0, std::min(budget, 3));
          budget -= item.gap;
        }
        driver.push(item);
      }
    }
  }

  Random        random_;
  TrafficConfig config_;
  int           skew_[gv::kLanes] = {};
  int           replaced_[gv::kLanes] = {};
  uint16_t      tag_ = 0;
  uint64_t      next_marker_ = 0;
  int           remaining_ = 0;
  bool          running_ = false;
  int           generated_ = 0;
  int           last_pt_type_ = -1;
  uint16_t      last_pt_ = 0;
  FaultStats    faults_;
  std::vector<std::array<uint64_t, gv::kSlots>> objects_;
  size_t        object_event_ = 0;
  TrackGenerator tracks_;
  std::vector<std::array<uint64_t, gv::kTracks>> forced_tracks_;
  size_t        track_event_ = 0;
  std::function<void(const GeneratedTracks&)> track_hook_;
};

}  // namespace gvtb

#endif
