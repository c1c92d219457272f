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

uint32_t leafRow(int16_t left, int16_t right) { return uint32_t(uint16_t(left)) | (uint32_t(uint16_t(right)) << 16); }

// Both words of one node of lane 0
void pokeNode(Model& model, int bank, int tree, int heap, const Node& node) {
  model.pokeTable(bank, splitWord(0, tree, heap), nodeSplit(node));
  model.pokeTable(bank, thresholdWord(0, tree, heap), nodeThreshold(node));
}

Node obliqueNode(int fa, int wa, int fb, int wb, int32_t threshold, bool dflt) {
  Node node;
  node.fa = fa;
  node.wa = wa;
  node.fb = fb;
  node.wb = wb;
  node.threshold = threshold;
  node.dflt = dflt;
  return node;
}

// Padding node: both weights zero, so it goes right whatever its features
Node alwaysRight(int fa, int fb, bool dflt) { return obliqueNode(fa, 0, fb, 0, kAlwaysRight, dflt); }

// Every word of one bank that the event path reads: lane 0 trees that always
// go right to a zero leaf, zero cuts and masks, prescale 1.
void loadNeutral(Model& model, int bank) {
  for (int t = 0; t < kTreesPerLane; ++t) {
    for (int h = 0; h < int(kHeapNodes); ++h) pokeNode(model, bank, t, h, axisNode(0, 0, true));
    for (int n = 0; n < int(kLeafRows); ++n) model.pokeTable(bank, leafRowWord(0, t, n), 0);
  }
  model.pokeTable(bank, classWord(0), 0);
  for (int c = 0; c < kClasses; ++c) model.pokeTable(bank, kBaseScore0 + c, 0);
  for (int j = 0; j < kCuts; ++j) {
    model.pokeTable(bank, kCut0 + 2 * j, 0);
    model.pokeTable(bank, kCut0 + 2 * j + 1, 0);
  }
  for (int i = 0; i < kTriggers; ++i) {
    for (int w = 0; w < 3; ++w) model.pokeTable(bank, kTrig0 + 4 * i + w, 0);
    model.pokeTable(bank, kPrescale0 + i, 1);
  }
  for (int i = 0; i < kTrackParamWords; ++i) model.pokeTable(bank, kTrackParam0 + uint32_t(i), 0);
}

// A tree of depth 1 stored full: the real split at the root, release 1.0
// padding below (feature 5 at threshold 0, default right), repeated leaves
void loadDepthOne(Model& model, int bank, int tree, const Node& root, int16_t left, int16_t right) {
  pokeNode(model, bank, tree, 0, root);
  for (int h = 1; h < int(kHeapNodes); ++h) pokeNode(model, bank, tree, h, axisNode(5, 0, true));
  for (int n = 0; n < 16; ++n) model.pokeTable(bank, leafRowWord(0, tree, n), leafRow(left, left));
  for (int n = 16; n < 32; ++n) model.pokeTable(bank, leafRowWord(0, tree, n), leafRow(right, right));
}

void checkCrcAndWords(Checker& check) {
  const char* digits = "123456789";
  check.equal("CRC of \"123456789\"", crc16Bytes(reinterpret_cast<const uint8_t*>(digits), 9), 0x29B1);

  uint64_t frame[kFrameWords] = {};
  frame[0] = objectWord(true, 1, 0x0123, -100, 0x100, 0x42);
  frame[1] = objectWord(true, 1, 0x45, 200, 0xF00, 0x10);
  check.equal("worked example word 0", static_cast<long long>(frame[0]), static_cast<long long>(0x90123F9C10000042ull));
  check.equal("worked example word 1", static_cast<long long>(frame[1]), static_cast<long long>(0x900450C8F0000010ull));
  // The release 1.1 trailer of the worked example (lane field 47:45) still
  // checks the CRC, and the same frame with the 4-bit lane field at 47:44
  // gives the CRC of this release
  frame[7] = 0x1234400000000000ull;
  check.equal("worked example CRC, release 1.1 trailer", frameCrc(frame), 0x2320);
  frame[7] = trailerWord(0x1234, 2, 0);
  check.equal("trailer with lane 2 in 47:44", static_cast<long long>(frame[7]),
              static_cast<long long>(0x1234200000000000ull));
  const uint16_t crc = frameCrc(frame);
  check.equal("worked example CRC", crc, 0x7AF2);
  check.equal("trailer of lane 11", static_cast<long long>(trailerWord(0xFFFF, 11, 0xABCD)),
              static_cast<long long>(0xFFFFB0000000ABCDull));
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
  loadDepthOne(model, 0, 0, axisNode(0, 100, false), 7, -3);

  // Tree 1, class 2: jet count >= 2, then HT >= 500 on the left or j0 eta >= 0 on the right
  pokeNode(model, 0, 1, 0, axisNode(40, 2, false));
  pokeNode(model, 0, 1, 1, axisNode(52, 500, false));
  pokeNode(model, 0, 1, 2, axisNode(1, 0x800, true));
  for (int h = 3; h < int(kHeapNodes); ++h) pokeNode(model, 0, 1, h, axisNode(9, 0, true));
  for (int n = 0; n < 32; ++n) {
    const int path = n / 8;
    const int16_t value = int16_t(10 * (path / 2) + (path % 2) + 1);
    model.pokeTable(0, leafRowWord(0, 1, n), leafRow(value, value));
  }

  // Tree 2, class 1: j2 pT below 65535 goes left, invalid goes right
  loadDepthOne(model, 0, 2, axisNode(8, 65535, true), 100, 200);

  // Tree 3, class 3: jet count >= 1 takes the largest leaf, for saturation
  loadDepthOne(model, 0, 3, axisNode(40, 1, false), -32768, 32767);

  model.pokeTable(0, classWord(0), (0u << 0) | (2u << 2) | (1u << 4) | (3u << 6));
  model.pokeTable(0, kBaseScore0 + 0, 1000);
  model.pokeTable(0, kBaseScore0 + 1, 5);
  model.pokeTable(0, kBaseScore0 + 2, uint32_t(-20) & 0xFFFFFF);
  model.pokeTable(0, kBaseScore0 + 3, 8388000);

  // Cuts: score 0 >= 997, score 2 < -10, j2 pT < 50, j2 pT >= 0
  model.pokeTable(0, kCut0 + 0, 997);
  model.pokeTable(0, kCut0 + 1, 0x000);
  model.pokeTable(0, kCut0 + 2, uint32_t(-10) & 0xFFFFFF);
  model.pokeTable(0, kCut0 + 3, 0x200 | 2);
  model.pokeTable(0, kCut0 + 4, 50);
  model.pokeTable(0, kCut0 + 5, 0x300 | 8);
  model.pokeTable(0, kCut0 + 6, 0);
  model.pokeTable(0, kCut0 + 7, cutWordFromRelease11(0x080 | 8));
  check.equal("release 1.1 cut word, op and src", cutWordFromRelease11(0x1FF), 0x37F);
  check.equal("release 1.1 cut word, op only", cutWordFromRelease11(0x100 | 2), 0x202);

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
  loadDepthOne(flat, 0, 0, axisNode(0, 100, false), 7, -3);
  loadDepthOne(flat, 0, 2, axisNode(8, 65535, true), 100, 200);
  flat.pokeTable(0, classWord(0), 0xFFFF);
  flat.pokeTable(0, kBaseScore0 + 0, uint32_t(-8388000) & 0xFFFFFF);
  flat.pokeTable(0, kBaseScore0 + 1, 77);
  EventResult third = first;
  flat.evaluate(third);
  check.equal("single class score 0", third.scores[0], -8388000 - 3 + 100);
  loadDepthOne(flat, 0, 3, axisNode(40, 1, false), -32768, -32768);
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
  check.equal("event 1 track lane flags", first.track_flag_word(), 0x1111);
  check.equal("event 1 good lanes", (first.lane_good[0] << 0) | (first.lane_good[7] << 7), 0x81);
  check.equal("event 1 sequence flag", first.seq_err, 0);
  check.equal("event 1 decision edge", static_cast<long long>(first.decision_edge), 158);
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
      {2, 0, 0, 0, 0, 0}, {1, 0, 0, 1, 0, 0}, {1, 0, 1, 0, 0, 0}, {1, 0, 0, 0, 0, 0},
      {2, 0, 0, 0, 0, 0}, {2, 0, 0, 0, 0, 0}, {2, 0, 0, 0, 0, 0}, {2, 0, 0, 0, 0, 0}};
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

