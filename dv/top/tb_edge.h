// =============================================================================
// tb_edge.h : boundary and meeting-request tests of the top-level testbench
// =============================================================================

#ifndef GV_TB_EDGE_H
#define GV_TB_EDGE_H

#include <cinttypes>
#include <cstdio>
#include <deque>
#include <map>
#include <string>
#include <vector>

namespace gvtb {

// =============================================================================
// Scripted frames
// =============================================================================

// One lane frame of a scripted event. Offsets count from the marker edge.
struct FramePlan {
  int      start      = 0;
  int      words      = gv::kFrameWords;  // fewer leaves the frame in progress
  int      gap_word   = 1;                // word that the idle clocks precede
  int      gaps       = 0;
  bool     start_bit  = true;
  bool     corrupt    = false;
  int      lane_field = -1;               // -1 sends the lane's own number
  uint16_t tag        = 0;
};

class EdgeScript {
 public:
  EdgeScript(Bench& bench, uint64_t seed) : bench_(bench), random_(seed) {}

  Random& random() { return random_; }

  uint64_t object(int slot) {
    const int type = gv::slotType(slot);
    const bool present = random_.chance(0.7);
    const int word_type = random_.chance(0.05) ? random_.range(0, 7) : type;
    const uint16_t pt = uint16_t(random_.chance(0.1) ? random_.range(0, 15) : random_.range(0, 3000));
    return gv::objectWord(present, word_type, pt, random_.range(-1500, 1500), uint16_t(random_.range(0, 4095)),
                          uint32_t(random_.bits() & 0xFFFFF));
  }

  // Frame of lane for the marker at edge, queued behind the lane's earlier
  // items, with random objects or the given slot words. Track lanes carry
  // random track words.
  void frame(uint64_t marker, int lane, const FramePlan& plan, const uint64_t* slots = nullptr) {
    uint64_t words[gv::kFrameWords];
    for (int w = 0; w < gv::kObjWords; ++w) {
      const int slot = gv::kObjWords * lane + w;
      if (lane >= gv::kTrackLane0) words[w] = randomTrackWord(random_);
      else words[w] = slots != nullptr ? slots[slot] : object(slot);
    }
    const int field = plan.lane_field < 0 ? lane : plan.lane_field;
    words[gv::kObjWords] = gv::trailerWord(plan.tag, field, 0);
    words[gv::kObjWords] = gv::trailerWord(plan.tag, field, gv::frameCrc(words));
    if (plan.corrupt) words[random_.range(0, gv::kObjWords)] ^= 1ull << random_.range(0, 63);
    const int64_t first = int64_t(marker) + plan.start;
    if (first <= int64_t(bench_.edge())) bench_.fail("stimulus error: scripted frame starts in the past");
    for (int w = 0; w < plan.words; ++w) {
      LaneItem item;
      item.earliest = w == 0 ? first : -1;
      item.start = w == 0 && plan.start_bit;
      item.gap = w == plan.gap_word ? plan.gaps : 0;
      item.data = words[w];
      bench_.lane(lane).push(item);
    }
  }

  // Single word with the start bit low at edge
  void orphan(int lane, uint64_t edge) {
    LaneItem item;
    item.earliest = int64_t(edge);
    item.data = random_.bits() & ~(1ull << 63);
    bench_.lane(lane).push(item);
  }

  // Marker with a good frame on every lane at the given skews
  void event(uint64_t marker, uint16_t tag, const int* skew) {
    bench_.addMarker(marker, tag);
    for (int l = 0; l < gv::kLanes; ++l) {
      FramePlan plan;
      plan.start = skew[l];
      plan.tag = tag;
      frame(marker, l, plan);
    }
  }

