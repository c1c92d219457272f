// =============================================================================
// model_selftest.cpp : hand-worked cases for the reference model
// =============================================================================

#include "model_selftest.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <string>

#include "gv_model.h"

namespace gv {

namespace {

struct Checker {
  int failures = 0;
  int checks = 0;
  void equal(const char* what, long long seen, long long expected) {
    ++checks;
    if (seen == expected) return;
    ++failures;
    std::printf("model self-test: %s is %lld (0x%llx), expected %lld (0x%llx)\n", what, seen,
                static_cast<unsigned long long>(seen), expected, static_cast<unsigned long long>(expected));
  }
};

// Node word fields
uint32_t node(bool dflt_right, int feature, uint16_t threshold) {
  return (uint32_t(dflt_right) << 23) | (uint32_t(feature & 0x7F) << 16) | threshold;
}

uint32_t leafRow(int16_t left, int16_t right) { return uint32_t(uint16_t(left)) | (uint32_t(uint16_t(right)) << 16); }

// Every word of one bank that the event path reads: lane 0 trees that always
// go right to a zero leaf, zero cuts and masks, prescale 1.
void loadNeutral(Model& model, int bank) {
  for (int t = 0; t < kTreesPerLane; ++t) {
    for (int h = 0; h < 63; ++h) model.pokeTable(bank, 64 * t + h, node(true, 0, 0));
    for (int n = 0; n < 32; ++n) model.pokeTable(bank, kLeafRow0 + 32 * t + n, 0);
  }
  model.pokeTable(bank, kClassWord, 0);
  for (int c = 0; c < kClasses; ++c) model.pokeTable(bank, kBaseScore0 + c, 0);
  for (int j = 0; j < kCuts; ++j) {
    model.pokeTable(bank, kCut0 + 2 * j, 0);
    model.pokeTable(bank, kCut0 + 2 * j + 1, 0);
  }
  for (int i = 0; i < kTriggers; ++i) {
    for (int w = 0; w < 3; ++w) model.pokeTable(bank, kTrig0 + 4 * i + w, 0);
    model.pokeTable(bank, kPrescale0 + i, 1);
  }
}

// A tree of depth d stored full: the real split at the root level only
// (depth 1) or two levels (depth 2), padding below, repeated leaves.
void loadDepthOne(Model& model, int bank, int tree, uint32_t root, int16_t left, int16_t right) {
  model.pokeTable(bank, 64 * tree, root);
  for (int h = 1; h < 63; ++h) model.pokeTable(bank, 64 * tree + h, node(true, 5, 0));
  for (int n = 0; n < 32; ++n) model.pokeTable(bank, kLeafRow0 + 32 * tree + n, leafRow(left, left));
  for (int n = 16; n < 32; ++n) model.pokeTable(bank, kLeafRow0 + 32 * tree + n, leafRow(right, right));
}

void checkCrcAndWords(Checker& check) {
  const char* digits = "123456789";
  check.equal("CRC of \"123456789\"", crc16Bytes(reinterpret_cast<const uint8_t*>(digits), 9), 0x29B1);

  uint64_t frame[kFrameWords] = {};
  frame[0] = objectWord(true, 1, 0x0123, -100, 0x100, 0x42);
  frame[1] = objectWord(true, 1, 0x45, 200, 0xF00, 0x10);
  check.equal("worked example word 0", static_cast<long long>(frame[0]), static_cast<long long>(0x90123F9C10000042ull));
  check.equal("worked example word 1", static_cast<long long>(frame[1]), static_cast<long long>(0x900450C8F0000010ull));
  frame[7] = trailerWord(0x1234, 2, 0);
  const uint16_t crc = frameCrc(frame);
  check.equal("worked example CRC", crc, 0x2320);
  check.equal("worked example trailer", static_cast<long long>(trailerWord(0x1234, 2, crc)),
              static_cast<long long>(0x1234400000002320ull));
}

void checkKeys(Checker& check) {
  check.equal("eta key of -1", etaKey(0xFFF), 0x7FF);
  check.equal("eta key of 0", etaKey(0x000), 0x800);
  check.equal("eta key of -2048", etaKey(0x800), 0x000);
  check.equal("eta key of 2047", etaKey(0x7FF), 0xFFF);
  check.equal("eta key of -100", etaKey(0xF9C), 0x79C);
  check.equal("phi key of 0xABC", phiKey(0xABC), 0xABC);
  check.equal("dphi 4095 to 1", deltaPhi(4095, 1), 2);
  check.equal("dphi 1 to 4095", deltaPhi(1, 4095), 2);
  check.equal("dphi 0 to 2048", deltaPhi(0, 2048), 2048);
  check.equal("dphi 2048 to 0", deltaPhi(2048, 0), 2048);
  check.equal("dphi 100 to 3000", deltaPhi(100, 3000), 1196);
  check.equal("dphi 3000 to 100", deltaPhi(3000, 100), 1196);
  check.equal("dphi 5 to 5", deltaPhi(5, 5), 0);
  check.equal("deta -100 to 200", deltaEta(0xF9C, 200), 300);
  check.equal("deta -2048 to 2047", deltaEta(0x800, 0x7FF), 4095);
  check.equal("saturate high", saturateScore(8388608), kScoreMax);
  check.equal("saturate low", saturateScore(-8388609), kScoreMin);
  check.equal("no saturation at the limit", saturateScore(8388607), 8388607);
}

// Mass code worked examples, directed pairs and the accuracy bound
void checkPairwise(Checker& check) {
  struct Example {
    uint16_t pt_a, pt_b, deta, dphi;
    uint64_t m_s;
    int k_s;
    uint64_t m_c;
    int k_c;
    uint16_t code;
  };
  const Example examples[] = {
      {100, 200, 300, 1000, 50390, 30, 63123, 30, 0xA01D},  {9, 9, 0, 1, 0, 0, 40426, 11, 0x671F},
      {65535, 65535, 4095, 2048, 69150, 52, 32768, 32, 0xEE1C}, {1000, 3, 2047, 17, 47479, 41, 45634, 19, 0xAE1F},
      {12345, 678, 31, 32, 61579, 23, 40418, 21, 0xA22F},   {40, 25, 0, 2048, 0, 0, 32768, 32, 0x97E8},
      {1, 1, 1, 0, 32768, 14, 0, 0, 0x6000}};
  char what[96];
  for (const Example& x : examples) {
    const MassTerm eta_term = massTerm(sinhTable(), x.deta);
    const MassTerm phi_term = massTerm(sinTable(), x.dphi);
    std::snprintf(what, sizeof what, "mass example %u %u %u %u", x.pt_a, x.pt_b, x.deta, x.dphi);
    check.equal((std::string(what) + " M_S").c_str(), static_cast<long long>(eta_term.mantissa),
                static_cast<long long>(x.m_s));
    check.equal((std::string(what) + " K_S").c_str(), eta_term.exp, x.k_s);
    check.equal((std::string(what) + " M_C").c_str(), static_cast<long long>(phi_term.mantissa),
                static_cast<long long>(x.m_c));
    check.equal((std::string(what) + " K_C").c_str(), phi_term.exp, x.k_c);
    check.equal((std::string(what) + " code").c_str(), massCode(x.pt_a, x.pt_b, x.deta, x.dphi), x.code);
  }

  // Table fields within their widths, curve signed
  for (const MassTable* table : {&sinhTable(), &sinTable()}) {
    for (const auto* entries : {&table->segment, &table->direct}) {
      for (size_t i = 0; i < entries->size(); ++i) {
        const MassEntry& entry = (*entries)[i];
        const bool fits = entry.base >= 0 && entry.base < (1 << 17) && entry.slope >= 0 &&
                          entry.slope < (1 << 20) && entry.curve >= -(1 << 14) && entry.curve < (1 << 14) &&
                          entry.exp >= 0 && entry.exp < 64;
        std::snprintf(what, sizeof what, "%s %s entry %zu fits its fields", table == &sinhTable() ? "sinh" : "sin",
                      entries == &table->segment ? "segment" : "direct", i);
        check.equal(what, fits, 1);
      }
    }
  }

  // Directed pairs through the pairwise entries of j0 and j1 (pair 0)
  struct Pair {
    const char* name;
    bool valid_a, valid_b;
    uint16_t pt_a, eta_a, phi_a, pt_b, eta_b, phi_b;
    bool valid;
    uint16_t deta, dphi, code;
  };
  const Pair pairs[] = {
      {"dphi across the wrap", true, true, 100, 0, 4095, 50, 0, 1, true, 0, 2, massCode(100, 50, 0, 2)},
      {"dphi at pi", true, true, 100, 0, 0, 50, 0, 2048, true, 0, 2048, massCode(100, 50, 0, 2048)},
      {"dphi 2047 past the wrap", true, true, 100, 0, 1, 50, 0, 2050, true, 0, 2047, massCode(100, 50, 0, 2047)},
      {"deta extreme", true, true, 30, 0x800, 7, 40, 0x7FF, 7, true, 4095, 0, massCode(30, 40, 4095, 0)},
      {"deta extreme reversed", true, true, 30, 0x7FF, 7, 40, 0x800, 7, true, 4095, 0, massCode(30, 40, 4095, 0)},
      {"pT 0", true, true, 0, 10, 20, 500, 300, 900, true, 290, 880, 0},
      {"pT 9 9 at dphi 1 LSB", true, true, 9, 0, 100, 9, 0, 101, true, 0, 1, 0x671F},
      {"pT 65535 65535 at deta 4095 dphi pi", true, true, 65535, 0x800, 0, 65535, 0x7FF, 2048, true, 4095, 2048,
       0xEE1C},
      {"collinear", true, true, 500, 0x123, 77, 700, 0x123, 77, true, 0, 0, 0},
      {"object b invalid", true, false, 100, 0, 0, 0, 0, 0, false, 0, 0, 0},
      {"object a invalid", false, true, 0, 0, 0, 100, 5, 5, false, 0, 0, 0},
  };
  for (const Pair& x : pairs) {
    Object lead[kLeadObjects];
    lead[0].valid = x.valid_a;
    lead[0].pt = x.pt_a;
    lead[0].eta = x.eta_a;
    lead[0].phi = x.phi_a;
    lead[1].valid = x.valid_b;
    lead[1].pt = x.pt_b;
    lead[1].eta = x.eta_b;
    lead[1].phi = x.phi_b;
    for (int build = 0; build < 2; ++build) {
      Feature feat[kFeatures];
      pairFeatures(lead, build == 1, feat);
      const bool valid = x.valid && build == 1;
      const uint16_t keys[3] = {x.deta, x.dphi, x.code};
      for (int k = 0; k < 3; ++k) {
        std::snprintf(what, sizeof what, "%s, entry %d, %s", x.name, 56 + k,
                      build ? "pairwise build" : "build without the pairwise unit");
        check.equal((std::string(what) + " valid").c_str(), feat[56 + k].valid, valid);
        check.equal((std::string(what) + " key").c_str(), feat[56 + k].key, valid ? keys[k] : 0);
      }
      // Every other pair has an invalid object
      for (int e = 59; e < kFeatures; ++e)
        if (feat[e].valid) check.equal("pair entry without objects", e, -1);
    }
  }

  // Relative error at most 2^-7 with both pT above 8 LSB
  uint64_t state = 0x9E3779B97F4A7C15ull;
  auto next = [&state]() {
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  };
  double worst = 0.0;
  for (int i = 0; i < 20000; ++i) {
    const uint64_t bits = next();
    const uint16_t pt_a = uint16_t(9 + (bits % 65527));
    const uint16_t pt_b = uint16_t(9 + ((bits >> 16) % 65527));
    const uint16_t deta = uint16_t((bits >> 32) % 4096);
    const uint16_t dphi = uint16_t((bits >> 44) % 2049);
    if (deta == 0 && dphi == 0) continue;
    const double exact =
        4.0 * pt_a * pt_b * (std::pow(std::sinh(deta / 512.0), 2) + std::pow(std::sin(3.14159265358979323846 * dphi / 4096.0), 2));
    worst = std::max(worst, std::fabs(massValue(massCode(pt_a, pt_b, deta, dphi)) - exact) / exact);
  }
  check.equal("mass code relative error within 2^-7", worst <= 1.0 / 128.0, 1);
}

// Two events through the tree and menu path of a one-lane model
void checkTreesAndMenu(Checker& check) {
  BuildConfig config;
  config.tree_lanes = 1;
  Model model(config);
  loadNeutral(model, 0);

  // Tree 0, class 0: j0 pT >= 100 goes right
  loadDepthOne(model, 0, 0, node(false, 0, 100), 7, -3);

  // Tree 1, class 2: jet count >= 2, then HT >= 500 on the left or j0 eta >= 0 on the right
  model.pokeTable(0, 64 * 1 + 0, node(false, 40, 2));
  model.pokeTable(0, 64 * 1 + 1, node(false, 52, 500));
  model.pokeTable(0, 64 * 1 + 2, node(true, 1, 0x800));
  for (int h = 3; h < 63; ++h) model.pokeTable(0, 64 + h, node(true, 9, 0));
  for (int n = 0; n < 32; ++n) {
    const int path = n / 8;
    const int16_t value = int16_t(10 * (path / 2) + (path % 2) + 1);
    model.pokeTable(0, kLeafRow0 + 32 + n, leafRow(value, value));
  }

  // Tree 2, class 1: j2 pT below 65535 goes left, invalid goes right
  loadDepthOne(model, 0, 2, node(true, 8, 65535), 100, 200);

  // Tree 3, class 3: jet count >= 1 takes the largest leaf, for saturation
  loadDepthOne(model, 0, 3, node(false, 40, 1), -32768, 32767);

  model.pokeTable(0, kClassWord, (0u << 0) | (2u << 2) | (1u << 4) | (3u << 6));
  model.pokeTable(0, kBaseScore0 + 0, 1000);
  model.pokeTable(0, kBaseScore0 + 1, 5);
  model.pokeTable(0, kBaseScore0 + 2, uint32_t(-20) & 0xFFFFFF);
  model.pokeTable(0, kBaseScore0 + 3, 8388000);

  // Cuts: score 0 >= 997, score 2 < -10, j2 pT < 50, j2 pT >= 0
  model.pokeTable(0, kCut0 + 0, 997);
  model.pokeTable(0, kCut0 + 1, 0x000);
  model.pokeTable(0, kCut0 + 2, uint32_t(-10) & 0xFFFFFF);
  model.pokeTable(0, kCut0 + 3, 0x100 | 2);
  model.pokeTable(0, kCut0 + 4, 50);
  model.pokeTable(0, kCut0 + 5, 0x180 | 8);
  model.pokeTable(0, kCut0 + 6, 0);
  model.pokeTable(0, kCut0 + 7, 0x080 | 8);

  // Triggers: 0 AND {0, 2}, 1 OR {1, 3}, 2 empty OR, 3 AND {1}
  model.pokeTable(0, kTrig0 + 0, 0x5);
  model.pokeTable(0, kTrig0 + 4, 0xA);
  model.pokeTable(0, kTrig0 + 6, 1);
  model.pokeTable(0, kTrig0 + 10, 1);
  model.pokeTable(0, kTrig0 + 12, 0x2);

  // Event 1: jets in slots 0 (pT 150, eta -5), 3 (pT 40) and 7 (pT 150)
  EventResult first;
  first.bank = 0;
  first.lane_good[0] = true;
  first.lane_good[1] = true;
  first.words[0] = objectWord(true, 1, 150, -5, 10, 0x12345);
  first.words[3] = objectWord(true, 1, 40, 3, 20, 0);
  first.words[7] = objectWord(true, 1, 150, 7, 30, 0);
  first.words[8] = objectWord(true, 2, 999, 0, 0, 0);
  model.evaluate(first);
  check.equal("event 1 j0 slot", first.lead[0].slot, 0);
  check.equal("event 1 j1 slot", first.lead[1].slot, 7);
  check.equal("event 1 j2 slot", first.lead[2].slot, 3);
  check.equal("event 1 j3 valid", first.lead[3].valid, 0);
  check.equal("event 1 jet count", first.feat[40].key, 3);
  check.equal("event 1 e/gamma count (wrong type in a jet slot)", first.feat[41].key, 0);
  check.equal("event 1 HT", first.feat[52].key, 340);
  check.equal("event 1 j0 quality key", first.feat[3].key, 0x2345);
  check.equal("event 1 score 0", first.scores[0], 997);
  check.equal("event 1 score 1", first.scores[1], 105);
  check.equal("event 1 score 2", first.scores[2], -9);
  check.equal("event 1 score 3 (saturated)", first.scores[3], kScoreMax);
  check.equal("event 1 raw bits", static_cast<long long>(first.raw), 0x3);

  // Event 2: no good lane, so only counts and sums are valid
  EventResult second;
  second.bank = 0;
  second.words[0] = objectWord(true, 1, 150, -5, 10, 0);
  model.evaluate(second);
  check.equal("event 2 j0 valid", second.lead[0].valid, 0);
  check.equal("event 2 HT valid", second.feat[52].valid, 1);
  check.equal("event 2 score 0", second.scores[0], 1007);
  check.equal("event 2 score 1", second.scores[1], 205);
  check.equal("event 2 score 2", second.scores[2], -19);
  check.equal("event 2 score 3", second.scores[3], 8388000 - 32768);
  check.equal("event 2 raw bits", static_cast<long long>(second.raw), 0xA);

  // Single-class build: class words and base scores 1 to 3 are ignored
  BuildConfig single = config;
  single.multiclass_en = false;
  Model flat(single);
  loadNeutral(flat, 0);
  loadDepthOne(flat, 0, 0, node(false, 0, 100), 7, -3);
  loadDepthOne(flat, 0, 2, node(true, 8, 65535), 100, 200);
  flat.pokeTable(0, kClassWord, 0xFFFF);
  flat.pokeTable(0, kBaseScore0 + 0, uint32_t(-8388000) & 0xFFFFFF);
  flat.pokeTable(0, kBaseScore0 + 1, 77);
  EventResult third = first;
  flat.evaluate(third);
  check.equal("single class score 0", third.scores[0], -8388000 - 3 + 100);
  loadDepthOne(flat, 0, 3, node(false, 40, 1), -32768, -32768);
  EventResult fourth = first;
  flat.evaluate(fourth);
  check.equal("single class score 0 (saturated)", fourth.scores[0], kScoreMin);
  check.equal("single class score 1", third.scores[1], 0);
  check.equal("single class score 3", third.scores[3], 0);
}

void checkPrescalesAndRules(Checker& check) {
  BuildConfig config;
  config.tree_lanes = 1;
  Model model(config);
  loadNeutral(model, 0);
  loadNeutral(model, 1);
  model.pokeTable(0, kPrescale0 + 0, 3);
  model.pokeTable(0, kPrescale0 + 1, 0);
  model.pokeTable(0, kPrescale0 + 2, 1);
  model.pokeTable(1, kPrescale0 + 0, 3);

  const int banks[10] = {0, 0, 0, 0, 0, 1, 1, 1, 0, 0};
  const bool first_of_run[10] = {true, false, false, false, false, false, false, false, false, true};
  const int pass0[10] = {0, 0, 1, 0, 0, 0, 0, 1, 0, 0};
  for (int e = 0; e < 10; ++e) {
    EventResult result;
    result.bank = banks[e];
    result.run_first = first_of_run[e];
    result.raw = 0x7;
    model.prescaleStep(result);
    char what[64];
    std::snprintf(what, sizeof what, "prescale 3 event %d", e);
    check.equal(what, (result.prescaled >> 0) & 1, pass0[e]);
    std::snprintf(what, sizeof what, "prescale 0 (bank 1 has 1) event %d", e);
    check.equal(what, (result.prescaled >> 1) & 1, banks[e] == 1 ? 1 : 0);
    std::snprintf(what, sizeof what, "prescale 1 event %d", e);
    check.equal(what, (result.prescaled >> 2) & 1, 1);
  }

  // Rule W = 3, N = 1 with a full history at the run start
  const uint32_t rules[kRules] = {0x80010003u, 0, 0, 0};
  model.setRegisters(0x2, 0x1, rules);
  const bool expected_accept[5] = {false, false, true, false, false};
  const int expected_flags[5] = {1, 1, 0, 1, 0};
  for (int e = 0; e < 5; ++e) {
    EventResult result;
    result.run_first = (e == 0);
    result.prescaled = 1;
    result.raw = (e == 4) ? 0x3 : 0x1;
    model.finalStep(result);
    char what[64];
    std::snprintf(what, sizeof what, "rule event %d accept", e);
    check.equal(what, result.accept, expected_accept[e]);
    std::snprintf(what, sizeof what, "rule event %d flags", e);
    check.equal(what, result.rule_flags, expected_flags[e]);
  }
}

// Frames for one event sent word by word: every rule of the attribution
void checkAlignment(Checker& check) {
  BuildConfig config;
  config.tree_lanes = 1;
  Model model(config);
  loadNeutral(model, 0);
  loadNeutral(model, 1);

  auto frame = [](uint16_t tag, int lane, bool corrupt, uint64_t* words) {
    for (int w = 0; w < kObjWords; ++w) words[w] = objectWord(true, 1, uint16_t(10 * w + lane), 0, 0, 0);
    words[7] = trailerWord(tag, lane, 0);
    words[7] = trailerWord(tag, lane, frameCrc(words));
    if (corrupt) words[3] ^= 1ull << 17;
  };

  // Word schedule: edge, lane, start, data
  struct Word {
    uint64_t edge;
    int lane;
    bool start;
    uint64_t data;
  };
  std::vector<Word> schedule;
  auto send = [&](int lane, const uint64_t* words, const uint64_t* edges, int count) {
    for (int w = 0; w < count; ++w) schedule.push_back({edges[w], lane, w == 0, words[w]});
  };
  auto consecutive = [](uint64_t first, uint64_t* edges) {
    for (int w = 0; w < kFrameWords; ++w) edges[w] = first + w;
  };
  uint64_t words[kFrameWords];
  uint64_t edges[kFrameWords];

  frame(5, 0, false, words), consecutive(100, edges), send(0, words, edges, 8);
  frame(5, 1, true, words), consecutive(101, edges), send(1, words, edges, 8);
  frame(6, 2, false, words), consecutive(100, edges), send(2, words, edges, 8);
  frame(5, 3, false, words), consecutive(117, edges), send(3, words, edges, 8);
  frame(5, 5, false, words), consecutive(97, edges), send(5, words, edges, 8);
  frame(5, 6, false, words), consecutive(100, edges), send(6, words, edges, 8);
  frame(5, 6, false, words), consecutive(108, edges), send(6, words, edges, 8);
  frame(5, 7, false, words);
  for (int w = 0; w < kFrameWords; ++w) edges[w] = 102 + 2 * w;
  send(7, words, edges, 8);
  frame(9, 0, false, words), consecutive(130, edges), send(0, words, edges, 3);
  frame(0x77, 0, false, words), consecutive(140, edges), send(0, words, edges, 8);
  schedule.push_back({150, 0, false, 0x1234});

  model.hostWrite(10, kRegCtrl, 1, 0xF);
  for (uint64_t edge = 11; edge < 240; ++edge) {
    if (edge == 100) model.marker(edge, 5);
    if (edge == 104) model.marker(edge, 6);
    if (edge == 112) model.marker(edge, 7);
    for (const auto& word : schedule)
      if (word.edge == edge) model.laneWord(edge, word.lane, word.start, word.data);
    model.endEdge(edge);
  }

  check.equal("alignment results", model.pendingResults() ? 1 : 0, 1);
  if (!model.pendingResults()) return;
  const EventResult first = model.frontResult();
  model.popResult();
  check.equal("event 1 lane flags", first.lane_flag_word(), 0x04818420);
  check.equal("event 1 good lanes", (first.lane_good[0] << 0) | (first.lane_good[7] << 7), 0x81);
  check.equal("event 1 sequence flag", first.seq_err, 0);
  check.equal("event 1 decision edge", static_cast<long long>(first.decision_edge), 157);
  check.equal("event 1 j0 pT (lane 0 word 6)", first.lead[0].pt, 60);
  if (!model.pendingResults()) {
    check.equal("second alignment result", 0, 1);
    return;
  }
  const EventResult second = model.frontResult();
  check.equal("event 2 lane flags", second.lane_flag_word(), 0x11114118);
  check.equal("event 2 sequence flag", second.seq_err, 1);

  const int expected[kLanes][kLaneCounters] = {
      {0, 0, 0, 1, 2, 1}, {1, 1, 0, 0, 0, 0}, {1, 0, 1, 0, 1, 0}, {0, 0, 1, 1, 1, 0},
      {2, 0, 0, 0, 0, 0}, {1, 0, 0, 1, 0, 0}, {1, 0, 1, 0, 0, 0}, {1, 0, 0, 0, 0, 0}};
  for (int l = 0; l < kLanes; ++l) {
    for (int c = 0; c < kLaneCounters; ++c) {
      char what[64];
      std::snprintf(what, sizeof what, "lane %d counter %d", l, c);
      check.equal(what, model.laneCounter(l, c), expected[l][c]);
    }
  }
  check.equal("MARKER_DROP", model.markerDrops(), 1);
  check.equal("TAG_SEQ", model.tagSeqCounter(), 1);
  check.equal("EVENTS", model.eventsCounter(), 2);
  check.equal("model error", model.error().empty() ? 0 : 1, 0);
}

// STRAY, TRUNC and the marker counters read and cleared around their step
// edges. A word at edge w steps its counter at w + 2 and a marker at edge m
// at m + 1. A read at the step edge returns the old count, and a clear there
// wins over the step.
void checkCounterEdges(Checker& check) {
  BuildConfig config;
  config.tree_lanes = 1;
  Model model(config);
  loadNeutral(model, 0);
  loadNeutral(model, 1);

  struct Word {
    uint64_t edge;
    int lane;
    bool start;
    uint64_t data;
  };
  struct Read {
    uint64_t edge;
    uint32_t addr;
    uint32_t value;
    const char* what;
  };
  struct Write {
    uint64_t edge;
    uint32_t data;
  };
  std::vector<Word> words;
  std::vector<Read> reads;
  std::vector<Write> writes;
  std::vector<uint64_t> markers;

  auto stray = [](int lane) { return kRegLaneCnt0 + kLaneCntStride * uint32_t(lane) + 4 * kCntStray; };
  auto trunc = [](int lane) { return kRegLaneCnt0 + kLaneCntStride * uint32_t(lane) + 4 * kCntTrunc; };
  auto orphan = [&](uint64_t edge) { words.push_back({edge, 1, false, 0x0123456789ABCDEFull}); };

  // Good frame of lane 3 with a tag of no open event, trailer at last
  auto unknownTag = [&](uint64_t last) {
    uint64_t frame[kFrameWords];
    for (int w = 0; w < kObjWords; ++w) frame[w] = objectWord(true, 1, uint16_t(5 * w), 0, 0, 0);
    frame[kObjWords] = trailerWord(0x5A5A, 3, 0);
    frame[kObjWords] = trailerWord(0x5A5A, 3, frameCrc(frame));
    for (int w = 0; w < kFrameWords; ++w) words.push_back({last - kObjWords + w, 3, w == 0, frame[w]});
  };

  writes.push_back({10, 1});

  // Steps of an orphan, a truncating start and a rule 2 trailer
  orphan(20);
  reads.push_back({20, stray(1), 0, "STRAY at the orphan edge"});
  reads.push_back({21, stray(1), 0, "STRAY one edge after the orphan"});
  reads.push_back({22, stray(1), 0, "STRAY at the step edge of the orphan"});
  reads.push_back({23, stray(1), 1, "STRAY one edge after the step"});
  words.push_back({30, 2, true, 0});
  words.push_back({31, 2, false, 0});
  words.push_back({32, 2, true, 0});
  reads.push_back({33, trunc(2), 0, "TRUNC one edge after the truncating start"});
  reads.push_back({34, trunc(2), 0, "TRUNC at the step edge"});
  reads.push_back({35, trunc(2), 1, "TRUNC one edge after the step"});
  unknownTag(47);
  reads.push_back({48, stray(3), 0, "rule 2 STRAY one edge after the trailer"});
  reads.push_back({49, stray(3), 0, "rule 2 STRAY at the step edge"});
  reads.push_back({50, stray(3), 1, "rule 2 STRAY one edge after the step"});

  // Clears at the word edge, one edge after it and at the step edge
  orphan(60);
  writes.push_back({60, 3});
  reads.push_back({70, stray(1), 1, "STRAY after a clear at the orphan edge"});
  reads.push_back({70, trunc(2), 0, "TRUNC after a clear"});
  reads.push_back({70, stray(3), 0, "rule 2 STRAY after a clear"});
  orphan(80);
  writes.push_back({81, 3});
  reads.push_back({90, stray(1), 1, "STRAY after a clear one edge after the orphan"});
  orphan(100);
  writes.push_back({102, 3});
  reads.push_back({102, stray(1), 1, "STRAY read with a clear at the step edge"});
  reads.push_back({103, stray(1), 0, "STRAY after a clear at the step edge"});
  orphan(120);
  orphan(121);
  writes.push_back({122, 3});
  reads.push_back({123, stray(1), 0, "STRAY at the step edge of the orphan kept by the clear"});
  reads.push_back({124, stray(1), 1, "STRAY of two orphans, the first cleared at its step edge"});
  words.push_back({140, 2, true, 0});
  writes.push_back({141, 3});
  reads.push_back({150, trunc(2), 1, "TRUNC after a clear one edge after the start"});
  words.push_back({160, 2, true, 0});
  writes.push_back({162, 3});
  reads.push_back({170, trunc(2), 0, "TRUNC after a clear at the step edge"});
  unknownTag(187);
  writes.push_back({188, 3});
  reads.push_back({195, stray(3), 1, "rule 2 STRAY after a clear one edge after the trailer"});
  unknownTag(207);
  writes.push_back({209, 3});
  reads.push_back({215, stray(3), 0, "rule 2 STRAY after a clear at the step edge"});

  // RUN_EN as it stands before a write at the edge of the word
  orphan(220);
  writes.push_back({220, 0});
  orphan(221);
  reads.push_back({230, stray(1), 1, "STRAY of orphans at and after the run disable"});
  markers.push_back(225);
  reads.push_back({226, kRegMarkerIdle, 0, "MARKER_IDLE at the step edge"});
  reads.push_back({227, kRegMarkerIdle, 1, "MARKER_IDLE one edge after the step"});
  unknownTag(247);
  writes.push_back({247, 1});
  reads.push_back({255, stray(3), 0, "rule 2 STRAY with its trailer at the run enable"});
  unknownTag(267);
  writes.push_back({267, 0});
  reads.push_back({275, stray(3), 1, "rule 2 STRAY with its trailer at the run disable"});
  writes.push_back({280, 1});

  // EVENTS, and clears at the edge after a marker and at the marker edge
  markers.push_back(300);
  reads.push_back({300, kRegEvents, 0, "EVENTS at the marker edge"});
  reads.push_back({301, kRegEvents, 0, "EVENTS at the step edge"});
  reads.push_back({302, kRegEvents, 1, "EVENTS one edge after the step"});
  markers.push_back(310);
  writes.push_back({311, 3});
  reads.push_back({320, kRegEvents, 0, "EVENTS after a clear at the step edge"});
  markers.push_back(330);
  writes.push_back({330, 3});
  reads.push_back({340, kRegEvents, 1, "EVENTS after a clear at the marker edge"});

  for (uint64_t edge = 10; edge < 420; ++edge) {
    for (const Read& read : reads) {
      if (read.edge != edge) continue;
      const HostResult result = model.hostRead(edge, read.addr);
      check.equal(read.what, result.err ? -1 : result.value, read.value);
      if (read.addr >= kRegLaneCnt0)
        check.equal((std::string(read.what) + ", checked bits").c_str(), result.check_mask, 0xFFFFFFFF);
    }
    for (uint64_t marker : markers)
      if (marker == edge) model.marker(edge, uint16_t(edge));
    for (const Word& word : words)
      if (word.edge == edge) model.laneWord(edge, word.lane, word.start, word.data);
    model.endEdge(edge);
    for (const Write& write : writes)
      if (write.edge == edge) check.equal("CTRL write", model.hostWrite(edge, kRegCtrl, write.data, 0xF).err, 0);
  }
  check.equal("counter edges model error", model.error().empty() ? 0 : 1, 0);
}

void checkHostWindow(Checker& check) {
  BuildConfig config;
  config.tree_lanes = 2;
  config.multiclass_en = false;
  Model model(config);
  uint32_t mask = 0;
  check.equal("node word mask", model.tableWordMask(64 + 5, &mask) ? mask : 1, 0xFFFFFF);
  check.equal("h = 63 refused", model.tableWordMask(63, &mask), 0);
  check.equal("word 769 refused", model.tableWordMask(769, &mask), 0);
  check.equal("lane 2 refused", model.tableWordMask(2048, &mask), 0);
  check.equal("class word ignored", model.tableWordMask(768, &mask) ? mask : 1, 0);
  check.equal("trigger word 3 refused", model.tableWordMask(kTrig0 + 3, &mask), 0);
  check.equal("base score 4 refused", model.tableWordMask(kBaseScore0 + 4, &mask), 0);

  HostResult write = model.hostWrite(5, kTableBase + 4 * 7, 0xFF123456, 0xF);
  check.equal("table write accepted", write.err, 0);
  HostResult read = model.hostRead(6, kTableBase + 4 * 7);
  check.equal("table read of bank 1", read.value, 0x123456);
  check.equal("bank 1 holds the word", model.peekTable(1, 7), 0x123456);
  check.equal("bad strobe refused", model.hostWrite(7, kRegLatency, 60, 0x7).err, 1);
  check.equal("latency 56 refused", model.hostWrite(8, kRegLatency, 56, 0xF).err, 1);
  check.equal("latency 60 accepted", model.hostWrite(9, kRegLatency, 60, 0xF).err, 0);
  check.equal("ID write refused", model.hostWrite(10, kRegId, 0, 0xF).err, 1);
  check.equal("rule W = 0 refused", model.hostWrite(11, kRegRule0, 0x80010000u, 0xF).err, 1);
  check.equal("rule W = 257 refused", model.hostWrite(12, kRegRule0, 0x80010101u, 0xF).err, 1);
  check.equal("rule W = 256 accepted", model.hostWrite(13, kRegRule0, 0x80010100u, 0xF).err, 0);
  model.hostWrite(14, kRegCtrl, 1, 0xF);
  check.equal("run constant refused while running", model.hostWrite(15, kRegBankSel, 1, 0xF).err, 1);
  check.equal("unmapped read refused", model.hostRead(16, 0x05C).err, 1);
  check.equal("BUILD", model.hostRead(17, kRegBuild).value, 0x10390302);
}

}  // namespace

bool modelSelfTest() {
  Checker check;
  checkCrcAndWords(check);
  checkKeys(check);
  checkPairwise(check);
  checkTreesAndMenu(check);
  checkPrescalesAndRules(check);
  checkAlignment(check);
  checkCounterEdges(check);
  checkHostWindow(check);
  std::printf("model self-test: %d checks, %d failed\n", check.checks, check.failures);
  return check.failures == 0;
}

}  // namespace gv