// Table window of section 14.5 with byte addresses written out by hand
void checkHostWindow(Checker& check) {
  BuildConfig config;
  config.tree_lanes = 2;
  config.multiclass_en = false;
  Model model(config);
  uint32_t mask = 0;
  auto refusedRead = [&](uint64_t edge, uint32_t addr) { return model.hostRead(edge, addr).err ? 1 : 0; };

  // Word numbering
  check.equal("split word of lane 1 tree 3 heap 5", splitWord(1, 3, 5), 0x40000 / 4 + 2048 + 128 * 3 + 10);
  check.equal("threshold word of lane 0 tree 0 heap 62", thresholdWord(0, 0, 62), 0x10000 + 125);
  check.equal("leaf row of lane 1 tree 7 node 31", leafRowWord(1, 7, 31), 0x42000 / 4 + 1024 + 224 + 31);
  check.equal("class word of lane 31", classWord(31), 0x10000 + 31 * 2048 + 1280);
  check.equal("base score byte address", tableByte(kBaseScore0), 0x30000);
  check.equal("prescale 63 byte address", tableByte(kPrescale0 + 63), 0x308FC);

  // Masks and holes of a lane block
  check.equal("split word mask", model.tableWordMask(0x10000 + 128 + 10, &mask) ? mask : 1, 0xFFFFFFFF);
  check.equal("threshold word mask", model.tableWordMask(0x10000 + 128 + 11, &mask) ? mask : 1, 0x81FFFFFF);
  check.equal("leaf row mask", model.tableWordMask(0x10000 + 1024 + 5, &mask) ? mask : 1, 0xFFFFFFFF);
  check.equal("offset 124 (heap 62) kept", model.tableWordMask(0x10000 + 124, &mask), 1);
  check.equal("offset 126 (heap 63) refused", model.tableWordMask(0x10000 + 126, &mask), 0);
  check.equal("offset 127 (heap 63) refused", model.tableWordMask(0x10000 + 127, &mask), 0);
  check.equal("offset 1023 (tree 7 heap 63) refused", model.tableWordMask(0x10000 + 1023, &mask), 0);
  check.equal("offset 1279 kept", model.tableWordMask(0x10000 + 1279, &mask), 1);
  check.equal("class word ignored without multi-class", model.tableWordMask(0x10000 + 1280, &mask) ? mask : 1, 0);
  check.equal("offset 1281 refused", model.tableWordMask(0x10000 + 1281, &mask), 0);
  check.equal("offset 2047 refused", model.tableWordMask(0x10000 + 2047, &mask), 0);
  check.equal("lane 1 block kept", model.tableWordMask(0x10000 + 2048, &mask), 1);
  check.equal("lane 2 refused", model.tableWordMask(0x10000 + 4096, &mask), 0);
  check.equal("last window word refused with 2 lanes", model.tableWordMask(0x1FFFF, &mask), 0);
  check.equal("trigger word 3 refused", model.tableWordMask(kTrig0 + 3, &mask), 0);
  check.equal("base score 4 refused", model.tableWordMask(kBaseScore0 + 4, &mask), 0);
  check.equal("base score 1 ignored without multi-class", model.tableWordMask(kBaseScore0 + 1, &mask) ? mask : 1, 0);
  check.equal("word after the prescales refused", model.tableWordMask(kPrescale0 + 64, &mask), 0);
  check.equal("word 0xBFFF refused", model.tableWordMask(0xBFFF, &mask), 0);
  check.equal("cut config mask", model.tableWordMask(kCut0 + 1, &mask) ? mask : 1, 0x3FF);
  check.equal("track selection mask", model.tableWordMask(0xC300, &mask) ? mask : 1, 0x03FF0077);
  check.equal("eta bound 0 mask", model.tableWordMask(0xC301, &mask) ? mask : 1, 0xFFF);
  check.equal("association window 3 mask", model.tableWordMask(0xC307, &mask) ? mask : 1, 0xFFF);
  check.equal("word 0xC308 refused", model.tableWordMask(0xC308, &mask), 0);
  check.equal("word 0xC2FF refused", model.tableWordMask(0xC2FF, &mask), 0);

  // Refused byte addresses outside the two window ranges
  check.equal("read of 0x10000 refused", refusedRead(1, 0x10000), 1);
  check.equal("read of the old node word 0x10000 + 4 * 7 refused", refusedRead(2, 0x1001C), 1);
  check.equal("read of 0x2FFFC refused", refusedRead(3, 0x2FFFC), 1);
  check.equal("write of 0x20000 refused", model.hostWrite(4, 0x20000, 1, 0xF).err, 1);
  check.equal("read of 0x3FFFC refused", refusedRead(5, 0x3FFFC), 1);
  check.equal("read of 0xC0000 refused", refusedRead(6, 0xC0000), 1);
  check.equal("misaligned table read refused", refusedRead(7, 0x40002), 1);

  // Single-word writes: each word of a node and its sibling keep their values
  const uint32_t split_addr = 0x40000 + 4 * (128 * 2 + 2 * 3);  // lane 0 tree 2 heap 3
  const uint32_t thr_addr = split_addr + 4;
  const uint32_t sibling_addr = split_addr + 8;                   // heap 4, same pair
  check.equal("split write", model.hostWrite(10, split_addr, 0xFFFFFFFF, 0xF).err, 0);
  check.equal("threshold write", model.hostWrite(11, thr_addr, 0xFFFFFFFF, 0xF).err, 0);
  check.equal("sibling split write", model.hostWrite(12, sibling_addr, 0x12345678, 0xF).err, 0);
  check.equal("split read back, every bit kept", model.hostRead(13, split_addr).value, 0xFFFFFFFF);
  check.equal("threshold read back, bits 30:25 zero", model.hostRead(14, thr_addr).value, 0x81FFFFFF);
  check.equal("sibling read back", model.hostRead(15, sibling_addr).value, 0x12345678);
  check.equal("threshold rewrite", model.hostWrite(16, thr_addr, 0x00000005, 0xF).err, 0);
  check.equal("split kept over a threshold write", model.hostRead(17, split_addr).value, 0xFFFFFFFF);
  check.equal("threshold after its rewrite", model.hostRead(18, thr_addr).value, 5);
  check.equal("sibling kept over both writes", model.hostRead(19, sibling_addr).value, 0x12345678);
  check.equal("bank 1 holds the split word", model.peekTable(1, split_addr / 4), 0xFFFFFFFF);
  check.equal("bank 0 untouched", model.peekTable(0, split_addr / 4), 0);
  check.equal("leaf row write", model.hostWrite(20, 0x42000 + 4 * 1024, 0x8001FFFF, 0xF).err, 0);
  check.equal("leaf row read back", model.hostRead(21, 0x42000 + 4 * 1024).value, 0x8001FFFF);
  check.equal("base score write", model.hostWrite(22, 0x30000, 0xFF876543, 0xF).err, 0);
  check.equal("base score read back", model.hostRead(23, 0x30000).value, 0x876543);
  check.equal("track selection write", model.hostWrite(24, 0x30C00, 0xFFFFFFFF, 0xF).err, 0);
  check.equal("track selection read back", model.hostRead(25, 0x30C00).value, 0x03FF0077);
  check.equal("association window 3 write", model.hostWrite(26, 0x30C1C, 0x12345678, 0xF).err, 0);
  check.equal("association window 3 read back", model.hostRead(27, 0x30C1C).value, 0x678);
  check.equal("track words in bank 1 only", model.peekTable(0, 0xC307), 0);
  check.equal("read of 0x30C20 refused", refusedRead(28, 0x30C20), 1);

  // Registers and the moved edges of the register map
  check.equal("bad strobe refused", model.hostWrite(30, kRegLatency, 60, 0x7).err, 1);
  check.equal("latency 57 refused", model.hostWrite(31, kRegLatency, 57, 0xF).err, 1);
  check.equal("latency 256 refused", model.hostWrite(32, kRegLatency, 256, 0xF).err, 1);
  check.equal("latency 255 accepted", model.hostWrite(33, kRegLatency, 255, 0xF).err, 0);
  check.equal("latency 58 accepted", model.hostWrite(34, kRegLatency, 58, 0xF).err, 0);
  check.equal("LATENCY read", model.hostRead(35, kRegLatency).value, 58);
  check.equal("ID write refused", model.hostWrite(36, kRegId, 0, 0xF).err, 1);
  check.equal("rule W = 0 refused", model.hostWrite(37, kRegRule0, 0x80010000u, 0xF).err, 1);
  check.equal("rule W = 257 refused", model.hostWrite(38, kRegRule0, 0x80010101u, 0xF).err, 1);
  check.equal("rule W = 256 accepted", model.hostWrite(39, kRegRule0, 0x80010100u, 0xF).err, 0);
  model.hostWrite(40, kRegCtrl, 1, 0xF);
  check.equal("run constant refused while running", model.hostWrite(41, kRegBankSel, 1, 0xF).err, 1);
  check.equal("unmapped read refused", model.hostRead(42, 0x05C).err, 1);
  check.equal("BUILD", model.hostRead(43, kRegBuild).value, 0x133A0B02);
  check.equal("lane 11 TRUNC read", model.hostRead(44, 0x374).err, 0);
  check.equal("lane 11 offset 0x18 refused", model.hostRead(45, 0x378).err, 1);
  check.equal("lane 12 refused", model.hostRead(46, 0x380).err, 1);

  Model reset_value(config);
  check.equal("LATENCY reset value", reset_value.hostRead(1, kRegLatency).value, 58);
}

