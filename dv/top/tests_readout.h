// =============================================================================
// tests_readout.h : DAQ, rate counter and spy buffer scenarios
// =============================================================================

#ifndef GV_TB_TESTS_READOUT_H
#define GV_TB_TESTS_READOUT_H

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <vector>

namespace gvtb {

// =============================================================================
// Readout checks shared by every test
// =============================================================================

// Every read below is compared with the model by the bench
void compareReadout(Bench& bench) {
  const uint32_t registers[] = {gv::kRegDaqStatus, gv::kRegDaqDrops,  gv::kRegDaqWater, gv::kRegSnapSeq,
                                gv::kRegBoundary,  gv::kRegSpyStatus, gv::kRegSpyCtrl};
  for (uint32_t addr : registers) bench.read(addr);
  for (int i = 0; i < gv::kTriggers; i += 7) bench.read(gv::kRegRate0 + 4 * uint32_t(i));
}

void printReadout(Bench& bench) {
  const DaqStats& d = bench.daq().stats();
  const gv::Readout& r = bench.model().readout();
  std::printf("DAQ: records %" PRIu64 ", dropped %" PRIu64 ", discarded by reset %" PRIu64 ", stalled beats %" PRIu64
              ", busy edges %" PRIu64 " (%" PRIu64 " rises, %" PRIu64 " falls), most records held %d\n",
              d.records, r.dropsTotal(), r.discarded(), d.stall_edges, d.busy_edges, d.busy_rises, d.busy_falls,
              d.held_max);
  std::printf("rate: SNAP_SEQ %u; spy: SPY_STATUS 0x%08x\n", r.snapSeq(), r.spyStatus());
}

void requireReadout(Bench& bench) {
  const DaqStats& d = bench.daq().stats();
  const gv::Readout& r = bench.model().readout();
  switch (bench.daq().mode()) {
    case DaqMode::kAlways:
      if (r.dropsTotal() != 0) bench.fail("records dropped with i_daq_tready always high");
      break;
    case DaqMode::kRandom:
      if (d.stall_edges == 0) bench.fail("coverage: random backpressure never stalled a beat");
      break;
    case DaqMode::kStall:
      if (d.stall_edges == 0 || d.busy_rises == 0) bench.fail("coverage: the stalls never raised o_daq_busy");
      break;
    case DaqMode::kBlock:
      if (r.dropsTotal() == 0 || d.busy_rises == 0 || d.busy_falls == 0 || d.held_max != gv::kDaqRecords)
        bench.fail("coverage: the blocked stream never filled the FIFO, dropped, or cleared busy");
      break;
  }
}

// Register write whose access phase completes at edge target
ApbOp writeAt(Bench& bench, uint32_t addr, uint32_t data, uint64_t target) {
  while (!bench.apbIdle()) bench.tick();
  if (bench.edge() + 1 > target) bench.fail("stimulus error: write edge already passed");
  while (bench.edge() + 1 < target) bench.tick();
  const ApbOp op = bench.write(addr, data);
  if (op.edge != target) bench.fail("stimulus error: write did not complete at its edge");
  return op;
}

// First scheduled marker at or after edge, and at least three edges ahead
uint64_t nextMarkerAfter(Bench& bench, uint64_t edge) {
  const uint64_t limit = bench.edge() + 4096;
  while (bench.edge() < limit) {
    const uint64_t from = std::max(edge, bench.edge() + 3);
    for (uint64_t e = from; e < from + 64; ++e)
      if (bench.markerScheduledAt(e)) return e;
    bench.tick();
  }
  bench.fail("stimulus error: no marker scheduled");
}

// =============================================================================
// Rate counters
// =============================================================================

// SNAP_SEQ, the 64 RATE registers and SNAP_SEQ again, repeated while the two
// SNAP_SEQ values differ. Returns the number of repeats.
int readRates(Bench& bench) {
  for (int attempt = 0; attempt < 64; ++attempt) {
    const uint32_t before = bench.read(gv::kRegSnapSeq).rdata;
    for (int i = 0; i < gv::kTriggers; ++i) bench.read(gv::kRegRate0 + 4 * uint32_t(i));
    const uint32_t after = bench.read(gv::kRegSnapSeq).rdata;
    if (before == after) return attempt;
  }
  bench.fail("SNAP_SEQ changed during 64 consecutive reads of the rate registers");
}

// Plain reads with no retry, for periods shorter than the 64 reads
void readRatesOnce(Bench& bench) {
  bench.read(gv::kRegSnapSeq);
  for (int i = 0; i < gv::kTriggers; ++i) bench.read(gv::kRegRate0 + 4 * uint32_t(i));
  bench.read(gv::kRegSnapSeq);
}

// A boundary edge of the running period at least two edges ahead
uint64_t boundaryAhead(Bench& bench, uint64_t period) {
  uint64_t edge = bench.model().readout().nextBoundary();
  if (edge == 0) bench.fail("stimulus error: no boundary scheduled");
  while (edge < bench.edge() + 2) edge += period;
  return edge;
}

int testRate(Bench& bench) {
  const Options& o = bench.options();
  bench.setTrafficConfig(physicsTraffic());
  bench.setMaxCycles(budget(o.events, 16));
  bringUp(bench, o.latency, false);
  gv::Readout& readout = bench.model().readout();
  Random random(o.seed * 31 + 7);

  uint64_t repeats = 0, nonzero = 0;
  auto step = [&](uint64_t cycles) { bench.run(cycles); };
  auto readAll = [&](int times) {
    for (int t = 0; t < times; ++t) {
      repeats += uint64_t(readRates(bench));
      for (int i = 0; i < gv::kTriggers; ++i)
        if (readout.rate(i) != 0) ++nonzero;
      step(uint64_t(random.range(0, 300)));
    }
  };

  bench.traffic().start(bench.edge() + 20, o.events);

  // Period of 25 events with every boundary on the edge of a raw fire
  const uint64_t marker = nextMarkerAfter(bench, bench.edge() + 8);
  const uint64_t period = 8 * 25;
  uint64_t first = marker + gv::kRateAt;
  while (first < bench.edge() + 4 + period) first += 8;
  writeAt(bench, gv::kRegBoundary, uint32_t(period), first - period);
  step(period + 4);
  readAll(10);
  const uint64_t on_fire = readout.boundariesOnFire();

  // Short odd period, shorter than the 64 reads
  writeAt(bench, gv::kRegBoundary, 37, bench.edge() + 3);
  readRatesOnce(bench);
  readRatesOnce(bench);
  writeAt(bench, gv::kRegBoundary, 400, bench.edge() + 3);
  readAll(4);

  // BOUNDARY written at a boundary edge: that boundary happens, then the new period runs
  uint64_t running = 400;
  for (int k = 0; k < 3; ++k) {
    const uint64_t edge = boundaryAhead(bench, running);
    running = uint64_t(311 + 50 * k);
    writeAt(bench, gv::kRegBoundary, uint32_t(running), edge);
    if (readout.lastBoundary() != edge || readout.nextBoundary() != edge + running)
      bench.fail("model: the boundary at a BOUNDARY write edge was lost");
    readAll(2);
  }

  // A boundary every clock
  writeAt(bench, gv::kRegBoundary, 1, bench.edge() + 3);
  for (int i = 0; i < 40; ++i) bench.read(gv::kRegRate0 + 4 * uint32_t(random.range(0, gv::kTriggers - 1)));
  bench.read(gv::kRegSnapSeq);

  // BOUNDARY 0 at a boundary edge stops the boundaries after that one
  writeAt(bench, gv::kRegBoundary, 120, bench.edge() + 3);
  step(130);
  writeAt(bench, gv::kRegBoundary, 0, boundaryAhead(bench, 120));
  const uint32_t stopped = readout.snapSeq();
  readAll(3);
  step(500);
  if (readout.snapSeq() != stopped) bench.fail("model: boundaries continued after BOUNDARY 0");
  readAll(1);

  // Boundaries again, through the end of the traffic
  writeAt(bench, gv::kRegBoundary, 8 * 40, bench.edge() + 5);
  while (bench.traffic().running()) readAll(1);
  bench.drain();
  readAll(1);
  compareCounters(bench);
  printStats(bench);
  std::printf("rate: %" PRIu64 " boundaries, %" PRIu64 " on a raw fire edge (%" PRIu64 " in the first phase), %" PRIu64
              " repeated reads, %" PRIu64 " nonzero RATE values read\n",
              readout.boundaries(), readout.boundariesOnFire(), on_fire, repeats, nonzero);
  if (on_fire < 5 || repeats == 0 || nonzero == 0)
    bench.fail("coverage: too few boundaries on fire edges, repeated reads or nonzero rates");
  requireDecisions(bench);
  return 0;
}

// =============================================================================
// Spy buffer
// =============================================================================

ApbOp spyCtrl(Bench& bench, uint32_t data, bool refused) {
  const ApbOp op = bench.write(gv::kRegSpyCtrl, data);
  if (op.err != refused) {
    char what[64];
    std::snprintf(what, sizeof what, "SPY_CTRL write 0x%x", data);
    bench.failField(what, nullptr, "PSLVERR", refused, op.err);
  }
  return op;
}

// SPY_STATUS cannot show FROZEN apart from the entry count, so the spy reads
// polled here, each checked against the model, show when the buffer froze.
void waitFrozen(Bench& bench) {
  const gv::Readout& readout = bench.model().readout();
  const uint64_t limit = bench.edge() + 400;
  while (!readout.spyFrozen()) {
    ApbOp op;
    op.addr = gv::kSpyBase + 4 * uint32_t(gv::kSpyWordTag);
    bench.queue(op);
    bench.waitApb();
    if (bench.edge() > limit) bench.fail("stimulus error: model not frozen within 400 clocks of the freeze");
  }
  bench.run(8);
  bench.read(gv::kRegSpyStatus);
}

// Spy page select and page 1 size of the 12-lane input
constexpr uint32_t kRegSpyPage   = 0x05C;
constexpr int      kSpyPageWords = 80;

// Every word of the listed entries, plus the refused words after each. The
// 12-lane input reads page 0 of every entry, then page 1.
void readEntries(Bench& bench, const std::vector<int>& entries) {
  const gv::Readout& readout = bench.model().readout();
  if (!readout.spyFrozen()) bench.fail("stimulus error: spy reads while the model is not frozen");
  const int pages = kDenseBuild ? 2 : 1;
  for (int page = 0; page < pages; ++page) {
    if (kDenseBuild) {
      bench.write(kRegSpyPage, uint32_t(page));
      bench.read(kRegSpyPage);
    }
    const int words = page == 0 ? gv::kSpyWords : kSpyPageWords;
    for (int entry : entries) {
      for (int word = 0; word < words + 2; ++word) {
        ApbOp op;
        op.addr = gv::kSpyBase + gv::kSpyStride * uint32_t(entry) + 4 * uint32_t(word);
        bench.queue(op);
      }
      bench.waitApb();
    }
  }
  if (kDenseBuild) bench.write(kRegSpyPage, 0);
}

std::vector<int> allHeld(Bench& bench) {
  std::vector<int> entries;
  for (int e = 0; e < int(bench.model().readout().spyHeld()); ++e) entries.push_back(e);
  return entries;
}

std::vector<int> sampleHeld(Bench& bench, int count, uint64_t seed) {
  const int held = int(bench.model().readout().spyHeld());
  Random random(seed);
  std::vector<int> entries = {0, held - 1, int(bench.model().readout().spyStatus() >> 16)};
  while (int(entries.size()) < count) entries.push_back(random.range(0, held - 1));
  return entries;
}

// Reads of a running or freezing buffer, of entries not held, of word 131
// and the last word of an entry, and spy writes, all refused
void spyRefusals(Bench& bench) {
  const gv::Readout& readout = bench.model().readout();
  const uint32_t held = readout.spyHeld();
  ApbOp op;
  op.addr = gv::kSpyBase;
  bench.queue(op);
  op.addr = gv::kSpyBase + gv::kSpyStride * (held == 0 ? 0 : held - 1) + 4 * 5;
  bench.queue(op);
  if (held < uint32_t(gv::kSpyEntries)) {
    op.addr = gv::kSpyBase + gv::kSpyStride * held;
    bench.queue(op);
    op.addr = gv::kSpyEnd - 3;
    bench.queue(op);
  }
  op.addr = gv::kSpyBase + 4 * uint32_t(gv::kSpyWordHole);
  bench.queue(op);
  op.addr = gv::kSpyBase + gv::kSpyStride - 4;
  bench.queue(op);
  op.write = true;
  op.addr = gv::kSpyBase + 4;
  op.data = 0x12345678;
  bench.queue(op);

  // A page select is refused unless frozen, and can always be read
  if (kDenseBuild && !readout.spyFrozen()) {
    op.addr = kRegSpyPage;
    op.data = 1;
    bench.queue(op);
  }
  if (kDenseBuild) {
    op.write = false;
    op.addr = kRegSpyPage;
    bench.queue(op);
  }
  bench.waitApb();

  // Page 1 of a frozen buffer: the words past its end, word 131 and the last
  // word of an entry, an entry not held, and a write, all refused
  if (kDenseBuild && readout.spyFrozen()) {
    bench.write(kRegSpyPage, 0xFFFFFFFF);
    expectRead(bench, kRegSpyPage, 1);
    const uint32_t last = held == 0 ? 0 : held - 1;
    const uint32_t words[] = {uint32_t(kSpyPageWords), uint32_t(kSpyPageWords) + 1, uint32_t(gv::kSpyWordHole),
                              uint32_t(gv::kSpyWords), gv::kSpyStride / 4 - 1};
    for (uint32_t word : words) {
      op.write = false;
      op.addr = gv::kSpyBase + gv::kSpyStride * last + 4 * word;
      bench.queue(op);
    }
    op.addr = gv::kSpyBase + gv::kSpyStride * last + 4 * uint32_t(kSpyPageWords - 1);
    bench.queue(op);
    if (held < uint32_t(gv::kSpyEntries)) {
      op.addr = gv::kSpyBase + gv::kSpyStride * held;
      bench.queue(op);
    }
    op.write = true;
    op.addr = gv::kSpyBase + gv::kSpyStride * last;
    op.data = 0x5A5A5A5A;
    bench.queue(op);
    bench.waitApb();
    bench.write(kRegSpyPage, 0xFFFFFFFE);
    expectRead(bench, kRegSpyPage, 0);
  }
}

// Page 1 selected by writes polled from the freeze until one is taken. Each
// write is checked against the model, so the edge at which FROZEN lets a page
// select through is checked as well.
void selectPageWhileFreezing(Bench& bench) {
  if (!kDenseBuild) return;
  const gv::Readout& readout = bench.model().readout();
  int refused = 0;
  const uint64_t limit = bench.edge() + 400;
  while (true) {
    const ApbOp op = bench.write(kRegSpyPage, 1);
    if (!op.err) break;
    ++refused;
    if (bench.edge() > limit) bench.fail("stimulus error: page select refused for 400 clocks after the freeze");
  }
  if (!readout.spyFrozen()) bench.fail("stimulus error: page select taken before the model froze");
  expectRead(bench, kRegSpyPage, 1);
  std::printf("spy page: %d page selects refused while freezing\n", refused);
}

// A quiet buffer frozen, a sample of its entries read whole, and released
void spySample(Bench& bench, int entries) {
  spyCtrl(bench, 1, false);
  waitFrozen(bench);
  readEntries(bench, sampleHeld(bench, entries, bench.options().seed));
  spyCtrl(bench, 2, false);
}

int testSpy(Bench& bench) {
  const Options& o = bench.options();
  bench.setTrafficConfig(physicsTraffic());
  bench.setMaxCycles(budget(o.events, 8) + 1500000);
  const Ensemble ensemble = bringUp(bench, o.latency, false);
  gv::Readout& readout = bench.model().readout();
  Random random(o.seed * 131 + 5);
  bench.traffic().start(bench.edge() + 20, 1000000);

  auto runEvents = [&](uint32_t count) {
    const uint64_t target = bench.stats().events + count;
    while (bench.stats().events < target) bench.tick();
  };

  if (!bench.model().config().spy_en) {
    // Build without the spy buffer
    runEvents(600);
    bench.read(gv::kRegSpyStatus);
    spyCtrl(bench, 1, true);
    spyCtrl(bench, 2, true);
    bench.read(gv::kRegSpyStatus);
    spyRefusals(bench);
    ApbOp op;
    op.addr = gv::kSpyBase + gv::kSpyStride * 3 + 8;
    bench.queue(op);
    bench.waitApb();
  } else if (o.spy == "full") {
    // Frozen at full occupancy, every word of every entry read under traffic
    runEvents(uint32_t(gv::kSpyEntries) + 80 + uint32_t(random.range(0, 200)));
    spyRefusals(bench);
    writeAt(bench, gv::kRegSpyCtrl, 1, bench.edge() + 3 + uint64_t(random.range(0, 7)));
    if (!readout.spyFreezing()) bench.fail("stimulus error: model not freezing");
    spyCtrl(bench, 2, true);
    spyCtrl(bench, 1, true);
    bench.read(gv::kRegSpyStatus);
    spyRefusals(bench);
    waitFrozen(bench);
    if (readout.spyHeld() != uint32_t(gv::kSpyEntries)) bench.fail("stimulus error: buffer not full");
    readEntries(bench, o.spy_entries > 0 ? sampleHeld(bench, o.spy_entries, o.seed) : allHeld(bench));
    spyRefusals(bench);
    bench.read(gv::kRegSpyStatus);

    // Page 1 left selected: the release returns it to page 0
    if (kDenseBuild) bench.write(kRegSpyPage, 1);
    spyCtrl(bench, 2, false);
    bench.read(gv::kRegSpyStatus);
    if (kDenseBuild) expectRead(bench, kRegSpyPage, 0);
    spyRefusals(bench);
  } else if (o.spy == "edges") {
    // Freeze at a marker edge before 512 events were captured
    runEvents(uint32_t(random.range(60, 200)));
    spyCtrl(bench, 0, true);
    spyCtrl(bench, 3, true);
    spyCtrl(bench, 2, true);
    uint64_t marker = nextMarkerAfter(bench, bench.edge() + 3);
    writeAt(bench, gv::kRegSpyCtrl, 1, marker);
    if (readout.spyLastCapture() != marker) bench.fail("stimulus error: freeze-edge marker not captured");
    spyCtrl(bench, 2, true);
    spyRefusals(bench);
    selectPageWhileFreezing(bench);
    waitFrozen(bench);
    spyCtrl(bench, 1, true);
    spyCtrl(bench, 3, true);
    if (kDenseBuild) expectRead(bench, kRegSpyPage, 1);
    readEntries(bench, o.spy_entries > 0 ? sampleHeld(bench, o.spy_entries, o.seed) : allHeld(bench));
    spyRefusals(bench);

    // Release at a marker edge: that marker's event is entry 0 of the cleared buffer
    marker = nextMarkerAfter(bench, bench.edge() + 3);
    writeAt(bench, gv::kRegSpyCtrl, 2, marker);
    if (readout.spyCaptured() != 1) bench.fail("stimulus error: release-edge marker not captured");
    bench.run(3);
    bench.read(gv::kRegSpyStatus);
    spyRefusals(bench);
    spyCtrl(bench, 2, true);

    // Refill past the wrap, then freeze one edge before a marker, which is not captured
    runEvents(uint32_t(gv::kSpyEntries) + uint32_t(random.range(10, 300)));
    marker = nextMarkerAfter(bench, bench.edge() + 4);
    writeAt(bench, gv::kRegSpyCtrl, 1, marker - 1);
    bench.run(2);
    if (readout.spyLastCapture() >= marker) bench.fail("stimulus error: marker after the freeze was captured");
    waitFrozen(bench);
    readEntries(bench, sampleHeld(bench, o.spy_entries > 0 ? std::min(48, o.spy_entries) : 48, o.seed));
    spyCtrl(bench, 2, false);

    // Freeze while no captured event is in flight: FROZEN one edge later
    bench.traffic().stop();
    bench.drain();
    writeAt(bench, gv::kRegSpyCtrl, 1, bench.edge() + 3);
    bench.read(gv::kRegSpyStatus);
    bench.read(gv::kRegSpyStatus);
    waitFrozen(bench);
    readEntries(bench, sampleHeld(bench, 8, o.seed + 1));
  } else if (o.spy == "reset") {
    // Reset while freezing
    runEvents(uint32_t(random.range(100, 300)));
    writeAt(bench, gv::kRegSpyCtrl, 1, bench.edge() + 3);
    bench.run(uint64_t(random.range(4, 40)));
    if (!readout.spyFreezing()) bench.fail("stimulus error: not freezing at the reset");
    resetFor(bench, 3);
    bench.read(gv::kRegSpyStatus);
    spyRefusals(bench);
    configure(bench, 1, o.latency, ensemble.veto_mask, ensemble.accept_mask);
    enableRun(bench, true);
    runEvents(uint32_t(random.range(20, 80)));
    writeAt(bench, gv::kRegSpyCtrl, 1, bench.edge() + 3);
    waitFrozen(bench);
    readEntries(bench, sampleHeld(bench, 6, o.seed));

    // Reset while frozen, with page 1 selected in the 12-lane input and a
    // SPY_STATUS read set up at the first edge after it
    if (kDenseBuild) bench.write(kRegSpyPage, 1);
    bench.setResetLow(true);
    bench.run(4);
    bench.setResetLow(false);
    ApbOp op;
    op.addr = gv::kRegSpyStatus;
    bench.queue(op);
    bench.waitApb();
    if (bench.lastExpected().value != 0) bench.fail("model: SPY_STATUS not cleared by reset");
    if (kDenseBuild) expectRead(bench, kRegSpyPage, 0);
    spyRefusals(bench);
    configure(bench, 1, o.latency, ensemble.veto_mask, ensemble.accept_mask);
    enableRun(bench, true);
    runEvents(uint32_t(random.range(520, 700)));
    writeAt(bench, gv::kRegSpyCtrl, 1, bench.edge() + 3);
    waitFrozen(bench);
    readEntries(bench, sampleHeld(bench, 16, o.seed + 2));
  } else {
    bench.fail("unknown +spy= scenario (full, edges or reset)");
  }

  bench.traffic().stop();
  bench.drain();
  compareCounters(bench);
  printStats(bench);
  requireDecisions(bench);
  return 0;
}

}  // namespace gvtb

#endif
