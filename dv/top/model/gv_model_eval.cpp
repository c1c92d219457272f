// =============================================================================
// gv_model_eval.cpp : model objects, features, trees, menu and final stage
// =============================================================================

#include "gv_model.h"

#include <algorithm>

namespace gv {

namespace {

// Leading objects of one type, ranked valid first, then pT down, then slot up
void selectLeading(const Object* slots, int first, int count, int keep, Object* out, int* valid_count) {
  int order[kSlotsMax];
  for (int i = 0; i < count; ++i) order[i] = first + i;
  for (int i = 1; i < count; ++i) {
    const int key = order[i];
    int j = i - 1;
    auto before = [&](int a, int b) {
      if (slots[a].valid != slots[b].valid) return slots[a].valid;
      if (slots[a].pt != slots[b].pt) return slots[a].pt > slots[b].pt;
      return a < b;
    };
    while (j >= 0 && before(key, order[j])) {
      order[j + 1] = order[j];
      --j;
    }
    order[j + 1] = key;
  }
  *valid_count = 0;
  for (int i = 0; i < count; ++i)
    if (slots[first + i].valid) ++*valid_count;
  for (int k = 0; k < keep; ++k) {
    const Object& object = slots[order[k]];
    out[k] = object.valid ? object : Object();
  }
}

Feature feature(bool valid, uint32_t key) {
  Feature f;
  f.valid = valid;
  f.key = valid ? uint16_t(key) : 0;
  return f;
}

}  // namespace

// =============================================================================
// Tree nodes
// =============================================================================

Node decodeNode(uint32_t split, uint32_t threshold) {
  Node node;
  node.fa        = int(split & 0xFF);
  node.fb        = int((split >> 8) & 0xFF);
  node.wa        = signExtend(split >> 16, 8);
  node.wb        = signExtend(split >> 24, 8);
  node.threshold = signExtend(threshold, kThresholdBits);
  node.dflt      = (threshold >> 31) & 1;
  return node;
}

uint32_t nodeSplit(const Node& node) {
  return uint32_t(node.fa & 0xFF) | (uint32_t(node.fb & 0xFF) << 8) | (uint32_t(node.wa & 0xFF) << 16) |
         (uint32_t(node.wb & 0xFF) << 24);
}

uint32_t nodeThreshold(const Node& node) {
  return (uint32_t(node.threshold) & ((1u << kThresholdBits) - 1)) | (uint32_t(node.dflt) << 31);
}

// Release 1.0 node on one feature
Node axisNode(int feature, uint16_t threshold, bool dflt) {
  Node node;
  node.fa        = feature;
  node.wa        = 1;
  node.threshold = threshold;
  node.dflt      = dflt;
  return node;
}

int64_t nodeSum(const Node& node, const Feature& a, const Feature& b) {
  return int64_t(node.wa) * a.key + int64_t(node.wb) * b.key;
}

// A feature with weight 0 is not used, and its valid bit is ignored
bool nodeRight(const Node& node, const Feature& a, const Feature& b) {
  const bool invalid = (node.wa != 0 && !a.valid) || (node.wb != 0 && !b.valid);
  if (invalid) return node.dflt;
  return nodeSum(node, a, b) >= node.threshold;
}

// =============================================================================
// Objects and features
// =============================================================================

void Model::evaluate(EventResult& r) {
  // Typed slots
  const SlotMap& map = slotMap(config_.obj_lanes);
  for (int s = 0; s < kSlotsMax; ++s) r.slots[s] = Object();
  for (int s = 0; s < map.slots(); ++s) {
    const int lane = objLanePort(s / map.lane_words);
    const uint64_t word = r.words[s];
    Object object;
    const bool present = (word >> 63) & 1;
    const int type = int((word >> 60) & 7);
    if (r.lane_good[lane] && present && type == slotType(s, config_.obj_lanes)) {
      object.valid = true;
      object.pt    = uint16_t(word >> 44);
      object.eta   = uint16_t((word >> 32) & 0xFFF);
      object.phi   = uint16_t((word >> 20) & 0xFFF);
      object.qual  = uint32_t(word & 0xFFFFF);
      object.slot  = s;
    }
    r.slots[s] = object;
  }

  // Leading objects
  const int keep[4] = {4, 2, 2, 2};
  int lead = 0;
  for (int t = 0; t < 4; ++t) {
    selectLeading(r.slots, map.first[t], map.count(t + 1), keep[t], &r.lead[lead], &r.counts[t]);
    lead += keep[t];
  }

  // Feature vector
  for (auto& f : r.feat) f = Feature();
  for (int o = 0; o < kLeadObjects; ++o) {
    const Object& object = r.lead[o];
    r.feat[4 * o + 0] = feature(object.valid, object.pt);
    r.feat[4 * o + 1] = feature(object.valid, etaKey(object.eta));
    r.feat[4 * o + 2] = feature(object.valid, phiKey(object.phi));
    r.feat[4 * o + 3] = feature(object.valid, object.qual & 0xFFFF);
  }
  for (int t = 0; t < 4; ++t) r.feat[40 + t] = feature(true, uint32_t(r.counts[t]));
  const Object* sum_slots = &r.slots[map.first[4]];
  for (int k = 0; k < 8; ++k) r.feat[44 + k] = feature(sum_slots[k].valid, sum_slots[k].pt);

  uint32_t ht = 0;
  for (int o = 0; o < 4; ++o)
    if (r.lead[o].valid) ht += r.lead[o].pt;
  uint32_t leptons = 0;
  for (int o = 4; o < 8; ++o)
    if (r.lead[o].valid) leptons += r.lead[o].pt;
  r.feat[52] = feature(true, std::min<uint32_t>(ht, 0xFFFF));
  r.feat[53] = feature(true, std::min<uint32_t>(leptons, 0xFFFF));
  r.feat[54] = feature(sum_slots[2].valid, phiKey(sum_slots[2].phi));
  r.feat[55] = feature(sum_slots[3].valid, phiKey(sum_slots[3].phi));

  pairFeatures(r.lead, config_.pairwise_en, r.feat);

  // Track group, from the selection and windows of the event's own bank
  r.vertex = VertexResult{};
  if (config_.track_en) {
    uint32_t words[kTrackParamWords];
    for (int i = 0; i < kTrackParamWords; ++i) words[i] = tableWord(r.bank, kTrackParam0 + uint32_t(i));
    bool good[kTrackLanes];
    for (int l = 0; l < kTrackLanes; ++l) good[l] = r.lane_good[kTrackLane0 + l];
    r.vertex = gv_vertex_eval(r.tracks, good, trackParamsFromWords(words));
  }
  for (int i = 0; i < kTrackFeatures; ++i) r.feat[kTrackFeature0 + i] = feature(r.vertex.valid[i], r.vertex.key[i]);

  // Trees
  int64_t sums[kClasses] = {};
  for (int lane = 0; lane < config_.tree_lanes; ++lane) {
    const uint32_t class_bits = config_.multiclass_en ? tableWord(r.bank, classWord(lane)) : 0;
    for (int t = 0; t < kTreesPerLane; ++t) {
      int n = 0;
      for (int k = 0; k < kLevels; ++k) {
        const int heap = (1 << k) - 1 + n;
        const Node node =
            decodeNode(tableWord(r.bank, splitWord(lane, t, heap)), tableWord(r.bank, thresholdWord(lane, t, heap)));
        n = 2 * n + (nodeRight(node, r.feature(node.fa), r.feature(node.fb)) ? 1 : 0);
      }
      const uint32_t row = tableWord(r.bank, leafRowWord(lane, t, n / 2));
      const int32_t leaf = signExtend((n & 1) ? (row >> 16) : (row & 0xFFFF), 16);
      const int cls = int((class_bits >> (2 * t)) & 3);
      sums[cls] += leaf;
    }
  }
  for (int c = 0; c < kClasses; ++c) {
    if (c > 0 && !config_.multiclass_en) {
      r.scores[c] = 0;
      continue;
    }
    const int32_t base = signExtend(tableWord(r.bank, kBaseScore0 + c), 24);
    r.scores[c] = saturateScore(int64_t(base) + sums[c]);
  }

  // Menu
  uint64_t cuts = 0;
  for (int j = 0; j < kCuts; ++j) {
    const uint32_t threshold = tableWord(r.bank, kCut0 + 2 * j);
    const uint32_t config = tableWord(r.bank, kCut0 + 2 * j + 1);
    const uint32_t index = config & kCutIndexMask;
    const bool src_feature = (config >> kCutSrcBit) & 1;
    const bool op_less = (config >> kCutOpBit) & 1;
    bool pass = false;
    if (src_feature) {
      const Feature& f = r.feature(int(index));
      if (f.valid) pass = op_less ? (f.key < (threshold & 0xFFFF)) : (f.key >= (threshold & 0xFFFF));
    } else {
      const int32_t value = r.scores[index & 3];
      const int32_t limit = signExtend(threshold, 24);
      pass = op_less ? (value < limit) : (value >= limit);
    }
    if (pass) cuts |= 1ull << j;
  }
  r.raw = 0;
  for (int i = 0; i < kTriggers; ++i) {
    const uint64_t mask =
        uint64_t(tableWord(r.bank, kTrig0 + 4 * i)) | (uint64_t(tableWord(r.bank, kTrig0 + 4 * i + 1)) << 32);
    const bool mode_or = tableWord(r.bank, kTrig0 + 4 * i + 2) & 1;
    bool fired = false;
    if (mask != 0) fired = mode_or ? (cuts & mask) != 0 : (cuts & mask) == mask;
    if (fired) r.raw |= 1ull << i;
  }
}

// =============================================================================
// Prescales
// =============================================================================

void Model::prescaleStep(EventResult& r) {
  if (r.run_first || (have_prev_bank_ && r.bank != prev_bank_))
    for (auto& count : prescale_count_) count = 0;
  have_prev_bank_ = true;
  prev_bank_ = r.bank;

  r.prescaled = 0;
  for (int i = 0; i < kTriggers; ++i) {
    if (!((r.raw >> i) & 1)) continue;
    const uint32_t prescale = tableWord(r.bank, kPrescale0 + i) & 0xFFFF;
    if (prescale == 0) continue;
    if (prescale_count_[i] + 1 >= prescale) {
      r.prescaled |= 1ull << i;
      prescale_count_[i] = 0;
    } else {
      ++prescale_count_[i];
    }
  }
}

// =============================================================================
// Veto, accept mask and rules
// =============================================================================

void Model::finalStep(EventResult& r) {
  if (r.run_first) {
    for (auto& history : rule_history_) history.assign(256, true);
  }
  r.vetoed = (r.raw & veto_mask_) != 0;
  const bool candidate = (r.prescaled & accept_mask_) != 0 && !r.vetoed;
  r.rule_flags = 0;
  if (candidate) {
    for (int rule = 0; rule < kRules; ++rule) {
      if (!((rules_[rule] >> 31) & 1)) continue;
      const uint32_t window = rules_[rule] & 0x1FF;
      const uint32_t limit = (rules_[rule] >> 16) & 0x1FF;
      const auto& history = rule_history_[rule];
      uint32_t accepted = 0;
      for (uint32_t k = 0; k + 1 < window && k < history.size(); ++k)
        if (history[history.size() - 1 - k]) ++accepted;
      if (accepted >= limit) r.rule_flags |= 1u << rule;
    }
  }
  r.accept = candidate && r.rule_flags == 0;
  for (auto& history : rule_history_) {
    history.push_back(r.accept);
    while (history.size() > 256) history.pop_front();
  }
}

}  // namespace gv