// Node evaluation of section 8.1, field by field and against a 26-bit compare
void checkNodes(Checker& check) {
  const Feature valid_max{true, 65535};
  const Feature valid_zero{true, 0};
  const Feature invalid{false, 0};
  auto right = [](const Node& node, const Feature& a, const Feature& b) { return nodeRight(node, a, b) ? 1 : 0; };

  // Field decode, unused bits ignored
  const Node decoded = decodeNode(0x7F808A85, 0xFF000000);
  check.equal("decode fa", decoded.fa, 0x85);
  check.equal("decode fb", decoded.fb, 0x8A);
  check.equal("decode wa", decoded.wa, -128);
  check.equal("decode wb", decoded.wb, 127);
  check.equal("decode threshold", decoded.threshold, -16777216);
  check.equal("decode dflt", decoded.dflt, 1);
  check.equal("encode split", nodeSplit(decoded), 0x7F808A85);
  check.equal("encode threshold", nodeThreshold(decoded), 0x81000000);
  const Node positive = decodeNode(0x00010000, 0x00FFFFFF);
  check.equal("decode threshold 16777215", positive.threshold, 16777215);
  check.equal("decode dflt 0", positive.dflt, 0);
  check.equal("release 1.0 mapping split", nodeSplit(axisNode(0x33, 1234, true)), 0x00010033);
  check.equal("release 1.0 mapping threshold", nodeThreshold(axisNode(0x33, 1234, true)), 0x800004D2);

  // Sum limits and the always-left and always-right thresholds
  const Node top = obliqueNode(0, 127, 1, 127, 16645890, false);
  check.equal("sum at its maximum", nodeSum(top, valid_max, valid_max), 16645890);
  check.equal("maximum sum at the upper limit goes right", right(top, valid_max, valid_max), 1);
  check.equal("maximum sum below limit + 1 goes left",
              right(obliqueNode(0, 127, 1, 127, 16645891, true), valid_max, valid_max), 0);
  check.equal("always-left threshold at the maximum sum",
              right(obliqueNode(0, 127, 1, 127, kAlwaysLeft, true), valid_max, valid_max), 0);
  const Node bottom = obliqueNode(0, -128, 1, -128, -16776960, false);
  check.equal("sum at its minimum", nodeSum(bottom, valid_max, valid_max), -16776960);
  check.equal("minimum sum at the lower limit goes right", right(bottom, valid_max, valid_max), 1);
  check.equal("minimum sum below lower limit + 1 goes left",
              right(obliqueNode(0, -128, 1, -128, -16776959, true), valid_max, valid_max), 0);
  check.equal("always-right threshold at the minimum sum",
              right(obliqueNode(0, -128, 1, -128, kAlwaysRight, false), valid_max, valid_max), 1);
  check.equal("weights -128 and 127 at opposite key limits",
              nodeSum(obliqueNode(0, -128, 1, 127, 0, false), valid_max, valid_zero), -8388480);
  check.equal("weights -128 and 127, sum -8388480 + 127 right",
              right(obliqueNode(0, -128, 1, 127, -8388353, false), valid_max, Feature{true, 1}), 1);
  check.equal("weights -128 and 127, one short goes left",
              right(obliqueNode(0, -128, 1, 127, -8388352, true), valid_max, Feature{true, 1}), 0);

  // Used and unused invalid features
  const Node mixed = obliqueNode(3, 3, 4, -2, 0, true);
  check.equal("3 * 1000 - 2 * 1500 >= 0", right(mixed, Feature{true, 1000}, Feature{true, 1500}), 1);
  check.equal("3 * 1000 - 2 * 1501 < 0", right(mixed, Feature{true, 1000}, Feature{true, 1501}), 0);
  check.equal("used a invalid, dflt right", right(mixed, invalid, Feature{true, 0}), 1);
  check.equal("used b invalid, dflt right", right(mixed, Feature{true, 0}, invalid), 1);
  check.equal("used b invalid, dflt left", right(obliqueNode(3, 3, 4, -2, -100000, false), Feature{true, 5}, invalid), 0);
  check.equal("unused b invalid is ignored", right(obliqueNode(3, 2, 4, 0, 10, false), Feature{true, 5}, invalid), 1);
  check.equal("unused b invalid, sum below", right(obliqueNode(3, 2, 4, 0, 11, true), Feature{true, 5}, invalid), 0);
  check.equal("unused a invalid is ignored", right(obliqueNode(3, 0, 4, -1, -5, false), invalid, Feature{true, 5}), 1);
  check.equal("unused invalid key is not read",
              right(obliqueNode(3, 1, 4, 0, 7, true), Feature{true, 7}, Feature{false, 65535}), 1);
  check.equal("both weights zero, 0 >= 0 right", right(obliqueNode(1, 0, 2, 0, 0, false), invalid, invalid), 1);
  check.equal("both weights zero, 0 >= 1 left", right(obliqueNode(1, 0, 2, 0, 1, true), invalid, invalid), 0);
  check.equal("padding node with valid features", right(alwaysRight(7, 9, false), valid_max, valid_zero), 1);
  check.equal("padding node with invalid features", right(alwaysRight(7, 9, false), invalid, invalid), 1);
  check.equal("same feature on both inputs",
              right(obliqueNode(6, 5, 6, -4, 100, false), Feature{true, 100}, Feature{true, 100}), 1);

  // Random nodes: the sum against the sign of sum - threshold in 26 bits, and
  // axis nodes against the release 1.0 compare
  uint64_t state = 0x243F6A8885A308D3ull;
  auto next = [&state]() {
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  };
  int wrong_sum = 0;
  int wrong_axis = 0;
  for (int i = 0; i < 200000; ++i) {
    const uint64_t bits = next();
    const uint64_t more = next();
    const Node node = decodeNode(uint32_t(bits), uint32_t(bits >> 32));
    const Feature a{(more & 1) != 0, uint16_t(more >> 8)};
    const Feature b{(more & 2) != 0, uint16_t(more >> 24)};
    const bool invalid_used = (node.wa != 0 && !a.valid) || (node.wb != 0 && !b.valid);
    const uint32_t difference = uint32_t(node.wa * int32_t(a.key) + node.wb * int32_t(b.key) - node.threshold);
    const bool sign = (difference >> 25) & 1;
    const bool expected = invalid_used ? node.dflt : !sign;
    if (nodeRight(node, a, b) != expected) ++wrong_sum;

    const uint16_t key = uint16_t(more >> 40);
    const uint16_t threshold = (i % 5 == 0) ? uint16_t(key + (i % 3) - 1) : uint16_t(more >> 16);
    const Node axis = axisNode(int(bits & 0x7F), threshold, (bits >> 7) & 1);
    const bool old_right = a.valid ? key >= threshold : axis.dflt;
    if (nodeRight(axis, Feature{a.valid, key}, b) != old_right) ++wrong_axis;
  }
  check.equal("random nodes against a 26-bit compare", wrong_sum, 0);
  check.equal("axis nodes against the release 1.0 compare", wrong_axis, 0);
}

