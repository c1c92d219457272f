// =============================================================================
// tb_swap.h : model swap tests of the top-level testbench
// =============================================================================

#ifndef GV_TB_SWAP_H
#define GV_TB_SWAP_H

#include <algorithm>
#include <cstdio>
#include <set>
#include <string>

namespace gvtb {

// =============================================================================
// Bank plan
// =============================================================================

// Expected bank of every event, written from the use case: events before the
// armed tag take the old bank, the armed tag and later ones the new bank.
// Events listed in extra_new or extra_old are the exceptions a test makes.
struct BankPlan {
  bool               on       = false;
  uint16_t           tag      = 0;
  int                old_bank = 0;
  int                new_bank = 1;
  bool               seen     = false;
  std::set<uint16_t> extra_new;
  std::set<uint16_t> extra_old;
  uint64_t           old_events = 0;
  uint64_t           new_events = 0;
};

// Events whose scores under the other bank differ, so a wrong bank shows
struct BankContrast {
  uint64_t compared = 0;
  uint64_t differ   = 0;
};

class SwapTest {
 public:
  // A hook set before, such as the tree check of +nodes, keeps running
  explicit SwapTest(Bench& bench) : bench_(bench), random_(bench.options().seed * 131 + 7) {
    const auto previous = bench_.resultHook();
    bench_.setResultHook([this, previous](const gv::EventResult& x) {
      if (previous) previous(x);
      checkBank(x);
    });
  }

  Bench&    bench() { return bench_; }
  gv::Model& model() { return bench_.model(); }
  Random&   random() { return random_; }
  BankPlan& plan() { return plan_; }
  const Ensemble& first() const { return first_; }
  const BankContrast& contrast() const { return contrast_; }

  void checkBank(const gv::EventResult& x) {
    if (!plan_.on) return;
    if (x.tag == plan_.tag) plan_.seen = true;
    bool use_new = plan_.seen || plan_.extra_new.count(x.tag) != 0;
    if (plan_.extra_old.count(x.tag) != 0) use_new = false;
    const int expected = use_new ? plan_.new_bank : plan_.old_bank;
    if (use_new) ++plan_.new_events;
    else ++plan_.old_events;

    gv::EventResult other = x;
    other.bank = 1 - x.bank;
    model().evaluate(other);
    ++contrast_.compared;
    for (int c = 0; c < gv::kClasses; ++c) {
      if (other.scores[c] != x.scores[c]) {
        ++contrast_.differ;
        break;
      }
    }
    if (x.bank != expected) {
      char text[160];
      std::snprintf(text, sizeof text, "swap plan: event %u tag 0x%04x took bank %d, the plan (armed tag 0x%04x) gives %d",
                    x.number, x.tag, x.bank, plan_.tag, expected);
      bench_.fail(text);
    }
  }

  // Plan for a swap armed on tag from the active bank
  void planSwap(uint16_t tag) {
    const int old_bank = model().bankSel();
    plan_ = BankPlan();
    plan_.on = true;
    plan_.tag = tag;
    plan_.old_bank = old_bank;
    plan_.new_bank = 1 - old_bank;
  }

  // Every event on the active bank
  void planSteady() {
    planSwap(0);
    plan_.tag = uint16_t(model().swapState().tag ^ 0x8000);
    plan_.new_bank = plan_.old_bank;
  }

  // ===========================================================================
  // Setup
  // ===========================================================================

  // Bank 0 active with the first ensemble, bank 1 holding the second
  void bringUpBanks(int latency) {
    const Options& o = bench_.options();
    resetFor(bench_, 4);
    first_ = requireEnsemble(bench_, o.ensemble);
    second_ = requireEnsemble(bench_, o.ensemble2.empty() ? o.ensemble : o.ensemble2);
    loadTables(bench_, second_);
    bench_.write(gv::kRegBankSel, 1);
    loadTables(bench_, first_);
    configure(bench_, 0, latency, first_.veto_mask, first_.accept_mask);
    planSteady();
  }

  void startTraffic(int spacing_edges = 20) {
    bench_.traffic().start(bench_.edge() + uint64_t(spacing_edges), 1000000);
  }

  void runEvents(uint64_t count) {
    const uint64_t target = bench_.stats().events + count;
    while (bench_.stats().events < target) bench_.tick();
  }

  // ===========================================================================
  // Host steps
  // ===========================================================================

  // Register write whose access phase completes at edge, after the one wait
  // state of a SWAP_CTRL write
  ApbOp writeAt(uint64_t edge, uint32_t addr, uint32_t data) {
    const uint64_t waits = addr == gv::kRegSwapCtrl ? 1 : 0;
    if (edge < bench_.edge() + 1 + waits) bench_.fail("stimulus error: completing edge already passed");
    while (bench_.edge() + 1 + waits < edge) bench_.tick();
    if (!bench_.apbIdle()) bench_.fail("stimulus error: host port busy before a timed write");
    const ApbOp op = bench_.write(addr, data);
    if (op.edge != edge) bench_.fail("stimulus error: timed write completed at another edge");
    return op;
  }

