// =============================================================================
// vertex_selftest.cpp : hand-worked vertex and track lane cases
// =============================================================================

#include <cstdio>
#include <string>
#include <vector>

#include "gv_model.h"
#include "model_selftest.h"

namespace gv {

namespace {

struct Checker {
  int failures = 0;
  int checks = 0;
  std::string prefix;
  void equal(const std::string& what, long long seen, long long expected) {
    ++checks;
    if (seen == expected) return;
    ++failures;
    std::printf("vertex self-test: %s%s is %lld (0x%llx), expected %lld (0x%llx)\n", prefix.c_str(), what.c_str(),
                seen, static_cast<unsigned long long>(seen), expected, static_cast<unsigned long long>(expected));
  }
};

// =============================================================================
// Events of tracks
// =============================================================================

struct TrackEvent {
  uint64_t    tracks[kVertexTracks] = {};
  bool        good[kVertexLanes]    = {true, true, true, true};
  TrackParams params{};
  int         used = 0;

  TrackEvent() {
    params.min_stubs   = 0;
    params.max_chi2    = 7;
    params.weight_clip = 1023;
    for (unsigned& bound : params.eta_bound) bound = 4095;
    for (unsigned& window : params.assoc_window) window = 40;
  }

  // Next free track number, or an explicit one
  int add(uint16_t pt, int z0, int eta = 0, int stubs = 4, int chi2 = 0, int at = -1) {
    const int t = at >= 0 ? at : used++;
    tracks[t] = trackWord(true, pt, eta, uint16_t(100 + t), z0, stubs, chi2, (t & 1) != 0);
    return t;
  }