// Oblique trees of a one-lane model, evaluated through the window words
void checkObliqueTrees(Checker& check) {
  BuildConfig config;
  config.tree_lanes = 1;
  Model model(config);
  loadNeutral(model, 0);

  // Tree 0: root 2 * j0 pT - 3 * j1 pT >= 100 (default left), and its right
  // child -128 * j0 eta key + 127 * e0 pT >= -200000 (default left)
  pokeNode(model, 0, 0, 0, obliqueNode(0, 2, 4, -3, 100, false));
  pokeNode(model, 0, 0, 1, alwaysRight(56, 57, false));
  pokeNode(model, 0, 0, 2, obliqueNode(1, -128, 16, 127, -200000, false));
  for (int h = 3; h < int(kHeapNodes); ++h) pokeNode(model, 0, 0, h, alwaysRight(h % 128, (3 * h) % 128, h & 1));
  for (int n = 0; n < 32; ++n) {
    const int path = n / 8;  // level-2 node
    model.pokeTable(0, leafRowWord(0, 0, n), leafRow(int16_t(1000 + path), int16_t(1000 + path)));
  }

  // Tree 1: a used e/gamma feature that is invalid in the event (dflt right),
  // and an unused invalid feature next to a valid one at the right child
  pokeNode(model, 0, 1, 0, obliqueNode(16, 1, 0, 0, 0, true));
  pokeNode(model, 0, 1, 2, obliqueNode(40, 5, 20, 0, 16, false));
  for (int h = 1; h < int(kHeapNodes); ++h)
    if (h != 2) pokeNode(model, 0, 1, h, alwaysRight(0, 0, false));
  for (int n = 0; n < 32; ++n) {
    const int path = n / 8;
    model.pokeTable(0, leafRowWord(0, 1, n), leafRow(int16_t(-10 * (path + 1)), int16_t(-10 * (path + 1))));
  }

  // Tree 2: always-left root (threshold 16777215), always-right levels below,
  // so every event reaches leaf 31 (row 15, right half)
  pokeNode(model, 0, 2, 0, obliqueNode(52, 127, 53, 127, kAlwaysLeft, true));
  for (int h = 1; h < int(kHeapNodes); ++h) pokeNode(model, 0, 2, h, alwaysRight(1, 2, false));
  for (int n = 0; n < 32; ++n) model.pokeTable(0, leafRowWord(0, 2, n), leafRow(int16_t(n), int16_t(-n)));
  model.pokeTable(0, classWord(0), 0);

  // j0 pT 300, j1 pT 100 (j0 eta 0, key 0x800), no e/gamma
  EventResult event;
  event.lane_good[0] = true;
  event.words[0] = objectWord(true, 1, 300, 0, 0, 0);
  event.words[1] = objectWord(true, 1, 100, 0, 0, 0);
  model.evaluate(event);
  // Tree 0: 600 - 300 = 300 >= 100 right, then e0 is used and invalid, so
  // left (dflt) to level-2 node 2 and 1002. Tree 1: e0 invalid, right, then
  // 5 * 2 jets = 10 < 16 left to level-2 node 2 and -30. Tree 2: -15.
  check.equal("oblique event score", event.scores[0], 1002 - 30 - 15);

  // j0 pT 300, j1 pT 67: 600 - 201 = 399 right; e0 pT 1000 with j0 eta -1
  // (key 0x7FF): -128 * 2047 + 127 * 1000 = -135016 >= -200000 right
  EventResult second;
  second.lane_good[0] = true;
  second.lane_good[2] = true;
  second.words[0] = objectWord(true, 1, 300, -1, 0, 0);
  second.words[1] = objectWord(true, 1, 67, 0, 0, 0);
  second.words[16] = objectWord(true, 2, 1000, 0, 0, 0);
  model.evaluate(second);
  // Tree 1: e0 pT 1000 >= 0 right; 5 * 2 = 10 < 16 left. Tree 0 ends in
  // level-2 node 3, leaf 1003.
  check.equal("oblique event 2 score", second.scores[0], 1003 - 30 - 15);

  // 2 * 100 - 3 * 34 = 98 < 100 goes left, then right at the padding node
  EventResult third;
  third.lane_good[0] = true;
  third.words[0] = objectWord(true, 1, 100, 0, 0, 0);
  third.words[1] = objectWord(true, 1, 34, 0, 0, 0);
  model.evaluate(third);
  check.equal("oblique event 3 score", third.scores[0], 1001 - 30 - 15);

  // No valid object: tree 0 root takes its default (left)
  EventResult empty;
  model.evaluate(empty);
  check.equal("empty event score", empty.scores[0], 1001 - 30 - 15);
  check.equal("no unloaded table word read", model.error().empty() ? 0 : 1, 0);
}

