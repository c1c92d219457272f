// =============================================================================
// gv_model_swap.cpp : model swap on a tag, drain and table refusal
// =============================================================================

#include "gv_model.h"

namespace gv {

void Model::swapReset() {
  swap_ = SwapState();
  bank_use_.clear();
}

// =============================================================================
// Bank choice at the marker edge
// =============================================================================

int Model::swapBank(uint64_t edge, uint16_t tag, bool in_sequence) {
  int bank = bank_sel_;
  if (swap_.armed) {
    const bool at_after = swapAtOrAfter(tag, swap_.tag);
    if (at_after) bank = swap_.new_bank;

    // Second of two in-sequence events at or after the armed tag
    if (at_after && in_sequence && swap_.prev_at_after) {
      swap_.commit_pending = true;
      swap_.commit_edge = edge + 1;
    }
    swap_.prev_at_after = at_after;
  }
  bank_use_.push_back({edge, edge + uint64_t(latency_), bank});
  return bank;
}

void Model::swapEndEdge(uint64_t edge) {
  if (swap_.commit_pending && swap_.commit_edge == edge) {
    bank_sel_ = swap_.new_bank;
    swap_.armed = false;
    swap_.done = true;
    swap_.commit_pending = false;
  }
  while (!bank_use_.empty() && bank_use_.front().decision_edge < edge) bank_use_.pop_front();
}

// =============================================================================
// Drain
// =============================================================================

// Value held at edge: events count from the edge after their marker to their
// decision edge, as for STATUS.BUSY.
bool Model::swapDrain(uint64_t edge) const {
  for (const auto& use : bank_use_)
    if (use.bank != bank_sel_ && use.marker_edge < edge && edge <= use.decision_edge) return true;
  return false;
}

// First edge from edge on whose held DRAIN is 0, with no new event taking the
// window bank
uint64_t Model::swapDrainEnd(uint64_t edge) const {
  uint64_t end = edge;
  for (const auto& use : bank_use_)
    if (use.bank != bank_sel_ && use.decision_edge + 1 > end) end = use.decision_edge + 1;
  return end;
}

uint32_t Model::swapStatusBits(uint64_t edge) const {
  return (swap_.armed ? 0x08u : 0u) | (swapDrain(edge) ? 0x10u : 0u);
}

// =============================================================================
// Host side
// =============================================================================

void Model::hostSetup(uint64_t edge, uint32_t addr) {
  const bool table = addr >= kTableBase && addr <= kTableEnd;
  swap_.table_blocked = table && (swap_.armed || swapDrain(edge));
}

HostResult Model::swapRead(uint64_t edge, uint32_t addr) const {
  HostResult result;
  if (addr == kRegSwapCtrl) {
    result.value = swap_.tag;
    return result;
  }
  result.value = (swap_.armed ? 0x1u : 0u) | (swapDrain(edge) ? 0x2u : 0u) | (swap_.done ? 0x4u : 0u) |
                 (swap_.cancelled ? 0x8u : 0u) | (swap_.code << 4) | (uint32_t(swap_.tag) << 16);
  return result;
}

// A SWAP_CTRL write is checked at its wait-state edge, after every update of
// that edge, so a marker at the completing edge never reaches PSLVERR or CODE.
// Refusal priority: BAD_CMD, then NO_MARKER, BUSY and NOT_AHEAD for an arm.
void Model::hostWaitState(uint64_t edge, uint32_t addr, uint32_t data, uint32_t strb) {
  if (addr != kRegSwapCtrl || strb != 0xF) return;
  const uint64_t complete = edge + 1;
  const bool arm = data & kSwapArmBit;
  const bool cancel = data & kSwapCancelBit;
  const uint16_t tag = uint16_t(data & 0xFFFF);
  uint32_t code = kSwapNone;

  if (arm && cancel) {
    code = kSwapBadCmd;
  } else if (arm) {
    const uint16_t ahead = uint16_t(tag - last_tag_);
    if (!run_en_ || !run_has_event_) code = kSwapNoMarker;
    else if (swap_.armed || swapDrain(complete)) code = kSwapBusy;
    else if (ahead == 0 || ahead >= kSwapHalfRange) code = kSwapNotAhead;
  } else if (cancel) {
    // A commit due at the completing edge follows a marker at this edge
    const bool commits = swap_.commit_pending && swap_.commit_edge == complete;
    if (!swap_.armed || commits) code = kSwapNotArmed;
  }

  swap_.command = SwapCommand();
  swap_.command.valid = true;
  swap_.command.edge = complete;
  swap_.command.data = data;
  swap_.command.code = code;
}

void Model::swapArm(uint16_t tag) {
  swap_.armed = true;
  swap_.tag = tag;
  swap_.new_bank = 1 - bank_sel_;
  swap_.done = false;
  swap_.cancelled = false;
  swap_.prev_at_after = false;
}

// An accepted arm acts before a marker at its completing edge, so that marker
// is the first event of the armed swap
void Model::swapCompletingEdge(uint64_t edge) {
  SwapCommand& command = swap_.command;
  const bool arm = (command.data & kSwapArmBit) && !(command.data & kSwapCancelBit);
  if (!command.valid || command.edge != edge || command.applied || command.code != kSwapNone || !arm) return;
  swapArm(uint16_t(command.data & 0xFFFF));
  command.applied = true;
}

// A cancel acts after a marker at its completing edge
HostResult Model::swapWrite(uint64_t edge, uint32_t data) {
  HostResult result;
  result.check_mask = 0;
  const SwapCommand command = swap_.command;
  swap_.command = SwapCommand();
  if (!command.valid || command.edge != edge || command.data != data) {
    if (error_.empty()) error_ = "SWAP_CTRL write completed with no wait-state edge before it";
    result.err_known = false;
    return result;
  }

  const bool arm = data & kSwapArmBit;
  const bool cancel = data & kSwapCancelBit;
  if (!arm && !cancel) return result;
  if (command.code != kSwapNone) {
    swap_.code = command.code;
    result.err = true;
    return result;
  }
  swap_.code = kSwapNone;
  if (arm) {
    if (!command.applied) swapArm(uint16_t(data & 0xFFFF));
  } else {
    swap_.armed = false;
    swap_.cancelled = true;
    swap_.commit_pending = false;
  }
  return result;
}

// A run disable cancels an armed swap. CODE belongs to SWAP_CTRL writes only.
void Model::swapRunDisabled() {
  if (!swap_.armed) return;
  swap_.armed = false;
  swap_.cancelled = true;
  swap_.commit_pending = false;
}

}  // namespace gv