  // Register read whose access phase completes at edge, checked by the model
  ApbOp readAt(uint64_t edge, uint32_t addr) {
    if (edge < bench_.edge() + 1) bench_.fail("stimulus error: completing edge already passed");
    while (bench_.edge() + 1 < edge) bench_.tick();
    if (!bench_.apbIdle()) bench_.fail("stimulus error: host port busy before a timed read");
    const ApbOp op = bench_.read(addr);
    if (op.edge != edge) bench_.fail("stimulus error: timed read completed at another edge");
    return op;
  }

  // Access whose setup phase is sampled at edge
  ApbOp tableAccessAt(uint64_t edge, bool write, uint32_t addr, uint32_t data) {
    while (bench_.edge() < edge) bench_.tick();
    if (bench_.edge() != edge || !bench_.apbIdle()) bench_.fail("stimulus error: table access setup edge missed");
    return write ? bench_.write(addr, data) : bench_.read(addr);
  }

  // Edge of the scheduled marker with tag, waiting until it is scheduled
  uint64_t markerEdgeOf(uint16_t tag) {
    for (int guard = 0; guard < 100000; ++guard) {
      for (const auto& marker : bench_.scheduledMarkers())
        if (marker.second == tag && marker.first > bench_.edge() + 2) return marker.first;
      bench_.tick();
    }
    bench_.fail("stimulus error: no marker scheduled for a tag");
  }

  uint32_t swapCommand(uint16_t tag, bool arm, bool cancel) {
    return uint32_t(tag) | (arm ? gv::kSwapArmBit : 0u) | (cancel ? gv::kSwapCancelBit : 0u);
  }

  ApbOp arm(uint16_t tag, bool expect_ok) {
    const ApbOp op = bench_.write(gv::kRegSwapCtrl, swapCommand(tag, true, false));
    if (op.err == expect_ok) failSwap("arm", tag, expect_ok);
    return op;
  }

  ApbOp cancel(bool expect_ok) {
    const ApbOp op = bench_.write(gv::kRegSwapCtrl, swapCommand(0, false, true));
    if (op.err == expect_ok) failSwap("cancel", 0, expect_ok);
    return op;
  }

  void failSwap(const char* what, uint16_t tag, bool expect_ok) {
    char text[128];
    std::snprintf(text, sizeof text, "%s of tag 0x%04x %s, the test expected it %s (code %u)", what, tag,
                  expect_ok ? "refused" : "accepted", expect_ok ? "accepted" : "refused", model().swapState().code);
    bench_.fail(text);
  }

  // SWAP_CTRL, SWAP_STATUS and STATUS, each checked by the model
  void readSwapRegisters() {
    bench_.read(gv::kRegSwapStatus);
    bench_.read(gv::kRegSwapCtrl);
    bench_.read(gv::kRegStatus);
  }

  void expectCode(uint32_t code) {
    if (model().swapState().code != code) {
      char text[96];
      std::snprintf(text, sizeof text, "stimulus error: model code %u, the test expected %u", model().swapState().code,
                    code);
      bench_.fail(text);
    }
    readSwapRegisters();
  }

  void waitCommit(uint64_t limit = 200000) {
    const uint64_t end = bench_.edge() + limit;
    while (!model().swapState().done) {
      bench_.tick();
      if (bench_.edge() > end) bench_.fail("swap did not commit");
    }
  }

  void waitDrain() {
    while (model().swapDrain(bench_.edge()) || !bench_.apbIdle()) bench_.tick();
  }

  // Byte address of a random node word or leaf row of a lane block
  uint32_t randomAddr() {
    const int lane = random_.range(0, bench_.model().config().tree_lanes - 1);
    const int tree = random_.range(0, gv::kTreesPerLane - 1);
    if (random_.chance(0.25)) return window::leafRow(lane, tree, random_.range(0, 31));
    return window::node(lane, tree, uint32_t(random_.range(0, 62)), random_.range(0, 1));
  }

  void finish() {
    bench_.traffic().stop();
    bench_.drain();
    waitIdle(bench_);
    readSwapRegisters();
    compareCounters(bench_);
    printStats(bench_);
    requireDecisions(bench_);
  }

  void printPlan(const char* label) {
    std::printf("%s: armed tag 0x%04x, bank %d to %d, %" PRIu64 " events on the old bank, %" PRIu64
                " on the new bank since the arm\n",
                label, plan_.tag, plan_.old_bank, plan_.new_bank, plan_.old_events, plan_.new_events);
  }

