// =============================================================================
// gv_model_eval.cpp : model objects, features, trees, menu and final stage
// =============================================================================

#include "gv_model.h"

#include <algorithm>

namespace gv {

namespace {

// Leading objects of one type, ranked valid first, then pT down, then slot up
void selectLeading(const Object* slots, int first, int count, int keep, Object* out, int* valid_count) {
  int order[16];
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
// Objects and features
// =============================================================================

void Model::evaluate(EventResult& r) {
  // Typed slots
  for (int s = 0; s < kSlots; ++s) {
    const int lane = s / kObjWords;
    const uint64_t word = r.words[s];
    Object object;
    const bool present = (word >> 63) & 1;
    const int type = int((word >> 60) & 7);
    if (r.lane_good[lane] && present && type == slotType(s)) {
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
  selectLeading(r.slots, 0, 16, 4, &r.lead[0], &r.counts[0]);
  selectLeading(r.slots, 16, 16, 2, &r.lead[4], &r.counts[1]);
  selectLeading(r.slots, 32, 8, 2, &r.lead[6], &r.counts[2]);
  selectLeading(r.slots, 40, 8, 2, &r.lead[8], &r.counts[3]);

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
  for (int k = 0; k < 8; ++k) r.feat[44 + k] = feature(r.slots[48 + k].valid, r.slots[48 + k].pt);

  uint32_t ht = 0;
  for (int o = 0; o < 4; ++o)
    if (r.lead[o].valid) ht += r.lead[o].pt;
  uint32_t leptons = 0;
  for (int o = 4; o < 8; ++o)
    if (r.lead[o].valid) leptons += r.lead[o].pt;
  r.feat[52] = feature(true, std::min<uint32_t>(ht, 0xFFFF));
  r.feat[53] = feature(true, std::min<uint32_t>(leptons, 0xFFFF));
  r.feat[54] = feature(r.slots[48 + 2].valid, phiKey(r.slots[48 + 2].phi));
  r.feat[55] = feature(r.slots[48 + 3].valid, phiKey(r.slots[48 + 3].phi));

  pairFeatures(r.lead, config_.pairwise_en, r.feat);

  // Trees
  int64_t sums[kClasses] = {};
  for (int lane = 0; lane < config_.tree_lanes; ++lane) {
    const uint32_t block = uint32_t(lane) * kLaneWords;
    const uint32_t class_word = config_.multiclass_en ? tableWord(r.bank, block + kClassWord) : 0;
    for (int t = 0; t < kTreesPerLane; ++t) {
      uint32_t n = 0;
      for (int k = 0; k < kLevels; ++k) {
        const uint32_t node = tableWord(r.bank, block + 64 * t + (1u << k) - 1 + n);
        const bool dflt_right = (node >> 23) & 1;
        const int index = int((node >> 16) & 0x7F);
        const uint16_t threshold = uint16_t(node & 0xFFFF);
        const Feature& f = r.feat[index];
        const bool right = f.valid ? (f.key >= threshold) : dflt_right;
        n = 2 * n + (right ? 1 : 0);
      }
      const uint32_t row = tableWord(r.bank, block + kLeafRow0 + 32 * t + n / 2);
      const int32_t leaf = signExtend((n & 1) ? (row >> 16) : (row & 0xFFFF), 16);
      const int cls = int((class_word >> (2 * t)) & 3);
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
    const uint32_t index = config & 0x7F;
    const bool src_feature = (config >> 7) & 1;
    const bool op_less = (config >> 8) & 1;
    bool pass = false;
    if (src_feature) {
      const Feature& f = r.feat[index];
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