 private:
  Bench& bench_;
  Random random_;
};

// =============================================================================
// Timed accesses and literal checks
// =============================================================================

// Transfer whose access phase completes at edge
ApbOp accessAt(Bench& bench, const ApbOp& op, uint64_t edge) {
  const uint64_t waits = (op.write && op.addr == gv::kRegSwapCtrl) ? 1 : 0;
  while (!bench.apbIdle()) bench.tick();
  if (edge < bench.edge() + 1 + waits) bench.fail("stimulus error: completing edge already passed");
  while (bench.edge() + 1 + waits < edge) bench.tick();
  const ApbOp done = bench.transfer(op);
  if (done.edge != edge) bench.fail("stimulus error: timed transfer completed at another edge");
  return done;
}

ApbOp readAtEdge(Bench& bench, uint32_t addr, uint64_t edge) {
  ApbOp op;
  op.addr = addr;
  return accessAt(bench, op, edge);
}

ApbOp writeAtEdge(Bench& bench, uint32_t addr, uint32_t data, uint64_t edge) {
  ApbOp op;
  op.write = true;
  op.addr = addr;
  op.data = data;
  return accessAt(bench, op, edge);
}

// Values stated by the datasheet, checked apart from the model
void expectRefused(Bench& bench, const ApbOp& op, bool refused, const char* what) {
  if (op.err != refused) {
    char text[200];
    std::snprintf(text, sizeof text, "%s: %s of 0x%05x at edge %" PRIu64 " %s, the datasheet has it %s", what,
                  op.write ? "write" : "read", op.addr, op.edge, op.err ? "refused" : "accepted",
                  refused ? "refused" : "accepted");
    bench.fail(text);
  }
}

// In a collecting test every literal mismatch is printed and the test fails
// at its end, so that one run reports every boundary
struct LiteralChecks {
  bool collect = false;
  int  misses  = 0;
};
LiteralChecks literal_checks;

void expectField(Bench& bench, const ApbOp& op, uint32_t mask, uint32_t value, const char* what) {
  if (op.err || (op.rdata & mask) != value) {
    char text[200];
    std::snprintf(text, sizeof text, "%s: read of 0x%05x at edge %" PRIu64 " gave 0x%08x (PSLVERR %d), bits 0x%08x "
                  "should be 0x%08x",
                  what, op.addr, op.edge, op.rdata, int(op.err), mask, value);
    if (!literal_checks.collect) bench.fail(text);
    std::printf("LITERAL MISMATCH: %s\n", text);
    ++literal_checks.misses;
  }
}

void endCollecting(Bench& bench) {
  literal_checks.collect = false;
  if (literal_checks.misses != 0) {
    char text[96];
    std::snprintf(text, sizeof text, "%d values differ from the datasheet", literal_checks.misses);
    bench.fail(text);
  }
}

void expectCount(Bench& bench, uint32_t addr, uint32_t value, const char* what) {
  const ApbOp op = bench.read(addr);
  expectField(bench, op, 0xFFFFFFFF, value, what);
}

void quiet(Bench& bench) {
  waitIdle(bench);
  bench.run(gv::kQuietEdges + 4);
}

// Both banks loaded with one ensemble, bank 1 active
Ensemble loadBothBanks(Bench& bench, int latency) {
  resetFor(bench, 4);
  const Ensemble ensemble = requireEnsemble(bench, bench.options().ensemble);
  loadTables(bench, ensemble);
  bench.write(gv::kRegBankSel, 1);
  loadTables(bench, ensemble);
  configure(bench, 1, latency, ensemble.veto_mask, ensemble.accept_mask);
  return ensemble;
}

const int kSpreadSkew[gv::kLanes] = {0, 2, 4, 6, 8, 10, 12, 14, 3, 7, 11, 15};

// =============================================================================
// LATENCY changed between runs, STATUS.BUSY at its two ends
// =============================================================================

// Each run changes LATENCY, at the decision edge of the last event (refused,
// BUSY is still 1 there) or at the edge after it (taken), with a marker at
// the taking edge while the run is off. The next run starts at once.
int testEdgeLatency(Bench& bench) {
  bench.setTrafficConfig(physicsTraffic());
  bench.setMaxCycles(3000000);
  const int latencies[] = {255, 58, 255, 59, 200, 58, 64, 255, 58};
  const int runs = int(sizeof latencies / sizeof latencies[0]);
  loadBothBanks(bench, latencies[0]);
  Traffic& traffic = bench.traffic();
  uint32_t idle_markers = 0;

  for (int k = 0; k < runs; ++k) {
    const int latency = latencies[k];
    const bool even = k % 2 == 0;

    // Run start and the first marker, STATUS read at the marker edge or the one after
    const ApbOp enable = bench.write(gv::kRegCtrl, 1);
    const uint64_t first = enable.edge + (even ? 3 : 1);
    traffic.start(first, 24 + 3 * k);
    const ApbOp status = readAtEdge(bench, gv::kRegStatus, even ? first : first + 1);
    expectField(bench, status, 0x03, even ? 0x01 : 0x03, "STATUS at the first marker of a run");

    // Last marker, then the run off
    bench.waitStimulus();
    const uint64_t last = bench.model().lastOpenEdge();
    enableRun(bench, false);
    const uint64_t decision = last + uint64_t(latency);
    const int next = latencies[(k + 1) % runs];
    const uint64_t taken = even ? decision + 2 : decision + 1;
    bench.addMarker(taken, uint16_t(0xA000 + k));

    if (even) {
      if (k == 2)
        expectRefused(bench, writeAtEdge(bench, gv::kRegLatency, uint32_t(next), decision - 2), true,
                      "LATENCY write two edges before the last decision");
      expectRefused(bench, writeAtEdge(bench, gv::kRegLatency, uint32_t(next), decision), true,
                    "LATENCY write at the decision edge of the last event");
    } else {
      const ApbOp busy = readAtEdge(bench, gv::kRegStatus, decision - 1);
      expectField(bench, busy, 0x03, 0x02, "STATUS one edge before the last decision");
    }
    ++idle_markers;
    expectRefused(bench, writeAtEdge(bench, gv::kRegLatency, uint32_t(next), taken), false,
                  "LATENCY write one or two edges after the last decision");
    const ApbOp after = bench.read(gv::kRegStatus);
    expectField(bench, after, 0x23, 0x00, "STATUS after the last decision");
    expectCount(bench, gv::kRegLatency, uint32_t(next), "LATENCY after its write");
    if (k == 1) {
      // One below the natural latency refused while idle, the natural latency taken
      expectRefused(bench, bench.write(gv::kRegLatency, uint32_t(kLatencyMin - 1)), true, "LATENCY write of 57");
      expectCount(bench, gv::kRegLatency, uint32_t(next), "LATENCY after a refused write of 57");
      expectRefused(bench, bench.write(gv::kRegLatency, uint32_t(kLatencyMin)), false, "LATENCY write of 58");
      expectCount(bench, gv::kRegLatency, uint32_t(kLatencyMin), "LATENCY after a write of 58");
      expectRefused(bench, bench.write(gv::kRegLatency, uint32_t(next)), false, "LATENCY write while idle");
    }
    std::printf("run %d: LATENCY %d, last marker %" PRIu64 ", decision %" PRIu64 ", LATENCY %d taken at %" PRIu64 "\n",
                k, latency, last, decision, next, taken);
  }

  quiet(bench);
  expectCount(bench, gv::kRegMarkerIdle, idle_markers, "MARKER_IDLE");
  compareCounters(bench);
  printStats(bench);
  requireDecisions(bench);
  const Stats& s = bench.stats();
  if (s.latency_min != uint64_t(kLatencyMin) || s.latency_max != 255) bench.fail("coverage: LATENCY 58 or 255 not seen");
  return 0;
}

// =============================================================================
// STATUS bits at the edges of an event and a run
// =============================================================================

// One event per run. STATUS is read at the marker edge plus 0 to 3 and at the
// decision edge minus 1 to plus 1, against the values the datasheet gives.
int testEdgeStatus(Bench& bench) {
  bench.setMaxCycles(2000000);
  loadBothBanks(bench, 60);
  EdgeScript script(bench, bench.options().seed);
  uint16_t tag = 0x7000;
  // The reads one edge after the marker come last, so that a fault in the
  // event-opened bit does not hide the others
  const int offsets[] = {0, 2, 3, 0, 2, 3, 1, 1};
  for (int round = 0; round < 8; ++round) {
    const int after = offsets[round];
    const ApbOp enable = bench.write(gv::kRegCtrl, 1);
    const uint64_t m = enable.edge + 4;
    script.event(m, tag++, kSpreadSkew);
    const ApbOp first = readAtEdge(bench, gv::kRegStatus, m + uint64_t(after));
    const uint32_t open = after >= 1 ? 0x23 : 0x01;
    expectField(bench, first, 0x23, open, "STATUS RUN_EN, BUSY and event-opened bits after the first marker");
    script.event(m + 8, tag++, kSpreadSkew);
    writeAtEdge(bench, gv::kRegCtrl, 0, m + 8 + 3);
    expectField(bench, bench.read(gv::kRegStatus), 0x23, 0x02, "STATUS after the run disable with events in flight");
    const uint64_t decision = m + 8 + 60;
    const int place = round % 3 - 1;
    const ApbOp end = readAtEdge(bench, gv::kRegStatus, decision + uint64_t(int64_t(place)));
    expectField(bench, end, 0x03, place <= 0 ? 0x02 : 0x00, "STATUS BUSY at the end of the last event");
    waitIdle(bench);
  }
  quiet(bench);
  compareCounters(bench);
  printStats(bench);
  requireDecisions(bench);
  return 0;
}

// =============================================================================
// Marker spacing across RUN_EN changes and reset, STRAY and TRUNC at RUN_EN edges
// =============================================================================

int testEdgeSpacing(Bench& bench) {
  bench.setMaxCycles(2000000);
  loadBothBanks(bench, kLatencyMin);
  EdgeScript script(bench, bench.options().seed);
  enableRun(bench, true);

  // Markers at 7 and 8 clocks, drops in a row, and the spacing kept over a
  // run restart
  const uint64_t b = bench.edge() + 20;
  const uint16_t t0 = 0x4000;
  script.event(b, t0, kSpreadSkew);
  bench.addMarker(b + 7, 0x1111);
  script.event(b + 8, uint16_t(t0 + 1), kSpreadSkew);
  script.event(b + 16, uint16_t(t0 + 2), kSpreadSkew);
  bench.addMarker(b + 17, 0x2222);
  bench.addMarker(b + 23, 0x3333);
  script.event(b + 24, uint16_t(t0 + 3), kSpreadSkew);
  bench.addMarker(b + 29, 0x4444);
  bench.addMarker(b + 31, 0x5555);
  script.event(b + 32, uint16_t(t0 + 0x100), kSpreadSkew);
  script.event(b + 40, uint16_t(t0 + 0x101), kSpreadSkew);
  script.event(b + 48, uint16_t(t0 + 0x103), kSpreadSkew);
  bench.addMarker(b + 53, 0x6666);
  bench.addMarker(b + 57, 0x7777);
  script.event(b + 59, uint16_t(t0 + 0x200), kSpreadSkew);

  writeAtEdge(bench, gv::kRegCtrl, 0, b + 26);
  writeAtEdge(bench, gv::kRegCtrl, 1, b + 28);
  writeAtEdge(bench, gv::kRegCtrl, 0, b + 50);
  writeAtEdge(bench, gv::kRegCtrl, 1, b + 58);
  quiet(bench);
  expectCount(bench, gv::kRegEvents, 8, "EVENTS after the spacing script");
  expectCount(bench, gv::kRegMarkerDrop, 5, "MARKER_DROP after the spacing script");
  expectCount(bench, gv::kRegMarkerIdle, 2, "MARKER_IDLE after the spacing script");
  expectCount(bench, gv::kRegTagSeq, 1, "TAG_SEQ after the spacing script");
  expectCount(bench, gv::kRegLastTag, 0x10000u | uint16_t(t0 + 0x200), "LAST_TAG after the spacing script");
  compareCounters(bench);

  // An event opened one edge before a reset, then a marker five clocks after
  // it in the first run after the reset
  const uint64_t r = bench.edge() + 10;
  bench.addMarker(r, 0x0100);
  bench.addMarker(r + 3, 0x0200);
  script.orphan(0, r + 3);
  script.event(r + 5, 0x0300, kSpreadSkew);
  script.event(r + 13, 0x0301, kSpreadSkew);
  while (bench.edge() < r + 1) bench.tick();
  if (bench.model().eventsCounter() != 9) bench.fail("stimulus error: the marker before the reset opened no event");
  bench.setResetLow(true);
  bench.run(2);
  bench.abandonApb();
  bench.setResetLow(false);
  ApbOp enable;
  enable.write = true;
  enable.addr = gv::kRegCtrl;
  enable.data = 1;
  bench.queue(enable);
  bench.waitApb();
  if (bench.edge() != r + 5) bench.fail("stimulus error: the CTRL write after the reset did not complete at r + 4");
  quiet(bench);
  expectCount(bench, gv::kRegEvents, 2, "EVENTS after the reset");
  expectCount(bench, gv::kRegMarkerIdle, 1, "MARKER_IDLE after the reset");
  expectCount(bench, gv::kRegMarkerDrop, 0, "MARKER_DROP after the reset");
  expectCount(bench, gv::kRegLaneCnt0 + 4 * gv::kCntStray, 0, "lane 0 STRAY after an orphan at the first edge");

  // Orphans and truncating starts at the edges of RUN_EN writes
  const uint64_t c = bench.edge() + 10;
  script.orphan(1, c);
  script.orphan(2, c + 1);
  script.orphan(8, c);
  script.orphan(9, c + 1);
  FramePlan partial;
  partial.start = 0;
  partial.words = 2;
  script.frame(c - 3, 5, partial);
  script.frame(c, 5, partial);
  script.frame(c + 1, 5, partial);
  writeAtEdge(bench, gv::kRegCtrl, 0, c);
  const uint64_t d = c + 6;
  script.orphan(3, d);
  script.orphan(4, d + 1);
  script.orphan(10, d);
  script.orphan(11, d + 1);
  script.frame(d - 3, 6, partial);
  script.frame(d, 6, partial);
  script.frame(d + 1, 6, partial);
  writeAtEdge(bench, gv::kRegCtrl, 1, d);
  writeAtEdge(bench, gv::kRegCtrl, 0, d + 20);
  quiet(bench);
  const uint32_t track = bench.model().config().track_en ? 1 : 0;
  const uint32_t stray[gv::kLanes] = {0, 1, 0, 0, 1, 0, 0, 0, track, 0, 0, track};
  const uint32_t trunc[gv::kLanes] = {0, 0, 0, 0, 0, 1, 1, 0, 0, 0, 0, 0};
  for (int l = 0; l < gv::kLanes; ++l) {
    char what[64];
    std::snprintf(what, sizeof what, "lane %d STRAY at a RUN_EN edge", l);
    expectCount(bench, gv::kRegLaneCnt0 + gv::kLaneCntStride * uint32_t(l) + 4 * gv::kCntStray, stray[l], what);
    std::snprintf(what, sizeof what, "lane %d TRUNC at a RUN_EN edge", l);
    expectCount(bench, gv::kRegLaneCnt0 + gv::kLaneCntStride * uint32_t(l) + 4 * gv::kCntTrunc, trunc[l], what);
  }
  compareCounters(bench);
  printStats(bench);
  requireDecisions(bench);
  return 0;
}

// =============================================================================
// Prescale and rule state over run restarts with events in flight
// =============================================================================

// Expected prescaled bit and accept of the always-firing trigger, from the
// datasheet's prescale and rule steps, for one prescale per bank and rule 0
class AlwaysBitModel {
 public:
  AlwaysBitModel(Bench& bench, const uint32_t prescale[2], uint32_t window, uint32_t limit)
      : bench_(bench), window_(window), limit_(limit) {
    prescale_[0] = prescale[0];
    prescale_[1] = prescale[1];
  }

  void step(const gv::EventResult& x, bool run_first) {
    if (run_first != x.run_first) fail(x, "run start", run_first, x.run_first);
    if (run_first || (have_bank_ && x.bank != bank_)) count_ = 0;
    have_bank_ = true;
    bank_ = x.bank;
    bool pass = false;
    const uint32_t p = prescale_[x.bank];
    if (p != 0) {
      if (count_ + 1 >= p) {
        pass = true;
        count_ = 0;
      } else {
        ++count_;
      }
    }
    if (run_first) history_.assign(256, true);
    uint32_t accepted = 0;
    for (uint32_t k = 0; k + 1 < window_ && k < history_.size(); ++k)
      if (history_[history_.size() - 1 - k]) ++accepted;
    const bool stop = pass && accepted >= limit_;
    const bool accept = pass && !stop;
    history_.push_back(accept);
    while (history_.size() > 256) history_.pop_front();
    if (((x.prescaled >> kAlwaysBit) & 1) != pass) fail(x, "prescaled bit 63", pass, (x.prescaled >> kAlwaysBit) & 1);
    if ((x.rule_flags & 1) != uint32_t(stop)) fail(x, "rule 0 flag", stop, x.rule_flags & 1);
    if (x.accept != accept) fail(x, "accept", accept, x.accept);
    if (pass) ++passes_;
    if (stop) ++stops_;
    ++events_;
  }

  uint64_t passes() const { return passes_; }
  uint64_t stops() const { return stops_; }
  uint64_t events() const { return events_; }

 private:
  void fail(const gv::EventResult& x, const char* what, uint64_t expected, uint64_t seen) {
    char text[200];
    std::snprintf(text, sizeof text, "model against the prescale and rule steps: event %u tag 0x%04x bank %d %s "
                  "expected %" PRIu64 " model %" PRIu64,
                  x.number, x.tag, x.bank, what, expected, seen);
    bench_.fail(text);
  }