  VertexResult eval() const { return gv_vertex_eval(tracks, good, params); }
};

// z0 code of bin b plus an offset inside the bin (0 to 63)
int inBin(int bin, int offset) { return -2048 + 64 * bin + offset; }

void expectVertex(Checker& check, const VertexResult& v, bool exists, int z_pv, unsigned peak, unsigned assoc) {
  check.equal("vertex exists", v.exists, exists);
  check.equal("z_PV", v.z_pv, z_pv);
  check.equal("peak", v.peak, peak);
  check.equal("associated count", v.assoc_count, assoc);
  check.equal("entry 128 valid", v.valid[kTfZpv], exists);
  check.equal("entry 128 key", v.key[kTfZpv], exists ? z0Key(z_pv) : 0);
  check.equal("entry 129 key", v.key[kTfPeak], exists ? (peak > 65535 ? 65535 : peak) : 0);
  check.equal("entry 130 key", v.key[kTfAssocCount], exists ? assoc : 0);
}

// =============================================================================
// Cases of the vertex rules
// =============================================================================

void checkHelpers(Checker& check) {
  check.prefix = "helpers: ";
  check.equal("bin of -2048", z0Bin(-2048), 0);
  check.equal("bin of -1985", z0Bin(-1985), 0);
  check.equal("bin of -1984", z0Bin(-1984), 1);
  check.equal("bin of 0", z0Bin(0), 32);
  check.equal("bin of -1", z0Bin(-1), 31);
  check.equal("bin of 2047", z0Bin(2047), 63);
  check.equal("centre of bin 0", binCentre(0), -2016);
  check.equal("centre of bin 32", binCentre(32), 32);
  check.equal("centre of bin 63", binCentre(63), 2016);
  check.equal("z0 key of -2048", z0Key(-2048), 0x000);
  check.equal("z0 key of -2016", z0Key(-2016), 0x020);
  check.equal("z0 key of 0", z0Key(0), 0x800);
  check.equal("z0 key of 2047", z0Key(2047), 0xFFF);
  const uint64_t word = trackWord(true, 0x1234, -3, 0xABC, -5, 6, 2, true);
  check.equal("track word", static_cast<long long>(word), static_cast<long long>(0xE1234FFDABC56FFBull));
  check.equal("z0 of the track word", trackZ0(word), -5);

  uint32_t words[kTrackParamWords] = {0xFFFFFFFF, 0x1ABC, 0x2DEF, 0x3012, 0x4345, 0x5678, 0x69AB, 0x7CDE};
  const TrackParams p = trackParamsFromWords(words);
  check.equal("min stubs", p.min_stubs, 7);
  check.equal("max chi2", p.max_chi2, 7);
  check.equal("weight clip", p.weight_clip, 1023);
  check.equal("eta bound 1", p.eta_bound[1], 0xDEF);
  check.equal("association window 3", p.assoc_window[3], 0xCDE);
  trackParamsToWords(p, words);
  check.equal("selection word back", words[0], 0x03FF0077);
  check.equal("window word back", words[7], 0xCDE);
}

void checkNoTrack(Checker& check) {
  check.prefix = "no usable track: ";
  TrackEvent event;
  VertexResult v = event.eval();
  expectVertex(check, v, false, 0, 0, 0);
  check.equal("usable count", v.usable_count, 0);
  for (int i = 0; i < kTrackFeatures; ++i) {
    check.equal("entry " + std::to_string(128 + i) + " valid", v.valid[i], 0);
    check.equal("entry " + std::to_string(128 + i) + " key", v.key[i], 0);
  }

  // Present tracks that fail selection, type or lane
  event.params.min_stubs = 4;
  event.params.max_chi2 = 3;
  event.add(500, 0, 0, 3, 0);
  event.add(500, 0, 0, 4, 4);
  event.tracks[event.used++] = objectWord(true, 5, 500, 0, 0, 0x4000);
  event.tracks[event.used++] = trackWord(false, 500, 0, 0, 0, 4, 0, false);
  event.add(500, 0, 0, 7, 0, 7);
  event.good[1] = false;
  v = event.eval();
  expectVertex(check, v, false, 0, 0, 0);
  check.equal("usable count", v.usable_count, 0);
  check.equal("entry 132 valid", v.valid[kTfUsableCount], 0);
  check.equal("entry 134 valid", v.valid[kTfLead0 + kLeadPt], 0);

  // The same track on a good lane, at the selection limits
  event.good[1] = true;
  v = event.eval();
  check.equal("usable count at the limits", v.usable_count, 1);
  event.add(70, 0, 0, 4, 3);
  v = event.eval();
  check.equal("stubs at the minimum and chi2 at the maximum", v.usable_count, 2);
}

// One usable track at z0 = +20 (bin 32): windows 31 to 33 tie, window 31
// wins and its offset points at bin 32, so z_PV is 32 and the track is
// associated with a window of 40
void checkSingleTrack(Checker& check) {
  check.prefix = "single track: ";
  TrackEvent event;
  event.add(50, 20, -300);
  const VertexResult v = event.eval();
  expectVertex(check, v, true, 32, 50, 1);
  check.equal("usable count", v.usable_count, 1);
  check.equal("entry 131 associated pT", v.key[kTfAssocPt], 50);
  check.equal("entry 133 usable pT", v.key[kTfUsablePt], 50);
  check.equal("entry 134 lead0 pT", v.key[kTfLead0 + kLeadPt], 50);
  check.equal("entry 135 lead0 eta key", v.key[kTfLead0 + kLeadEta], 0x800 - 300);
  check.equal("entry 136 lead0 phi key", v.key[kTfLead0 + kLeadPhi], 100);
  check.equal("entry 137 lead0 |z0 - z_PV|", v.key[kTfLead0 + kLeadDz], 12);
  check.equal("entry 137 valid", v.valid[kTfLead0 + kLeadDz], 1);
  for (int i = kTfLead1; i < kTrackFeatures; ++i) check.equal("entry " + std::to_string(128 + i) + " valid", v.valid[i], 0);
}

// Worked examples of the specification: weight clip 200, window 40, every
// track usable and at eta 0
void checkWorkedExamples(Checker& check) {
  auto example = [&](const char* name) {
    check.prefix = std::string("worked example ") + name + ": ";
    TrackEvent event;
    event.params.weight_clip = 200;
    return event;
  };
  TrackEvent first = example("50 at 20");
  first.add(50, 20);
  expectVertex(check, first.eval(), true, 32, 50, 1);

  TrackEvent second = example("ten of 100 and one of 5");
  for (int z0 = 522; z0 <= 531; ++z0) second.add(100, z0);
  second.add(5, 389);
  expectVertex(check, second.eval(), true, 544, 1005, 10);

  TrackEvent third = example("300 at the top of the range");
  for (int z0 : {2045, 2046, 2047}) third.add(300, z0);
  expectVertex(check, third.eval(), true, 2016, 600, 3);

  TrackEvent fourth = example("80 at -500 and 80 at 700");
  fourth.add(80, -500);
  fourth.add(80, 700);
  expectVertex(check, fourth.eval(), true, -480, 80, 1);
}

// Every track in one bin puts z_PV at that bin's centre, at both ends too
void checkOneBin(Checker& check) {
  for (int bin : {0, 1, 32, 62, 63}) {
    check.prefix = "every track in bin " + std::to_string(bin) + ": ";
    TrackEvent event;
    for (int k = 0; k < 5; ++k) event.add(uint16_t(30 + k), inBin(bin, 13 * k));
    const VertexResult v = event.eval();
    expectVertex(check, v, true, binCentre(bin), 160, 5);
    check.equal("z_PV", v.z_pv, -2016 + 64 * bin);
  }
}

// Ten tracks of weight 100 in bin 40 and one of weight 5 in bin 38: window
// 39 wins with 1005, and its offset gives bin 40
void checkHeavyAndLight(Checker& check) {
  check.prefix = "weight 100 and 5: ";
  TrackEvent event;
  for (int k = 0; k < 10; ++k) event.add(100, inBin(40, 6 * k));
  event.add(5, inBin(38, 20));
  const VertexResult v = event.eval();
  expectVertex(check, v, true, binCentre(40), 1005, 10);
}

void checkTies(Checker& check) {
  // Equal peaks in two places: the lowest window wins
  check.prefix = "equal peaks: ";
  TrackEvent apart;
  apart.add(70, inBin(50, 3));
  apart.add(70, inBin(10, 3));
  expectVertex(check, apart.eval(), true, binCentre(10), 70, 1);

  // Outer bins equal, middle empty: the lower outer bin
  check.prefix = "outer bins tie: ";
  TrackEvent outer;
  outer.add(30, inBin(20, 0));
  outer.add(30, inBin(22, 63));
  expectVertex(check, outer.eval(), true, binCentre(20), 60, 1);

  // Middle and upper bin equal: windows 20 and 21 tie, window 20 wins and
  // its middle bin beats the upper one
  check.prefix = "middle bin tie: ";
  TrackEvent middle;
  middle.add(30, inBin(20, 40));
  middle.add(30, inBin(21, 5));
  expectVertex(check, middle.eval(), true, binCentre(20), 60, 2);

  // Three equal bins: window 21 holds all three, and its middle bin wins
  check.prefix = "three equal bins: ";
  TrackEvent three;
  three.add(30, inBin(20, 40));
  three.add(30, inBin(21, 40));
  three.add(30, inBin(22, 40));
  expectVertex(check, three.eval(), true, binCentre(21), 90, 1);
}

// Weights at the clip move the vertex to the cluster of more tracks
void checkClip(Checker& check) {
  TrackEvent event;
  for (int k = 0; k < 3; ++k) event.add(1000, inBin(30, k));
  for (int k = 0; k < 4; ++k) event.add(90, inBin(45, k));
  check.prefix = "no clip: ";
  expectVertex(check, event.eval(), true, binCentre(30), 3000, 3);
  check.prefix = "clip 100: ";
  event.params.weight_clip = 100;
  VertexResult v = event.eval();
  expectVertex(check, v, true, binCentre(45), 360, 4);
  check.equal("associated pT keeps the full pT", v.key[kTfAssocPt], 360);
  check.equal("usable pT keeps the full pT", v.key[kTfUsablePt], 3360);

  // Clip 0: usable tracks but no vertex
  check.prefix = "clip 0: ";
  event.params.weight_clip = 0;
  v = event.eval();
  expectVertex(check, v, false, 0, 0, 0);
  check.equal("usable count valid", v.valid[kTfUsableCount], 1);
  check.equal("usable count", v.key[kTfUsableCount], 7);
  check.equal("lead0 pT valid", v.valid[kTfLead0 + kLeadPt], 1);
  check.equal("lead0 pT", v.key[kTfLead0 + kLeadPt], 1000);
  check.equal("lead0 distance invalid", v.valid[kTfLead0 + kLeadDz], 0);
  check.equal("lead1 distance invalid", v.valid[kTfLead1 + kLeadDz], 0);
  check.equal("entry 131 invalid", v.valid[kTfAssocPt], 0);

  // pT 0 tracks are usable and weigh nothing
  check.prefix = "pT 0: ";
  TrackEvent zero;
  zero.add(0, 100);
  v = zero.eval();
  expectVertex(check, v, false, 0, 0, 0);
  check.equal("usable count", v.key[kTfUsableCount], 1);
}

// Tracks at and one code past the association window, on both sides
void checkWindowEdge(Checker& check) {
  check.prefix = "association window: ";
  TrackEvent event;
  for (int z0 : {0, 5, 10, 20, 30}) event.add(500, z0);
  event.add(1, 72);
  event.add(1, 73);
  event.add(1, -8);
  event.add(1, -9);
  const VertexResult v = event.eval();
  expectVertex(check, v, true, 32, 2504, 7);
  check.equal("associated pT", v.key[kTfAssocPt], 2502);
}

// Eta regions by first match, with bounds that do not increase
void checkEtaRegions(Checker& check) {
  check.prefix = "eta regions: ";
  TrackEvent event;
  event.params.eta_bound[0] = 100;
  event.params.eta_bound[1] = 50;
  event.params.eta_bound[2] = 300;
  event.params.assoc_window[0] = 10;
  event.params.assoc_window[1] = 20;
  event.params.assoc_window[2] = 30;
  event.params.assoc_window[3] = 4095;
  for (int z0 : {30, 32, 34}) event.add(500, z0, 40);
  event.add(1, 62, 100);
  event.add(1, 63, -100);
  event.add(1, -2000, -2048);
  event.add(1, 43, 99);
  event.add(1, 2047, 300);
  const VertexResult v = event.eval();
  expectVertex(check, v, true, 32, 1503, 6);
  check.equal("associated pT", v.key[kTfAssocPt], 1503);
}

// Leading tracks: higher pT first, the lower track number on equal pT
void checkLeading(Checker& check) {
  check.prefix = "leading tracks: ";
  TrackEvent event;
  event.add(200, 100, 11, 4, 0, 3);
  event.add(300, 200, 22, 4, 0, 17);
  event.add(300, 300, 33, 4, 0, 10);
  event.add(200, 400, 44, 4, 0, 20);
  event.add(299, -500, 55, 4, 0, 27);
  const VertexResult v = event.eval();
  check.equal("lead0 eta key (track 10)", v.key[kTfLead0 + kLeadEta], 0x800 + 33);
  check.equal("lead0 phi key (track 10)", v.key[kTfLead0 + kLeadPhi], 110);
  check.equal("lead1 eta key (track 17)", v.key[kTfLead1 + kLeadEta], 0x800 + 22);
  check.equal("lead1 pT", v.key[kTfLead1 + kLeadPt], 300);
  // Bins 35 and 36 hold 300 each, so window 35 wins with its middle bin
  check.equal("z_PV", v.z_pv, 224);
  check.equal("lead0 distance", v.key[kTfLead0 + kLeadDz], 76);
  check.equal("lead1 distance", v.key[kTfLead1 + kLeadDz], 24);
}

// Sums saturate at 65535, the peak does not
void checkSaturation(Checker& check) {
  check.prefix = "28 tracks of pT 65535: ";
  TrackEvent event;
  for (int t = 0; t < kVertexTracks; ++t) event.add(65535, 0);
  const VertexResult v = event.eval();
  expectVertex(check, v, true, 32, 28 * 1023, 28);
  check.equal("associated pT", v.key[kTfAssocPt], 65535);
  check.equal("usable count", v.key[kTfUsableCount], 28);
  check.equal("usable pT", v.key[kTfUsablePt], 65535);
}

// Largest distance of a leading track, z_PV at the top of the range
void checkFarLead(Checker& check) {
  check.prefix = "far leading track: ";
  TrackEvent event;
  event.params.weight_clip = 10;
  event.add(60000, -2048);
  for (int z0 : {2000, 2010, 2020, 2030, 2047}) event.add(50, z0);
  const VertexResult v = event.eval();
  expectVertex(check, v, true, 2016, 50, 5);
  check.equal("lead0 distance", v.key[kTfLead0 + kLeadDz], 4064);
  check.equal("lead0 z0 of bin 0 not associated", v.assoc_count, 5);
  check.equal("z_PV key", v.key[kTfZpv], 0xFE0);
}

// =============================================================================
// Track lanes through the event model
// =============================================================================

void loadBank(Model& model, int bank, const TrackParams& params) {
  for (int t = 0; t < kTreesPerLane; ++t) {
    for (int h = 0; h < int(kHeapNodes); ++h) {
      model.pokeTable(bank, splitWord(0, t, h), 0);
      model.pokeTable(bank, thresholdWord(0, t, h), nodeThreshold(Node{0, 0, 0, 0, kAlwaysRight, false}));
    }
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
  uint32_t words[kTrackParamWords];
  trackParamsToWords(params, words);
  for (int i = 0; i < kTrackParamWords; ++i) model.pokeTable(bank, kTrackParam0 + uint32_t(i), words[i]);
}

// Frames of one event on every lane, from one marker, with lane 9 corrupt
// and lane 10 naming lane 9 in its trailer
struct LaneEvent {
  uint64_t words[kLanes][kFrameWords] = {};
  int      field[kLanes] = {};
  bool     corrupt[kLanes] = {};

  explicit LaneEvent(uint16_t tag) {
    for (int l = 0; l < kLanes; ++l) {
      field[l] = l;
      for (int w = 0; w < kObjWords; ++w) words[l][w] = objectWord(false, 0, 0, 0, 0, 0);
    }
    tag_ = tag;
  }

  void schedule(uint64_t marker) {
    for (int l = 0; l < kLanes; ++l) {
      uint64_t frame[kFrameWords];
      for (int w = 0; w < kObjWords; ++w) frame[w] = words[l][w];
      frame[kObjWords] = trailerWord(tag_, field[l], 0);
      frame[kObjWords] = trailerWord(tag_, field[l], frameCrc(frame));
      if (corrupt[l]) frame[2] ^= 1ull << 40;
      for (int w = 0; w < kFrameWords; ++w) pending.push_back({marker + uint64_t(l) + uint64_t(w), l, w == 0, frame[w]});
    }
  }

  struct Word {
    uint64_t edge;
    int lane;
    bool start;
    uint64_t data;
  };
  std::vector<Word> pending;
  uint16_t tag_ = 0;
};

void checkTrackLanes(Checker& check) {
  for (int track_en = 1; track_en >= 0; --track_en) {
    check.prefix = track_en ? "track lanes: " : "track lanes, TRACK_EN 0: ";
    BuildConfig config;
    config.tree_lanes = 1;
    config.track_en = track_en != 0;
    Model model(config);

    // Bank 0 takes every track, bank 1 needs 5 stubs
    TrackEvent reference;
    TrackParams loose = reference.params;
    TrackParams tight = loose;
    tight.min_stubs = 5;
    loadBank(model, 0, loose);
    loadBank(model, 1, tight);

    // Bank 1 tree 0: assoc count (entry 130) >= 2 gives leaf 7, else -1;
    // cut 0 on entry 130 >= 1, cut 1 on entry 200 < 65535 never passes
    const Node root{130, 0, 1, 0, 2, false};
    model.pokeTable(1, splitWord(0, 0, 0), nodeSplit(root));
    model.pokeTable(1, thresholdWord(0, 0, 0), nodeThreshold(root));
    for (int n = 0; n < 32; ++n)
      model.pokeTable(1, leafRowWord(0, 0, n), n < 16 ? 0xFFFFFFFFu : 0x00070007u);
    model.pokeTable(1, kCut0 + 0, 1);
    model.pokeTable(1, kCut0 + 1, (1u << kCutSrcBit) | 130);
    model.pokeTable(1, kCut0 + 2, 0xFFFF);
    model.pokeTable(1, kCut0 + 3, (1u << kCutOpBit) | (1u << kCutSrcBit) | 200);
    model.pokeTable(1, kTrig0 + 0, 0x1);
    model.pokeTable(1, kTrig0 + 4, 0x2);
    model.pokeTable(1, kTrig0 + 6, 1);

    // Host view of the track words: BANK_SEL 0 addresses bank 1
    const HostResult selection = model.hostRead(2, 0x30C00);
    check.equal("track selection read", selection.value, track_en ? 0x03FF0075 : 0);
    check.equal("track selection read refused", selection.err, 0);
    check.equal("eta bound write", model.hostWrite(3, 0x30C04, 0xABC, 0xF).err, 0);
    check.equal("eta bound read", model.hostRead(4, 0x30C04).value, track_en ? 0xABC : 0);
    model.hostWrite(5, 0x30C04, 4095, 0xF);
    check.equal("BUILD.TRACK", (model.hostRead(6, kRegBuild).value >> 11) & 1, track_en);

    // Tracks: lane 8 two at z0 100 and 120 (stubs 5 and 4), lane 9 corrupt,
    // lane 10 wrong lane field, lane 11 one at z0 110 (stubs 6)
    LaneEvent event(0x0101);
    event.words[8][0] = trackWord(true, 200, 10, 1, 100, 5, 0, false);
    event.words[8][6] = trackWord(true, 300, 20, 2, 120, 4, 0, true);
    event.words[9][0] = trackWord(true, 900, 30, 3, -1000, 7, 0, false);
    event.words[10][3] = trackWord(true, 900, 40, 4, -1000, 7, 0, false);
    event.field[10] = 9;
    event.words[11][4] = trackWord(true, 250, 50, 5, 110, 6, 0, false);
    event.corrupt[9] = true;
    event.words[0][0] = objectWord(true, 1, 77, 0, 0, 0);
    event.schedule(100);

    model.hostWrite(20, kRegBankSel, 1, 0xF);
    model.hostWrite(21, kRegCtrl, 1, 0xF);
    for (uint64_t edge = 22; edge < 200; ++edge) {
      if (edge == 100) model.marker(edge, 0x0101);
      for (const auto& word : event.pending)
        if (word.edge == edge) model.laneWord(edge, word.lane, word.start, word.data);
      model.endEdge(edge);
    }
    check.equal("model error", model.error().empty() ? 0 : 1, 0);
    if (!model.pendingResults()) {
      check.equal("event result", 0, 1);
      continue;
    }
    const EventResult x = model.frontResult();
    check.equal("bank", x.bank, 1);
    check.equal("lane 0 good", x.lane_good[0], 1);
    check.equal("lane 8 good", x.lane_good[8], track_en);
    check.equal("lane 11 good", x.lane_good[11], track_en);
    check.equal("track flags", x.track_flag_word(), track_en ? 0x0420 : 0);
    check.equal("object lane flags", x.lane_flag_word(), 0);
    check.equal("track 0", static_cast<long long>(x.tracks[0]), track_en ? static_cast<long long>(event.words[8][0]) : 0);
    check.equal("track 6", static_cast<long long>(x.tracks[6]), track_en ? static_cast<long long>(event.words[8][6]) : 0);
    check.equal("track 7 of the corrupt lane", static_cast<long long>(x.tracks[7]), 0);
    check.equal("track 17 of the wrong-field lane", static_cast<long long>(x.tracks[17]), 0);
    check.equal("track 25", static_cast<long long>(x.tracks[25]), track_en ? static_cast<long long>(event.words[11][4]) : 0);

    // Bank 1 takes tracks 0 (z0 100) and 25 (z0 110), both in bin 33, and
    // the vertex at the centre of bin 33 (96) associates both
    check.equal("usable count", x.vertex.usable_count, track_en ? 2 : 0);
    check.equal("z_PV", x.vertex.z_pv, track_en ? 96 : 0);
    check.equal("peak", x.vertex.peak, track_en ? 450 : 0);
    check.equal("associated count", x.vertex.assoc_count, track_en ? 2 : 0);
    check.equal("entry 130 valid", x.feat[130].valid, track_en);
    check.equal("entry 141 valid", x.feat[141].valid, track_en);
    check.equal("entry 137 key", x.feat[137].key, track_en ? 14 : 0);
    check.equal("entry 141 key", x.feat[141].key, track_en ? 4 : 0);
    check.equal("entry 142 valid", x.feat[142].valid, 0);
    check.equal("feature 200 never valid", x.feature(200).valid, 0);
    check.equal("score 0 from entry 130", x.scores[0], track_en ? 7 : -1);
    check.equal("raw bits", static_cast<long long>(x.raw), track_en ? 1 : 0);

    // Record beat 3 and the spy entry
    uint32_t beat[kRecordBeats][kBeatWords];
    recordBeats(x, beat);
    check.equal("beat 3 word 0", beat[3][0], track_en ? (0x0420u | (96u << 16)) : 0);
    check.equal("beat 3 word 1", beat[3][1], track_en ? (450u | (2u << 24)) : 0);
    check.equal("beat 3 words 2 and 3", beat[3][2] | beat[3][3], 0);
    check.equal("beat 0 lane flags", (beat[0][2] >> 16), 0);

    model.endEdge(200);
    check.equal("spy freeze", model.hostWrite(200, kRegSpyCtrl, 1, 0xF).err, 0);
    for (uint64_t edge = 201; edge < 210; ++edge) model.endEdge(edge);
    model.readout().noteSetup();
    auto spy = [&](uint64_t edge, int word) {
      const HostResult r = model.hostRead(edge, kSpyBase + 4 * uint32_t(word));
      return r.err ? -1ll : static_cast<long long>(r.value);
    };
    check.equal("spy word 113", spy(210, 113), 0);
    check.equal("spy word 126 (beat 3 word 0)", spy(211, 126), track_en ? (0x0420 | (96 << 16)) : 0);
    check.equal("spy word 127 (beat 3 word 1)", spy(212, 127), track_en ? (450 | (2 << 24)) : 0);
    check.equal("spy word 130", spy(213, 130), track_en ? 0x0420 : 0);
    check.equal("spy word 131 refused", spy(214, 131), -1);
    check.equal("spy word 133 (track 0 high)", spy(215, 133),
                track_en ? static_cast<long long>(event.words[8][0] >> 32) : 0);
    check.equal("spy word 182 (track 25 low)", spy(216, 182),
                track_en ? static_cast<long long>(event.words[11][4] & 0xFFFFFFFF) : 0);
    check.equal("spy word 187", spy(217, 187), 0);
    check.equal("spy word 188 refused", spy(218, 188), -1);
    check.equal("spy entry 1 refused", model.hostRead(219, kSpyBase + kSpyStride).err, 1);

    // Counters of the track lanes
    check.equal("lane 9 CRC", model.laneCounter(9, kCntCrc), track_en);
    check.equal("lane 10 TAG", model.laneCounter(10, kCntTag), track_en);
    check.equal("lane 10 STRAY", model.laneCounter(10, kCntStray), track_en);
    check.equal("lane 10 TAG read", model.hostRead(220, kRegLaneCnt0 + 10 * kLaneCntStride + 8).value, track_en);

    // The same event on bank 0 takes track 6 as well
    EventResult loose_event = x;
    loose_event.bank = 0;
    model.evaluate(loose_event);
    check.equal("bank 0 usable count", loose_event.vertex.usable_count, track_en ? 3 : 0);
    check.equal("bank 0 peak", loose_event.vertex.peak, track_en ? 750 : 0);
  }
}

}  // namespace

bool vertexSelfTest() {
  Checker check;
  checkHelpers(check);
  checkNoTrack(check);
  checkSingleTrack(check);
  checkWorkedExamples(check);
  checkOneBin(check);
  checkHeavyAndLight(check);
  checkTies(check);
  checkClip(check);
  checkWindowEdge(check);
  checkEtaRegions(check);
  checkLeading(check);
  checkSaturation(check);
  checkFarLead(check);
  checkTrackLanes(check);
  std::printf("vertex self-test: %d checks, %d failed\n", check.checks, check.failures);
  return check.failures == 0;
}

}  // namespace gv
