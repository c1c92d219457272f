// =============================================================================
// tb_rules.h : trigger rule tests of the top-level testbench
// =============================================================================

#ifndef GV_TB_RULES_H
#define GV_TB_RULES_H

#include <cstdio>
#include <cstring>
#include <string>
#include <vector>

namespace gvtb {

// =============================================================================
// Shared steps
// =============================================================================

// Trigger 63 on cut 63, a jet count >= 0, fires on every event. Its prescale
// sets the candidate rate when it is the only bit in the accept mask.
constexpr int kAlwaysBit = 63;

void loadAlwaysTrigger(Bench& bench, uint32_t prescale) {
  const uint32_t cut = window::kCut + 2 * kAlwaysBit;
  const uint32_t trig = window::kTrigger + 4 * kAlwaysBit;
  const uint32_t words[][2] = {
      {cut, 0},
      {cut + 1, window::cutWord(40, true, false)},
      {trig, 0},
      {trig + 1, 1u << (kAlwaysBit - 32)},
      {trig + 2, 0},
      {window::kPrescale + kAlwaysBit, prescale},
  };
  for (const auto& word : words) {
    const ApbOp op = bench.write(window::wide(word[0]), word[1]);
    if (op.err) bench.fail("stimulus error: table write of the always-firing trigger refused");
  }
}

uint32_t ruleWord(uint32_t window, uint32_t limit) { return 0x80000000u | (limit << 16) | window; }

// Rule words from "W:N,W:N,..." (rules 0 up), or random ones for "random"
std::vector<uint32_t> ruleWords(Bench& bench, const std::string& spec, Random& random) {
  std::vector<uint32_t> words(gv::kRules, 0);
  if (spec == "random") {
    static const int windows[] = {1, 2, 3, 5, 8, 16, 31, 64, 100, 255, 256};
    for (int r = 0; r < gv::kRules; ++r) {
      if (!random.chance(0.75)) continue;
      const int window = random.chance(0.7) ? windows[random.range(0, 10)] : random.range(1, 256);
      int limit = random.range(0, window);
      if (random.chance(0.1)) limit = random.range(window, 511);
      if (random.chance(0.1)) limit = 0;
      words[size_t(r)] = ruleWord(uint32_t(window), uint32_t(limit));
    }
    return words;
  }
  size_t pos = 0;
  int r = 0;
  while (pos < spec.size()) {
    unsigned window = 0, limit = 0;
    if (r >= gv::kRules || std::sscanf(spec.c_str() + pos, "%u:%u", &window, &limit) != 2)
      bench.fail("cannot parse +rules=" + spec);
    words[size_t(r++)] = ruleWord(window, limit);
    pos = spec.find(',', pos);
    if (pos == std::string::npos) break;
    ++pos;
  }
  return words;
}

void writeRules(Bench& bench, const std::vector<uint32_t>& words) {
  for (int r = 0; r < gv::kRules; ++r) {
    const ApbOp op = bench.write(gv::kRegRule0 + 4 * uint32_t(r), words[size_t(r)]);
    if (op.err) bench.fail("rule write refused while idle");
    expectRead(bench, gv::kRegRule0 + 4 * uint32_t(r), words[size_t(r)] & 0x81FF01FFu);
  }
  std::printf("rules:");
  for (uint32_t word : words) {
    if (word >> 31) std::printf(" W %u N %u,", word & 0x1FF, (word >> 16) & 0x1FF);
    else std::printf(" off,");
  }
  std::printf("\n");
}

void waitIdle(Bench& bench) {
  while (bench.model().busy(bench.edge()) || bench.model().busyBoundary(bench.edge()) ||
         bench.model().swapDrain(bench.edge()))
    bench.tick();
  bench.run(4);
}

// =============================================================================
// Rule test
// =============================================================================

// Runs at full occupancy, each with new rule settings and the first W - N
// events of the run, optionally with a reset in mid-window
int testRules(Bench& bench, int argc, char** argv) {
  const Options& o = bench.options();
  const std::string spec = plusarg(argc, argv, "rules", "random");
  const int runs = std::atoi(plusarg(argc, argv, "runs", "3").c_str());
  const bool reset_mid = plusarg(argc, argv, "reset_mid", "0") == "1";
  Random random(o.seed * 31 + 5);
  bench.setTrafficConfig(physicsTraffic());
  bench.setMaxCycles(budget(o.events * (runs + 1), 16) + 200000);

  // Per-rule coverage from the model results
  uint64_t flagged[gv::kRules] = {}, candidates = 0, accepts = 0;
  bench.setResultHook([&](const gv::EventResult& x) {
    for (int r = 0; r < gv::kRules; ++r)
      if ((x.rule_flags >> r) & 1) ++flagged[r];
    if (x.rule_flags != 0 || x.accept) ++candidates;
    if (x.accept) ++accepts;
  });

  resetFor(bench, 4);
  const Ensemble ensemble = requireEnsemble(bench, o.ensemble);
  loadTables(bench, ensemble);
  loadAlwaysTrigger(bench, 1);
  const uint64_t accept_mask = ensemble.accept_mask | (1ull << kAlwaysBit);
  configure(bench, 1, o.latency, 0, accept_mask);

  for (int run = 0; run < runs; ++run) {
    const std::vector<uint32_t> words = ruleWords(bench, spec, random);
    writeRules(bench, words);
    for (auto& count : flagged) count = 0;
    enableRun(bench, true);
    const uint64_t first = bench.stats().events;
    bench.traffic().start(bench.edge() + uint64_t(random.range(1, 40)), o.events);

    if (reset_mid && run == runs - 1) {
      // Reset while the windows are partly filled, then a new run on the
      // surviving tables whose history starts full again
      while (bench.stats().events < first + uint64_t(o.events / 3)) bench.tick();
      while (!bench.apbIdle()) bench.tick();
      bench.setResetLow(true);
      bench.run(uint64_t(random.range(1, 6)));
      bench.abandonApb();
      bench.setResetLow(false);
      expectRead(bench, gv::kRegRule0, 0);
      configure(bench, 1, o.latency, 0, accept_mask);
      writeRules(bench, words);
      enableRun(bench, true);
    }

    bench.waitStimulus();
    enableRun(bench, false);
    bench.drain();
    waitIdle(bench);

    // Every enabled rule that can stop a candidate did, and no other did
    for (int r = 0; r < gv::kRules; ++r) {
      const uint32_t word = words[size_t(r)];
      const uint32_t window = word & 0x1FF, limit = (word >> 16) & 0x1FF;
      const bool limits = (word >> 31) && limit < window;
      if (limits && flagged[r] == 0) bench.fail("coverage: an enabled rule with N < W never stopped a candidate");
      if (!limits && flagged[r] != 0) bench.fail("model: a rule that cannot limit stopped a candidate");
    }
  }

  compareCounters(bench);
  printStats(bench);
  requireDecisions(bench);
  std::printf("candidates %" PRIu64 ", accepts %" PRIu64 ", windows checked at the port %" PRIu64
              ", runs seen by the checker %" PRIu64 "\n",
              candidates, accepts, bench.ruleChecker().windowsChecked(), bench.ruleChecker().runs());
  if (candidates * 4 < bench.stats().events * 3) bench.fail("stimulus error: candidate rate below 75%");
  if (bench.ruleChecker().runs() < uint64_t(runs)) bench.fail("rule checker missed a run start");
  return 0;
}

bool runRuleTest(Bench& bench, int argc, char** argv) {
  if (bench.options().test != "rules") return false;
  testRules(bench, argc, argv);
  return true;
}

}  // namespace gvtb

#endif