// Edges of one event from its marker: record, rate count, decision, busy
void checkEventEdges(Checker& check) {
  BuildConfig config;
  config.tree_lanes = 1;
  for (int latency : {58, 255}) {
    Model model(config);
    loadNeutral(model, 0);
    loadNeutral(model, 1);
    // Every event fires trigger 0 through an always-passing score cut
    model.pokeTable(1, kCut0 + 0, uint32_t(-8388608) & 0xFFFFFF);
    model.pokeTable(1, kTrig0 + 0, 1);
    check.equal("LATENCY write", model.hostWrite(5, kRegLatency, uint32_t(latency), 0xF).err, 0);
    check.equal("BANK_SEL write", model.hostWrite(6, kRegBankSel, 1, 0xF).err, 0);
    model.hostWrite(7, kRegCtrl, 1, 0xF);
    const uint64_t marker = 100;
    bool fire_seen = false;
    bool record_seen = false;
    uint64_t fire_edge = 0;
    uint64_t record_edge = 0;
    for (uint64_t edge = 8; edge < marker + 300; ++edge) {
      if (edge == marker) model.marker(edge, 0x55);
      if (!fire_seen && model.readout().fireAt(edge)) fire_seen = true, fire_edge = edge;
      if (!record_seen && model.readout().arrivalAt(edge)) record_seen = true, record_edge = edge;
      if (edge == marker + latency) check.equal("busy at the decision edge", model.busy(edge), 1);
      if (edge == marker + latency + 1) check.equal("not busy after the decision edge", model.busy(edge), 0);
      model.endEdge(edge);
      if (edge == record_edge && record_seen)
        check.equal("record presented by T+60", static_cast<long long>(model.readout().daqFront()->present_by),
                    static_cast<long long>(marker + 60));
    }
    check.equal("raw bits counted at T+56", static_cast<long long>(fire_edge), static_cast<long long>(marker + 56));
    check.equal("record into the FIFO at T+57", static_cast<long long>(record_edge),
                static_cast<long long>(marker + 57));
    if (!model.pendingResults()) {
      check.equal("event result", 0, 1);
      continue;
    }
    const EventResult& result = model.frontResult();
    check.equal("decision edge", static_cast<long long>(result.decision_edge), static_cast<long long>(marker + latency));
    check.equal("record edge", static_cast<long long>(result.record_edge), static_cast<long long>(marker + 57));
    check.equal("raw bit 0", static_cast<long long>(result.raw & 1), 1);
    check.equal("edges model error", model.error().empty() ? 0 : 1, 0);
  }
}


// =============================================================================
// 12-lane input
// =============================================================================

