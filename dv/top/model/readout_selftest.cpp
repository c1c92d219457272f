// =============================================================================
// readout_selftest.cpp : worked cases of the readout, rate and spy model
// =============================================================================

#include <cinttypes>
#include <cstdio>
#include <deque>

#include "gv_model.h"

namespace gv {

namespace {

// Drives a Readout edge by edge in the model's call order
class ReadoutDriver {
 public:
  explicit ReadoutDriver(bool spy_en) : readout(spy_en) {}

  void marker(uint64_t raw = 0) { markers.push_back({edge, readout.open(edge), raw}); }

  void write(uint32_t addr, uint32_t data) { pending_write = true, write_addr = addr, write_data = data; }

  uint32_t read(uint32_t addr) {
    HostResult result;
    if (!readout.registerRead(edge, addr, &result)) return 0xDEADBEEF;
    return result.value;
  }

  // Finishes the current edge and moves to the next
  bool step() {
    while (!markers.empty() && markers.front().edge + kReadAt == edge) {
      EventResult result;
      result.number      = markers.front().number;
      result.marker_edge = markers.front().edge;
      result.record_edge = markers.front().edge + kRecordAt;
      result.tag         = uint16_t(0x100 + result.number);
      result.raw         = markers.front().raw;
      readout.read(result);
      markers.pop_front();
    }
    readout.endEdge(edge);
    bool err = false;
    if (pending_write) {
      HostResult result;
      readout.registerWrite(edge, write_addr, write_data, &result);
      err = result.err;
      pending_write = false;
    }
    ++edge;
    return err;
  }

  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; ++i) step();
  }

  Readout  readout;
  uint64_t edge = 1;
  struct Marker {
    uint64_t edge;
    uint32_t number;
    uint64_t raw;
  };
  std::deque<Marker> markers;
  bool     pending_write = false;
  uint32_t write_addr = 0, write_data = 0;
};

struct Checker {
  int checks = 0, failed = 0;
  void equal(const char* what, uint64_t seen, uint64_t expected) {
    ++checks;
    if (seen == expected) return;
    ++failed;
    std::printf("readout self-test: %s: expected 0x%" PRIx64 " seen 0x%" PRIx64 "\n", what, expected, seen);
  }
};

}  // namespace

