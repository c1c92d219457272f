// =============================================================================
// tb_dense.h : dense frame scenarios of the 12-lane input
// =============================================================================

#ifndef GV_TB_DENSE_H
#define GV_TB_DENSE_H

#include <cinttypes>
#include <cstdio>
#include <deque>
#include <map>
#include <vector>

namespace gvtb {

// =============================================================================
// Shared steps
// =============================================================================

void requireDenseBuild(Bench& bench) {
  if (!kDenseBuild) bench.fail("test needs the 12-lane input build (OBJ_LANES 12)");
}

// Clean traffic at full occupancy, with the checks of a physics run
void runDense(Bench& bench, const TrafficConfig& config, int events) {
  const Options& o = bench.options();
  bench.setTrafficConfig(config);
  bench.setMaxCycles(budget(events, 24));
  bringUp(bench, o.latency, false);
  bench.traffic().start(bench.edge() + 20, events);
  bench.drain();
  compareCounters(bench);
  printStats(bench);
  requireDecisions(bench);
}

int denseLanesGood(const gv::EventResult& x) {
  int good = 0;
  for (int l = 0; l < kPortLanes; ++l) good += denseLane(l) && x.lane_good[l];
  return good;
}

// =============================================================================
// Standard frames on every object lane
// =============================================================================

// A standard frame read as dense has a random tag and CRC field, so nearly
// every object lane takes the CRC flag. The flags themselves come from the
// model, which also decides the rare frame whose dense CRC matches. On a lane
// of odd parity the dense CRC can never match.
int testDenseStdFrames(Bench& bench) {
  requireDenseBuild(bench);
  TrafficConfig config = physicsTraffic();
  config.std_frames = true;
  uint64_t lane_events = 0, crc_flags = 0, dense_good = 0, tracks_bad = 0;
  bench.setResultHook([&](const gv::EventResult& x) {
    for (int l = 0; l < kPortLanes; ++l) {
      if (trackLane(l)) {
        tracks_bad += !x.lane_good[l];
        continue;
      }
      ++lane_events;
      crc_flags += x.flags[l].crc;
      dense_good += x.lane_good[l];
      if (x.lane_good[l] && !matchableLane(l)) bench.fail("model: a standard frame passed on a lane of odd parity");
    }
  });
  runDense(bench, config, bench.options().events);
  std::printf("standard frames: %" PRIu64 " object lane events, CRC flag on %" PRIu64 ", good %" PRIu64
              ", track lanes not good %" PRIu64 "\n",
              lane_events, crc_flags, dense_good, tracks_bad);
  if (bench.model().config().track_en && tracks_bad != 0) bench.fail("model: a track lane was not good");
  if (lane_events == 0 || crc_flags + lane_events / 100 < lane_events)
    bench.fail("model: fewer CRC flags than standard frames on object lanes can explain");
  return 0;
}

// =============================================================================
// Standard frames whose dense CRC matches
// =============================================================================

// Every 16th event one object lane sends a standard frame whose dense reading
// passes the CRC, in turn with a dense tag that no open event carries (rule 2,
// tag flag and STRAY) and with its own event's tag (held, the trailer read as
// object word 7). The lanes rotate through the six lanes where such a frame
// exists.
int testDenseMatched(Bench& bench) {
  requireDenseBuild(bench);
  const Options& o = bench.options();
  Random random(o.seed * 977 + 3);
  struct Directed {
    int      lane = 0;
    bool     own_tag = false;
    uint64_t words[gv::kFrameWords] = {};
  };
  std::map<uint16_t, Directed> directed;
  int sent = 0, stray_sent[kPortLanes] = {};
  const int lanes[6] = {0, 3, 5, 6, 12, 15};
  bench.traffic().setFrameHook([&](uint16_t tag, int lane, uint64_t* words) {
    const int event = bench.traffic().generated();
    const int turn = (event / 16) % 6;
    if (lane != lanes[turn] || event % 16 != 5) return false;
    Directed d;
    d.lane = lane;
    d.own_tag = (event / 16 / 6 + turn) % 2 == 1;
    const uint16_t dense_tag = d.own_tag ? tag : uint16_t(tag + 0x4000);
    for (int w = 0; w < gv::kObjWords; ++w) d.words[w] = words[w];
    if (!matchedStandardFrame(lane, tag, dense_tag, random, d.words))
      bench.fail("stimulus error: no standard frame with a matching dense CRC found");
    if (denseCrc(lane, d.words) != denseCrcField(d.words) || denseTag(d.words) != dense_tag)
      bench.fail("stimulus error: matched standard frame does not read as dense");
    for (int w = 0; w < gv::kFrameWords; ++w) words[w] = d.words[w];
    if (!d.own_tag) ++stray_sent[lane];
    directed[tag] = d;
    ++sent;
    return true;
  });

  int held = 0, refused = 0;
  bench.setResultHook([&](const gv::EventResult& x) {
    const auto found = directed.find(x.tag);
    if (found == directed.end()) return;
    const Directed& d = found->second;
    const int base = kLaneWords * objLaneOf(d.lane);
    if (d.own_tag) {
      if (!x.lane_good[d.lane]) bench.fail("model: matched standard frame with its event's tag not held");
      for (int w = 0; w < kLaneWords; ++w)
        if (x.words[base + w] != (d.words[w] & ~kNibbleMask))
          bench.fail("model: held standard frame not read as eight dense object words");
      ++held;
    } else {
      if (x.lane_good[d.lane] || !x.flags[d.lane].tag)
        bench.fail("model: matched standard frame with a stray tag did not raise the tag flag");
      ++refused;
    }
    directed.erase(found);
  });

  runDense(bench, physicsTraffic(), o.events);
  uint32_t stray = 0;
  for (int l = 0; l < kPortLanes; ++l) {
    if (bench.model().laneCounter(l, gv::kCntStray) < uint32_t(stray_sent[l]))
      bench.fail("model: STRAY below the stray matched frames of a lane");
    stray += bench.model().laneCounter(l, gv::kCntStray);
  }
  std::printf("matched standard frames: %d sent, %d held with their event's tag, %d refused as stray; STRAY %u\n",
              sent, held, refused, stray);
  if (held == 0 || refused == 0 || held + refused != sent) bench.fail("coverage: a matched standard frame case missing");
  return 0;
}

// =============================================================================
// Two object lanes exchanged
// =============================================================================

// A frame on the wrong lane fails its CRC, because the dense CRC covers the
// lane number, so both lanes of an exchanged pair are flagged
int testDenseExchange(Bench& bench) {
  requireDenseBuild(bench);
  TrafficConfig config = physicsTraffic();
  config.p_exchange = 0.25;
  uint64_t pairs = 0;
  bench.setResultHook([&](const gv::EventResult& x) {
    int crc = 0;
    for (int l = 0; l < kPortLanes; ++l) crc += denseLane(l) && x.flags[l].crc;
    if (crc != 0 && crc != 2) bench.fail("model: an exchange flagged other than two object lanes");
    if (crc == 2 && denseLanesGood(x) != kObjLanesBuild - 2) bench.fail("model: an exchanged event lost a third lane");
    pairs += crc == 2;
  });
  runDense(bench, config, bench.options().events);
  const int exchanges = bench.traffic().faults().exchange;
  std::printf("exchanged pairs: %d sent, %" PRIu64 " events with two CRC flags\n", exchanges, pairs);
  if (exchanges == 0 || pairs != uint64_t(exchanges)) bench.fail("model: exchanged pairs and CRC flags disagree");
  return 0;
}

// =============================================================================
// All 96 slots valid with equal pT
// =============================================================================

// Every slot holds a present object of its type and one pT per event, so the
// ranking falls to the slot order and the lower slots lead
int testDenseEqualPt(Bench& bench) {
  requireDenseBuild(bench);
  const Options& o = bench.options();
  Random random(o.seed * 389 + 1);
  std::vector<EventObjects> events(64);
  for (auto& slots : events) {
    const uint16_t pt = uint16_t(random.chance(0.1) ? random.range(0, 1) : random.range(1, 65535));
    slots.fill(0);
    for (int s = 0; s < kBuildSlots; ++s)
      slots[size_t(s)] = gv::objectWord(true, buildSlotType(s), pt, random.range(-1500, 1500),
                                        uint16_t(random.range(0, 4095)), uint32_t(random.bits() & 0xFFFF));
  }
  bench.traffic().setObjects(events);

  const int leads[gv::kLeadObjects] = {0, 1, 2, 3, 32, 33, 56, 57, 72, 73};
  const int counts[4] = {32, 24, 16, 16};
  uint64_t checked = 0;
  bench.setResultHook([&](const gv::EventResult& x) {
    if (denseLanesGood(x) != kObjLanesBuild) bench.fail("stimulus error: an object lane was not good");
    for (int i = 0; i < gv::kLeadObjects; ++i)
      if (!x.lead[i].valid || x.lead[i].slot != leads[i]) {
        char text[120];
        std::snprintf(text, sizeof text, "model: leading object %d is slot %d (valid %d), expected slot %d", i,
                      x.lead[i].slot, int(x.lead[i].valid), leads[i]);
        bench.fail(text);
      }
    for (int t = 0; t < 4; ++t)
      if (x.counts[t] != counts[t]) bench.fail("model: object count of a full event");
    ++checked;
  });
  runDense(bench, physicsTraffic(), o.events);
  std::printf("equal pT: %" PRIu64 " events with all 96 slots valid, leading slots 0-3, 32-33, 56-57, 72-73\n",
              checked);
  return 0;
}

// =============================================================================
// Wrong tag nibble in each of words 0 to 3
// =============================================================================

// Frames with one tag nibble changed and the CRC made to match again. The
// changed tag is at least five away from the sent one, so no open event
// carries it and the lane takes the tag flag.
int testDenseTagNibble(Bench& bench) {
  requireDenseBuild(bench);
  const Options& o = bench.options();
  TrafficConfig config = physicsTraffic();
  config.fault_event = o.fault_rate;
  config.max_fault_lanes = o.fault_lanes;
  config.p_tag_nibble = 1;
  uint64_t tag_flags = 0;
  bench.setResultHook([&](const gv::EventResult& x) {
    for (int l = 0; l < kPortLanes; ++l) tag_flags += denseLane(l) && x.flags[l].tag;
  });
  runDense(bench, config, o.events);
  const FaultStats& f = bench.traffic().faults();
  const int sent = f.tag_nibble[0] + f.tag_nibble[1] + f.tag_nibble[2] + f.tag_nibble[3];
  std::printf("tag nibbles: words 0-3 %d %d %d %d, tag flags on object lanes %" PRIu64 "\n", f.tag_nibble[0],
              f.tag_nibble[1], f.tag_nibble[2], f.tag_nibble[3], tag_flags);
  if (f.tag_nibble[0] == 0 || f.tag_nibble[1] == 0 || f.tag_nibble[2] == 0 || f.tag_nibble[3] == 0)
    bench.fail("coverage: a word without a wrong tag nibble");
  if (tag_flags < uint64_t(sent)) bench.fail("model: fewer tag flags than wrong tag nibbles");
  return 0;
}

// =============================================================================
// Object counts at their limits and ranking with ties
// =============================================================================

// Per event and type, every slot valid, all but one, none, one, or a random
// share, with pT equal, drawn from four values, rising with the slot or
// random. Slots that are not valid carry an absent word, a word of another
// type or an absent word of pT 65535. The counts and leading slots of the
// model are checked against a ranking worked out here from the sent words and
// the good lanes, and a probe ensemble (in12_probe) turns the counts and the
// leading objects' fields into raw bits that the records compare.
int testDenseCounts(Bench& bench) {
  requireDenseBuild(bench);
  const Options& o = bench.options();
  Random random(o.seed * 613 + 7);
  const int first[5] = {0, 32, 56, 72, 88};
  const int size[4] = {32, 24, 16, 16};
  const int keep[4] = {4, 2, 2, 2};
  std::vector<EventObjects> events(96);
  for (auto& slots : events) {
    slots.fill(0);
    const int pt_kind = random.range(0, 3);
    const uint16_t common = uint16_t(random.range(0, 65535));
    const uint16_t few[4] = {0, 1, common, 65535};
    for (int t = 0; t < 4; ++t) {
      bool valid[32] = {};
      const int mode = random.range(0, 4);
      for (int i = 0; i < size[t]; ++i) valid[i] = mode == 0 || mode == 1 || (mode == 4 && random.chance(0.5));
      if (mode == 1) valid[random.range(0, size[t] - 1)] = false;
      if (mode == 3) valid[random.range(0, size[t] - 1)] = true;
      for (int i = 0; i < size[t]; ++i) {
        const int s = first[t] + i;
        uint16_t pt = common;
        if (pt_kind == 1) pt = few[random.range(0, 3)];
        if (pt_kind == 2) pt = uint16_t(std::min(65535, 100 + 50 * i + (random.chance(0.2) ? 50 : 0)));
        if (pt_kind == 3) pt = uint16_t(random.range(0, 65535));
        const int eta = random.range(-2048, 2047);
        const uint16_t phi = uint16_t(random.range(0, 4095));
        const uint32_t quality = uint32_t(random.bits() & 0xFFFFF);
        if (valid[i]) {
          slots[size_t(s)] = gv::objectWord(true, t + 1, pt, eta, phi, quality);
          continue;
        }
        const int junk = random.range(0, 2);
        int other = random.range(0, 7);
        if (other == t + 1) other = 6;
        if (junk == 0) slots[size_t(s)] = gv::objectWord(false, t + 1, pt, eta, phi, quality);
        if (junk == 1) slots[size_t(s)] = gv::objectWord(true, other, 65535, eta, phi, quality);
        if (junk == 2) slots[size_t(s)] = gv::objectWord(false, t + 1, 65535, eta, phi, quality);
      }
    }
    for (int s = 88; s < 96; ++s)
      slots[size_t(s)] = gv::objectWord(random.chance(0.8), 5, uint16_t(random.range(0, 65535)), 0,
                                        uint16_t(random.range(0, 4095)), 0);
  }
  bench.traffic().setObjects(events);

  TrafficConfig config = physicsTraffic();
  config.fault_event = o.fault_rate;
  config.max_fault_lanes = o.fault_lanes;
  config.p_crc_nibble = 1;
  config.p_tag_nibble = 1;

  // The words as sent, by tag, so that the ranking does not use the model's read
  std::map<uint16_t, size_t> sent;
  bench.traffic().setFrameHook([&](uint16_t tag, int lane, uint64_t* words) {
    (void)lane;
    (void)words;
    sent[tag] = size_t(bench.traffic().generated()) % events.size();
    return false;
  });

  uint64_t checked = 0, at_max[4] = {}, at_zero[4] = {}, ties = 0;
  bench.setResultHook([&](const gv::EventResult& x) {
    const auto found = sent.find(x.tag);
    if (found == sent.end()) bench.fail("stimulus error: result for an event with no recorded words");
    const EventObjects& slots = events[found->second];
    sent.erase(found);
    int lead = 0;
    for (int t = 0; t < 4; ++t) {
      std::vector<std::pair<int, int>> ranked;  // (-pT, slot) of the valid objects
      for (int i = 0; i < size[t]; ++i) {
        const int s = first[t] + i;
        const uint64_t word = slots[size_t(s)];
        const bool good = x.lane_good[objLanePort(s / kLaneWords)];
        if (good && (word >> 63) && int((word >> 60) & 7) == t + 1) ranked.emplace_back(-int((word >> 44) & 0xFFFF), s);
      }
      std::sort(ranked.begin(), ranked.end());
      if (x.counts[t] != int(ranked.size())) {
        char text[120];
        std::snprintf(text, sizeof text, "model: count of type %d is %d, the sent words give %zu", t + 1,
                      x.counts[t], ranked.size());
        bench.fail(text);
      }
      at_max[t] += ranked.size() == size_t(size[t]);
      at_zero[t] += ranked.empty();
      for (int r = 0; r < keep[t]; ++r, ++lead) {
        const bool valid = r < int(ranked.size());
        if (x.lead[lead].valid != valid || (valid && x.lead[lead].slot != ranked[size_t(r)].second)) {
          char text[140];
          std::snprintf(text, sizeof text, "model: leading object %d is slot %d (valid %d), the sent words give %d",
                        lead, x.lead[lead].slot, int(x.lead[lead].valid), valid ? ranked[size_t(r)].second : -1);
          bench.fail(text);
        }
        if (valid && r + 1 < int(ranked.size()) && ranked[size_t(r)].first == ranked[size_t(r) + 1].first) ++ties;
      }
    }
    ++checked;
  });
  runDense(bench, config, o.events);
  std::printf("counts: %" PRIu64 " events checked, at the maximum %" PRIu64 " %" PRIu64 " %" PRIu64 " %" PRIu64
              ", zero %" PRIu64 " %" PRIu64 " %" PRIu64 " %" PRIu64 ", leading ties %" PRIu64 "\n",
              checked, at_max[0], at_max[1], at_max[2], at_max[3], at_zero[0], at_zero[1], at_zero[2], at_zero[3],
              ties);
  for (int t = 0; t < 4; ++t)
    if (at_max[t] == 0 || at_zero[t] == 0) bench.fail("coverage: a count never reached its maximum or zero");
  if (ties == 0) bench.fail("coverage: no tie among the leading objects");
  return 0;
}

// =============================================================================
// Dense tags of neighbouring events
// =============================================================================

// Every 8th event one object lane, in turn, sends a frame whose dense tag is
// that of an event one to three before or after its own, with the CRC made to
// match. Depending on the lane's skew the other event is closed (rule 2), not
// yet started (rule 3a, skew), or already holds a frame (rule 3c, tag), and
// the frame's own event misses its frame on that lane.
int testDenseNeighbourTag(Bench& bench) {
  requireDenseBuild(bench);
  const Options& o = bench.options();
  struct Directed {
    int lane = 0;
    int offset = 0;
  };
  std::map<uint16_t, Directed> directed;
  std::map<uint16_t, Directed> targets;
  const int offsets[6] = {1, -1, 2, -2, 3, -3};
  int sent = 0;
  bench.traffic().setFrameHook([&](uint16_t tag, int lane, uint64_t* words) {
    const int event = bench.traffic().generated();
    if (event % 8 != 3 || event < 16) return false;
    const int turn = event / 8;
    if (lane != objLanePort(turn % kObjLanesBuild)) return false;
    Directed d;
    d.lane = lane;
    d.offset = offsets[(turn / kObjLanesBuild + turn) % 6];
    denseFrame(lane, uint16_t(tag + d.offset), words);
    directed[tag] = d;
    targets[uint16_t(tag + d.offset)] = d;
    ++sent;
    return true;
  });

  int missed = 0, target_skew = 0, target_tag = 0, target_good = 0;
  bench.setResultHook([&](const gv::EventResult& x) {
    const auto own = directed.find(x.tag);
    if (own != directed.end()) {
      if (x.lane_good[own->second.lane])
        bench.fail("model: an event was good on a lane whose frame carried another tag");
      ++missed;
      directed.erase(own);
    }
    const auto other = targets.find(x.tag);
    if (other != targets.end()) {
      const int lane = other->second.lane;
      target_skew += x.flags[lane].skew;
      target_tag += x.flags[lane].tag;
      target_good += x.lane_good[lane];
      targets.erase(other);
    }
  });
  runDense(bench, physicsTraffic(), o.events);
  uint32_t stray = 0;
  for (int l = 0; l < kPortLanes; ++l) stray += bench.model().laneCounter(l, gv::kCntStray);
  std::printf("neighbour tags: %d sent, %d events without their frame, on the tagged events skew %d tag %d good %d; "
              "STRAY %u\n",
              sent, missed, target_skew, target_tag, target_good, stray);
  if (missed != sent) bench.fail("stimulus error: a directed event was not decided");
  if (target_skew == 0 || target_tag == 0 || stray == 0)
    bench.fail("coverage: a neighbour tag case (skew, duplicate or stray) missing");
  return 0;
}

// =============================================================================
// Lane counter edges of the 12-lane input
// =============================================================================

// Events 64 clocks apart, each with one object lane's frame refused, in turn
// over the twelve object lanes: a CRC nibble changed (CRC flag), or the tag
// moved far from every open event with the CRC made to match (rule 2, tag
// flag and STRAY). The flag counter is read at T+25, where it must still hold
// its old value, and at T+27, where it must include the event. STRAY must
// hold its old value up to the second edge after the trailer and the new one
// from the third.
int testDenseCounterEdges(Bench& bench) {
  requireDenseBuild(bench);
  const Options& o = bench.options();
  struct Directed {
    uint64_t marker = 0;
    int      lane   = 0;
    bool     crc    = false;
  };
  std::deque<Directed> directed;
  int turn = 0;
  bench.traffic().setFrameHook([&](uint16_t tag, int lane, uint64_t* words) {
    const int event = bench.traffic().generated();
    if (lane != objLanePort(event % kObjLanesBuild)) return false;
    Directed d;
    d.marker = bench.traffic().nextMarker();
    d.lane = lane;
    d.crc = (event / kObjLanesBuild + event) % 2 == 0;
    if (d.crc) words[4 + turn % 4] ^= uint64_t(1 + turn % 15) << 16;
    else denseFrame(lane, uint16_t(tag + 0x8000), words);
    ++turn;
    directed.push_back(d);
    return true;
  });

  TrafficConfig config = physicsTraffic();
  config.full_rate = 0;
  config.min_spacing = 64;
  config.max_spacing = 64;
  bench.setTrafficConfig(config);
  bench.setMaxCycles(budget(o.events, 80));
  bringUp(bench, o.latency, false);
  bench.traffic().start(bench.edge() + 80, o.events);

  uint32_t flags[kPortLanes][2] = {}, stray[kPortLanes] = {};
  int checked = 0;
  auto counter = [](int lane, int index) {
    return gv::kRegLaneCnt0 + gv::kLaneCntStride * uint32_t(lane) + 4 * uint32_t(index);
  };
  while (bench.traffic().running() || !directed.empty()) {
    if (directed.empty()) {
      bench.tick();
      continue;
    }
    const Directed d = directed.front();
    directed.pop_front();
    const int skew = bench.traffic().skew(d.lane);
    const uint64_t trailer = d.marker + uint64_t(skew) + 7;
    // Two reads complete at least two edges apart, so STRAY is read at w+2
    // and w+4, or at w+1 and w+3, in turn
    char what[96];
    if (!d.crc) {
      const uint64_t first = trailer + (checked % 2 == 0 ? 2 : 1);
      std::snprintf(what, sizeof what, "STRAY of lane %d at edge %d after the trailer", d.lane, int(first - trailer));
      expectField(bench, readAtEdge(bench, counter(d.lane, gv::kCntStray), first), 0xFFFFFFFF, stray[d.lane], what);
      ++stray[d.lane];
      std::snprintf(what, sizeof what, "STRAY of lane %d at edge %d after the trailer", d.lane,
                    int(first + 2 - trailer));
      expectField(bench, readAtEdge(bench, counter(d.lane, gv::kCntStray), first + 2), 0xFFFFFFFF, stray[d.lane], what);
    }
    const int index = d.crc ? gv::kCntCrc : gv::kCntTag;
    const uint64_t read_at = d.marker + gv::kReadAt;
    if (bench.edge() + 1 <= read_at) {
      std::snprintf(what, sizeof what, "%s counter of lane %d at T+25", d.crc ? "CRC" : "TAG", d.lane);
      expectField(bench, readAtEdge(bench, counter(d.lane, index), read_at), 0xFFFFFFFF, flags[d.lane][d.crc], what);
    }
    ++flags[d.lane][d.crc];
    std::snprintf(what, sizeof what, "%s counter of lane %d at T+27 or later", d.crc ? "CRC" : "TAG", d.lane);
    const uint64_t after = std::max<uint64_t>(read_at + 2, bench.edge() + 1);
    expectField(bench, readAtEdge(bench, counter(d.lane, index), after), 0xFFFFFFFF, flags[d.lane][d.crc], what);
    ++checked;
  }
  bench.drain();
  compareCounters(bench);
  printStats(bench);
  requireDecisions(bench);
  std::printf("counter edges: %d refused frames, each counter read on both sides of its step\n", checked);
  if (checked < 2 * kObjLanesBuild) bench.fail("coverage: fewer refused frames than two per object lane");
  return 0;
}

bool runDenseTest(Bench& bench) {
  const std::string& test = bench.options().test;
  if (test == "dense_std_frames") return testDenseStdFrames(bench), true;
  if (test == "dense_matched") return testDenseMatched(bench), true;
  if (test == "dense_exchange") return testDenseExchange(bench), true;
  if (test == "dense_equal_pt") return testDenseEqualPt(bench), true;
  if (test == "dense_tag_nibble") return testDenseTagNibble(bench), true;
  if (test == "dense_counts") return testDenseCounts(bench), true;
  if (test == "dense_neighbour_tag") return testDenseNeighbourTag(bench), true;
  if (test == "dense_counter_edges") return testDenseCounterEdges(bench), true;
  return false;
}

}  // namespace gvtb

#endif