void checkDenseCrc(Checker& check) {
  // Worked example of the datasheet: lane 12, tag 0x5A3C, four muons
  uint64_t example[kDenseWords] = {};
  example[0] = objectWord(true, 3, 0x0150, -300, 0x200, 0x0123);
  example[1] = objectWord(true, 3, 0x0042, 512, 0xFF0, 0x0007);
  example[2] = objectWord(true, 3, 0x0009, 0, 0x800, 0xFFFF);
  example[5] = objectWord(true, 3, 0x1234, -1, 0x001, 0xBEEF);
  check.equal("datasheet dense word 0", static_cast<long long>(example[0]),
              static_cast<long long>(0xB0150ED420000123ull));
  check.equal("datasheet dense word 5", static_cast<long long>(example[5]),
              static_cast<long long>(0xB1234FFF0010BEEFull));
  denseFrame(12, 0x5A3C, example);
  const uint64_t sent[kDenseWords] = {0xB0150ED420050123ull, 0xB0042200FF0A0007ull, 0xB00090008003FFFFull,
                                      0x00000000000C0000ull, 0x0000000000060000ull, 0xB1234FFF001CBEEFull,
                                      0x0000000000020000ull, 0x0000000000060000ull};
  for (int w = 0; w < kDenseWords; ++w) {
    char what[64];
    std::snprintf(what, sizeof what, "datasheet dense word %d as sent", w);
    check.equal(what, static_cast<long long>(example[w]), static_cast<long long>(sent[w]));
  }
  check.equal("datasheet dense CRC", denseFrameCrc(12, example), 0x6C26);

  // A second frame, lane 13 and tag 0xBEEF, with words and CRC from a separate
  // bit-string implementation of the CRC
  uint64_t words[kDenseWords] = {};
  words[0] = objectWord(true, 4, 0x0123, -100, 0x100, 0x42);
  words[1] = objectWord(true, 4, 0x45, 200, 0xF00, 0x10);
  denseFrame(13, 0xBEEF, words);
  const uint64_t expected[kDenseWords] = {0xC0123F9C100B0042ull, 0xC00450C8F00E0010ull, 0x00000000000E0000ull,
                                          0x00000000000F0000ull, 0x0000000000050000ull, 0x00000000000D0000ull,
                                          0x00000000000D0000ull, 0x0000000000060000ull};
  for (int w = 0; w < kDenseWords; ++w) {
    char what[64];
    std::snprintf(what, sizeof what, "dense example word %d", w);
    check.equal(what, static_cast<long long>(words[w]), static_cast<long long>(expected[w]));
  }
  check.equal("dense example CRC", denseFrameCrc(13, words), 0x5DD6);
  check.equal("dense example tag", denseTag(words), 0xBEEF);
  check.equal("dense example CRC field", denseCrcField(words), 0x5DD6);

  // The lane number is part of the CRC, and the CRC nibbles are not
  check.equal("dense example CRC on lane 12", denseFrameCrc(12, words), 0x4E2A);
  words[6] ^= 0xFull << 16;
  check.equal("CRC nibbles left out", denseFrameCrc(13, words), 0x5DD6);
  words[2] ^= 1ull << 17;
  check.equal("tag nibbles covered", denseFrameCrc(13, words) != 0x5DD6, 1);

  check.equal("slot type 31", slotType(31, 12), 1);
  check.equal("slot type 32", slotType(32, 12), 2);
  check.equal("slot type 56", slotType(56, 12), 3);
  check.equal("slot type 72", slotType(72, 12), 4);
  check.equal("slot type 88", slotType(88, 12), 5);
  check.equal("slot type 48 standard", slotType(48), 5);
  check.equal("port of object lane 8", objLanePort(8), 12);
  check.equal("object lane of port 15", portObjLane(15), 11);
  check.equal("object lane of port 9", portObjLane(9), -1);
}

// Events on the 12-lane input, every lane's frame sent on consecutive clocks
// from the edge after the marker
class DenseBench {
 public:
  explicit DenseBench(int obj_lanes) : model_(config(obj_lanes)) {
    loadNeutral(model_, 0);
    loadNeutral(model_, 1);
    model_.hostWrite(edge_++, kRegCtrl, 1, 0xF);
  }

  static BuildConfig config(int obj_lanes) {
    BuildConfig c;
    c.tree_lanes = 1;
    c.obj_lanes = obj_lanes;
    return c;
  }

  // Dense object words of object lane k, slot 8k + w in the type of its slot
  static void objects(int k, int pt_mode, uint64_t* words) {
    for (int w = 0; w < kDenseWords; ++w) {
      const int slot = kDenseWords * k + w;
      const uint16_t pt = pt_mode == 0 ? uint16_t(500) : uint16_t(100 + slot);
      words[w] = objectWord(true, slotType(slot, kObjLanesDense), pt, slot, uint16_t(40 * slot), 0xF0A00u + uint32_t(slot));
    }
  }

  static void trackFrame(int lane, uint16_t tag, uint64_t* words) {
    for (int w = 0; w < kObjWords; ++w) words[w] = objectWord(false, 6, 0, 0, 0, 0);
    words[kObjWords] = trailerWord(tag, lane, 0);
    words[kObjWords] = trailerWord(tag, lane, frameCrc(words));
  }

  void send(int lane, const uint64_t* words) {
    for (int w = 0; w < kFrameWords; ++w) schedule_.push_back({marker_ + 1 + uint64_t(w), lane, w == 0, words[w]});
  }

  // One event: the caller has queued its frames with send after marker()
  void marker(uint16_t tag) {
    marker_ = edge_ + 10;
    tag_ = tag;
  }

  EventResult run() {
    for (; edge_ < marker_ + 40; ++edge_) {
      if (edge_ == marker_) model_.marker(edge_, tag_);
      for (const auto& word : schedule_)
        if (word.edge == edge_) model_.laneWord(edge_, word.lane, word.start, word.data);
      model_.endEdge(edge_);
    }
    schedule_.clear();
    EventResult result;
    if (model_.pendingResults()) {
      result = model_.frontResult();
      model_.popResult();
    } else {
      result.number = 0xFFFFFFFF;
    }
    return result;
  }

  void idle(int edges) {
    for (int i = 0; i < edges; ++i) model_.endEdge(edge_++);
  }

  Model&   model() { return model_; }
  uint64_t edge() { return edge_++; }

 private:
  struct Word {
    uint64_t edge;
    int      lane;
    bool     start;
    uint64_t data;
  };
  Model             model_;
  uint64_t          edge_   = 5;
  uint64_t          marker_ = 0;
  uint16_t          tag_    = 0;
  std::vector<Word> schedule_;
};

