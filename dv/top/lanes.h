// =============================================================================
// lanes.h : marker and lane stimulus for the top-level testbench
// =============================================================================

#ifndef GV_TB_LANES_H
#define GV_TB_LANES_H

#include <algorithm>
#include <array>
#include <cstdint>
#include <deque>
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

  Traffic(uint64_t seed, const TrafficConfig& config) : random_(seed), config_(config) {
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
        words[w] = objects_.empty() ? objectFor(slot) : objects_[object_event_ % objects_.size()][size_t(slot)];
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
        case 2: lane_field = (lane + random_.range(1, 7)) & 7; ++faults_.lane_field; break;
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
};

}  // namespace gvtb

#endif