  Bench&           bench_;
  uint32_t         prescale_[2] = {};
  uint32_t         window_ = 1;
  uint32_t         limit_ = 0;
  uint32_t         count_ = 0;
  bool             have_bank_ = false;
  int              bank_ = 0;
  std::deque<bool> history_;
  uint64_t         passes_ = 0, stops_ = 0, events_ = 0;
};

// The always-firing trigger and its prescale in both banks, accept mask and rule 0
void alwaysBitSetup(Bench& bench, const Ensemble& first, const Ensemble& second, const uint32_t prescale[2],
                    uint32_t rule) {
  resetFor(bench, 4);
  loadTables(bench, second);
  loadAlwaysTrigger(bench, prescale[1]);
  bench.write(gv::kRegBankSel, 1);
  loadTables(bench, first);
  loadAlwaysTrigger(bench, prescale[0]);
  configure(bench, 0, bench.options().latency, 0, 1ull << kAlwaysBit);
  if (bench.write(gv::kRegRule0, rule).err) bench.fail("stimulus error: rule 0 write refused");
}

int testEdgeRestart(Bench& bench) {
  const Options& o = bench.options();
  bench.setMaxCycles(2000000);
  const Ensemble ensemble = requireEnsemble(bench, o.ensemble);
  const uint32_t prescale[2] = {3, 3};
  alwaysBitSetup(bench, ensemble, ensemble, prescale, ruleWord(5, 2));
  AlwaysBitModel literal(bench, prescale, 5, 2);
  std::map<uint16_t, bool> first_of_run;
  bench.setResultHook([&](const gv::EventResult& x) { literal.step(x, first_of_run.count(x.tag) != 0); });
  EdgeScript script(bench, o.seed);
  uint16_t tag = 0x0FF0;
  auto events = [&](uint64_t from, int count, bool first) {
    for (int i = 0; i < count; ++i, ++tag) {
      if (i == 0 && first) first_of_run[tag] = true;
      script.event(from + 8 * uint64_t(i), tag, kSpreadSkew);
    }
  };

  // Run 1, disabled at the marker of its last event and enabled two edges
  // later with seven of its events in flight
  enableRun(bench, true);
  uint64_t b = bench.edge() + 20;
  events(b, 20, true);
  writeAtEdge(bench, gv::kRegCtrl, 0, b + 8 * 19);
  writeAtEdge(bench, gv::kRegCtrl, 1, b + 8 * 19 + 2);
  if (bench.model().eventsCounter() != 20) bench.fail("stimulus error: the marker at the run disable opened no event");

  // Run 2 starts with a tag out of sequence, which is not flagged
  tag = uint16_t(tag + 0x55);
  b = b + 8 * 20;
  events(b, 17, true);

  // Run 3: disabled between markers and enabled at a marker edge, whose marker
  // is idle, so the next marker is the first of the run
  writeAtEdge(bench, gv::kRegCtrl, 0, b + 8 * 16 + 3);
  const uint64_t idle = b + 8 * 16 + 9;
  bench.addMarker(idle, tag++);
  writeAtEdge(bench, gv::kRegCtrl, 1, idle);
  b = idle + 8;
  events(b, 25, true);

  // Run 4: enabled again while still enabled (CNT_CLR with RUN_EN 1), which is no run start
  writeAtEdge(bench, gv::kRegCtrl, 3, b + 8 * 10 + 4);
  b = b + 8 * 25;
  events(b, 12, false);
  bench.waitStimulus();
  quiet(bench);
  compareCounters(bench);
  printStats(bench);
  requireDecisions(bench);
  std::printf("always bit: %" PRIu64 " events, %" PRIu64 " prescale passes, %" PRIu64 " stopped by rule 0\n",
              literal.events(), literal.passes(), literal.stops());
  if (literal.events() != 20 + 17 + 25 + 12 || literal.stops() == 0) bench.fail("coverage: events or rule stops missing");
  return 0;
}

// =============================================================================
// Counter clear under degraded traffic
// =============================================================================

// CNT_CLR with RUN_EN 1 clears the counters only: the run goes on, the record
// event numbers go on, and LAST_TAG stays. The clears fall four edges after a
// marker, away from the edges at which the datasheet leaves the increment open.
int testEdgeCntClr(Bench& bench) {
  const Options& o = bench.options();
  TrafficConfig config = degradedTraffic(o);
  config.full_rate = 1.0;
  config.p_close_marker = 0;
  bench.setTrafficConfig(config);
  bench.setMaxCycles(budget(o.events, 16));
  bringUp(bench, kLatencyMin, false);
  bench.write(gv::kRegRule0, ruleWord(9, 5));
  Traffic& traffic = bench.traffic();

  // Clears under traffic, four edges after a marker, away from the edges at
  // which the datasheet leaves the lane flag and accept increments open
  traffic.setNextTag(0x0F01);
  traffic.start(bench.edge() + 20, o.events);
  const uint64_t phase = traffic.nextMarker() % 8;
  std::vector<uint32_t> lane_reads = {gv::kRegLaneCnt0 + 4 * gv::kCntAbsent, gv::kRegLaneCnt0 + 0x20 + 4 * gv::kCntCrc};
  if (kDenseBuild) {
    lane_reads.push_back(gv::kRegLaneCnt0 + gv::kLaneCntStride * 12 + 4 * gv::kCntCrc);
    lane_reads.push_back(gv::kRegLaneCnt0 + gv::kLaneCntStride * 15 + 4 * gv::kCntTag);
  }
  int clears = 0;
  while (traffic.running()) {
    bench.run(uint64_t(300 + bench.traffic().generated() % 97));
    uint64_t edge = bench.edge() + 3;
    while (edge % 8 != (phase + 4) % 8) ++edge;
    const ApbOp op = writeAtEdge(bench, gv::kRegCtrl, 3, edge);
    if (op.err) bench.fail("CTRL write refused");
    ++clears;
    bench.read(gv::kRegCtrl);
    for (uint32_t addr : lane_reads) bench.read(addr);
  }
  bench.waitStimulus();
  quiet(bench);
  expectCount(bench, gv::kRegLastTag, 0x10000u | traffic.lastTag(), "LAST_TAG after the clears");
  std::printf("counter clears under traffic: %d\n", clears);
  if (clears < 4) bench.fail("coverage: too few clears under traffic");
  compareCounters(bench);
  printStats(bench);
  requireDecisions(bench);
  return 0;
}

// =============================================================================
// Edges at which the lane counters step
// =============================================================================

// An orphan word, a truncating start and a rule 2 frame, each followed by a
// STRAY or TRUNC read one edge after the word, at the step edge two edges
// after it (both old value) or three edges after it (new value), and ABSENT
// read at T+27 of an event with a missing frame
int testEdgeCounterEdges(Bench& bench) {
  bench.setMaxCycles(2000000);
  literal_checks.collect = true;
  loadBothBanks(bench, kLatencyMin);
  EdgeScript script(bench, bench.options().seed);
  enableRun(bench, true);
  const uint32_t stride = gv::kLaneCntStride;
  const uint64_t step = gv::kWordCountDelay;
  for (int round = 0; round < 6; ++round) {
    const uint64_t after = uint64_t(1 + round % 3);
    const uint32_t stepped = after > step ? 1 : 0;
    const uint32_t before = uint32_t(round);

    // Orphan on lane 1
    uint64_t e = bench.edge() + 10;
    script.orphan(1, e);
    expectField(bench, readAtEdge(bench, gv::kRegLaneCnt0 + stride + 4 * gv::kCntStray, e + after), 0xFFFFFFFF,
                before + stepped, "lane 1 STRAY after an orphan word");

    // Truncating start on lane 2
    e = bench.edge() + 10;
    FramePlan partial;
    partial.words = 2;
    script.frame(e - 4, 2, partial);
    script.frame(e, 2, partial);
    FramePlan rest;
    rest.words = 1;
    rest.start_bit = false;
    for (int w = 0; w < gv::kFrameWords - 2; ++w) script.frame(e + 2 + uint64_t(w), 2, rest);
    expectField(bench, readAtEdge(bench, gv::kRegLaneCnt0 + 2 * stride + 4 * gv::kCntTrunc, e + after),
                0xFFFFFFFF, before + stepped, "lane 2 TRUNC after a truncating start");

    // Rule 2 frame on lane 3, tag of no open event, trailer at e + 7
    e = bench.edge() + 10;
    FramePlan stray;
    stray.tag = 0x5A5A;
    script.frame(e, 3, stray);
    expectField(bench, readAtEdge(bench, gv::kRegLaneCnt0 + 3 * stride + 4 * gv::kCntStray, e + 7 + after),
                0xFFFFFFFF, before + stepped, "lane 3 STRAY after a frame with an unknown tag");

    // Event with no frame on lane 4: ABSENT is read at T+27
    e = bench.edge() + 10;
    bench.addMarker(e, uint16_t(0x6000 + round));
    for (int l = 0; l < gv::kLanes; ++l) {
      if (l == 4) continue;
      FramePlan p;
      p.tag = uint16_t(0x6000 + round);
      p.start = kSpreadSkew[l];
      script.frame(e, l, p);
    }
    expectField(bench, readAtEdge(bench, gv::kRegLaneCnt0 + 4 * stride + 4 * gv::kCntAbsent, e + 27), 0xFFFFFFFF,
                uint32_t(round + 1), "lane 4 ABSENT at T+27");
    quiet(bench);
  }

  // EVENTS, MARKER_DROP and MARKER_IDLE read at the edge after the marker
  // (old value) and the edge after that (new value)
  for (int round = 0; round < 2; ++round) {
    const uint32_t late = uint32_t(round);
    const uint32_t events = bench.model().eventsCounter();
    uint64_t e = bench.edge() + 10;
    script.event(e, uint16_t(0x6100 + round), kSpreadSkew);
    expectField(bench, readAtEdge(bench, gv::kRegEvents, e + 1 + late), 0xFFFFFFFF, events + late,
                "EVENTS after a marker that opens an event");
    const uint32_t drops = bench.model().markerDrops();
    bench.addMarker(e + 4, 0x7777);
    expectField(bench, readAtEdge(bench, gv::kRegMarkerDrop, e + 5 + late), 0xFFFFFFFF, drops + late,
                "MARKER_DROP after a close marker");
    quiet(bench);
    enableRun(bench, false);
    const uint32_t idles = bench.model().markerIdles();
    e = bench.edge() + 10;
    bench.addMarker(e, 0x7778);
    expectField(bench, readAtEdge(bench, gv::kRegMarkerIdle, e + 1 + late), 0xFFFFFFFF, idles + late,
                "MARKER_IDLE after a marker with the run off");
    enableRun(bench, true);
  }

  // A clear at the edge after an isolated marker wins over its step, and a
  // clear at the marker edge itself comes before the step
  uint64_t m = bench.edge() + 10;
  script.event(m, 0x6200, kSpreadSkew);
  bench.addMarker(m + 3, 0x7777);
  writeAtEdge(bench, gv::kRegCtrl, 3, m + 1);
  quiet(bench);
  expectCount(bench, gv::kRegEvents, 0, "EVENTS cleared at the edge after the marker");
  expectCount(bench, gv::kRegMarkerDrop, 1, "MARKER_DROP after the clear");
  expectCount(bench, gv::kRegLastTag, 0x16200, "LAST_TAG after the clear");
  m = bench.edge() + 10;
  script.event(m, 0x6201, kSpreadSkew);
  writeAtEdge(bench, gv::kRegCtrl, 3, m);
  quiet(bench);
  expectCount(bench, gv::kRegEvents, 1, "EVENTS cleared at the marker edge");

  // CNT_CLR at the edge of a word, one edge after it and at its step edge:
  // only the clear at the step edge wins over the count of the word
  for (uint64_t at = 0; at <= step; ++at) {
    const uint32_t kept = at < step ? 1 : 0;
    uint64_t w = bench.edge() + 10;
    script.orphan(1, w);
    writeAtEdge(bench, gv::kRegCtrl, 3, w + at);
    quiet(bench);
    char what[96];
    std::snprintf(what, sizeof what, "lane 1 STRAY cleared %" PRIu64 " edges after an orphan word", at);
    expectCount(bench, gv::kRegLaneCnt0 + stride + 4 * gv::kCntStray, kept, what);

    w = bench.edge() + 10;
    FramePlan partial;
    partial.words = 2;
    script.frame(w - 4, 2, partial);
    script.frame(w, 2, partial);
    writeAtEdge(bench, gv::kRegCtrl, 3, w + at);
    quiet(bench);
    std::snprintf(what, sizeof what, "lane 2 TRUNC cleared %" PRIu64 " edges after a truncating start", at);
    expectCount(bench, gv::kRegLaneCnt0 + 2 * stride + 4 * gv::kCntTrunc, kept, what);

    w = bench.edge() + 10;
    FramePlan stray;
    stray.tag = 0x5A5A;
    script.frame(w - 7, 3, stray);
    writeAtEdge(bench, gv::kRegCtrl, 3, w + at);
    quiet(bench);
    std::snprintf(what, sizeof what, "lane 3 STRAY cleared %" PRIu64 " edges after the trailer of a rule 2 frame", at);
    expectCount(bench, gv::kRegLaneCnt0 + 3 * stride + 4 * gv::kCntStray, kept, what);
  }
  endCollecting(bench);
  compareCounters(bench);
  printStats(bench);
  requireDecisions(bench);
  return 0;
}

// =============================================================================
// Attribution at the edges of the window, the trailer limit and the read
// =============================================================================

struct ExpectFlags {
  bool     good = true;
  uint32_t nibble = 0;  // {skew, tag, crc, absent}
};

int testEdgeAlign(Bench& bench) {
  const Options& o = bench.options();
  bench.setMaxCycles(2000000);
  loadBothBanks(bench, kLatencyMin);
  EdgeScript script(bench, o.seed);
  // Expected flags per tag, one entry per event with that tag, in event order
  std::map<uint16_t, std::deque<std::array<ExpectFlags, gv::kLanes>>> expect;
  uint64_t checked = 0;
  bench.setResultHook([&](const gv::EventResult& x) {
    const auto found = expect.find(x.tag);
    if (found == expect.end() || found->second.empty()) return;
    const std::array<ExpectFlags, gv::kLanes> lanes = found->second.front();
    found->second.pop_front();
    for (int l = 0; l < gv::kLanes; ++l) {
      // A lane that the build does not receive is never good and never flagged
      ExpectFlags e = lanes[size_t(l)];
      if (l >= bench.receivedLanes()) e = ExpectFlags{false, 0};
      if (x.lane_good[l] != e.good || x.flags[l].nibble() != e.nibble) {
        char text[200];
        std::snprintf(text, sizeof text, "model against the attribution rules: tag 0x%04x lane %d good %d flags 0x%x, "
                      "the datasheet gives good %d flags 0x%x",
                      x.tag, l, int(x.lane_good[l]), x.flags[l].nibble(), int(e.good), e.nibble);
        bench.fail(text);
      }
    }
    ++checked;
  });
  const uint32_t kAbsent = 1, kCrc = 2, kTag = 4, kSkew = 8;
  auto flags = [](uint32_t nibble) {
    ExpectFlags e;
    e.good = nibble == 0;
    e.nibble = nibble;
    return e;
  };
  enableRun(bench, true);

  for (int round = 0; round < 3; ++round) {
    const uint16_t base_tag = uint16_t(0x2000 + 0x100 * round);

    // E1: window and trailer limits, an early frame and a truncated one
    const uint64_t t1 = bench.edge() + 30;
    const uint16_t tag1 = base_tag;
    bench.addMarker(t1, tag1);
    {
      FramePlan p;
      p.tag = tag1;
      p.start = 0;
      script.frame(t1, 0, p);
      p.start = 16;
      script.frame(t1, 1, p);
      p.gaps = 1;
      p.gap_word = 7;
      script.frame(t1, 2, p);
      p = FramePlan();
      p.tag = tag1;
      p.start = -1;
      script.frame(t1, 3, p);
      p.start = 17;
      script.frame(t1, 4, p);
      p.start = 9;
      p.gaps = 7;
      p.gap_word = 1 + round;
      script.frame(t1, 5, p);
      p.gaps = 8;
      script.frame(t1, 6, p);
      p = FramePlan();
      p.tag = tag1;
      p.start = 1;
      p.words = 3;
      script.frame(t1, 7, p);
      p.start = 4;
      p.words = gv::kFrameWords;
      script.frame(t1, 7, p);

      // Track lanes: the window end, one clock late, the trailer limit
      // passed by a gap, and a truncated frame
      p = FramePlan();
      p.tag = tag1;
      p.start = 16;
      script.frame(t1, 8, p);
      p.start = 17;
      script.frame(t1, 9, p);
      p.start = 9;
      p.gaps = 8;
      p.gap_word = 7 - round;
      script.frame(t1, 10, p);
      p = FramePlan();
      p.tag = tag1;
      p.start = 2;
      p.words = 5;
      script.frame(t1, 11, p);
      p.start = 7;
      p.words = gv::kFrameWords;
      script.frame(t1, 11, p);
    }
    expect[tag1].push_back({flags(0), flags(0), flags(kSkew), flags(kSkew), flags(kSkew), flags(0), flags(kSkew),
                            flags(0), flags(0), flags(kSkew), flags(kSkew), flags(0)});

    // E2: CRC, duplicate, wrong lane field, unknown tag, absent, orphans
    const uint64_t t2 = t1 + 48;
    const uint16_t tag2 = uint16_t(tag1 + 1);
    bench.addMarker(t2, tag2);
    {
      FramePlan p;
      p.tag = tag2;
      p.corrupt = true;
      script.frame(t2, 0, p);
      script.frame(t2, 1, p);
      p.corrupt = false;
      p.start = 8;
      script.frame(t2, 0, p);
      p.start = 0;
      script.frame(t2, 2, p);
      p.start = 8 + round;
      script.frame(t2, 2, p);
      // The lane field names an object lane, a track lane, and lane 6 as a
      // release 1.1 sender of lane 3 would
      const int object_fields[3] = {4, 11, 6};
      p.start = 3;
      p.lane_field = object_fields[round];
      script.frame(t2, 3, p);
      p.lane_field = -1;
      p.tag = uint16_t(tag2 + 5);
      script.frame(t2, 4, p);
      p.tag = tag2;
      script.orphan(6, t2 + 2);
      p.start = 3;
      script.frame(t2, 6, p);
      p.start = 16;
      p.start_bit = false;
      script.frame(t2, 7, p);

      // Track lanes: CRC, a duplicate, a lane field of another lane, none
      const int track_fields[3] = {9, 2, 12};
      p = FramePlan();
      p.tag = tag2;
      p.corrupt = true;
      script.frame(t2, 8, p);
      p.corrupt = false;
      p.start = 1;
      script.frame(t2, 9, p);
      p.start = 9 + round;
      script.frame(t2, 9, p);
      p.start = 5;
      p.lane_field = track_fields[round];
      script.frame(t2, 10, p);
    }
    expect[tag2].push_back({flags(0), flags(kCrc), flags(kTag), flags(kTag), flags(kTag), flags(kAbsent), flags(0),
                           flags(kAbsent), flags(kCrc), flags(kTag), flags(kTag), flags(kAbsent)});

    // E3 and E4 eight clocks apart: a late frame of E3 falls under rule 2 for
    // E4, an early frame of E4 is skew, and E4's tag before E4 opens is unknown
    const uint64_t t3 = t2 + 48;
    const uint64_t t4 = t3 + 8;
    const uint16_t tag3 = uint16_t(tag2 + 1);
    const uint16_t tag4 = uint16_t(tag3 + 1);
    bench.addMarker(t3, tag3);
    bench.addMarker(t4, tag4);
    {
      FramePlan p;
      p.tag = tag3;
      p.start = 16;
      p.gaps = 1;
      p.gap_word = 4;
      script.frame(t3, 0, p);
      p = FramePlan();
      p.tag = tag4;
      p.start = 17;
      script.frame(t4, 0, p);

      p = FramePlan();
      p.tag = tag4;
      p.start = -6;
      script.frame(t4, 1, p);
      p.tag = tag3;
      p.start = 10;
      script.frame(t3, 1, p);

      p = FramePlan();
      p.tag = tag4;
      p.start = 0;
      script.frame(t3, 2, p);
      p.tag = tag3;
      p.start = 8;
      script.frame(t3, 2, p);
      p.tag = tag4;
      p.start = 8;
      script.frame(t4, 2, p);

      for (int l = 3; l < gv::kLanes; ++l) {
        p = FramePlan();
        p.tag = tag3;
        p.start = l == 7 ? 16 : l;
        script.frame(t3, l, p);
        p.tag = tag4;
        p.start = l == 7 ? 16 : l;
        script.frame(t4, l, p);
      }
    }
    expect[tag3].push_back({flags(kSkew), flags(0), flags(kTag), flags(0), flags(0), flags(0), flags(0), flags(0)});
    expect[tag4].push_back(
        {flags(kSkew | kTag), flags(kSkew), flags(0), flags(0), flags(0), flags(0), flags(0), flags(0)});

    // E5 and E6 with one tag: the oldest open event takes each frame. A frame
    // for E6 inside E5's window is a duplicate for E5 and leaves E6 absent.
    const uint64_t t5 = t4 + 56;
    const uint64_t t6 = t5 + 8;
    const uint16_t tag5 = uint16_t(tag4 + 1);
    bench.addMarker(t5, tag5);
    bench.addMarker(t6, tag5);
    {
      for (int l = 0; l < gv::kLanes; ++l) {
        FramePlan p;
        p.tag = tag5;
        p.start = l == 4 ? 0 : l;
        script.frame(t5, l, p);
        p.start = l == 4 ? 0 : 9 + (l % 4);
        script.frame(t6, l, p);
      }
    }
    std::array<ExpectFlags, gv::kLanes> first5, second5;
    for (int l = 0; l < gv::kLanes; ++l) {
      first5[size_t(l)] = flags(l == 4 ? kTag : 0);
      second5[size_t(l)] = flags(l == 4 ? kAbsent : 0);
    }
    expect[tag5].push_back(first5);
    expect[tag5].push_back(second5);
    while (bench.edge() < t6 + 80) bench.tick();
    expect.clear();
  }
  quiet(bench);
  compareCounters(bench);
  printStats(bench);
  requireDecisions(bench);
  std::printf("events checked against the attribution rules: %" PRIu64 "\n", checked);
  if (checked != 3 * 6) bench.fail("coverage: not every scripted event was checked");
  return 0;
}

// =============================================================================
// Objects at the limits of the sort and the features
// =============================================================================

// Scripted events with ties in pT, invalid objects above valid ones, saturated
// sums, delta-phi across the wrap and at half a turn, delta-eta at its
// extremes, and the worked examples of the mass code
int testEdgeObjects(Bench& bench) {
  bench.setMaxCycles(2000000);
  loadBothBanks(bench, kLatencyMin);
  EdgeScript script(bench, bench.options().seed);
  const bool pairwise = bench.model().config().pairwise_en;
  enableRun(bench, true);

  struct Check {
    int      feature;
    bool     valid;
    uint16_t key;
  };
  std::map<uint16_t, std::vector<Check>> checks;
  std::map<uint16_t, std::vector<std::pair<int, int>>> leads;  // leading object, slot
  uint64_t checked = 0;
  bench.setResultHook([&](const gv::EventResult& x) {
    for (const Check& c : checks[x.tag]) {
      const gv::Feature& f = x.feat[c.feature];
      if (f.valid != c.valid || f.key != c.key) {
        char text[200];
        std::snprintf(text, sizeof text, "model against the feature rules: tag 0x%04x entry %d valid %d key 0x%04x, "
                      "the datasheet gives valid %d key 0x%04x",
                      x.tag, c.feature, int(f.valid), f.key, int(c.valid), c.key);
        bench.fail(text);
      }
      ++checked;
    }
    for (const auto& lead : leads[x.tag]) {
      if (x.lead[lead.first].slot != lead.second) {
        char text[160];
        std::snprintf(text, sizeof text, "model against the sort rules: tag 0x%04x leading object %d is slot %d, "
                      "the datasheet gives slot %d",
                      x.tag, lead.first, x.lead[lead.first].slot, lead.second);
        bench.fail(text);
      }
      ++checked;
    }
  });

  auto word = [](bool present, int type, uint16_t pt, int eta, uint16_t phi) {
    return gv::objectWord(present, type, pt, eta, phi, 0x1234);
  };
  auto send = [&](uint64_t marker, uint16_t tag, const uint64_t* slots, uint32_t corrupt_lanes) {
    bench.addMarker(marker, tag);
    for (int l = 0; l < gv::kLanes; ++l) {
      FramePlan p;
      p.tag = tag;
      p.start = kSpreadSkew[l];
      p.corrupt = (corrupt_lanes >> l) & 1;
      script.frame(marker, l, p, slots);
    }
  };
  auto pairKey = [&](bool valid, uint16_t key) -> std::pair<bool, uint16_t> {
    return {valid && pairwise, uint16_t(valid && pairwise ? key : 0)};
  };
  auto addPair = [&](uint16_t tag, int pair, uint16_t deta, uint16_t dphi, uint16_t mass) {
    const auto d = pairKey(true, deta), p = pairKey(true, dphi), m = pairKey(true, mass);
    checks[tag].push_back({56 + 3 * pair, d.first, d.second});
    checks[tag].push_back({57 + 3 * pair, p.first, p.second});
    checks[tag].push_back({58 + 3 * pair, m.first, m.second});
  };

  uint16_t tag = 0x3000;
  uint64_t marker = bench.edge() + 20;
  for (int round = 0; round < 4; ++round) {
    uint64_t slots[gv::kSlots];

    // Sixteen jets of one pT: the lower slot leads. One jet of higher pT has
    // the e/gamma type and one is not present, so neither is valid.
    for (int s = 0; s < gv::kSlots; ++s) slots[s] = 0;
    for (int j = 0; j < 16; ++j) slots[j] = word(true, 1, 100, 10 * j, uint16_t(100 * j));
    slots[5] = word(true, 2, 9000, 0, 0);
    slots[6] = word(false, 1, 9000, 0, 0);
    send(marker, tag, slots, 0);
    leads[tag] = {{0, 0}, {1, 1}, {2, 2}, {3, 3}};
    checks[tag] = {{40, true, 14}, {41, true, 0}, {52, true, 400}, {53, true, 0}, {16, false, 0}};
    ++tag;
    marker += 8;

    // Saturated HT and lepton sum, a valid jet of pT 0 ahead of invalid ones
    for (int s = 0; s < gv::kSlots; ++s) slots[s] = word(false, 0, 500, 0, 0);
    for (int j = 0; j < 4; ++j) slots[10 + j] = word(true, 1, 65535, -2048 + j, 0);
    slots[2] = word(true, 1, 0, 0, 0);
    slots[3] = word(true, 3, 60000, 0, 0);
    slots[16] = word(true, 2, 65535, 0, 0);
    slots[32] = word(true, 3, 2, 0, 0);
    for (int k = 0; k < 8; ++k) slots[48 + k] = word(true, 5, uint16_t(1000 * k + 1), 0, uint16_t(4095 - k));
    send(marker, tag, slots, 0);
    leads[tag] = {{0, 10}, {3, 13}, {4, 16}, {6, 32}};
    checks[tag] = {{40, true, 5},  {41, true, 1},  {42, true, 1}, {43, true, 0},  {52, true, 65535},
                   {53, true, 65535}, {44 + 2, true, 2001}, {54, true, 4093}, {55, true, 4092}, {1, true, 0}};
    ++tag;
    marker += 8;

    // Pairs: across the phi wrap, half a turn with delta-eta 4095, and the
    // worked examples of the mass code on e/gamma, muon and tau pairs
    for (int s = 0; s < gv::kSlots; ++s) slots[s] = 0;
    slots[0] = word(true, 1, 65535, -2048, 4095);
    slots[1] = word(true, 1, 65535, 2047, 1);
    slots[2] = word(true, 1, 65535, 2047, 2047);
    slots[16] = word(true, 2, 9, 100, 7);
    slots[17] = word(true, 2, 9, 100, 8);
    slots[32] = word(true, 3, 40, -5, 4000);
    slots[33] = word(true, 3, 25, -5, 4000 - 2048);
    slots[40] = word(true, 4, 1, 0, 0);
    slots[41] = word(true, 4, 1, 1, 0);
    send(marker, tag, slots, 0);
    leads[tag] = {{0, 0}, {1, 1}, {2, 2}, {4, 16}, {5, 17}, {6, 32}, {7, 33}, {8, 40}, {9, 41}};
    checks[tag] = {{1, true, gv::etaKey(uint16_t(-2048 & 0xFFF))}, {5, true, gv::etaKey(2047)}};
    checks[tag].push_back({56, pairwise, uint16_t(pairwise ? 4095 : 0)});
    checks[tag].push_back({57, pairwise, uint16_t(pairwise ? 2 : 0)});
    addPair(tag, 1, 4095, 2048, 0xEE1C);
    addPair(tag, 6, 0, 1, 0x671F);
    addPair(tag, 7, 0, 2048, 0x97E8);
    addPair(tag, 8, 1, 0, 0x6000);
    ++tag;
    marker += 8;

    // Every object absent, then every jet on lanes with a CRC error
    for (int s = 0; s < gv::kSlots; ++s) slots[s] = word(false, gv::slotType(s), 700, 0, 0);
    send(marker, tag, slots, 0);
    checks[tag] = {{0, false, 0}, {40, true, 0}, {44, false, 0}, {52, true, 0}, {53, true, 0}, {54, false, 0}};
    ++tag;
    marker += 8;
    for (int s = 0; s < gv::kSlots; ++s) slots[s] = word(true, gv::slotType(s), uint16_t(50 + s), 0, 0);
    send(marker, tag, slots, 0x07);
    checks[tag] = {{40, true, 0}, {41, true, 11}, {0, false, 0}, {16, true, 50 + 31}};
    leads[tag] = {{4, 31}, {5, 30}};
    ++tag;
    marker += 8 + 8 * uint64_t(round);
  }
  bench.waitStimulus();
  quiet(bench);
  compareCounters(bench);
  printStats(bench);
  requireDecisions(bench);
  std::printf("feature and sort values checked against the datasheet: %" PRIu64 "\n", checked);
  if (checked == 0) bench.fail("coverage: no value checked");
  return 0;
}

// =============================================================================
// Prescale counters and a rule window over swaps, cancels and corrupt tags
// =============================================================================

int testEdgePrescaleSwap(Bench& bench) {
  const Options& o = bench.options();
  bench.setTrafficConfig(physicsTraffic());
  bench.setMaxCycles(2000000);
  SwapTest t(bench);
  const Ensemble first = requireEnsemble(bench, o.ensemble);
  const Ensemble second = requireEnsemble(bench, o.ensemble2.empty() ? o.ensemble : o.ensemble2);
  const uint32_t prescale[2] = {3, 4};
  alwaysBitSetup(bench, first, second, prescale, ruleWord(7, 2));
  t.planSteady();
  AlwaysBitModel literal(bench, prescale, 7, 2);
  bool run_first = true;
  bench.setResultHook([&](const gv::EventResult& x) {
    t.checkBank(x);
    literal.step(x, run_first);
    run_first = false;
  });
  Traffic& traffic = bench.traffic();
  enableRun(bench, true);
  t.startTraffic();
  t.runEvents(23);

  // Swap under traffic, then back, with host accesses at the commit edge: a
  // refused run-constant write or a STATUS read there, then the edges after
  for (int s = 0; s < 2; ++s) {
    const uint16_t tag = uint16_t(traffic.lastTag() + 5 + s);
    const int old_bank = t.model().bankSel();
    t.planSwap(tag);
    t.arm(tag, true);
    const uint64_t commit = t.markerEdgeOf(uint16_t(tag + 1)) + 1;
    if (s == 0) {
      expectRefused(bench, writeAtEdge(bench, gv::kRegBankSel, uint32_t(1 - old_bank), commit), true,
                    "BANK_SEL write at the commit edge during the run");
      expectRefused(bench, t.tableAccessAt(commit + 1, false, t.randomAddr(), 0), true,
                    "table read set up at the edge after the commit, while old-bank events drain");
    } else {
      expectField(bench, readAtEdge(bench, gv::kRegStatus, commit), 0x1C, 0x18 | (uint32_t(old_bank) << 2),
                  "STATUS at the commit edge");
      expectField(bench, readAtEdge(bench, gv::kRegSwapStatus, commit + 2), 0x7, 0x6,
                  "SWAP_STATUS two edges after the commit");
    }
    expectCount(bench, gv::kRegBankSel, uint32_t(1 - old_bank), "BANK_SEL after the commit");
    t.waitCommit();
    t.waitDrain();
    t.runEvents(13);
  }

  // Cancel at the marker edge of the armed tag: that event alone takes the
  // new bank, so the counters clear at it and again at the event after it
  {
    const uint16_t tag = uint16_t(traffic.lastTag() + 4);
    t.planSwap(tag);
    t.plan().extra_new.insert(tag);
    t.plan().tag = uint16_t(tag ^ 0x8000);
    t.arm(tag, true);
    const uint64_t m = t.markerEdgeOf(tag);
    if (t.writeAt(m + 1, gv::kRegSwapCtrl, t.swapCommand(0, false, true)).err) bench.fail("late cancel refused");
    t.waitDrain();
    t.runEvents(11);
  }

  // One corrupt tag in the new half while armed, then the swap
  {
    const uint16_t tag = uint16_t(traffic.lastTag() + 200);
    const uint16_t corrupt = uint16_t(tag + 9);
    t.planSwap(tag);
    t.plan().extra_new.insert(corrupt);
    t.arm(tag, true);
    traffic.stop();
    bench.waitStimulus();
    uint16_t real = uint16_t(traffic.lastTag() + 1);
    sendChunk(bench, real, 7);
    sendChunk(bench, corrupt, 1);
    real = uint16_t(real + 7);
    sendChunk(bench, real, int(uint16_t(tag - real)) + 20);
    t.waitCommit();
    bench.waitStimulus();
    t.waitDrain();
  }
  t.finish();
  std::printf("always bit: %" PRIu64 " events, %" PRIu64 " prescale passes, %" PRIu64 " stopped by rule 0\n",
              literal.events(), literal.passes(), literal.stops());
  if (literal.stops() == 0) bench.fail("coverage: rule 0 never stopped a candidate");
  return 0;
}

// =============================================================================
// Register map and window refusals under traffic
// =============================================================================

int testEdgeApbMap(Bench& bench) {
  const Options& o = bench.options();
  bench.setTrafficConfig(physicsTraffic());
  bench.setMaxCycles(budget(o.events, 8) + 600000);
  bringUp(bench, kLatencyMin, false);
  bench.traffic().start(bench.edge() + 20, 1000000);
  const bool spy = bench.model().config().spy_en;

  // Every word address of the register space, read. Reads are checked by the model.
  uint32_t served = 0;
  for (uint32_t addr = 0; addr < 0x1000; addr += 4) {
    const ApbOp op = bench.read(addr);
    if (!op.err) ++served;
  }
  // 0x000 to 0x01C, masks, rules, 0x040 to 0x04C, DAQ, 0x060 to 0x068, 0x100 to 0x108, lanes, RATE, and
  // SPY_PAGE in the 12-lane input
  const uint32_t mapped =
      8 + 4 + 4 + 4 + 3 + 3 + 3 + kPortLanes * gv::kLaneCounters + gv::kTriggers + (kDenseBuild ? 1 : 0);
  if (served != mapped) {
    char text[96];
    std::snprintf(text, sizeof text, "register reads served %u, the register map has %u", served, mapped);
    bench.fail(text);
  }

  // Lanes 12 to 15 and SPY_PAGE exist in the 12-lane input only, and the
  // words after the last counter block are unmapped in every build
  const uint32_t last_block = gv::kRegLaneCnt0 + gv::kLaneCntStride * 15;
  expectRefused(bench, bench.read(last_block - gv::kLaneCntStride * 3), !kDenseBuild, "ABSENT counter of lane 12");
  expectRefused(bench, bench.read(last_block + 0x14), !kDenseBuild, "TRUNC counter of lane 15");
  expectRefused(bench, bench.read(last_block + 0x18), true, "word after the TRUNC counter of lane 15");
  expectRefused(bench, bench.read(last_block + 0x1C), true, "last word before RATE 0");
  const ApbOp page = bench.read(gv::kRegSpyPage);
  expectRefused(bench, page, !kDenseBuild, "SPY_PAGE read");
  if (kDenseBuild) expectField(bench, page, 0xFFFFFFFF, 0, "SPY_PAGE while the spy runs");

  // Writes to every register that is not plainly writable, all refused
  // during the run (run constants included)
  const uint32_t writable[] = {gv::kRegCtrl, gv::kRegSwapCtrl, gv::kRegBoundary, gv::kRegSpyCtrl, gv::kRegDaqWater};
  for (uint32_t addr = 0; addr < 0x1000; addr += 4) {
    bool skip = false;
    for (uint32_t w : writable) skip = skip || addr == w;
    if (skip) continue;
    const ApbOp op = bench.write(addr, uint32_t(addr * 0x9E3779B9u));
    expectRefused(bench, op, true, "write of a read-only, unmapped or run-constant register during a run");
  }

  // Misaligned accesses, strobes, reads with PSTRB 0 and the unmapped ranges
  const uint32_t misaligned[] = {0x001, 0x002, 0x003, 0x00D, 0x041, 0x403, window::wide(window::kBaseScore) + 2,
                                 window::kLaneBase + 1, window::node(1, 3, 17, 1) + 3, gv::kSpyBase + 1};
  for (uint32_t addr : misaligned) {
    expectRefused(bench, bench.read(addr), true, "misaligned read");
    if (addr != gv::kRegSwapCtrl + 1) expectRefused(bench, bench.write(addr, 0x12345678), true, "misaligned write");
  }
  const uint32_t strobes[] = {0x0, 0x1, 0x3, 0x7, 0xE, 0x8};
  for (uint32_t strb : strobes) {
    expectRefused(bench, bench.write(gv::kRegBoundary, 0x1000 + strb, strb), true, "BOUNDARY write with PSTRB not 0xF");
    expectRefused(bench, bench.write(gv::kRegDaqWater, 0x0410, strb), true, "DAQ_WATER write with PSTRB not 0xF");
  }
  expectCount(bench, gv::kRegBoundary, 0, "BOUNDARY after refused writes");
  expectCount(bench, gv::kRegDaqWater, gv::kDaqWaterReset, "DAQ_WATER after refused writes");
  {
    ApbOp op;
    op.addr = gv::kRegId;
    op.strb = 0;
    const ApbOp done = bench.transfer(op);
    expectField(bench, done, 0xFFFFFFFF, gv::kIdValue, "ID read with PSTRB 0");
  }
  const uint32_t unmapped[] = {0x01000, 0x0FFFC, 0x08000, 0x0A5A4};
  for (uint32_t addr : unmapped) {
    expectRefused(bench, bench.read(addr), true, "read outside the address map");
    expectRefused(bench, bench.write(addr, 1), true, "write outside the address map");
  }

  // Table window holes, read and written: the range below the model-wide
  // tables, model-wide words not listed, heap index 63 of the first and last
  // tree, and offsets 1281 to 2047 of the first and last lane block
  const int lanes = bench.model().config().tree_lanes;
  std::vector<uint32_t> holes = {0x10000, 0x10004, 0x1FFFC, 0x20000, 0x2A5A4, 0x2FFFC};
  const uint32_t wide_holes[] = {0xC004, 0xC03F, 0xC0C0, 0xC0FF, 0xC103, 0xC1FF, 0xC240, 0xC2FF,
                                 0xC308, 0xC3FF, 0xCFFF, 0xFFFF};
  for (uint32_t word : wide_holes) holes.push_back(window::wide(word));
  for (int lane : {0, lanes - 1}) {
    for (int tree : {0, 7}) {
      holes.push_back(window::node(lane, tree, 63, 0));
      holes.push_back(window::node(lane, tree, 63, 1));
    }
    const uint32_t offsets[] = {1281, 1282, 1500, 1792, 2046, 2047};
    for (uint32_t offset : offsets) holes.push_back(window::lane(lane, offset));
  }
  if (lanes < 32) {
    holes.push_back(window::lane(lanes, 0));
    holes.push_back(window::lane(lanes, window::kLeafOffset));
    holes.push_back(window::lane(31, window::kClassOffset));
  }
  for (uint32_t addr : holes) {
    expectRefused(bench, bench.read(addr), true, "read of a table window hole");
    expectRefused(bench, bench.write(addr, 0xFFFFFFFF), true, "write of a table window hole");
  }

  // Words at both ends of the lane blocks and the model-wide tables, served
  const uint32_t mapped_words[] = {window::lane(0, 0),
                                   window::node(0, 0, 62, 1),
                                   window::node(0, 7, 62, 1),
                                   window::leafRow(0, 0, 0),
                                   window::leafRow(0, 7, 31),
                                   window::classWord(0),
                                   window::lane(lanes - 1, 0),
                                   window::node(lanes - 1, 7, 62, 1),
                                   window::leafRow(lanes - 1, 7, 31),
                                   window::classWord(lanes - 1),
                                   0x5A5A4,
                                   window::wide(window::kBaseScore),
                                   window::wide(window::kBaseScore + 3),
                                   window::wide(window::kCut + 127),
                                   window::wide(window::kTrigger + 4 * 63 + 2),
                                   window::wide(window::kPrescale + 63),
                                   window::wide(window::kTrackParams),
                                   window::wide(window::kTrackParams + 7)};
  for (uint32_t addr : mapped_words) expectRefused(bench, bench.read(addr), false, "read of a table window word");

  // Spy window while running, and written, up to the end of the address space
  const uint32_t spy_words[] = {gv::kSpyBase, 0xC0000, 0xE0000, 0xFFFFC};
  for (uint32_t addr : spy_words) {
    expectRefused(bench, bench.read(addr), true, "spy read while not frozen");
    expectRefused(bench, bench.write(addr, 1), true, "spy write");
  }
  if (!spy) {
    expectRefused(bench, bench.write(gv::kRegSpyCtrl, 1), true, "SPY_CTRL write without the spy buffer");
    expectCount(bench, gv::kRegSpyStatus, 0, "SPY_STATUS without the spy buffer");
  }

  // BUILD, and the unused bits of a class word and a base score in the window
  const gv::BuildConfig& config = bench.model().config();
  const uint32_t build = uint32_t(config.tree_lanes) | (uint32_t(config.pairwise_en) << 8) |
                         (uint32_t(config.spy_en) << 9) | (uint32_t(config.multiclass_en) << 10) |
                         (uint32_t(config.track_en) << 11) | (uint32_t(config.obj_lanes == 12) << 12) |
                         (uint32_t(kLatencyMin) << 16) | (0x13u << 24);
  expectCount(bench, gv::kRegBuild, build, "BUILD");
  const uint32_t class_word = window::classWord(0);
  const uint32_t base_one = window::wide(window::kBaseScore + 1);
  expectRefused(bench, bench.write(class_word, 0xFFFFFFFF), false, "class word write");
  expectRefused(bench, bench.write(base_one, 0xFFFFFFFF), false, "base score 1 write");
  expectCount(bench, class_word, config.multiclass_en ? 0xFFFF : 0, "class word with every bit written");
  expectCount(bench, base_one, config.multiclass_en ? 0xFFFFFF : 0, "base score 1 with every bit written");

  // Track words of the window bank with every bit written: the fields alone
  // stay, and nothing without track lanes
  const uint32_t selection = window::wide(window::kTrackParams);
  const uint32_t last_window = window::wide(window::kTrackParams + 7);
  expectRefused(bench, bench.write(selection, 0xFFFFFFFF), false, "track selection write");
  expectRefused(bench, bench.write(last_window, 0xFFFFFFFF), false, "association window 3 write");
  expectCount(bench, selection, config.track_en ? 0x03FF0077 : 0, "track selection with every bit written");
  expectCount(bench, last_window, config.track_en ? 0xFFF : 0, "association window 3 with every bit written");

  // Registers unchanged: the run goes on with its constants
  expectCount(bench, gv::kRegLatency, kLatencyMin, "LATENCY after refused writes");
  expectCount(bench, gv::kRegBankSel, 1, "BANK_SEL after refused writes");
  expectField(bench, bench.read(gv::kRegCtrl), 0xFFFFFFFF, 1, "CTRL after refused writes");
  expectCount(bench, gv::kRegId, gv::kIdValue, "ID after refused writes");
  bench.traffic().stop();
  bench.drain();
  compareCounters(bench);
  printStats(bench);
  requireDecisions(bench);
  return 0;
}

// =============================================================================
// Reads with a new PWDATA at every clock
// =============================================================================

int testEdgeApbRead(Bench& bench) {
  const Options& o = bench.options();
  bench.setTrafficConfig(physicsTraffic());
  bench.setMaxCycles(300000);
  std::vector<ApbOp> log;
  bench.logApb(&log);

  // ID read set up at the first edge after reset
  resetFor(bench, 4);
  const uint64_t first = bench.edge();
  const ApbOp id = bench.read(gv::kRegId);
  if (id.edge != first + 1) bench.fail("stimulus error: the ID read was not set up at the first edge after reset");
  expectField(bench, id, 0xFFFFFFFF, gv::kIdValue, "ID read set up at the first edge after reset");

  // Bank 1 loaded and read back, then run
  const Ensemble ensemble = requireEnsemble(bench, o.ensemble);
  loadTables(bench, ensemble);
  readBack(bench, ensemble, 64, o.seed);
  configure(bench, 1, o.latency, ensemble.veto_mask, ensemble.accept_mask);
  enableRun(bench, true);
  bench.traffic().start(bench.edge() + 20, 1000000);

  // Register space under traffic, checked by the model
  for (uint32_t addr = 0; addr < 0x200; addr += 4) bench.read(addr);
  const uint32_t more_registers[] = {gv::kRegLaneCnt0, gv::kRegLaneCnt0 + 0x14, gv::kRegRate0, gv::kRegRate0 + 252};
  for (uint32_t addr : more_registers) bench.read(addr);
  expectRefused(bench, bench.read(0x001), true, "misaligned register read");
  expectRefused(bench, bench.read(0x0FFFC), true, "read outside the address map");
  expectCount(bench, gv::kRegLatency, uint32_t(o.latency), "LATENCY");
  expectCount(bench, gv::kRegBankSel, 1, "BANK_SEL");
  expectCount(bench, gv::kRegCtrl, 1, "CTRL");

  // Words of the window bank (bank 0) written one by one, then read back to back
  const int lanes = bench.model().config().tree_lanes;
  std::vector<uint32_t> node_words;
  std::vector<uint32_t> other_words;
  for (int lane : {0, lanes / 2, lanes - 1}) {
    for (int tree : {0, 7}) {
      for (uint32_t heap : {0u, 6u, 7u, 62u}) {
        node_words.push_back(window::node(lane, tree, heap, 0));
        node_words.push_back(window::node(lane, tree, heap, 1));
      }
      other_words.push_back(window::leafRow(lane, tree, 0));
      other_words.push_back(window::leafRow(lane, tree, 31));
    }
    other_words.push_back(window::classWord(lane));
  }
  const uint32_t wide_words[] = {window::kBaseScore,   window::kBaseScore + 3,   window::kCut,
                                 window::kCut + 127,   window::kTrigger,         window::kTrigger + 254,
                                 window::kPrescale,    window::kPrescale + 63,   window::kTrackParams,
                                 window::kTrackParams + 7};
  for (uint32_t word : wide_words) other_words.push_back(window::wide(word));

  Random random(o.seed * 977 + 3);
  std::map<uint32_t, uint32_t> written;
  for (const auto* words : {&node_words, &other_words}) {
    for (uint32_t addr : *words) {
      const uint32_t data = uint32_t(random.bits());
      expectRefused(bench, bench.write(addr, data), false, "table word write");
      written[addr] = data;
    }
  }
  for (const auto* words : {&node_words, &other_words}) {
    for (uint32_t addr : *words) {
      ApbOp op;
      op.addr = addr;
      bench.queue(op);
    }
  }
  bench.waitApb();

  // Node words and leaf rows keep every written bit
  for (size_t i = 0; i < node_words.size(); ++i) {
    const uint32_t addr = node_words[i];
    const uint32_t mask = i % 2 == 0 ? window::kSplitMask : window::kThresholdMask;
    expectField(bench, bench.read(addr), 0xFFFFFFFF, written[addr] & mask, "node word read back");
  }
  const uint32_t leaf = window::leafRow(lanes - 1, 7, 31);
  expectField(bench, bench.read(leaf), 0xFFFFFFFF, written[leaf], "leaf row read back");

  // Table window holes
  const uint32_t holes[] = {0x10000, 0x2FFFC, window::node(0, 0, 63, 0), window::lane(lanes - 1, 1281),
                            window::wide(0xC004)};
  for (uint32_t addr : holes) expectRefused(bench, bench.read(addr), true, "read of a table window hole");

  // Spy words of a frozen buffer, and its refusals
  while (bench.stats().events < 40) bench.tick();
  expectRefused(bench, bench.read(gv::kSpyBase), true, "spy read while capturing");
  spyCtrl(bench, 1, false);
  waitFrozen(bench);
  const int held = int(bench.model().readout().spyHeld());
  readEntries(bench, {0, held / 2, held - 1});
  spyRefusals(bench);
  spyCtrl(bench, 2, false);

  // Reads of each kind, and the wait states of the window and spy reads
  uint64_t reads[3] = {}, waited[3] = {}, refused[3] = {};
  for (const ApbOp& op : log) {
    if (op.write) continue;
    const int kind = op.addr < window::kBase ? 0 : op.addr < gv::kSpyBase ? 1 : 2;
    ++reads[kind];
    if (op.waits > 0) ++waited[kind];
    if (op.err) ++refused[kind];
  }
  bench.logApb(nullptr);
  const char* kinds[] = {"register", "table", "spy"};
  for (int kind = 0; kind < 3; ++kind) {
    std::printf("%s reads %" PRIu64 ", with wait states %" PRIu64 ", refused %" PRIu64 "\n", kinds[kind], reads[kind],
                waited[kind], refused[kind]);
    if (reads[kind] == refused[kind] || refused[kind] == 0)
      bench.fail("coverage: a kind of read was never served or never refused");
  }
  if (waited[1] == 0 || waited[2] == 0) bench.fail("coverage: no table or spy read with wait states");

  bench.traffic().stop();
  bench.drain();
  compareCounters(bench);
  printStats(bench);
  requireDecisions(bench);
  return 0;
}

// =============================================================================
// Spy buffer under degraded traffic
// =============================================================================

int testEdgeSpyDegraded(Bench& bench) {
  const Options& o = bench.options();
  bench.setTrafficConfig(degradedTraffic(o));
  bench.setMaxCycles(3000000);
  bringUp(bench, o.latency, false);
  const gv::Readout& readout = bench.model().readout();
  std::map<uint32_t, gv::EventResult> bad;
  bench.setResultHook([&](const gv::EventResult& x) {
    for (int l = 0; l < kPortLanes; ++l)
      if (!x.lane_good[l]) {
        bad[x.number] = x;
        break;
      }
  });
  bench.traffic().start(bench.edge() + 20, 1000000);
  while (bench.stats().events < uint64_t(gv::kSpyEntries + 300)) bench.tick();

  const uint64_t freeze = bench.edge() + 5;
  writeAtEdge(bench, gv::kRegSpyCtrl, 1, freeze);
  waitFrozen(bench);
  // The two pages of the 12-lane input take twice the reads, so a sample of
  // its entries is read whole
  readEntries(bench, kDenseBuild ? sampleHeld(bench, o.spy_entries > 0 ? o.spy_entries : 64, o.seed) : allHeld(bench));

  // Words of a lane that is not good read as zero, the flags word as in the record
  const uint32_t captured = readout.spyCaptured();
  const uint32_t held = readout.spyHeld();
  const uint32_t oldest = captured - held;
  uint64_t zero_checked = 0;
  for (uint32_t n = oldest; n < captured; ++n) {
    // Event numbers count from reset like the spy entries, since there was no release
    const auto found = bad.find(n);
    if (found == bad.end()) continue;
    const gv::EventResult& x = found->second;
    const uint32_t entry = n % uint32_t(gv::kSpyEntries);
    const uint32_t at = gv::kSpyBase + gv::kSpyStride * entry;

    // Page 0 holds slots 0 to 55 and the tracks, page 1 of the 12-lane input
    // slots 56 to 95
    std::vector<uint32_t> page_words[2];
    for (int l = 0; l < kPortLanes; ++l) {
      if (x.lane_good[l]) continue;
      if (trackLane(l)) {
        const uint32_t first = uint32_t(gv::kSpyWordTrack0 + 2 * gv::kObjWords * (l - gv::kTrackLane0));
        for (int w = 0; w < 2 * gv::kObjWords; ++w) page_words[0].push_back(first + uint32_t(w));
        continue;
      }
      for (int w = 0; w < kLaneWords; ++w) {
        const int slot = kLaneWords * objLaneOf(l) + w;
        const int page = slot < gv::kSlots ? 0 : 1;
        const uint32_t word = uint32_t(2 * (slot - page * gv::kSlots));
        page_words[page].push_back(word);
        page_words[page].push_back(word + 1);
      }
    }
    for (int page = 0; page < 2; ++page) {
      if (page_words[page].empty()) continue;
      if (kDenseBuild)
        expectRefused(bench, bench.write(gv::kRegSpyPage, uint32_t(page)), false, "SPY_PAGE write while frozen");
      for (uint32_t word : page_words[page]) {
        const ApbOp op = bench.read(at + 4 * word);
        expectField(bench, op, 0xFFFFFFFF, 0,
                    word >= uint32_t(gv::kSpyWordTrack0) && page == 0 ? "spy track word of a lane that is not good"
                                                                     : "spy object word of a lane that is not good");
        ++zero_checked;
      }
    }
    if (kDenseBuild) bench.write(gv::kRegSpyPage, 0);
    const ApbOp flags = bench.read(at + 4 * gv::kSpyWordFlags);
    expectField(bench, flags, 0xFFFFFFFF, x.lane_flag_word(), "spy lane flags word");
    const ApbOp track_flags = bench.read(at + 4 * gv::kSpyWordTrackFlags);
    expectField(bench, track_flags, 0xFFFFFFFF, x.track_flag_word() | (x.dense_flag_word() << 16),
                "spy flags word of lanes 8 to 15");
    const ApbOp tag = bench.read(at + 4 * gv::kSpyWordTag);
    expectField(bench, tag, 0x3FFFF, uint32_t(x.tag) | (uint32_t(x.bank) << 16) | (uint32_t(x.seq_err) << 17),
                "spy tag word");
  }
  std::printf("spy: %u entries held, %" PRIu64 " words of bad lanes read as zero\n", held, zero_checked);
  if (zero_checked == 0) bench.fail("coverage: no bad lane in the frozen buffer");
  spyCtrl(bench, 2, false);
  bench.traffic().stop();
  bench.drain();
  compareCounters(bench);
  printStats(bench);
  requireDecisions(bench);
  return 0;
}

// =============================================================================
// DAQ_WATER extremes and the full FIFO meeting a last-beat handshake
// =============================================================================

int testEdgeDaqWater(Bench& bench) {
  bench.setTrafficConfig(physicsTraffic());
  bench.setMaxCycles(2000000);
  loadBothBanks(bench, 60);
  bench.write(gv::kRegAcceptLo, 0);
  bench.write(gv::kRegAcceptHi, 0);
  enableRun(bench, true);
  Traffic& traffic = bench.traffic();
  traffic.start(bench.edge() + 20, 1000000);
  const uint64_t arrival_phase = (traffic.nextMarker() + gv::kRecordAt) % 8;
  // The edges of a record's beats up to an arrival edge a, a - 3 to a, share
  // one period number
  const uint64_t lead = uint64_t(gv::kRecordBeats - 1);
  auto period = [&](uint64_t e) { return (e + 8 + lead - arrival_phase) / 8; };
  auto dropEdge = [&](uint64_t e) { return e % 8 == arrival_phase && period(e) % 2 == 1; };
  int mode = 0;
  bench.daq().setScript([&]() -> bool {
    const uint64_t e = bench.edge();
    if (mode == 0) return true;
    if (mode == 1) return false;
    // The last beat at an arrival edge in every other 8-clock period
    return period(e) % 2 == 1 && (e + 8 + lead - arrival_phase) % 8 <= lead;
  });
  gv::Readout& readout = bench.model().readout();
  auto water = [&](uint32_t high, uint32_t low) {
    if (bench.write(gv::kRegDaqWater, (low << 8) | high).err) bench.fail("DAQ_WATER write refused");
    bench.read(gv::kRegDaqWater);
  };

  // HIGH 0: busy at every edge, empty FIFO included
  water(0, 0);
  bench.run(200);
  if (!readout.daqBusy()) bench.fail("model: not busy with HIGH 0");
  // HIGH above the FIFO size: busy clears at the first empty FIFO and stays
  // clear with the FIFO full
  water(63, 0);
  bench.run(100);
  mode = 1;
  bench.run(8 * 40);
  if (readout.held() != gv::kDaqRecords || readout.daqBusy()) bench.fail("stimulus error: FIFO not full or busy");
  bench.read(gv::kRegDaqStatus);
  // LOW above HIGH, then LOW equal to HIGH, while draining and refilling
  water(20, 40);
  mode = 0;
  bench.run(60);
  mode = 1;
  bench.run(8 * 40);
  water(16, 16);
  mode = 0;
  bench.run(70);
  mode = 1;
  bench.run(8 * 40);
  water(24, 8);

  // Full FIFO, and the last beat taken at the arrival edges of every other record
  const uint64_t drops_before = readout.dropsTotal();
  mode = 2;
  bench.run(8 * 60);
  const uint64_t met = readout.dropsTotal() - drops_before;
  bench.read(gv::kRegDaqStatus);
  bench.read(gv::kRegDaqDrops);

  // CNT_CLR at a drop edge and one edge after a drop: DAQ_DROPS reads 0, then 1
  uint64_t edge = bench.edge() + 4;
  while (!dropEdge(edge)) ++edge;
  writeAtEdge(bench, gv::kRegCtrl, 3, edge);
  const ApbOp cleared = readAtEdge(bench, gv::kRegDaqDrops, edge + 2);
  expectField(bench, cleared, 0xFFFFFFFF, 0, "DAQ_DROPS after a clear at a drop edge");
  edge += 16;
  writeAtEdge(bench, gv::kRegCtrl, 3, edge + 1);
  const ApbOp after = readAtEdge(bench, gv::kRegDaqDrops, edge + 3);
  expectField(bench, after, 0xFFFFFFFF, 0, "DAQ_DROPS after a clear one edge after a drop");
  const ApbOp next = readAtEdge(bench, gv::kRegDaqDrops, edge + 17);
  expectField(bench, next, 0xFFFFFFFF, 1, "DAQ_DROPS one drop after the clear");
  mode = 0;
  bench.daq().setScript(nullptr);
  traffic.stop();
  bench.drain();
  compareCounters(bench);
  printStats(bench);
  std::printf("DAQ: %" PRIu64 " records dropped while the last beat of the oldest was taken at the same edge\n", met);
  if (met < 20) bench.fail("coverage: the full FIFO met too few last-beat handshakes");
  return 0;
}

// =============================================================================
// Every lane at the skew limit, with lane faults at full occupancy
// =============================================================================

int testEdgeSkewMax(Bench& bench) {
  const Options& o = bench.options();
  TrafficConfig config = degradedTraffic(o);
  config.full_rate = 1.0;
  config.p_close_marker = 0;
  if (o.fault_rate == 0) config.p_exchange = 0;
  bench.setTrafficConfig(config);
  bench.setMaxCycles(budget(o.events, 16));
  for (int l = 0; l < kPortLanes; ++l) bench.traffic().setSkew(l, gv::kSkewMax);
  uint64_t at_limit = 0;
  bench.setResultHook([&](const gv::EventResult& x) {
    for (int l = 0; l < kPortLanes; ++l) at_limit += x.lane_good[l];
  });
  bringUp(bench, o.latency, false);
  bench.traffic().start(bench.edge() + 20, o.events);
  bench.drain();
  compareCounters(bench);
  printStats(bench);
  requireDecisions(bench);
  const Stats& s = bench.stats();
  std::printf("good lanes with the trailer at T+23: %" PRIu64 "\n", at_limit);
  if (o.fault_rate == 0) {
    if (at_limit != s.events * uint64_t(kPortLanes)) bench.fail("a lane with its trailer at T+23 was not good");
  } else if (s.lane_flag[0] == 0 || s.lane_flag[1] == 0 || s.lane_flag[2] == 0 || s.lane_flag[3] == 0 ||
             at_limit < s.events) {
    bench.fail("coverage: a lane flag or enough good lanes at the limit missing");
  }
  return 0;
}

// =============================================================================
// Rate counters over a reset in mid-period
// =============================================================================

int testEdgeRateReset(Bench& bench) {
  bench.setTrafficConfig(physicsTraffic());
  bench.setMaxCycles(2000000);
  const Ensemble ensemble = loadBothBanks(bench, kLatencyMin);
  gv::Readout& readout = bench.model().readout();
  enableRun(bench, true);
  bench.traffic().start(bench.edge() + 20, 1000000);
  bench.write(gv::kRegBoundary, 333);
  bench.run(2000);
  readRates(bench);
  if (readout.snapSeq() == 0) bench.fail("stimulus error: no boundary before the reset");

  // Reset halfway through a period, under traffic
  const uint64_t next = readout.nextBoundary();
  while (bench.edge() + 160 < next) bench.tick();
  while (!bench.apbIdle()) bench.tick();
  bench.setResetLow(true);
  bench.run(3);
  bench.abandonApb();
  bench.setResetLow(false);
  expectCount(bench, gv::kRegBoundary, 0, "BOUNDARY after reset");
  expectCount(bench, gv::kRegSnapSeq, 0, "SNAP_SEQ after reset");
  readRatesOnce(bench);

  // The run again on bank 0, fires counted long before BOUNDARY is written
  configure(bench, 0, kLatencyMin, ensemble.veto_mask, ensemble.accept_mask);
  enableRun(bench, true);
  bench.run(3000);
  bench.write(gv::kRegBoundary, 500);
  bench.run(480);
  bench.write(gv::kRegBoundary, 700);
  const uint64_t first = readout.nextBoundary();
  while (bench.edge() <= first + 2) bench.tick();
  if (readout.snapSeq() != 1) bench.fail("stimulus error: the first boundary after reset was not the only one");
  readRates(bench);
  uint32_t total = 0;
  for (int i = 0; i < gv::kTriggers; ++i) total += readout.rate(i);
  std::printf("rate: first snapshot after reset holds %u fires\n", total);
  if (total == 0) bench.fail("coverage: no fire in the first period after reset");
  bench.traffic().stop();
  bench.drain();
  compareCounters(bench);
  printStats(bench);
  requireDecisions(bench);
  return 0;
}

// =============================================================================
// Reset meeting host transfers
// =============================================================================

// A SWAP_CTRL arm and a CTRL write abandoned by a reset that falls at their
// wait-state or completing edge leave nothing behind, and the first transfers
// after the reset act normally
int testEdgeResetApb(Bench& bench) {
  bench.setTrafficConfig(physicsTraffic());
  bench.setMaxCycles(3000000);
  SwapTest t(bench);
  t.bringUpBanks(bench.options().latency);
  Traffic& traffic = bench.traffic();
  enableRun(bench, true);
  t.startTraffic();
  t.runEvents(20);

  for (int round = 0; round < 4; ++round) {
    // An arm that would be accepted, cut by a reset at its wait-state edge
    // and at its completing edge, a BOUNDARY write cut at its completing
    // edge, and a cancel of an armed swap cut at its completing edge
    while (!bench.apbIdle()) bench.tick();
    const uint16_t tag = uint16_t(traffic.lastTag() + 10);
    if (round == 3) {
      t.planSwap(tag);
      t.arm(tag, true);
    }
    ApbOp op;
    op.write = true;
    op.addr = round == 2 ? uint32_t(gv::kRegBoundary) : uint32_t(gv::kRegSwapCtrl);
    op.data = round == 2 ? 100u : t.swapCommand(tag, round < 2, round == 3);
    bench.queue(op);
    bench.run(round == 1 || round == 3 ? 2 : 1);
    if (bench.apbIdle()) bench.fail("stimulus error: the transfer completed before the reset");
    t.plan().on = false;
    bench.setResetLow(true);
    bench.run(2);
    bench.abandonApb();
    bench.setResetLow(false);

    // First transfer after the reset, then the swap and run state
    expectCount(bench, gv::kRegSwapStatus, 0, "SWAP_STATUS after a reset that cut a SWAP_CTRL write");
    expectCount(bench, gv::kRegSwapCtrl, 0, "SWAP_CTRL after a reset that cut a SWAP_CTRL write");
    expectField(bench, bench.read(gv::kRegStatus), 0x3F, 0, "STATUS after a reset that cut a write");
    expectCount(bench, gv::kRegCtrl, 0, "CTRL after a reset that cut a write");
    expectCount(bench, gv::kRegBoundary, 0, "BOUNDARY after a reset that cut its write");

    // A new run on bank 0 and a swap that commits
    configure(bench, 0, bench.options().latency, t.first().veto_mask, t.first().accept_mask);
    t.planSteady();
    enableRun(bench, true);
    t.runEvents(12);
    const uint16_t next = uint16_t(traffic.lastTag() + 10);
    t.planSwap(next);
    t.arm(next, true);
    t.waitCommit();
    t.waitDrain();
    t.runEvents(5);
  }
  t.finish();
  return 0;
}

// =============================================================================
// Dispatch
// =============================================================================

bool runEdgeTest(Bench& bench) {
  const std::string& name = bench.options().test;
  if (name == "edge_latency") return testEdgeLatency(bench), true;
  if (name == "edge_status") return testEdgeStatus(bench), true;
  if (name == "edge_spacing") return testEdgeSpacing(bench), true;
  if (name == "edge_restart") return testEdgeRestart(bench), true;
  if (name == "edge_cnt_clr") return testEdgeCntClr(bench), true;
  if (name == "edge_counter_edges") return testEdgeCounterEdges(bench), true;
  if (name == "edge_align") return testEdgeAlign(bench), true;
  if (name == "edge_objects") return testEdgeObjects(bench), true;
  if (name == "edge_prescale_swap") return testEdgePrescaleSwap(bench), true;
  if (name == "edge_apb_map") return testEdgeApbMap(bench), true;
  if (name == "edge_apb_read") return testEdgeApbRead(bench), true;
  if (name == "edge_spy_degraded") return testEdgeSpyDegraded(bench), true;
  if (name == "edge_daq_water") return testEdgeDaqWater(bench), true;
  if (name == "edge_skew_max") return testEdgeSkewMax(bench), true;
  if (name == "edge_rate_reset") return testEdgeRateReset(bench), true;
  if (name == "edge_reset_apb") return testEdgeResetApb(bench), true;
  return false;
}

}  // namespace gvtb

#endif