void checkDenseFaults(Checker& check) {
  DenseBench bench(kObjLanesDense);
  check.equal("lanes of the 12-lane input", bench.model().lanes(), 16);
  check.equal("slots of the 12-lane input", bench.model().slots(), 96);
  const uint16_t tag = 0x1234;
  bench.marker(tag);
  uint64_t frames[kObjLanesDense][kDenseWords];
  for (int k = 0; k < kObjLanesDense; ++k) {
    DenseBench::objects(k, 1, frames[k]);
    denseFrame(objLanePort(k), tag, frames[k]);
  }

  // Lanes 0-3: one wrong tag nibble in word k, with a CRC that matches it
  for (int k = 0; k < 4; ++k) {
    uint64_t words[kDenseWords];
    DenseBench::objects(k, 1, words);
    denseFrame(k, uint16_t(tag ^ (0x8 << (12 - 4 * k))), words);
    bench.send(k, words);
  }

  // Lanes 4-7: one wrong CRC nibble in word k
  for (int k = 4; k < 8; ++k) {
    frames[k][k] ^= 0x1ull << 16;
    bench.send(k, frames[k]);
  }

  // Lanes 12 and 13 exchange their frames
  bench.send(12, frames[9]);
  bench.send(13, frames[8]);

  // Lane 14 sends a standard frame whose dense reading fails the CRC
  uint64_t standard[kFrameWords];
  for (int w = 0; w < kObjWords; ++w) standard[w] = objectWord(true, 4, uint16_t(300 + w), 0, 0, 0x42);
  standard[kObjWords] = trailerWord(tag, 14, 0);
  standard[kObjWords] = trailerWord(tag, 14, frameCrc(standard));
  check.equal("standard frame fails the dense CRC", denseFrameCrc(14, standard) != denseCrcField(standard), 1);
  bench.send(14, standard);

  // Lane 15 and the track lanes are good
  bench.send(15, frames[11]);
  for (int l = kTrackLane0; l < kDenseLane0; ++l) {
    uint64_t words[kFrameWords];
    DenseBench::trackFrame(l, tag, words);
    bench.send(l, words);
  }

  const EventResult x = bench.run();
  check.equal("dense fault event", x.number, 0);
  check.equal("lanes 0-7 flags", x.lane_flag_word(), 0x22224444);
  check.equal("lanes 8-11 flags", x.track_flag_word(), 0);
  check.equal("lanes 12-15 flags", x.dense_flag_word(), 0x0222);
  uint32_t good = 0;
  for (int l = 0; l < kLanesMax; ++l) good |= uint32_t(x.lane_good[l]) << l;
  check.equal("good lanes", good, 0x8F00);

  // Only the sums of object lane 11 (lane 15) are valid
  check.equal("jet count", x.counts[0], 0);
  check.equal("e/gamma count", x.counts[1], 0);
  check.equal("muon count", x.counts[2], 0);
  check.equal("tau count", x.counts[3], 0);
  check.equal("sum 0 entry", x.feat[44].key, 188);
  check.equal("sum 7 entry", x.feat[51].key, 195);
  check.equal("missing ET direction", x.feat[54].key, 40 * 90);
  check.equal("word 95 bits 19:16", static_cast<long long>((x.words[95] >> 16) & 0xF), 0);
  check.equal("word 95 quality", static_cast<long long>(x.words[95] & 0xFFFFF), 0x0A00 + 95);
  check.equal("word 0 of a bad lane", static_cast<long long>(x.words[0]), 0);

  // Record beat 3 bits 79:64 and spy word 130
  uint32_t beat[kRecordBeats][kBeatWords];
  recordBeats(x, beat);
  check.equal("beat 3 bits 79:64", beat[3][2], 0x0222);
  check.equal("beat 0 bits 111:80", (beat[0][2] >> 16) | (beat[0][3] << 16), 0x22224444);

  // Counters: one STRAY per wrong tag, one CRC per corrupt frame
  Model& model = bench.model();
  for (int l = 0; l < kLanesMax; ++l) {
    const bool tag_lane = l < 4;
    const bool crc_lane = (l >= 4 && l < 8) || (l >= 12 && l < 15);
    char what[64];
    std::snprintf(what, sizeof what, "lane %d TAG", l);
    check.equal(what, model.laneCounter(l, kCntTag), tag_lane);
    std::snprintf(what, sizeof what, "lane %d STRAY", l);
    check.equal(what, model.laneCounter(l, kCntStray), tag_lane);
    std::snprintf(what, sizeof what, "lane %d CRC", l);
    check.equal(what, model.laneCounter(l, kCntCrc), crc_lane);
    std::snprintf(what, sizeof what, "lane %d ABSENT", l);
    check.equal(what, model.laneCounter(l, kCntAbsent), 0);
  }
  bench.idle(10);
  const uint32_t lane14_crc = kRegLaneCnt0 + 14 * kLaneCntStride + 4 * kCntCrc;
  const uint32_t lane15_crc = kRegLaneCnt0 + 15 * kLaneCntStride + 4 * kCntCrc;
  check.equal("lane 14 CRC read", model.hostRead(bench.edge(), lane14_crc).value, 1);
  check.equal("lane 15 CRC read", model.hostRead(bench.edge(), lane15_crc).value, 0);
  check.equal("lane 15 TRUNC read", model.hostRead(bench.edge(), lane15_crc + 16).err, 0);
  check.equal("lane 15 word 6 refused", model.hostRead(bench.edge(), lane15_crc + 20).err, 1);
  check.equal("BUILD", model.hostRead(bench.edge(), kRegBuild).value, 0x133A1F01);
  check.equal("dense model error", model.error().empty() ? 0 : 1, 0);

  // The standard input keeps its 12 lanes and has no SPY_PAGE
  DenseBench standard_bench(kObjLanes);
  Model& standard_model = standard_bench.model();
  check.equal("standard lane 12 refused", standard_model.hostRead(10, kRegLaneCnt0 + 12 * kLaneCntStride).err, 1);
  check.equal("standard SPY_PAGE read refused", standard_model.hostRead(11, kRegSpyPage).err, 1);
  check.equal("standard SPY_PAGE write refused", standard_model.hostWrite(12, kRegSpyPage, 1, 0xF).err, 1);
  check.equal("standard BUILD", standard_model.hostRead(13, kRegBuild).value, 0x133A0F01);
}