bool readoutSelfTest() {
  Checker check;

  // FIFO fill, busy at high water, a drop at full, and the same-edge handshake
  {
    ReadoutDriver d(true);
    for (int k = 0; k < 34; ++k) {
      d.marker();
      d.run(8);
    }
    d.run(kRecordAt);
    check.equal("records held at full", d.read(kRegDaqStatus), 32 | 0x100);
    check.equal("two records dropped", d.read(kRegDaqDrops), 2);
    check.equal("first record number", d.readout.daqFront()->number, 0);
    check.equal("first record beat 2 number", d.readout.daqFront()->beat[2][2], 0);
    check.equal("first record beat 0 tag", d.readout.daqFront()->beat[0][3] >> 16, 0x100);

    // A record that meets a last-beat handshake at a full FIFO is dropped
    ReadoutDriver e(true);
    for (int k = 0; k < 33; ++k) {
      e.marker();
      e.run(8);
    }
    while (!(e.readout.arrivalAt(e.edge) && e.readout.held() == kDaqRecords)) e.step();
    e.readout.daqTaken(e.edge);
    e.step();
    check.equal("held after drop and handshake", e.readout.held(), 31);
    check.equal("drop with handshake", e.readout.drops(), 1);
    check.equal("busy holds above low water", e.readout.daqBusy(), 1);

    // Busy clears at LOW (8) on the way down
    while (e.readout.held() > 9) {
      e.readout.daqTaken(e.edge);
      e.step();
    }
    check.equal("busy at 9", e.readout.daqBusy(), 1);
    e.readout.daqTaken(e.edge);
    e.step();
    check.equal("busy cleared at 8", e.read(kRegDaqStatus), 8);

    // Busy sets at HIGH, and DAQ_WATER acts from the next edge
    e.write(kRegDaqWater, 0x0408);
    e.step();
    check.equal("DAQ_WATER not yet acting", e.readout.daqBusy(), 0);
    e.step();
    check.equal("busy set from the edge after the water write", e.readout.daqBusy(), 1);
    e.readout.countClear();
    check.equal("DAQ_DROPS cleared", e.read(kRegDaqDrops), 0);
  }

  // Presentation bound of a record written into an empty FIFO
  {
    ReadoutDriver d(true);
    d.marker();
    const uint64_t marker = d.edge;
    d.run(kRecordAt + 1);
    check.equal("present by T+60", d.readout.daqFront()->present_by, marker + 60);
  }

  // Boundaries: a fire at the boundary edge counts in the new period
  {
    ReadoutDriver d(true);
    while (d.edge < 5) d.step();
    d.marker(1);                // fires at 61
    while (d.edge < 14) d.step();
    d.marker(3);                // fires at 70, the first boundary
    while (d.edge < 54) d.step();
    d.write(kRegBoundary, 16);  // completes at edge 54, boundaries at 70, 86, ...
    while (d.edge <= 70) d.step();
    check.equal("SNAP_SEQ after the first boundary", d.read(kRegSnapSeq), 1);
    check.equal("RATE 0 of the first period", d.read(kRegRate0), 1);
    check.equal("RATE 1 of the first period", d.read(kRegRate0 + 4), 0);
    while (d.edge < 86) d.step();
    d.write(kRegBoundary, 10);  // written at the boundary edge 86
    d.step();
    check.equal("boundary at the write edge", d.read(kRegSnapSeq), 2);
    check.equal("RATE 1 counts the boundary-edge fire", d.read(kRegRate0 + 4), 1);
    check.equal("next boundary from the write", d.readout.nextBoundary(), 96);
    while (d.edge < 96) d.step();
    d.write(kRegBoundary, 0);
    d.step();
    d.run(100);
    check.equal("BOUNDARY 0 at a boundary edge", d.read(kRegSnapSeq), 3);
  }

  // Spy: freeze edges, FROZEN timing, release with a marker, refusals
  {
    ReadoutDriver d(true);
    d.marker();
    const uint64_t first = d.edge;
    d.run(8);
    d.marker();
    d.write(kRegSpyCtrl, 1);   // freeze at the second marker's edge
    const uint64_t freeze = d.edge;
    d.step();
    check.equal("freeze-edge marker captured", d.readout.spyCaptured(), 2);
    d.marker();                // after the freeze, not captured
    d.write(kRegSpyCtrl, 1);
    check.equal("FREEZE refused while freezing", d.step(), 1);
    while (d.edge < freeze + 57) d.step();
    check.equal("still FREEZING before the last captured record", d.readout.spyFreezing() + 2 * d.readout.spyFrozen(), 1);
    d.step();
    check.equal("FROZEN at the last captured record, T+57", d.readout.spyFrozen(), 1);
    check.equal("newest entry", d.read(kRegSpyStatus) >> 16, 1);
    check.equal("entries held", d.readout.spyHeld(), 2);
    check.equal("entry 0 tag word", d.readout.spyWord(0, kSpyWordTag), 0x100);
    check.equal("entry 1 event number", d.readout.spyWord(1, kSpyWordRec0 + 10), 1);
    (void)first;
    d.marker();
    d.write(kRegSpyCtrl, 2);   // release at a marker edge
    check.equal("release accepted", d.step(), 0);
    check.equal("release-edge marker captured", d.readout.spyCaptured(), 1);
    check.equal("entries held cleared by release", d.read(kRegSpyStatus), 0);
    check.equal("not frozen after release", d.readout.spyFrozen(), 0);
    d.run(kRecordAt + 8);
    d.write(kRegSpyCtrl, 1);   // nothing captured in flight
    d.step();
    check.equal("FREEZING at f + 1", d.readout.spyFreezing() + 2 * d.readout.spyFrozen(), 1);
    d.step();
    check.equal("FROZEN from f + 1", d.readout.spyFreezing() + 2 * d.readout.spyFrozen(), 2);
    d.write(kRegSpyCtrl, 3);
    check.equal("both bits refused", d.step(), 1);
    d.write(kRegSpyCtrl, 0);
    check.equal("neither bit refused", d.step(), 1);

    ReadoutDriver off(false);
    off.marker();
    off.write(kRegSpyCtrl, 1);
    check.equal("SPY_CTRL refused without the spy", off.step(), 1);
    check.equal("SPY_STATUS zero without the spy", off.read(kRegSpyStatus), 0);
  }

  std::printf("readout self-test: %d checks, %d failed\n", check.checks, check.failed);
  return check.failed == 0;
}

}  // namespace gv
