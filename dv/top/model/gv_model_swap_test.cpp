// =============================================================================
// gv_model_swap_test.cpp : hand-worked swap cases for the reference model
// =============================================================================

#include <cstdio>

#include "gv_model.h"

namespace gv {

namespace {

struct SwapChecker {
  int failures = 0;
  int checks = 0;
  void equal(const char* what, long long seen, long long expected) {
    ++checks;
    if (seen == expected) return;
    ++failures;
    std::printf("swap self-test: %s is %lld (0x%llx), expected %lld (0x%llx)\n", what, seen,
                static_cast<unsigned long long>(seen), expected, static_cast<unsigned long long>(expected));
  }
};

void loadZero(Model& model) {
  for (int bank = 0; bank < 2; ++bank)
    for (uint32_t word = 0; word < kTableWords; ++word) {
      uint32_t mask = 0;
      if (model.tableWordMask(word, &mask)) model.pokeTable(bank, word, 0);
    }
}

// Steps the model from edge to edge, with a marker where one is given
class Stepper {
 public:
  explicit Stepper(Model& model) : model_(model) {}
  void to(uint64_t edge) {
    if (edge < edge_) std::printf("swap self-test: edge %llu stepped twice\n", static_cast<unsigned long long>(edge));
    while (edge_ < edge) model_.endEdge(edge_++);
  }
  void marker(uint64_t edge, uint16_t tag) {
    to(edge);
    model_.marker(edge_, tag);
    model_.endEdge(edge_++);
  }
  uint32_t read(uint64_t edge, uint32_t addr) {
    to(edge);
    const HostResult result = model_.hostRead(edge_, addr);
    model_.endEdge(edge_++);
    return result.err ? 0xDEADu : result.value;
  }
  bool write(uint64_t edge, uint32_t addr, uint32_t data) {
    to(edge);
    model_.endEdge(edge_);
    const HostResult result = model_.hostWrite(edge_++, addr, data, 0xF);
    return !result.err;
  }
  bool tableSetup(uint64_t edge) {
    to(edge);
    model_.hostSetup(edge, kTableBase);
    model_.endEdge(edge_++);
    return !model_.hostRead(edge_, kTableBase).err;
  }
  uint64_t edge() const { return edge_; }

 private:
  Model&   model_;
  uint64_t edge_ = 1;
};

}  // namespace

bool swapModelSelfTest() {
  SwapChecker check;
  BuildConfig config;
  config.tree_lanes = 1;
  Model model(config);
  loadZero(model);
  Stepper step(model);

  // Refusals before a marker, then the arm one tag ahead
  check.equal("arm with the run off", step.write(5, kRegSwapCtrl, kSwapArmBit | 101), 0);
  check.equal("code NO_MARKER", model.swapState().code, kSwapNoMarker);
  step.write(6, kRegCtrl, 1);
  check.equal("arm before a marker", step.write(8, kRegSwapCtrl, kSwapArmBit | 101), 0);
  step.marker(20, 100);
  check.equal("arm for the newest tag", step.write(22, kRegSwapCtrl, kSwapArmBit | 100), 0);
  check.equal("code NOT_AHEAD", model.swapState().code, kSwapNotAhead);
  check.equal("cancel with nothing armed", step.write(23, kRegSwapCtrl, kSwapCancelBit), 0);
  check.equal("code NOT_ARMED", model.swapState().code, kSwapNotArmed);
  check.equal("both bits", step.write(24, kRegSwapCtrl, kSwapArmBit | kSwapCancelBit | 101), 0);
  check.equal("code BAD_CMD", model.swapState().code, kSwapBadCmd);
  check.equal("arm for newest + 1", step.write(25, kRegSwapCtrl, kSwapArmBit | 101), 1);
  check.equal("SWAP_STATUS armed", step.read(26, kRegSwapStatus), 0x00650001);
  check.equal("STATUS armed", step.read(27, kRegStatus) & 0x1C, 0x08);
  check.equal("arm while armed", step.write(29, kRegSwapCtrl, kSwapArmBit | 110), 0);
  check.equal("code BUSY", model.swapState().code, kSwapBusy);
  check.equal("table while armed", step.tableSetup(30), 0);

  // Tag 101 takes bank 1, 102 commits at its marker edge + 1
  step.marker(32, 101);
  step.marker(40, 102);
  check.equal("SWAP_STATUS at the commit edge", step.read(41, kRegSwapStatus) & 0xF, 0x3);
  check.equal("SWAP_STATUS after the commit", step.read(42, kRegSwapStatus) & 0xF, 0x6);
  check.equal("BANK_SEL after the commit", step.read(43, kRegBankSel), 1);
  step.marker(48, 103);

  // Drain until the decision edge of tag 100 (20 + 57)
  check.equal("drain end", static_cast<long long>(model.swapDrainEnd(60)), 78);
  check.equal("DRAIN at the last old decision", step.read(77, kRegSwapStatus) & 0x2, 0x2);
  check.equal("DRAIN after it", model.swapDrain(78), 0);
  check.equal("table after the drain", step.tableSetup(78), 1);
  int banks[4] = {-1, -1, -1, -1};
  int results = 0;
  while (model.pendingResults()) {
    if (results < 4) banks[results] = model.frontResult().bank;
    ++results;
    model.popResult();
  }
  check.equal("bank of tag 100", banks[0], 0);
  check.equal("bank of tag 101", banks[1], 1);
  check.equal("bank of tag 102", banks[2], 1);
  check.equal("bank of tag 103", banks[3], 1);

  // Cancel at a marker edge: that event takes the new bank and drains
  check.equal("arm for 110", step.write(90, kRegSwapCtrl, kSwapArmBit | 110), 1);
  step.marker(100, 104);
  step.to(108);
  model.marker(108, 110);
  model.endEdge(108);
  check.equal("cancel at the marker edge", !model.hostWrite(108, kRegSwapCtrl, kSwapCancelBit, 0xF).err, 1);
  step.to(109);
  check.equal("drain after the late cancel", model.swapDrain(109), 1);
  check.equal("SWAP_STATUS cancelled", step.read(110, kRegSwapStatus) & 0xF, 0xA);
  check.equal("drain end after a cancel", static_cast<long long>(model.swapDrainEnd(110)), 108 + 57 + 1);
  step.to(140);
  check.equal("results after the cancel", model.pendingResults(), 1);
  if (model.pendingResults()) model.popResult();
  check.equal("result of the cancelled event", model.pendingResults(), 1);
  if (model.pendingResults()) check.equal("bank of the cancelled event", model.frontResult().bank, 0);

  if (check.failures == 0) std::printf("swap self-test: %d checks, 0 failed\n", check.checks);
  return check.failures == 0;
}

}  // namespace gv
