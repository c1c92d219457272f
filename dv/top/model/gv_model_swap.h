// =============================================================================
// gv_model_swap.h : model swap state of the reference model
// =============================================================================

#ifndef GV_MODEL_SWAP_H
#define GV_MODEL_SWAP_H

#include <cstdint>

namespace gv {

enum SwapCode : uint32_t {
  kSwapNone      = 0,
  kSwapNotAhead  = 1,
  kSwapNoMarker  = 2,
  kSwapBusy      = 3,
  kSwapNotArmed  = 4,
  kSwapBadCmd    = 5,
};

constexpr uint32_t kSwapArmBit    = 1u << 16;
constexpr uint32_t kSwapCancelBit = 1u << 17;
constexpr uint16_t kSwapHalfRange = 0x8000;

// SWAP_CTRL write between its wait-state edge, where it is checked, and its
// completing edge, where it acts
struct SwapCommand {
  bool     valid    = false;
  uint64_t edge     = 0;
  uint32_t data     = 0;
  uint32_t code     = kSwapNone;
  bool     applied  = false;
};

struct SwapState {
  bool     armed          = false;
  bool     done           = false;
  bool     cancelled      = false;
  uint32_t code           = kSwapNone;
  uint16_t tag            = 0;
  int      new_bank       = 0;
  bool     prev_at_after  = false;
  bool     commit_pending = false;
  uint64_t commit_edge    = 0;
  bool     table_blocked  = false;
  SwapCommand command;
};

// Bank of one event in flight, for the drain
struct BankUse {
  uint64_t marker_edge   = 0;
  uint64_t decision_edge = 0;
  int      bank          = 0;
};

bool swapModelSelfTest();

// True when tag is at or after the armed tag
inline bool swapAtOrAfter(uint16_t tag, uint16_t armed) { return uint16_t(tag - armed) < kSwapHalfRange; }

}  // namespace gv

#endif
