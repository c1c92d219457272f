// =============================================================================
// tb_gls.h : top-level scenario replayed on the synthesized netlist
// =============================================================================

#ifndef GV_TB_GLS_H
#define GV_TB_GLS_H

#include <cinttypes>
#include <cstdio>
#include <string>

namespace gvtb {

// Idle edges between the last table load and the first traffic edge
constexpr uint64_t kGlsConfigSlack = 16;

// Reset, both banks and the run constants over APB, then full-occupancy
// traffic with CRC errors and late lanes and one swap armed on a tag. With
// +trace=DIR the stimulus and the model's expected port values are written
// for the netlist testbench.
int testGls(SwapTest& t) {
  Bench& bench = t.bench();
  const Options& o = bench.options();
  if (bench.trace() == nullptr) bench.fail("the gls test needs +trace=DIR");

  TrafficConfig traffic;
  traffic.fault_event     = 0.1;
  traffic.max_fault_lanes = 1;
  traffic.p_crc           = 1;
  traffic.p_late          = 1;
  traffic.late_replaces   = true;
  bench.setTrafficConfig(traffic);
  bench.setMaxCycles(budget(o.events, 8) + 200000);

  // Reset of two clocks from any state, the second ensemble into bank 1, then
  // the first into bank 0, which is made active
  resetFor(bench, 2);
  expectRead(bench, gv::kRegId, gv::kIdValue);
  const Ensemble first = requireEnsemble(bench, o.ensemble);
  const Ensemble second = requireEnsemble(bench, o.ensemble2);
  loadTables(bench, second);
  bench.write(gv::kRegBankSel, 1);
  loadTables(bench, first);
  configure(bench, 0, o.latency, first.veto_mask, first.accept_mask);
  t.planSteady();
  bench.run(kGlsConfigSlack);
  bench.trace()->beginTraffic(bench.edge());

  // Traffic, then a swap armed a few events ahead of the newest tag
  enableRun(bench, true);
  t.startTraffic();
  t.runEvents(uint64_t(o.events / 4));
  const uint16_t tag = uint16_t(bench.traffic().lastTag() + 12);
  t.planSwap(tag);
  t.arm(tag, true);
  t.readSwapRegisters();
  t.waitCommit();
  t.readSwapRegisters();
  while (bench.traffic().generated() < o.events) bench.tick();
  t.finish();

  // Coverage of the scenario
  const Stats& s = bench.stats();
  t.printPlan("swap");
  if (t.plan().old_events == 0 || t.plan().new_events == 0) bench.fail("coverage: the swap saw one bank only");
  if (s.lane_flag[1] == 0 || s.lane_flag[3] == 0) bench.fail("coverage: no CRC error or no late lane");
  if (s.records != s.events || s.dropped != 0) bench.fail("coverage: a record was dropped");

  std::string error;
  if (!bench.trace()->write(s.events, &error)) bench.fail(error);
  std::printf("trace: %s, traffic from edge %" PRIu64 " to %" PRIu64 "\n", o.trace.c_str(),
              bench.trace()->trafficStart(), bench.edge());
  return 0;
}

}  // namespace gvtb

#endif