// Standard frames that pass the dense CRC take the attribution rules by their
// dense tag: one unknown (rule 2) and one of the open event (rule 3b)
void checkDenseWrongFormat(Checker& check) {
  DenseBench bench(kObjLanesDense);
  const uint16_t tag = 0x2000;
  bench.marker(tag);
  uint64_t unknown[kFrameWords];
  uint64_t held[kFrameWords];
  for (int w = 0; w < kObjWords; ++w) {
    unknown[w] = objectWord(true, 1, uint16_t(70 + w), 0, 0, 0);
    held[w] = objectWord(true, 2, uint16_t(80 + w), 0, 0, 0x123);
  }
  check.equal("unknown-tag standard frame found", denseMatchedStandardFrame(3, tag, 0x0BAD, unknown), 1);
  check.equal("open-tag standard frame found", denseMatchedStandardFrame(5, tag, tag, held), 1);
  check.equal("standard CRC of the held frame", frameCrc(held), static_cast<long long>(held[kObjWords] & 0xFFFF));
  check.equal("dense tag of the held frame", denseTag(held), tag);
  bench.send(3, unknown);
  bench.send(5, held);
  const EventResult x = bench.run();
  check.equal("wrong-format event", x.number, 0);
  check.equal("lane 3 tag flag", x.flags[3].nibble(), 0x4);
  check.equal("lane 3 STRAY", bench.model().laneCounter(3, kCntStray), 1);
  check.equal("lane 5 good", x.lane_good[5], 1);
  check.equal("lane 5 STRAY", bench.model().laneCounter(5, kCntStray), 0);
  check.equal("e/gamma count", x.counts[1], 7);
  check.equal("e0 pT", x.lead[4].pt, 86);
  check.equal("trailer as slot 47", static_cast<long long>(x.words[47]),
              static_cast<long long>(held[kObjWords] & ~(0xFull << 16)));
  check.equal("lane 0 absent", x.flags[0].nibble(), 0x1);
  check.equal("wrong-format model error", bench.model().error().empty() ? 0 : 1, 0);
}

// Every slot valid with one pT: each type ranks by slot, and the spy keeps
// all 96 words over its two pages
void checkDenseSlots(Checker& check) {
  DenseBench bench(kObjLanesDense);
  const uint16_t tags[2] = {0x0100, 0x0101};
  EventResult results[2];
  uint64_t sent[kObjLanesDense][kDenseWords];
  for (int e = 0; e < 2; ++e) {
    bench.marker(tags[e]);
    for (int k = 0; k < kObjLanesDense; ++k) {
      DenseBench::objects(k, e == 0 ? 0 : 1, sent[k]);
      denseFrame(objLanePort(k), tags[e], sent[k]);
      bench.send(objLanePort(k), sent[k]);
    }
    for (int l = kTrackLane0; l < kDenseLane0; ++l) {
      uint64_t words[kFrameWords];
      DenseBench::trackFrame(l, tags[e], words);
      bench.send(l, words);
    }
    results[e] = bench.run();
  }

  const EventResult& equal = results[0];
  check.equal("equal pT flags", equal.lane_flag_word() | equal.track_flag_word() | equal.dense_flag_word(), 0);
  const int lead_slot[kLeadObjects] = {0, 1, 2, 3, 32, 33, 56, 57, 72, 73};
  for (int o = 0; o < kLeadObjects; ++o) {
    char what[64];
    std::snprintf(what, sizeof what, "equal pT leading object %d slot", o);
    check.equal(what, equal.lead[o].slot, lead_slot[o]);
  }
  check.equal("equal pT jet count", equal.feat[40].key, 32);
  check.equal("equal pT e/gamma count", equal.feat[41].key, 24);
  check.equal("equal pT muon count", equal.feat[42].key, 16);
  check.equal("equal pT tau count", equal.feat[43].key, 16);
  check.equal("equal pT HT", equal.feat[52].key, 2000);
  check.equal("equal pT j3 eta", equal.feat[13].key, etaKey(3));
  check.equal("equal pT t1 quality", equal.feat[39].key, 0x0A00 + 73);
  check.equal("equal pT sum 0", equal.feat[44].key, 500);
  check.equal("equal pT missing HT direction", equal.feat[55].key, 40 * 91);

  // Rising pT: the last words of each type lead, word 7 of a lane included
  const EventResult& rising = results[1];
  const int rising_slot[kLeadObjects] = {31, 30, 29, 28, 55, 54, 71, 70, 87, 86};
  for (int o = 0; o < kLeadObjects; ++o) {
    char what[64];
    std::snprintf(what, sizeof what, "rising pT leading object %d slot", o);
    check.equal(what, rising.lead[o].slot, rising_slot[o]);
  }
  check.equal("rising pT j0", rising.feat[0].key, 131);
  check.equal("rising pT HT", rising.feat[52].key, 131 + 130 + 129 + 128);
  check.equal("rising pT slot 64 word", static_cast<long long>(rising.words[64]),
              static_cast<long long>(sent[8][0] & ~(0xFull << 16)));

  // Spy pages
  Model& model = bench.model();
  check.equal("SPY_PAGE write refused while capturing", model.hostWrite(bench.edge(), kRegSpyPage, 1, 0xF).err, 1);
  check.equal("spy freeze", model.hostWrite(bench.edge(), kRegSpyCtrl, 1, 0xF).err, 0);
  bench.idle(30);
  check.equal("spy frozen", model.readout().spyFrozen(), 1);
  auto spy = [&](uint32_t addr) {
    const uint64_t edge = bench.edge();
    model.hostSetup(edge, addr);
    model.readout().noteSetup();
    const HostResult r = model.hostRead(edge + 1, addr);
    bench.edge();
    return r.err ? -1ll : static_cast<long long>(r.value);
  };
  const uint32_t entry1 = kSpyBase + kSpyStride;
  check.equal("spy page 0 word 111 (slot 55 high)", spy(entry1 + 4 * 111), static_cast<long long>(rising.words[55] >> 32));
  check.equal("spy page 0 word 130", spy(entry1 + 4 * 130), 0);
  check.equal("spy page 0 word 188 refused", spy(entry1 + 4 * 188), -1);
  model.readout().noteSetup();
  check.equal("SPY_PAGE write", model.hostWrite(bench.edge(), kRegSpyPage, 0xFFFFFFFF, 0xF).err, 0);
  check.equal("SPY_PAGE read", spy(kRegSpyPage), 1);
  check.equal("spy page 1 word 0 (slot 56 low)", spy(entry1), static_cast<long long>(rising.words[56] & 0xFFFFFFFF));
  check.equal("spy page 1 word 79 (slot 95 high)", spy(entry1 + 4 * 79), static_cast<long long>(rising.words[95] >> 32));
  check.equal("spy page 1 word 80 refused", spy(entry1 + 4 * 80), -1);
  check.equal("spy page 1 word 131", spy(entry1 + 4 * 131), -1);
  check.equal("spy release", model.hostWrite(bench.edge(), kRegSpyCtrl, 2, 0xF).err, 0);
  check.equal("SPY_PAGE after release", spy(kRegSpyPage), 0);
  check.equal("dense slots model error", model.error().empty() ? 0 : 1, 0);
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
  checkNodes(check);
  checkObliqueTrees(check);
  checkEventEdges(check);
  checkDenseCrc(check);
  checkDenseFaults(check);
  checkDenseSlots(check);
  checkDenseWrongFormat(check);
  std::printf("model self-test: %d checks, %d failed\n", check.checks, check.failures);
  const bool vertex = vertexSelfTest();
  return check.failures == 0 && vertex;
}

}  // namespace gv
