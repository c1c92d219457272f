// =============================================================================
// tb_track.h : track lane and vertex tests of the top-level testbench
// =============================================================================

#ifndef GV_TB_TRACK_H
#define GV_TB_TRACK_H

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <iterator>
#include <map>
#include <string>
#include <vector>

namespace gvtb {

// =============================================================================
// Track rules of the interface specification (section 7.8)
// =============================================================================

// Fields of a track word, decoded here apart from the model
struct TrackFields {
  bool     present = false;
  int      type    = 0;
  uint16_t pt      = 0;
  int      eta     = 0;
  uint16_t phi     = 0;
  int      z0      = 0;
  int      stubs   = 0;
  int      chi2    = 0;
};

inline int twelveBitSigned(uint64_t value) {
  const int code = int(value & 0xFFF);
  return code >= 2048 ? code - 4096 : code;
}

inline TrackFields trackFields(uint64_t word) {
  TrackFields f;
  f.present = (word >> 63) & 1;
  f.type    = int((word >> 60) & 7);
  f.pt      = uint16_t(word >> 44);
  f.eta     = twelveBitSigned(word >> 32);
  f.phi     = uint16_t((word >> 20) & 0xFFF);
  f.z0      = twelveBitSigned(word);
  f.stubs   = int((word >> 12) & 7);
  f.chi2    = int((word >> 15) & 7);
  return f;
}

inline bool trackUsable(const TrackFields& f, bool lane_good, const gv::TrackParams& p) {
  return f.present && f.type == 6 && lane_good && f.stubs >= int(p.min_stubs) && f.chi2 <= int(p.max_chi2);
}

inline int zBin(int z0) { return (z0 + 2048) / 64; }
inline int zBinCentre(int bin) { return -2048 + 64 * bin + 32; }

// Track parameters that a bank holds, from its eight table words
gv::TrackParams bankTrackParams(Bench& bench, int bank) {
  uint32_t words[gv::kTrackParamWords];
  for (int i = 0; i < gv::kTrackParamWords; ++i) words[i] = bench.model().peekTable(bank, gv::kTrackParam0 + uint32_t(i));
  return gv::trackParamsFromWords(words);
}

// =============================================================================
// Vertex against the generated vertex
// =============================================================================

// Every event's tracks as the generator made them are kept by marker edge.
// Usable tracks within 31 codes of the generated vertex form its cluster,
// which covers one bin or two neighbours. When the cluster's weight is more
// than twice that of all other usable tracks, every window away from the
// cluster sums less than a window over it, and the heaviest bin of the
// winning window is a cluster bin, so the vertex bin must be one of them.
// The usable count and the leading pT are checked from the same rules, and
// the vertex under the other bank's parameters is counted where it differs.
class VertexCheck {
 public:
  VertexCheck(Bench& bench, const std::string& mode) : bench_(bench), mode_(mode) {
    const auto previous = bench_.resultHook();
    bench_.setResultHook([this, previous](const gv::EventResult& x) {
      if (previous) previous(x);
      check(x);
    });
    bench_.traffic().setTrackHook([this](const GeneratedTracks& g) { generated(g); });
  }

  void generated(const GeneratedTracks& g) { tracks_[g.marker_edge] = g; }

  void check(const gv::EventResult& x) {
    const auto found = tracks_.find(x.marker_edge);
    if (found == tracks_.end() || !bench_.model().config().track_en) return;
    const GeneratedTracks g = found->second;
    tracks_.erase(tracks_.begin(), std::next(found));
    ++events_;

    const gv::TrackParams p = bankTrackParams(bench_, x.bank);
    double cluster = 0, others = 0;
    int usable = 0, low_bin = 99, high_bin = -1;
    uint16_t lead_pt = 0;
    for (int t = 0; t < gv::kTracks; ++t) {
      const bool good = x.lane_good[gv::kTrackLane0 + t / gv::kObjWords];
      const uint64_t arrived = good ? g.words[t] : 0;
      if (x.tracks[t] != arrived) {
        char text[200];
        std::snprintf(text, sizeof text, "event %u (tag 0x%04x) track %d read as 0x%016" PRIx64 ", sent 0x%016" PRIx64
                      " on a lane %s",
                      x.number, x.tag, t, x.tracks[t], arrived, good ? "that is good" : "that is not good");
        bench_.fail(text);
      }
      const TrackFields f = trackFields(g.words[t]);
      if (!trackUsable(f, good, p)) continue;
      ++usable;
      lead_pt = std::max(lead_pt, f.pt);
      const double weight = std::min<unsigned>(f.pt, p.weight_clip);
      if (g.vertex && std::abs(f.z0 - g.z0) <= 31) {
        cluster += weight;
        if (weight > 0) {
          low_bin = std::min(low_bin, zBin(f.z0));
          high_bin = std::max(high_bin, zBin(f.z0));
        }
      } else {
        others += weight;
      }
    }

    const gv::VertexResult& v = x.vertex;
    auto failHere = [&](const char* what) {
      char text[240];
      std::snprintf(text, sizeof text, "vertex of event %u (tag 0x%04x, bank %d): %s; generated z0 %d (bin %d), "
                    "cluster weight %.0f, other weight %.0f, usable %d; model z_PV %d peak %u usable %u",
                    x.number, x.tag, x.bank, what, g.z0, zBin(g.z0), cluster, others, usable, v.z_pv, v.peak,
                    v.usable_count);
      bench_.fail(text);
    };
    if (int(v.usable_count) != usable) failHere("usable count differs from the selection rules");
    if (usable > 0 && (!x.feat[134].valid || x.feat[134].key != lead_pt)) failHere("lead0 pT is not the highest pT");
    if (usable == 0 && (x.feat[132].valid || x.feat[134].valid)) failHere("a track entry valid with no usable track");
    if (cluster + others == 0 && v.exists) failHere("a vertex without track weight");
    if (cluster > 0 && cluster > 2 * others) {
      ++dominant_;
      const int bin = zBin(v.z_pv);
      if (!v.exists || bin < low_bin || bin > high_bin || std::abs(bin - zBin(g.z0)) > 1 || v.peak < cluster)
        failHere("the vertex is not in the bins of the dominant generated cluster");
    }
    if (v.exists) ++vertices_;
    if (usable == 0) ++no_usable_;

    // The same tracks under the other bank's parameters
    const gv::TrackParams other = bankTrackParams(bench_, 1 - x.bank);
    bool good[gv::kTrackLanes];
    for (int l = 0; l < gv::kTrackLanes; ++l) good[l] = x.lane_good[gv::kTrackLane0 + l];
    const gv::VertexResult w = gv::gv_vertex_eval(x.tracks, good, other);
    if (w.exists != v.exists || w.z_pv != v.z_pv || w.peak != v.peak || w.assoc_count != v.assoc_count ||
        w.usable_count != v.usable_count)
      ++other_differs_;
  }