 private:
  Bench&   bench_;
  Random   random_;
  BankPlan plan_;
  BankContrast contrast_;
  Ensemble first_;
  Ensemble second_;
};

// =============================================================================
// Use case: swap on a tag under full-occupancy traffic
// =============================================================================

// Swaps back to back: to bank 1, back to 0, and so on. Between swaps the
// inactive bank gets a new base score through the window once the drain ends.
int testSwap(SwapTest& t, int swaps) {
  Bench& bench = t.bench();
  const Options& o = bench.options();
  bench.setTrafficConfig(physicsTraffic());
  bench.setMaxCycles(budget(o.events * 4, 8) + 1000000);
  t.bringUpBanks(o.latency);
  enableRun(bench, true);
  t.startTraffic();
  t.runEvents(20);

  for (int s = 0; s < swaps; ++s) {
    const uint16_t tag = uint16_t(bench.traffic().lastTag() + uint16_t(t.random().range(1, 40)));
    t.planSwap(tag);
    t.arm(tag, true);
    t.readSwapRegisters();

    // Refused while armed
    const ApbOp table = bench.read(t.randomAddr());
    if (!table.err && t.model().swapArmed()) bench.fail("table read while armed was served");
    t.arm(uint16_t(tag + 1), false);
    t.expectCode(gv::kSwapBusy);

    t.waitCommit();
    t.readSwapRegisters();

    // Refused while draining, then served from the first edge after the drain
    if (t.model().swapDrain(bench.edge() + 2)) {
      t.arm(uint16_t(bench.traffic().lastTag() + 10), false);
      t.expectCode(gv::kSwapBusy);
    }
    const uint64_t end = t.model().swapDrainEnd(bench.edge() + 4);
    const ApbOp late = t.tableAccessAt(end - 1, false, t.randomAddr(), 0);
    if (!late.err) bench.fail("table read at the last drain edge was served");
    const uint32_t base = window::wide(window::kBaseScore);
    const uint32_t value = uint32_t(t.random().range(-200000, 200000)) & 0xFFFFFF;
    const ApbOp write = t.tableAccessAt(bench.edge() + 1, true, base, value);
    if (write.err) bench.fail("table write after the drain was refused");
    expectRead(bench, base, value);
    t.printPlan("swap");
    if (t.plan().old_events == 0 || t.plan().new_events == 0) bench.fail("coverage: the swap saw one bank only");
    t.runEvents(uint64_t(o.events / swaps) + uint64_t(t.random().range(0, 10)));
  }
  t.finish();
  const BankContrast& contrast = t.contrast();
  std::printf("scores differ between the banks on %" PRIu64 " of %" PRIu64 " events\n", contrast.differ,
              contrast.compared);
  if (contrast.differ * 10 < contrast.compared * 9) bench.fail("stimulus error: the two banks score alike");
  return 0;
}

// =============================================================================
// Arms against the pipeline and at marker edges
// =============================================================================

// Edges of a SWAP_CTRL write, counted back from the completing edge
enum WritePlace { kSetupEdge = 0, kWaitStateEdge = 1, kCompletingEdge = 2 };

const char* placeName(int place) {
  static const char* names[] = {"setup", "wait-state", "completing"};
  return names[place];
}

// Completing edge of a SWAP_CTRL write that has the given edge at marker
uint64_t completingFor(uint64_t marker, int place) { return marker + uint64_t(kCompletingEdge - place); }

int testSwapMarker(SwapTest& t) {
  Bench& bench = t.bench();
  Traffic& traffic = bench.traffic();
  bench.setTrafficConfig(physicsTraffic());
  bench.setMaxCycles(2000000);
  t.bringUpBanks(bench.options().latency);
  enableRun(bench, true);
  t.startTraffic();
  t.runEvents(20);

  // Tags already in the pipeline
  {
    const uint16_t x = uint16_t(traffic.lastTag() + 5);
    const uint64_t m = t.markerEdgeOf(x);
    const ApbOp op = t.writeAt(m + 2, gv::kRegSwapCtrl, t.swapCommand(x, true, false));
    if (!op.err) bench.fail("arm for the newest tag was accepted");
    t.expectCode(gv::kSwapNotAhead);
    const uint16_t refused[] = {x, uint16_t(x - 1), uint16_t(x - 3), uint16_t(x - 40)};
    for (uint16_t tag : refused) {
      t.arm(tag, false);
      t.expectCode(gv::kSwapNotAhead);
    }
  }

  // Half-range limits against a known newest tag
  {
    const uint16_t x = uint16_t(traffic.lastTag() + 5);
    const uint64_t m = t.markerEdgeOf(x);
    const ApbOp half = t.writeAt(m + 1, gv::kRegSwapCtrl, t.swapCommand(uint16_t(x + 0x8000), true, false));
    if (!half.err) bench.fail("arm for newest + 0x8000 was accepted");
    t.planSwap(uint16_t(x + 0x7FFF));
    const ApbOp last = t.writeAt(m + 4, gv::kRegSwapCtrl, t.swapCommand(uint16_t(x + 0x7FFF), true, false));
    if (last.err) bench.fail("arm for newest + 0x7FFF was refused");
    t.readSwapRegisters();
    t.runEvents(4);
    t.cancel(true);
    t.expectCode(gv::kSwapNone);
  }

  // Arm for X with one of its three edges at the marker edge of X - 1, X or
  // X + 1. Only the markers at the setup and wait-state edges are seen by the
  // check. A marker at the completing edge takes the armed bank when the arm
  // is accepted.
  int round = 0;
  for (int offset = -1; offset <= 1; ++offset) {
    for (int place = kSetupEdge; place <= kCompletingEdge; ++place, ++round) {
      const uint16_t x = uint16_t(traffic.lastTag() + 3);
      const uint16_t marker_tag = uint16_t(x + offset);
      const uint64_t m = t.markerEdgeOf(marker_tag);
      const bool accept = offset == -1 || (offset == 0 && place == kCompletingEdge);
      if (accept) t.planSwap(x);
      const ApbOp op = t.writeAt(completingFor(m, place), gv::kRegSwapCtrl, t.swapCommand(x, true, false));
      if (op.err == accept) {
        char text[160];
        std::snprintf(text, sizeof text, "arm for X with its %s edge at the marker of X %+d was %s", placeName(place),
                      offset, accept ? "refused" : "accepted");
        bench.fail(text);
      }
      if (!accept) {
        t.expectCode(gv::kSwapNotAhead);
        t.runEvents(2);
        continue;
      }
      if (t.model().swapState().code != gv::kSwapNone) bench.fail("stimulus error: model code after an accepted arm");

      // DRAIN as the first new-bank event opens, and the commit edge, read at
      // those edges in some rounds and at the edges after them in the others
      const uint64_t late = round % 2;
      if (offset == -1) t.readAt(t.markerEdgeOf(x) + late, gv::kRegStatus);
      const uint64_t commit = t.markerEdgeOf(uint16_t(x + 1)) + 1;
      t.readAt(commit + late, gv::kRegSwapStatus);
      t.waitCommit();
      t.waitDrain();
      t.readSwapRegisters();
      char label[64];
      std::snprintf(label, sizeof label, "arm X, %s edge at marker X %+d", placeName(place), offset);
      t.printPlan(label);
      if (offset == 0 && t.plan().new_events == 0) bench.fail("coverage: no event on the new bank");
      t.runEvents(3);
    }
  }

  // Newest X - 2 and a marker that jumps to X + 1, at the wait-state edge and
  // then at the completing edge of an arm for X
  for (int place = kWaitStateEdge; place <= kCompletingEdge; ++place) {
    traffic.stop();
    bench.waitStimulus();
    const uint16_t x = uint16_t(traffic.lastTag() + 10);
    traffic.setNextTag(uint16_t(x - 2));
    traffic.start(bench.edge() + 20, 1);
    while (traffic.running()) bench.tick();
    traffic.setNextTag(uint16_t(x + 1));
    traffic.start(traffic.nextMarker(), 1000000);
    const uint64_t m = t.markerEdgeOf(uint16_t(x + 1));
    const bool accept = place == kCompletingEdge;
    if (accept) t.planSwap(uint16_t(x + 1));
    const ApbOp op = t.writeAt(completingFor(m, place), gv::kRegSwapCtrl, t.swapCommand(x, true, false));
    if (op.err == accept)
      bench.fail(accept ? "arm for X with a jump to X + 1 at its completing edge was refused"
                        : "arm for X with a jump to X + 1 at its wait-state edge was accepted");
    t.expectCode(accept ? gv::kSwapNone : gv::kSwapNotAhead);
    if (accept) {
      t.waitCommit();
      t.waitDrain();
      t.printPlan("arm X, jump from X - 2 to X + 1 at the completing edge");
      if (t.plan().new_events == 0) bench.fail("coverage: no event on the new bank");
    }
    t.runEvents(3);
  }
  t.finish();
  return 0;
}

// =============================================================================
// Arms against the first marker of a run
// =============================================================================

// A first marker at the setup or wait-state edge satisfies NO_MARKER and is
// the newest tag. At the completing edge it is left out, so the arm is
// refused NO_MARKER and the event takes the old bank.
int testSwapFirst(SwapTest& t) {
  Bench& bench = t.bench();
  Traffic& traffic = bench.traffic();
  bench.setTrafficConfig(physicsTraffic());
  bench.setMaxCycles(2000000);
  t.bringUpBanks(bench.options().latency);

  for (int place = kSetupEdge; place <= kCompletingEdge; ++place) {
    for (int ahead = 0; ahead <= 1; ++ahead) {
      enableRun(bench, true);
      const uint16_t first = uint16_t(traffic.lastTag() + 100);
      traffic.setNextTag(first);
      t.startTraffic(30);
      const uint64_t m = t.markerEdgeOf(first);
      const uint16_t armed = uint16_t(first + ahead);
      const bool accept = place != kCompletingEdge && ahead == 1;
      const uint32_t code = place == kCompletingEdge ? gv::kSwapNoMarker
                                                     : (ahead == 0 ? gv::kSwapNotAhead : gv::kSwapNone);
      if (accept) t.planSwap(armed);
      const ApbOp op = t.writeAt(completingFor(m, place), gv::kRegSwapCtrl, t.swapCommand(armed, true, false));
      if (op.err == accept) {
        char text[160];
        std::snprintf(text, sizeof text, "arm for the first tag %+d with its %s edge at the first marker was %s",
                      ahead, placeName(place), accept ? "refused" : "accepted");
        bench.fail(text);
      }
      t.expectCode(code);
      if (accept) {
        t.waitCommit();
        t.waitDrain();
      } else {
        t.runEvents(4);
      }
      char label[80];
      std::snprintf(label, sizeof label, "arm first %+d, %s edge at the first marker", ahead, placeName(place));
      if (accept) t.printPlan(label);
      else std::printf("%s: refused with code %u, bank %d kept\n", label, code, t.model().bankSel());
      traffic.stop();
      bench.waitStimulus();
      enableRun(bench, false);
    }
  }
  enableRun(bench, true);
  t.startTraffic();
  t.runEvents(10);
  t.finish();
  return 0;
}

// =============================================================================
// Arm for newest + 1 and across the tag wrap, with no traffic in between
// =============================================================================

int testSwapWrap(SwapTest& t) {
  Bench& bench = t.bench();
  Traffic& traffic = bench.traffic();
  bench.setTrafficConfig(physicsTraffic());
  bench.setMaxCycles(2000000);
  t.bringUpBanks(bench.options().latency);
  enableRun(bench, true);

  // Newest 0xFFF0, armed 0x0005, the next event is 0x0005
  traffic.setNextTag(0xFFF0 - 29);
  traffic.start(bench.edge() + 20, 30);
  bench.waitStimulus();
  bench.run(4);
  t.planSwap(0x0005);
  t.arm(0x0005, true);
  t.readSwapRegisters();
  bench.run(uint64_t(bench.options().latency + 40));
  t.readSwapRegisters();
  traffic.setNextTag(0x0005);
  traffic.start(bench.edge() + 10, 40);
  t.waitCommit();
  bench.waitStimulus();
  t.waitDrain();
  t.printPlan("wrap, no traffic between");

  // Newest + 1 with an idle gap
  bench.run(uint64_t(bench.options().latency + 20));
  const uint16_t next = uint16_t(traffic.lastTag() + 1);
  t.planSwap(next);
  t.arm(next, true);
  bench.run(100);
  traffic.start(bench.edge() + 3, 30);

  // An arm completing at the commit edge is refused BUSY, although no event
  // of the old bank is left to drain
  const uint64_t commit = t.markerEdgeOf(uint16_t(next + 1)) + 1;
  const ApbOp busy = t.writeAt(commit, gv::kRegSwapCtrl, t.swapCommand(uint16_t(next + 40), true, false));
  if (!busy.err) bench.fail("arm completing at the commit edge was accepted");
  t.expectCode(gv::kSwapBusy);
  t.waitCommit();
  bench.waitStimulus();
  t.waitDrain();
  t.printPlan("newest + 1");

  // Newest 0xFFF0, armed 0x0005, traffic runs through the wrap to the tag
  traffic.setNextTag(0xFFE0);
  traffic.start(bench.edge() + 20, 17);
  bench.waitStimulus();
  t.planSwap(0x0005);
  t.arm(0x0005, true);
  traffic.setNextTag(0xFFF1);
  traffic.start(bench.edge() + 5, 60);
  t.waitCommit();
  bench.waitStimulus();
  t.waitDrain();
  t.printPlan("wrap with traffic");
  if (t.plan().old_events < 20 || t.plan().new_events < 20) bench.fail("coverage: too few events around the armed tag");
  t.finish();
  return 0;
}

// =============================================================================
// One corrupt tag while armed
// =============================================================================

// A chunk of events in sequence from tag, directly after the queued ones
void sendChunk(Bench& bench, uint16_t tag, int events) {
  Traffic& traffic = bench.traffic();
  traffic.setNextTag(tag);
  traffic.start(std::max(traffic.nextMarker(), bench.edge() + 2), events);
  while (traffic.running()) bench.tick();
}

int testSwapCorrupt(SwapTest& t) {
  Bench& bench = t.bench();
  Traffic& traffic = bench.traffic();
  bench.setTrafficConfig(physicsTraffic());
  bench.setMaxCycles(2000000);
  t.bringUpBanks(bench.options().latency);
  enableRun(bench, true);
  traffic.start(bench.edge() + 20, 30);
  while (traffic.running()) bench.tick();

  for (int round = 0; round < 2; ++round) {
    // A corrupt tag in the new half, well before the armed tag
    const uint16_t tag = uint16_t(traffic.lastTag() + 300);
    const uint16_t corrupt = uint16_t(tag + 7 + round * 0x1000);
    t.planSwap(tag);
    t.plan().extra_new.insert(corrupt);
    t.arm(tag, true);
    uint16_t real = uint16_t(traffic.lastTag() + 1);
    sendChunk(bench, real, 10);
    sendChunk(bench, corrupt, 1);
    real = uint16_t(real + 10);
    sendChunk(bench, real, 20);
    if (t.model().swapState().done) bench.fail("swap committed on one corrupt tag");
    t.readSwapRegisters();

    // A corrupt tag in the old half between the armed tag and the next one
    const uint16_t behind = uint16_t(tag - 0x2000);
    t.plan().extra_old.insert(behind);
    real = uint16_t(real + 20);
    sendChunk(bench, real, uint16_t(tag - real) + 1);
    sendChunk(bench, behind, 1);
    sendChunk(bench, uint16_t(tag + 1), 1);
    const uint64_t after_behind = t.markerEdgeOf(uint16_t(tag + 1));
    sendChunk(bench, uint16_t(tag + 2), 1);
    while (bench.edge() < after_behind + 3) bench.tick();
    bench.read(gv::kRegSwapStatus);
    if (t.model().swapState().done) bench.fail("swap committed across an out-of-sequence tag");
    sendChunk(bench, uint16_t(tag + 3), 20);
    t.waitCommit();
    bench.waitStimulus();
    t.waitDrain();
    t.printPlan("corrupt tags");
  }
  t.finish();
  return 0;
}

// =============================================================================
// Run disabled while armed, then the next run on the other bank
// =============================================================================

int testSwapDisable(SwapTest& t) {
  Bench& bench = t.bench();
  Traffic& traffic = bench.traffic();
  bench.setTrafficConfig(physicsTraffic());
  bench.setMaxCycles(2000000);
  t.bringUpBanks(bench.options().latency);
  enableRun(bench, true);
  traffic.setNextTag(0x8FC0);
  t.startTraffic();
  t.runEvents(10);

  t.planSwap(0x9000);
  t.arm(0x9000, true);
  t.runEvents(5);

  // CODE belongs to SWAP_CTRL writes, so a refused arm's code outlives the
  // cancel by the run disable
  t.arm(0x9001, false);
  t.expectCode(gv::kSwapBusy);
  enableRun(bench, false);
  t.readSwapRegisters();
  if (t.model().swapArmed() || !t.model().swapState().cancelled) bench.fail("stimulus error: run disable kept the swap");
  traffic.stop();
  bench.drain();
  waitIdle(bench);
  t.readSwapRegisters();

  // The window is open again and the other bank can be selected
  const uint32_t word = t.randomAddr();
  const ApbOp read = bench.read(word);
  if (read.err) bench.fail("table read after the cancelled swap drained was refused");
  const uint32_t base = uint32_t(t.random().range(-5000, 5000)) & 0xFFFFFF;
  if (bench.write(window::wide(window::kBaseScore), base).err) bench.fail("table write after the drain was refused");
  expectRead(bench, window::wide(window::kBaseScore), base);
  const ApbOp select = bench.write(gv::kRegBankSel, 1);
  if (select.err) bench.fail("BANK_SEL write after the cancelled swap was refused");
  t.planSteady();

  // A new run from tag 0 must not fire the stale swap
  enableRun(bench, true);
  traffic.setNextTag(0x0000);
  t.startTraffic();
  t.runEvents(40);
  t.readSwapRegisters();

  // Run disable completing at the commit edge: the commit wins
  const uint16_t tag = uint16_t(traffic.lastTag() + 20);
  t.planSwap(tag);
  t.arm(tag, true);
  const uint64_t commit = t.markerEdgeOf(uint16_t(tag + 1)) + 1;
  t.writeAt(commit, gv::kRegCtrl, 0);
  if (!t.model().swapState().done || t.model().swapState().cancelled)
    bench.fail("stimulus error: run disable at the commit edge did not leave the swap done");
  t.readSwapRegisters();
  expectRead(bench, gv::kRegBankSel, 0);
  t.printPlan("disable at commit");
  t.finish();
  return 0;
}

// =============================================================================
// Table window while armed and draining
// =============================================================================

int testSwapTable(SwapTest& t) {
  Bench& bench = t.bench();
  bench.setTrafficConfig(physicsTraffic());
  bench.setMaxCycles(4000000);
  t.bringUpBanks(bench.options().latency);
  enableRun(bench, true);
  t.startTraffic();
  t.runEvents(20);

  uint64_t refused = 0, served = 0;
  for (int round = 0; round < 4; ++round) {
    const uint16_t tag = uint16_t(bench.traffic().lastTag() + uint16_t(t.random().range(5, 30)));
    t.planSwap(tag);
    t.arm(tag, true);

    // Back-to-back table reads and writes through the armed time and the drain
    uint64_t end = ~0ull;
    for (;;) {
      if (t.model().swapState().done) {
        end = t.model().swapDrainEnd(bench.edge());
        if (bench.edge() + 12 >= end) break;
      }
      const bool write = t.random().chance(0.5);
      const uint32_t word = t.randomAddr();
      const ApbOp op = write ? bench.write(word, uint32_t(t.random().bits()))
                             : bench.read(word);
      if (!op.err) bench.fail("table access while armed or draining was served");
      ++refused;
    }

    // The last drain edge is refused, the edge after it is served
    const bool at_end = round % 2 == 0;
    const uint32_t word = t.randomAddr();
    const ApbOp edge_op = t.tableAccessAt(at_end ? end : end - 1, round >= 2, word, 0x00123456);
    if (edge_op.err == at_end) bench.fail(at_end ? "table access at the first edge after the drain was refused"
                                                 : "table access at the last drain edge was served");
    if (!edge_op.err) ++served;
    const ApbOp after = bench.read(word);
    if (after.err) bench.fail("table read after the drain was refused");
    t.printPlan("table window");
  }
  std::printf("table accesses refused %" PRIu64 ", served at the drain end %" PRIu64 "\n", refused, served);

  // An arm completing at the last drain edge is refused, one at the edge
  // after it is taken
  for (int round = 0; round < 2; ++round) {
    const uint16_t tag = uint16_t(bench.traffic().lastTag() + 10);
    t.planSwap(tag);
    t.arm(tag, true);
    t.waitCommit();
    const uint64_t end = t.model().swapDrainEnd(bench.edge());
    const uint16_t next = uint16_t(bench.traffic().lastTag() + 60);
    while (bench.edge() + 3 < end) bench.tick();
    if (round == 1) t.planSwap(next);
    const ApbOp op = t.writeAt(round == 0 ? end - 1 : end, gv::kRegSwapCtrl, t.swapCommand(next, true, false));
    if (op.err != (round == 0)) bench.fail(round == 0 ? "arm at the last drain edge was accepted"
                                                      : "arm at the first edge after the drain was refused");
    t.expectCode(round == 0 ? gv::kSwapBusy : gv::kSwapNone);
    if (round == 1) {
      t.waitCommit();
      t.waitDrain();
    }
    t.printPlan(round == 0 ? "arm at the last drain edge" : "arm after the drain");
  }
  t.finish();
  return 0;
}

// =============================================================================
// Cancel, refusal codes and requests that meet
// =============================================================================

int testSwapCancel(SwapTest& t) {
  Bench& bench = t.bench();
  Traffic& traffic = bench.traffic();
  bench.setTrafficConfig(physicsTraffic());
  bench.setMaxCycles(3000000);
  t.bringUpBanks(bench.options().latency);

  // No run, then a run with no event yet
  t.arm(5, false);
  t.expectCode(gv::kSwapNoMarker);
  enableRun(bench, true);
  t.arm(5, false);
  t.expectCode(gv::kSwapNoMarker);

  // Arm whose wait-state edge is the first marker of the run, for the tag
  // after it
  traffic.setNextTag(0x1230);
  t.startTraffic();
  const uint64_t first = t.markerEdgeOf(0x1230);
  t.planSwap(0x1231);
  const ApbOp early = t.writeAt(first + 1, gv::kRegSwapCtrl, t.swapCommand(0x1231, true, false));
  if (early.err) bench.fail("arm with its wait-state edge at the first marker of the run was refused");
  t.waitCommit();
  t.waitDrain();
  t.printPlan("arm, wait-state edge at the first marker");

  // Cancel with nothing armed, a write with neither bit, both bits
  t.cancel(false);
  t.expectCode(gv::kSwapNotArmed);
  const ApbOp neither = bench.write(gv::kRegSwapCtrl, 0x0000ABCD);
  if (neither.err) bench.fail("SWAP_CTRL write with neither bit was refused");
  t.expectCode(gv::kSwapNotArmed);
  const ApbOp both = bench.write(gv::kRegSwapCtrl, t.swapCommand(uint16_t(traffic.lastTag() + 50), true, true));
  if (!both.err) bench.fail("SWAP_CTRL write with ARM and CANCEL was accepted");
  t.expectCode(gv::kSwapBadCmd);

  // Refused for PSTRB after the wait state, and misaligned with none
  const uint32_t later = t.swapCommand(uint16_t(traffic.lastTag() + 50), true, false);
  if (!bench.write(gv::kRegSwapCtrl, later, 0x7).err) bench.fail("SWAP_CTRL write with PSTRB 0x7 was accepted");
  if (!bench.write(gv::kRegSwapCtrl + 1, later).err) bench.fail("write to SWAP_CTRL + 1 was accepted");
  t.expectCode(gv::kSwapBadCmd);

  // Arm and cancel before the tag
  {
    const uint16_t tag = uint16_t(traffic.lastTag() + 200);
    t.planSwap(tag);
    t.arm(tag, true);
    t.expectCode(gv::kSwapNone);
    t.runEvents(10);
    t.cancel(true);
    t.expectCode(gv::kSwapNone);
    t.runEvents(10);
  }

  // Cancel with its wait-state edge, then its completing edge, at the marker
  // edge of the armed tag: that event still takes the new bank and holds the
  // drain
  for (int place = kWaitStateEdge; place <= kCompletingEdge; ++place) {
    const uint16_t tag = uint16_t(traffic.lastTag() + 4);
    t.planSwap(tag);
    t.plan().extra_new.insert(tag);
    t.plan().tag = uint16_t(tag ^ 0x8000);
    t.arm(tag, true);
    const uint64_t m = t.markerEdgeOf(tag);
    const ApbOp op = t.writeAt(completingFor(m, place), gv::kRegSwapCtrl, t.swapCommand(0, false, true));
    if (op.err) bench.fail("cancel at the marker edge of the armed tag was refused");
    t.readSwapRegisters();
    if (!t.model().swapDrain(bench.edge() + 2)) bench.fail("stimulus error: no drain after the late cancel");
    t.arm(uint16_t(traffic.lastTag() + 10), false);
    t.expectCode(gv::kSwapBusy);
    const ApbOp table = bench.read(t.randomAddr());
    if (!table.err) bench.fail("table read while a cancelled swap drains was served");
    t.waitDrain();
    t.readSwapRegisters();
    if (t.plan().new_events != 1) bench.fail("the event at the cancel edge did not take the new bank alone");
  }

  // Cancel completing at the commit edge: the commit wins
  {
    const uint16_t tag = uint16_t(traffic.lastTag() + 6);
    t.planSwap(tag);
    t.arm(tag, true);
    const uint64_t commit = t.markerEdgeOf(uint16_t(tag + 1)) + 1;
    const ApbOp op = t.writeAt(commit, gv::kRegSwapCtrl, t.swapCommand(0, false, true));
    if (!op.err) bench.fail("cancel at the commit edge was accepted");
    t.expectCode(gv::kSwapNotArmed);
    t.waitDrain();
    t.printPlan("cancel at commit");
  }
  t.finish();
  return 0;
}

// =============================================================================
// Reset while armed and while draining
// =============================================================================

void resetNow(Bench& bench, int cycles) {
  while (!bench.apbIdle()) bench.tick();
  bench.setResetLow(true);
  bench.run(uint64_t(cycles));
  bench.abandonApb();
  bench.setResetLow(false);
}

int testSwapReset(SwapTest& t) {
  Bench& bench = t.bench();
  Traffic& traffic = bench.traffic();
  const Options& o = bench.options();
  bench.setTrafficConfig(physicsTraffic());
  bench.setMaxCycles(3000000);
  t.bringUpBanks(o.latency);
  enableRun(bench, true);
  t.startTraffic();
  t.runEvents(20);

  for (int round = 0; round < 2; ++round) {
    const bool draining = round == 1;
    const uint16_t tag = uint16_t(traffic.lastTag() + (draining ? 3 : 300));
    t.planSwap(tag);
    t.arm(tag, true);
    if (draining) {
      t.waitCommit();
      bench.run(10);
      if (!t.model().swapDrain(bench.edge())) bench.fail("stimulus error: reset not in the drain");
    } else {
      t.runEvents(5);
    }
    t.plan().on = false;
    resetNow(bench, 2 + round);

    // Table read with its setup phase at the first edge after reset
    const ApbOp table = bench.read(t.randomAddr());
    if (table.err) bench.fail("table read at the first edge after reset was refused");
    t.readSwapRegisters();
    expectRead(bench, gv::kRegSwapStatus, 0);
    expectRead(bench, gv::kRegBankSel, 0);

    // A new run on the bank that was active before the reset
    const int bank = round == 0 ? 0 : 1;
    configure(bench, bank, o.latency, t.first().veto_mask, t.first().accept_mask);
    t.planSteady();
    enableRun(bench, true);
    t.runEvents(30);
  }
  t.finish();
  return 0;
}

// =============================================================================
// Dispatch
// =============================================================================

bool runSwapTest(Bench& bench, int argc, char** argv) {
  const std::string& name = bench.options().test;
  if (name.compare(0, 4, "swap") != 0) return false;
  if (!gv::swapModelSelfTest()) bench.fail("swap self-test of the model failed");
  SwapTest t(bench);
  if (name == "swap") {
    testSwap(t, std::atoi(plusarg(argc, argv, "swaps", "4").c_str()));
  } else if (name == "swap_marker") {
    testSwapMarker(t);
  } else if (name == "swap_first") {
    testSwapFirst(t);
  } else if (name == "swap_wrap") {
    testSwapWrap(t);
  } else if (name == "swap_corrupt") {
    testSwapCorrupt(t);
  } else if (name == "swap_disable") {
    testSwapDisable(t);
  } else if (name == "swap_table") {
    testSwapTable(t);
  } else if (name == "swap_cancel") {
    testSwapCancel(t);
  } else if (name == "swap_reset") {
    testSwapReset(t);
  } else {
    return false;
  }
  return true;
}

}  // namespace gvtb

#endif
