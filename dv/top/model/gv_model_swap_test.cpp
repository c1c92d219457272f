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

  // Write with one wait state, completing at edge, with an optional marker
  // at the wait-state edge or the completing edge
  bool write(uint64_t edge, uint32_t addr, uint32_t data, uint64_t marker_edge = 0, uint16_t tag = 0) {
    to(edge - 1);
    if (edge_ == marker_edge) model_.marker(edge_, tag);
    model_.endEdge(edge_);
    model_.hostWaitState(edge_++, addr, data, 0xF);
    if (edge_ == marker_edge) model_.marker(edge_, tag);
    model_.endEdge(edge_);
    return !model_.hostWrite(edge_++, addr, data, 0xF).err;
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

struct BankCheck {
  uint16_t tag;
  int      bank;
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
  step.write(7, kRegCtrl, 1);
  check.equal("arm before a marker", step.write(9, kRegSwapCtrl, kSwapArmBit | 101), 0);
  step.marker(20, 100);
  check.equal("arm for the newest tag", step.write(22, kRegSwapCtrl, kSwapArmBit | 100), 0);
  check.equal("code NOT_AHEAD", model.swapState().code, kSwapNotAhead);
  check.equal("cancel with nothing armed", step.write(24, kRegSwapCtrl, kSwapCancelBit), 0);
  check.equal("code NOT_ARMED", model.swapState().code, kSwapNotArmed);
  check.equal("both bits", step.write(26, kRegSwapCtrl, kSwapArmBit | kSwapCancelBit | 101), 0);
  check.equal("code BAD_CMD", model.swapState().code, kSwapBadCmd);
  check.equal("arm for newest + 1", step.write(28, kRegSwapCtrl, kSwapArmBit | 101), 1);
  check.equal("SWAP_STATUS armed", step.read(29, kRegSwapStatus), 0x00650001);
  check.equal("STATUS armed", step.read(30, kRegStatus) & 0x1C, 0x08);
  check.equal("arm while armed", step.write(32, kRegSwapCtrl, kSwapArmBit | 110), 0);
  check.equal("code BUSY", model.swapState().code, kSwapBusy);
  check.equal("table while armed", step.tableSetup(33), 0);

  // Tag 101 takes bank 1, 102 commits at its marker edge + 1
  step.marker(40, 101);
  step.marker(48, 102);
  check.equal("SWAP_STATUS at the commit edge", step.read(49, kRegSwapStatus) & 0xF, 0x3);
  check.equal("SWAP_STATUS after the commit", step.read(50, kRegSwapStatus) & 0xF, 0x6);
  check.equal("BANK_SEL after the commit", step.read(51, kRegBankSel), 1);
  step.marker(56, 103);

  // Drain until the decision edge of tag 100 (20 + 58)
  check.equal("drain end", static_cast<long long>(model.swapDrainEnd(60)), 79);
  check.equal("DRAIN at the last old decision", step.read(78, kRegSwapStatus) & 0x2, 0x2);
  check.equal("DRAIN after it", model.swapDrain(79), 0);
  check.equal("table after the drain", step.tableSetup(79), 1);

  // Marker with the armed tag at the wait-state edge, then at the completing edge
  check.equal("arm, marker A at the wait-state edge", step.write(101, kRegSwapCtrl, kSwapArmBit | 104, 100, 104), 0);
  check.equal("code NOT_AHEAD after a wait-state marker", model.swapState().code, kSwapNotAhead);
  check.equal("arm, marker A at the completing edge", step.write(111, kRegSwapCtrl, kSwapArmBit | 105, 111, 105), 1);
  check.equal("code after the completing-edge marker", model.swapState().code, kSwapNone);
  step.marker(119, 106);
  check.equal("BANK_SEL after the second commit", step.read(121, kRegBankSel), 0);

  // Marker at the setup edge with the armed tag, and a completing-edge marker
  // one ahead of an arm for the newest tag
  step.to(160);
  step.marker(168, 107);
  check.equal("arm, marker A at the setup edge", step.write(170, kRegSwapCtrl, kSwapArmBit | 107), 0);
  check.equal("code NOT_AHEAD after a setup-edge marker", model.swapState().code, kSwapNotAhead);
  check.equal("arm for the newest, marker at the completing edge",
              step.write(176, kRegSwapCtrl, kSwapArmBit | 107, 176, 108), 0);
  check.equal("code NOT_AHEAD with the marker left out", model.swapState().code, kSwapNotAhead);

  // An arm completing at the commit edge sees ARMED from the wait-state edge,
  // even with no old-bank event left to drain
  check.equal("arm 109", step.write(180, kRegSwapCtrl, kSwapArmBit | 109), 1);
  step.marker(300, 109);
  check.equal("arm at the commit edge", step.write(309, kRegSwapCtrl, kSwapArmBit | 120, 308, 110), 0);
  check.equal("code BUSY at the commit edge", model.swapState().code, kSwapBusy);
  check.equal("SWAP_STATUS after the third commit", step.read(310, kRegSwapStatus) & 0x7F, 0x34);

  // Cancel with a marker at its completing edge: that event takes the new
  // bank and drains
  check.equal("arm for 130", step.write(400, kRegSwapCtrl, kSwapArmBit | 130), 1);
  step.marker(410, 129);
  check.equal("cancel, marker at the completing edge", step.write(418, kRegSwapCtrl, kSwapCancelBit, 418, 130), 1);
  check.equal("drain after the late cancel", model.swapDrain(419), 1);
  check.equal("SWAP_STATUS cancelled", step.read(420, kRegSwapStatus) & 0xF, 0xA);
  check.equal("drain end after a cancel", static_cast<long long>(model.swapDrainEnd(420)), 418 + 58 + 1);

  // First marker of a run at the completing edge: NO_MARKER, old bank
  step.write(500, kRegCtrl, 0);
  step.write(502, kRegCtrl, 1);
  check.equal("arm, first marker at the completing edge",
              step.write(510, kRegSwapCtrl, kSwapArmBit | 200, 510, 200), 0);
  check.equal("code NO_MARKER with the marker left out", model.swapState().code, kSwapNoMarker);
  check.equal("SWAP_STATUS after NO_MARKER", step.read(511, kRegSwapStatus) & 0x7F, 0x28);

  // First marker of a run at the wait-state edge counts for NO_MARKER
  step.write(600, kRegCtrl, 0);
  step.write(602, kRegCtrl, 1);
  check.equal("arm, first marker at the wait-state edge",
              step.write(611, kRegSwapCtrl, kSwapArmBit | 301, 610, 300), 1);
  step.marker(620, 301);
  step.marker(628, 302);
  check.equal("BANK_SEL after the fourth commit", step.read(640, kRegBankSel), 0);

  // Bank of every event
  step.to(700);
  const BankCheck expected[] = {{100, 0}, {101, 1}, {102, 1}, {103, 1}, {104, 1}, {105, 0},
                                {106, 0}, {107, 0}, {108, 0}, {109, 1}, {110, 1}, {129, 1},
                                {130, 0}, {200, 1}, {300, 1}, {301, 0}, {302, 0}};
  size_t index = 0;
  for (; model.pendingResults(); ++index) {
    const EventResult& result = model.frontResult();
    if (index < sizeof expected / sizeof expected[0]) {
      char what[48];
      std::snprintf(what, sizeof what, "tag of event %zu", index);
      check.equal(what, result.tag, expected[index].tag);
      std::snprintf(what, sizeof what, "bank of tag %u", unsigned(expected[index].tag));
      check.equal(what, result.bank, expected[index].bank);
    }
    model.popResult();
  }
  check.equal("events", static_cast<long long>(index), static_cast<long long>(sizeof expected / sizeof expected[0]));

  if (check.failures == 0) std::printf("swap self-test: %d checks, 0 failed\n", check.checks);
  return check.failures == 0;
}

}  // namespace gv