  void finish() {
    std::printf("vertex check: %" PRIu64 " events, %" PRIu64 " with a vertex, %" PRIu64 " with a dominant generated "
                "cluster checked, %" PRIu64 " with no usable track, %" PRIu64 " with another vertex under the other "
                "bank's parameters\n",
                events_, vertices_, dominant_, no_usable_, other_differs_);
    if (!bench_.model().config().track_en) return;
    if (events_ == 0 || dominant_ == 0) bench_.fail("coverage: no event checked against its generated vertex");
    if (mode_ == "swap" && other_differs_ * 4 < vertices_)
      bench_.fail("stimulus error: the two banks' track parameters give the same vertex in most events");
  }

 private:
  Bench&      bench_;
  std::string mode_;
  std::map<uint64_t, GeneratedTracks> tracks_;
  uint64_t events_ = 0, vertices_ = 0, dominant_ = 0, no_usable_ = 0, other_differs_ = 0;
};

// =============================================================================
// Frames of the track tests
// =============================================================================

// Frame of lane with the given seven words. Offsets count from the marker.
struct TrackFrame {
  int      start      = 0;
  int      words      = gv::kFrameWords;
  int      lane_field = -1;
  uint16_t tag        = 0;
  bool     corrupt    = false;
};

void pushFrame(Bench& bench, Random& random, uint64_t marker, int lane, const uint64_t* seven, const TrackFrame& f) {
  uint64_t words[gv::kFrameWords];
  for (int w = 0; w < gv::kObjWords; ++w) words[w] = seven[w];
  const int field = f.lane_field < 0 ? lane : f.lane_field;
  words[gv::kObjWords] = gv::trailerWord(f.tag, field, 0);
  words[gv::kObjWords] = gv::trailerWord(f.tag, field, gv::frameCrc(words));
  if (f.corrupt) words[random.range(0, gv::kObjWords)] ^= 1ull << random.range(0, 63);
  const int64_t first = int64_t(marker) + f.start;
  if (first <= int64_t(bench.edge())) bench.fail("stimulus error: a track test frame starts in the past");
  for (int w = 0; w < f.words; ++w) {
    LaneItem item;
    item.earliest = w == 0 ? first : -1;
    item.start = w == 0;
    item.data = words[w];
    bench.lane(lane).push(item);
  }
}

uint64_t randomObject(Random& random, int slot) {
  const int type = gv::slotType(slot);
  return gv::objectWord(random.chance(0.6), type, uint16_t(random.chance(0.1) ? random.range(0, 15) : random.range(0, 900)),
                        random.range(-1300, 1300), uint16_t(random.range(0, 4095)), uint32_t(random.bits() & 0xFFFFF));
}

// =============================================================================
// Faults on the track lanes alone
// =============================================================================

enum TrackFault { kFaultNone = 0, kFaultCrc, kFaultLaneField, kFaultTag, kFaultLate, kFaultMissing, kFaultTruncate,
                  kFaultReplaced, kFaultKinds };

const char* trackFaultName(int kind) {
  static const char* names[] = {"none", "crc", "lane field", "tag", "late", "missing", "truncated", "replaced"};
  return names[kind];
}

// Full occupancy with good object lanes and faults on one or two track lanes
// in a share of the events (+fault_rate): CRC errors, another lane's number (object
// lanes and the release 1.1 field 2n among them), tags of no open event,
// frames late beyond the window, missing and truncated frames. A late frame
// takes the place of the frames it overlaps. Object lanes must be good in
// every event, a faulted lane must not be good, a CRC error must set the crc
// flag and a wrong lane or tag the tag flag, and a lane with no fault within
// two events either side must be good.
int testDegradedTrack(Bench& bench) {
  const Options& o = bench.options();
  bench.setMaxCycles(budget(o.events, 8) + 400000);
  VertexCheck vertex(bench, "check");
  bringUp(bench, o.latency, false);
  Random random(o.seed * 4099 + 13);
  TrackGenerator tracks(o.seed);

  int skew[gv::kLanes];
  for (int l = 0; l < gv::kLanes; ++l) skew[l] = random.range(0, gv::kSkewMax);
  skew[gv::kTrackLane0] = 0;
  skew[gv::kLanes - 1] = gv::kSkewMax;

  struct Planned {
    int      fault[gv::kTrackLanes] = {};
    int      late_start[gv::kTrackLanes] = {};
    uint16_t tag = 0;
  };
  std::vector<Planned> plan(size_t(o.events));
  std::map<uint64_t, size_t> by_marker;
  uint64_t checked_clean = 0, checked_faulted = 0, kinds_seen[kFaultKinds] = {};
  uint64_t flag_seen[gv::kTrackLanes][4] = {};
  bench.setResultHook([&, previous = bench.resultHook()](const gv::EventResult& x) {
    if (previous) previous(x);
    const auto found = by_marker.find(x.marker_edge);
    if (found == by_marker.end()) bench.fail("stimulus error: an event the test did not send");
    const size_t k = found->second;
    for (int l = 0; l < gv::kObjLanes; ++l)
      if (!x.lane_good[l] || x.flags[l].nibble() != 0) bench.fail("an object lane is not good with faults on track lanes only");
    for (int i = 0; i < gv::kTrackLanes; ++i) {
      const int lane = gv::kTrackLane0 + i;
      const gv::LaneFlags& f = x.flags[lane];
      const int kind = plan[k].fault[i];
      char text[200];
      std::snprintf(text, sizeof text, "event %zu (tag 0x%04x) track lane %d with fault '%s': good %d flags 0x%x", k,
                    x.tag, lane, trackFaultName(kind), int(x.lane_good[lane]), f.nibble());
      if (x.lane_good[lane] && f.nibble() != 0) bench.fail(std::string(text) + ", flags on a good lane");
      if (kind != kFaultNone) {
        ++checked_faulted;
        ++kinds_seen[kind];
        if (x.lane_good[lane] || (kind == kFaultCrc && !f.crc) ||
            ((kind == kFaultLaneField || kind == kFaultTag) && !f.tag))
          bench.fail(text);
      }
      bool clean = true;
      for (size_t j = k >= 2 ? k - 2 : 0; j <= std::min(plan.size() - 1, k + 2); ++j) clean &= plan[j].fault[i] == 0;
      if (clean) {
        ++checked_clean;
        if (!x.lane_good[lane]) bench.fail(std::string(text) + ", no fault within two events");
      }
      flag_seen[i][0] += f.absent;
      flag_seen[i][1] += f.crc;
      flag_seen[i][2] += f.tag;
      flag_seen[i][3] += f.skew;
    }
  });

  // Faults are drawn for the whole run first, so the clean rule can look ahead
  int replaced[gv::kTrackLanes] = {};
  for (size_t k = 0; k < plan.size(); ++k) {
    for (int i = 0; i < gv::kTrackLanes; ++i) {
      if (replaced[i] > 0) {
        --replaced[i];
        plan[k].fault[i] = kFaultReplaced;
      }
    }
    if (!random.chance(o.fault_rate)) continue;
    const int count = random.range(1, std::max(1, std::min(o.fault_lanes, gv::kTrackLanes)));
    for (int c = 0; c < count; ++c) {
      const int i = random.range(0, gv::kTrackLanes - 1);
      if (plan[k].fault[i] != kFaultNone) continue;
      const int kind = random.range(kFaultCrc, kFaultTruncate);
      plan[k].fault[i] = kind;
      if (kind == kFaultLate) {
        // Started at T+17 to T+23, so it is still arriving at the read and
        // falls into no window of a later event, it ends after the nominal
        // start of the next one or two frames of its lane, which are then
        // not sent
        const int start = random.range(gv::kSkewMax + 1, gv::kTrailerLast);
        replaced[i] = 1 + (skew[gv::kTrackLane0 + i] <= start - 9 ? 1 : 0);
        plan[k].late_start[i] = start;
      }
    }
  }

  // Markers every 8 clocks, frames queued 40 clocks ahead
  uint64_t marker = bench.edge() + 60;
  uint16_t tag = uint16_t(0xFFF0 + o.seed % 8);
  for (size_t k = 0; k < plan.size(); ++k, marker += 8, ++tag) {
    while (bench.edge() + 40 < marker) bench.tick();
    bench.addMarker(marker, tag);
    plan[k].tag = tag;
    by_marker[marker] = k;

    GeneratedTracks g;
    g.marker_edge = marker;
    g.tag = tag;
    tracks.make(false, &g);
    vertex.generated(g);

    for (int l = 0; l < gv::kLanes; ++l) {
      uint64_t seven[gv::kObjWords];
      for (int w = 0; w < gv::kObjWords; ++w)
        seven[w] = l >= gv::kTrackLane0 ? g.words[gv::kObjWords * (l - gv::kTrackLane0) + w]
                                        : randomObject(random, gv::kObjWords * l + w);
      TrackFrame f;
      f.start = skew[l];
      f.tag = tag;
      if (l >= gv::kTrackLane0) {
        const int i = l - gv::kTrackLane0;
        const int kind = plan[k].fault[i];
        if (kind == kFaultReplaced || kind == kFaultMissing) continue;
        if (kind == kFaultCrc) f.corrupt = true;
        if (kind == kFaultLaneField) {
          const int pick = random.range(0, 2);
          f.lane_field = pick == 0 ? random.range(0, gv::kObjLanes - 1)
                         : pick == 1 ? 2 * i
                                     : (l + random.range(1, 7)) & 15;
          if (f.lane_field == l) f.lane_field = (l + 1) & 15;
        }
        if (kind == kFaultTag) f.tag = uint16_t(tag + random.range(100, 60000));
        if (kind == kFaultTruncate) f.words = random.range(1, gv::kFrameWords - 1);
        if (kind == kFaultLate) f.start = plan[k].late_start[i];
      }
      pushFrame(bench, random, marker, l, seven, f);
    }
  }
  bench.drain();
  compareCounters(bench);
  printStats(bench);
  requireDecisions(bench);
  vertex.finish();
  std::printf("track lane faults checked %" PRIu64 ", clean track lanes checked %" PRIu64 ";", checked_faulted,
              checked_clean);
  for (int kind = kFaultCrc; kind < kFaultKinds; ++kind)
    std::printf(" %s %" PRIu64, trackFaultName(kind), kinds_seen[kind]);
  std::printf("\n");
  for (int kind = kFaultCrc; kind < kFaultKinds; ++kind)
    if (kinds_seen[kind] == 0) bench.fail("coverage: a track lane fault kind never occurred");
  for (int i = 0; i < gv::kTrackLanes; ++i)
    for (int flag = 0; flag < 4; ++flag)
      if (flag_seen[i][flag] == 0) bench.fail("coverage: a flag never set on a track lane");
  if (checked_clean == 0) bench.fail("coverage: no clean track lane checked");
  return 0;
}

// =============================================================================
// Scripted vertices
// =============================================================================

struct VertexCase {
  std::string name;
  std::vector<std::pair<int, uint64_t>> tracks;  // track number, word
  uint32_t corrupt_lanes = 0;                    // track lanes sent with a CRC error
  bool     exists = false;
  int      z_pv   = 0;
  unsigned peak   = 0;
  unsigned assoc  = 0;
  unsigned usable = 0;
  std::vector<std::pair<int, uint32_t>> keys;    // entry and key, each valid
};

// Track word with the defaults of the cases below: present, type 6, 5 stubs,
// chi2 class 1
uint64_t caseTrack(uint16_t pt, int z0, int eta = 0, int stubs = 5, int chi2 = 1, bool present = true, int type = 6,
                   uint16_t phi = 100) {
  uint64_t word = gv::trackWord(present, pt, eta, phi, z0, stubs, chi2, false);
  return (word & ~(7ull << 60)) | (uint64_t(type & 7) << 60);
}

VertexCase makeCase(const std::string& name, const std::vector<uint64_t>& words, int z_pv, unsigned peak,
                    unsigned assoc, unsigned usable) {
  VertexCase c;
  c.name = name;
  for (size_t t = 0; t < words.size(); ++t) c.tracks.push_back({int(t * 5 % gv::kTracks), words[t]});
  c.exists = peak > 0;
  c.z_pv = z_pv;
  c.peak = peak;
  c.assoc = assoc;
  c.usable = usable;
  return c;
}

// Phase A: stubs >= 4, chi2 <= 3, clip 200, eta bounds 256, 512 and 1024,
// association windows 40, 20, 10 and 5. Every value below is worked out by
// hand from section 7.8 of the interface specification.
std::vector<VertexCase> casesA() {
  std::vector<VertexCase> cases;
  VertexCase c = makeCase("one usable track", {caseTrack(50, 20)}, 32, 50, 1, 1);
  c.keys = {{128, 2048 + 32}, {129, 50}, {130, 1}, {131, 50}, {132, 1}, {133, 50}, {134, 50}, {135, 2048},
            {136, 100}, {137, 12}};
  cases.push_back(c);
  cases.push_back(makeCase("every track in bin 0",
                           {caseTrack(10, -2048), caseTrack(20, -2030), caseTrack(30, -2016), caseTrack(40, -2000),
                            caseTrack(50, -1985)},
                           -2016, 150, 5, 5));
  cases.push_back(makeCase("every track in bin 1", {caseTrack(30, -1984), caseTrack(30, -1960), caseTrack(30, -1921)},
                           -1952, 90, 3, 3));
  cases.push_back(makeCase("every track in bin 32", {caseTrack(40, 0), caseTrack(40, 10), caseTrack(40, 63)}, 32, 120,
                           3, 3));
  cases.push_back(makeCase("every track in bin 62", {caseTrack(60, 1920), caseTrack(60, 1950), caseTrack(60, 1983)},
                           1952, 180, 3, 3));
  cases.push_back(makeCase("every track in bin 63", {caseTrack(70, 1984), caseTrack(70, 2000), caseTrack(70, 2047)},
                           2016, 210, 3, 3));
  std::vector<uint64_t> ten;
  for (int z = 522; z < 532; ++z) ten.push_back(caseTrack(100, z));
  ten.push_back(caseTrack(5, 389));
  cases.push_back(makeCase("ten of weight 100 and one of 5 two bins below", ten, 544, 1005, 10, 11));
  cases.push_back(makeCase("two windows with equal peaks", {caseTrack(80, -500), caseTrack(80, 700)}, -480, 80, 1, 2));
  cases.push_back(makeCase("middle bin wins a window's tie", {caseTrack(60, -1376), caseTrack(60, -1312)}, -1376, 120,
                           1, 2));
  cases.push_back(makeCase("outer bins tie, the lower wins",
                           {caseTrack(70, -736), caseTrack(10, -672), caseTrack(70, -608)}, -736, 150, 1, 3));
  c = makeCase("weights at the clip",
               {caseTrack(199, 30), caseTrack(200, 31), caseTrack(201, 33), caseTrack(65535, 34), caseTrack(0, 32)},
               32, 799, 5, 5);
  c.keys = {{131, 65535}, {133, 65535}, {134, 65535}, {138, 201}};
  cases.push_back(c);

  // A heavy track at z0 32 holds the vertex in bin 32. Light tracks of each
  // eta region sit at exactly the region's window and one code outside it,
  // and two sit on the first bound (|eta| 256 is region 1, 255 region 0).
  c = makeCase("association windows of every eta region",
               {caseTrack(150, 32, 0), caseTrack(1, 72, 100), caseTrack(1, -9, 100), caseTrack(1, 52, -300),
                caseTrack(1, 11, -300), caseTrack(1, 42, 700), caseTrack(1, 21, 700), caseTrack(1, 37, -2048),
                caseTrack(1, 26, -2048), caseTrack(1, 53, 256), caseTrack(1, -8, -255)},
               32, 160, 6, 11);
  cases.push_back(c);

  std::vector<uint64_t> unusable;
  for (int t = 0; t < gv::kTracks; ++t) {
    const int kind = t % 4;
    unusable.push_back(caseTrack(uint16_t(100 + t), 10 * t, 0, kind == 0 ? 3 : 5, kind == 1 ? 4 : 1, kind != 2,
                                 kind == 3 ? 5 : 6));
  }
  c = makeCase("no usable track among 28 words", unusable, 0, 0, 0, 0);
  c.tracks.clear();
  for (int t = 0; t < gv::kTracks; ++t) c.tracks.push_back({t, unusable[size_t(t)]});
  cases.push_back(c);
  cases.push_back(makeCase("no track word", {}, 0, 0, 0, 0));

  // A heavy track that fails one rule alone, and a light usable one
  const uint64_t light = caseTrack(20, -1000);
  const uint64_t heavy[] = {caseTrack(190, 500, 0, 5, 1, false), caseTrack(190, 500, 0, 5, 1, true, 5),
                            caseTrack(190, 500, 0, 3, 1), caseTrack(190, 500, 0, 5, 4)};
  const char* rules[] = {"not present", "type 5", "three stubs", "chi2 class 4"};
  for (int r = 0; r < 4; ++r) cases.push_back(makeCase(std::string("heavy track ") + rules[r], {light, heavy[r]}, -992, 20, 1, 1));
  c = makeCase("heavy track on a lane with a CRC error", {}, -992, 20, 1, 1);
  c.tracks = {{0, light}, {7, caseTrack(190, 500)}};
  c.corrupt_lanes = 2;
  cases.push_back(c);
  cases.push_back(makeCase("heavy track at the stub and chi2 limits", {light, caseTrack(190, 500, 0, 4, 3)}, 480, 190,
                           1, 2));

  // Equal pT: the lower track number leads
  c = makeCase("leading tracks of equal pT", {}, 32, 180, 2, 2);
  c.tracks = {{20, caseTrack(90, 5, -200)}, {3, caseTrack(90, 6, 150)}};
  c.keys = {{134, 90}, {135, uint32_t(2048 + 150)}, {138, 90}, {139, uint32_t(2048 - 200)}, {141, 27}};
  cases.push_back(c);
  return cases;
}

// Phase B: no stub or chi2 cut, clip 1023, eta bounds 600, 300, 900 (out of
// order, so region 1 is never reached), windows 0, 4095, 7 and 100
std::vector<VertexCase> casesB() {
  std::vector<VertexCase> cases;
  VertexCase c = makeCase("weights at the clip of 1023",
                          {caseTrack(1022, 100), caseTrack(1023, 96), caseTrack(1024, 100), caseTrack(5000, 100)}, 96,
                          4091, 1, 4);
  c.keys = {{130, 1}, {131, 1023}, {133, 1022 + 1023 + 1024 + 5000}};
  cases.push_back(c);
  cases.push_back(makeCase("bounds out of order",
                           {caseTrack(30, -500, 400, 0, 7), caseTrack(10, -470, 1000), caseTrack(10, -487, 700),
                            caseTrack(10, -488, -700)},
                           -480, 60, 2, 4));
  return cases;
}

// Phase C: clip 0, so usable tracks weigh nothing and no vertex exists
std::vector<VertexCase> casesC() {
  std::vector<VertexCase> cases;
  VertexCase c = makeCase("usable tracks of weight 0", {caseTrack(100, 0), caseTrack(50, 500)}, 0, 0, 0, 2);
  c.keys = {{132, 2}, {133, 150}, {134, 100}, {138, 50}};
  cases.push_back(c);
  return cases;
}

gv::TrackParams caseParams(unsigned stubs, unsigned chi2, unsigned clip, std::vector<unsigned> bounds,
                           std::vector<unsigned> windows) {
  gv::TrackParams p{};
  p.min_stubs = stubs;
  p.max_chi2 = chi2;
  p.weight_clip = clip;
  for (int r = 0; r < 3; ++r) p.eta_bound[r] = bounds[size_t(r)];
  for (int r = 0; r < 4; ++r) p.assoc_window[r] = windows[size_t(r)];
  return p;
}

int testTrackVertexBins(Bench& bench) {
  const Options& o = bench.options();
  bench.setMaxCycles(2000000);
  const Ensemble ensemble = loadBothBanks(bench, o.latency);
  Random random(o.seed * 389 + 1);

  std::map<uint16_t, VertexCase> expected;
  uint64_t checked = 0, entries_checked = 0;
  bench.setResultHook([&](const gv::EventResult& x) {
    const auto found = expected.find(x.tag);
    if (found == expected.end()) bench.fail("stimulus error: an event the test did not send");
    const VertexCase& c = found->second;
    const gv::VertexResult& v = x.vertex;
    auto failCase = [&](const std::string& what, uint64_t want, uint64_t seen) {
      char text[240];
      std::snprintf(text, sizeof text, "case '%s' (tag 0x%04x): %s expected %" PRId64 " (0x%" PRIx64 "), model %" PRId64,
                    c.name.c_str(), x.tag, what.c_str(), int64_t(want), want, int64_t(seen));
      bench.fail(text);
    };
    if (v.exists != c.exists) failCase("vertex exists", c.exists, v.exists);
    if (v.z_pv != c.z_pv) failCase("z_PV", uint64_t(int64_t(c.z_pv)), uint64_t(int64_t(v.z_pv)));
    if (v.peak != c.peak) failCase("peak", c.peak, v.peak);
    if (v.assoc_count != c.assoc) failCase("associated count", c.assoc, v.assoc_count);
    if (v.usable_count != c.usable) failCase("usable count", c.usable, v.usable_count);

    // Validity of the group from the same values, then the listed keys
    const bool any = c.usable > 0;
    const bool valid[16] = {c.exists, c.exists, c.exists, c.exists, any, any, any, any, any, c.exists && any,
                            c.usable > 1, c.usable > 1, c.usable > 1, c.exists && c.usable > 1, false, false};
    for (int i = 0; i < 16; ++i) {
      const gv::Feature& f = x.feat[gv::kTrackFeature0 + i];
      if (f.valid != valid[i] || (!f.valid && f.key != 0))
        failCase("valid bit of entry " + std::to_string(128 + i), valid[i], f.valid);
      ++entries_checked;
    }
    if (c.exists && x.feat[128].key != uint32_t(2048 + c.z_pv)) failCase("entry 128", uint64_t(2048 + c.z_pv), x.feat[128].key);
    for (const auto& key : c.keys) {
      const gv::Feature& f = x.feat[key.first];
      if (!f.valid || f.key != std::min<uint32_t>(key.second, 65535))
        failCase("key of entry " + std::to_string(key.first), std::min<uint32_t>(key.second, 65535), f.key);
      ++entries_checked;
    }
    ++checked;
  });

  struct Phase {
    gv::TrackParams params;
    std::vector<VertexCase> cases;
  };
  const std::vector<Phase> phases = {
      {caseParams(4, 3, 200, {256, 512, 1024}, {40, 20, 10, 5}), casesA()},
      {caseParams(0, 7, 1023, {600, 300, 900}, {0, 4095, 7, 100}), casesB()},
      {caseParams(4, 3, 0, {256, 512, 1024}, {40, 20, 10, 5}), casesC()},
  };

  uint16_t tag = 0x5A00;
  size_t sent = 0;
  for (size_t phase = 0; phase < phases.size(); ++phase) {
    // Parameters into the bank that the window addresses, which the run then selects
    uint32_t words[gv::kTrackParamWords];
    gv::trackParamsToWords(phases[phase].params, words);
    std::vector<std::pair<uint32_t, uint32_t>> table;
    for (int i = 0; i < gv::kTrackParamWords; ++i)
      table.push_back({window::wide(window::kTrackParams + uint32_t(i)), words[i]});
    loadWords(bench, table);
    for (int i = 0; i < gv::kTrackParamWords; ++i)
      expectRead(bench, window::wide(window::kTrackParams + uint32_t(i)), words[i]);
    const int bank = 1 - bench.model().bankSel();
    configure(bench, bank, o.latency, ensemble.veto_mask, ensemble.accept_mask);
    enableRun(bench, true);

    // Each case twice, back to back at full occupancy, once in reverse order
    uint64_t marker = bench.edge() + 40;
    std::vector<VertexCase> order = phases[phase].cases;
    std::vector<VertexCase> reversed(order.rbegin(), order.rend());
    order.insert(order.end(), reversed.begin(), reversed.end());
    for (const VertexCase& c : order) {
      while (bench.edge() + 40 < marker) bench.tick();
      bench.addMarker(marker, tag);
      expected[tag] = c;
      uint64_t track_words[gv::kTracks] = {};
      for (const auto& t : c.tracks) track_words[t.first] = t.second;
      for (int l = 0; l < gv::kLanes; ++l) {
        uint64_t seven[gv::kObjWords];
        for (int w = 0; w < gv::kObjWords; ++w)
          seven[w] = l >= gv::kTrackLane0 ? track_words[gv::kObjWords * (l - gv::kTrackLane0) + w]
                                          : randomObject(random, gv::kObjWords * l + w);
        TrackFrame f;
        f.start = kSpreadSkew[l];
        f.tag = tag;
        f.corrupt = l >= gv::kTrackLane0 && ((c.corrupt_lanes >> (l - gv::kTrackLane0)) & 1);
        pushFrame(bench, random, marker, l, seven, f);
      }
      marker += 8;
      ++tag;
      ++sent;
    }
    bench.waitStimulus();
    waitIdle(bench);
    enableRun(bench, false);
    waitIdle(bench);
  }
  quiet(bench);
  compareCounters(bench);
  printStats(bench);
  requireDecisions(bench);
  std::printf("vertex cases: %" PRIu64 " events checked against values worked from the datasheet, %" PRIu64
              " track entries checked\n",
              checked, entries_checked);
  if (checked != sent) bench.fail("not every scripted vertex case was checked");
  return 0;
}

// =============================================================================
// Reset with the track lanes running
// =============================================================================

// Reset in mid-traffic, ending on a marker edge at which the start words of
// object lane 0 and track lane 8 (both at skew 0) are sampled, with a read of
// the track selection word set up at the first edge after reset. The track
// parameters read back as loaded, and a new run finds vertices again.
int testResetTrack(Bench& bench) {
  const Options& o = bench.options();
  bench.setTrafficConfig(physicsTraffic());
  bench.setMaxCycles(budget(o.events * 2, 8));
  bench.traffic().setSkew(0, 0);
  bench.traffic().setSkew(gv::kTrackLane0, 0);
  const Ensemble ensemble = bringUp(bench, o.latency, false);
  std::map<uint32_t, uint32_t> loaded;
  for (const auto& word : ensemble.words)
    if (word.first >= gv::kTrackParam0 && word.first < gv::kTrackParam0 + gv::kTrackParamWords) loaded[word.first] = word.second;
  if (loaded.size() != size_t(gv::kTrackParamWords)) bench.fail("stimulus error: the ensemble sets no track parameters");
  bench.traffic().start(bench.edge() + 20, 1000000);

  while (bench.stats().events < uint64_t(o.events / 2)) bench.tick();
  int reset_cycles = 0;
  while (reset_cycles == 0) {
    const uint64_t first = bench.edge() + 2;
    if (bench.apbIdle() && !bench.decisionDueAt(first)) {
      for (int cycles = 2 + int(o.seed % 8), tries = 0; tries < 8; ++tries, cycles = 2 + (cycles - 1) % 8) {
        if (bench.markerScheduledAt(first + uint64_t(cycles))) {
          reset_cycles = cycles;
          break;
        }
      }
    }
    if (reset_cycles == 0) bench.tick();
  }
  const uint64_t vertices_before = bench.stats().vertices;
  bench.run(2);
  const uint64_t release = bench.edge() + uint64_t(reset_cycles);
  bench.setResetLow(true);
  while (bench.edge() < release) bench.tick();
  bench.abandonApb();
  bench.setResetLow(false);

  // Table read set up at the first edge after reset: the window addresses bank 1 again
  ApbOp op;
  op.addr = window::wide(window::kTrackParams);
  bench.queue(op);
  bench.waitApb();
  if (bench.model().markerIdles() == 0) bench.fail("stimulus error: no marker at the first edge after reset");
  for (int i = 0; i < gv::kTrackParamWords; ++i) {
    const uint32_t word = gv::kTrackParam0 + uint32_t(i);
    const uint32_t mask = i == 0 ? 0x03FF0077u : 0xFFFu;
    const ApbOp read = bench.read(window::wide(window::kTrackParams + uint32_t(i)));
    if (read.err || read.rdata != (loaded[word] & mask))
      bench.failField("track parameter word after reset", nullptr, "value", loaded[word] & mask, read.rdata);
  }

  bench.run(40);
  configure(bench, 1, o.latency, ensemble.veto_mask, ensemble.accept_mask);
  enableRunOnMarker(bench, true);
  const uint64_t before = bench.stats().events;
  const uint64_t vertices_reset = bench.stats().vertices;
  while (bench.stats().events < before + uint64_t(o.events / 2)) bench.tick();
  bench.traffic().stop();
  bench.drain();
  compareCounters(bench);
  printStats(bench);
  requireDecisions(bench);
  std::printf("vertices: %" PRIu64 " before the reset, %" PRIu64 " in the new run\n", vertices_before,
              bench.stats().vertices - vertices_reset);
  if (vertices_before == 0 || bench.stats().vertices == vertices_reset)
    bench.fail("coverage: no vertex before the reset or in the new run");
  return 0;
}

// =============================================================================
// Spy buffer with track words
// =============================================================================

// The buffer is frozen full under full-occupancy traffic with faults on one
// lane in a fifth of the events, and words 112 to 189 and 255 of every entry
// are read. The track words must be the words sent on a good lane and zero
// on a lane that is not good, word 130 and record beat 3 must hold the flags
// of lanes 8 to 11 and the vertex fields at the bits of the datasheet, and
// words 131, 188, 189 and 255 are refused.
int testSpyTrack(Bench& bench) {
  const Options& o = bench.options();
  TrafficConfig config;
  config.fault_event = 0.2;
  config.max_fault_lanes = 1;
  config.p_crc = 1;
  config.p_lane_field = 1;
  config.p_missing = 1;
  config.p_duplicate = 1;
  bench.setTrafficConfig(config);
  bench.setMaxCycles(3000000);

  std::map<uint64_t, GeneratedTracks> generated;
  std::map<uint32_t, gv::EventResult> results;
  bool keep = true;
  bench.traffic().setTrackHook([&](const GeneratedTracks& g) { generated[g.marker_edge] = g; });
  bench.setResultHook([&](const gv::EventResult& x) {
    gv::EventResult kept = x;
    const auto found = generated.find(x.marker_edge);
    if (found == generated.end()) bench.fail("stimulus error: no generated tracks for an event");
    for (int t = 0; t < gv::kTracks; ++t) {
      kept.tracks[t] = x.lane_good[gv::kTrackLane0 + t / gv::kObjWords] ? found->second.words[t] : 0;
      if (x.tracks[t] != kept.tracks[t]) {
        char text[200];
        std::snprintf(text, sizeof text, "event %u (tag 0x%04x) track %d read as 0x%016" PRIx64 ", sent 0x%016" PRIx64,
                      x.number, x.tag, t, x.tracks[t], kept.tracks[t]);
        bench.fail(text);
      }
    }
    generated.erase(generated.begin(), std::next(found));
    if (!keep) return;
    results[x.number] = kept;
    if (results.size() > size_t(2 * gv::kSpyEntries)) results.erase(results.begin());
  });

  bringUp(bench, o.latency, false);
  bench.traffic().start(bench.edge() + 20, 1000000);
  while (bench.stats().events < uint64_t(gv::kSpyEntries + 100)) bench.tick();
  writeAtEdge(bench, gv::kRegSpyCtrl, 1, bench.edge() + 3);
  waitFrozen(bench);
  keep = false;

  const gv::Readout& readout = bench.model().readout();
  const uint32_t captured = readout.spyCaptured();
  const uint32_t held = readout.spyHeld();
  if (held != uint32_t(gv::kSpyEntries)) bench.fail("stimulus error: the spy buffer is not full");
  uint64_t words_checked = 0, bad_lanes = 0, refused = 0;
  std::vector<ApbOp> log;
  for (uint32_t n = captured - held; n < captured; ++n) {
    const auto found = results.find(n);
    if (found == results.end()) bench.fail("stimulus error: no result kept for a spy entry");
    const gv::EventResult& x = found->second;
    const uint32_t at = gv::kSpyBase + gv::kSpyStride * (n % uint32_t(gv::kSpyEntries));
    if (x.number != n) bench.fail("stimulus error: a spy entry's event was not kept");

    log.clear();
    bench.logApb(&log);
    for (uint32_t word = gv::kSpyWordTag; word < uint32_t(gv::kSpyWords) + 2; ++word) {
      ApbOp op;
      op.addr = at + 4 * word;
      bench.queue(op);
    }
    ApbOp last;
    last.addr = at + gv::kSpyStride - 4;
    bench.queue(last);
    bench.waitApb();
    bench.logApb(nullptr);

    std::map<uint32_t, ApbOp> by_word;
    for (const ApbOp& op : log) by_word[(op.addr - at) / 4] = op;
    auto value = [&](uint32_t word) -> uint32_t {
      const ApbOp& op = by_word[word];
      if (op.err) bench.failField("spy word of a held entry", nullptr, "PSLVERR", 0, 1);
      return op.rdata;
    };
    auto expect = [&](uint32_t word, uint32_t want, const char* what) {
      const uint32_t seen = value(word);
      if (seen != want) {
        char text[160];
        std::snprintf(text, sizeof text, "spy entry %u (event %u, tag 0x%04x) word %u, %s", n % uint32_t(gv::kSpyEntries),
                      n, x.tag, word, what);
        bench.failField(text, nullptr, "value", want, seen);
      }
      ++words_checked;
    };

    for (int t = 0; t < gv::kTracks; ++t) {
      expect(uint32_t(gv::kSpyWordTrack0 + 2 * t), uint32_t(x.tracks[t]), "track word bits 31:0");
      expect(uint32_t(gv::kSpyWordTrack0 + 2 * t + 1), uint32_t(x.tracks[t] >> 32), "track word bits 63:32");
    }
    uint32_t flags = 0;
    for (int i = 0; i < gv::kTrackLanes; ++i) {
      const int lane = gv::kTrackLane0 + i;
      const uint32_t nibble = (value(uint32_t(gv::kSpyWordTrackFlags)) >> (4 * i)) & 0xF;
      if (x.lane_good[lane] != (nibble == 0)) bench.fail("spy flags of a track lane disagree with its good bit");
      if (!x.lane_good[lane]) ++bad_lanes;
      flags |= x.flags[lane].nibble() << (4 * i);
    }
    expect(uint32_t(gv::kSpyWordTrackFlags), flags, "flags of lanes 8 to 11");

    // Record beat 3: 15:0 flags, 27:16 z_PV, 48:32 peak, 60:56 associated count
    const uint32_t beat3 = uint32_t(gv::kSpyWordRec0 + 4 * 3);
    const uint32_t low = flags | ((uint32_t(x.vertex.z_pv) & 0xFFF) << 16);
    const uint32_t high = (x.vertex.peak & 0x1FFFF) | ((x.vertex.assoc_count & 0x1F) << 24);
    expect(beat3, low, "record beat 3 bits 31:0");
    expect(beat3 + 1, high, "record beat 3 bits 63:32");
    expect(beat3 + 2, 0, "record beat 3 bits 95:64");
    expect(beat3 + 3, 0, "record beat 3 bits 127:96");
    expect(uint32_t(gv::kSpyWordTag), uint32_t(x.tag) | (uint32_t(x.bank) << 16) | (uint32_t(x.seq_err) << 17),
           "tag word");
    for (uint32_t word : {uint32_t(gv::kSpyWordHole), uint32_t(gv::kSpyWords), uint32_t(gv::kSpyWords) + 1, 255u}) {
      if (!by_word[word].err || by_word[word].rdata != 0) bench.fail("a spy word outside the entry layout was served");
      ++refused;
    }
  }
  std::printf("spy: %u entries, %" PRIu64 " words checked against the words sent and the record layout, %" PRIu64
              " track lanes not good, %" PRIu64 " refusals\n",
              held, words_checked, bad_lanes, refused);
  if (bad_lanes == 0) bench.fail("coverage: no track lane was bad in the frozen buffer");
  spyCtrl(bench, 2, false);
  bench.traffic().stop();
  bench.drain();
  compareCounters(bench);
  printStats(bench);
  requireDecisions(bench);
  return 0;
}

// =============================================================================
// Dispatch
// =============================================================================

bool runTrackTest(Bench& bench) {
  const std::string& name = bench.options().test;
  if (name == "degraded_track") return testDegradedTrack(bench), true;
  if (name == "track_vertex_bins") return testTrackVertexBins(bench), true;
  if (name == "reset_track") return testResetTrack(bench), true;
  if (name == "spy_track") return testSpyTrack(bench), true;
  return false;
}

}  // namespace gvtb

#endif
