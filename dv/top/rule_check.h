// =============================================================================
// rule_check.h : sliding-window trigger rule checker on the decision port
// =============================================================================

#ifndef GV_TB_RULE_CHECK_H
#define GV_TB_RULE_CHECK_H

#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <string>

#include "apb.h"
#include "model/gv_model.h"

namespace gvtb {

// Follows the rule words, LATENCY and RUN_EN through the host writes that
// completed without PSLVERR, and counts the accepts at o_dec_valid over the
// last W events of every enabled rule. The events before the first event of a
// run count as accepted, as the rule history does, so the window is checked at
// each accept only: a window of real events that exceeds N also exceeds it at
// its last accept.
class RuleChecker {
 public:
  void reset() {
    for (auto& rule : rules_) rule = 0;
    latency_ = gv::kNaturalLatency;
    run_en_ = false;
    start_pending_ = false;
    history_.clear();
  }

  void hostDone(const ApbOp& op) {
    if (!op.write || op.err) return;
    if (op.addr >= gv::kRegRule0 && op.addr < gv::kRegRule0 + 4 * gv::kRules)
      rules_[(op.addr - gv::kRegRule0) / 4] = op.data;
    if (op.addr == gv::kRegLatency) latency_ = int(op.data & 0xFF);
    if (op.addr == gv::kRegCtrl) {
      const bool enable = op.data & 1;
      if (enable && !run_en_) {
        start_pending_ = true;
        start_edge_ = op.edge;
      }
      run_en_ = enable;
    }
  }

  // Empty when every enabled window holds at most N accepts
  std::string decision(uint64_t edge, bool accept) {
    const uint64_t marker = edge - uint64_t(latency_);
    if (start_pending_ && marker > start_edge_) {
      start_pending_ = false;
      history_.assign(256, true);
      ++runs_;
    }
    history_.push_back(accept);
    while (history_.size() > 256) history_.pop_front();
    ++decisions_;
    if (!accept) return "";

    for (int r = 0; r < gv::kRules; ++r) {
      if (!((rules_[r] >> 31) & 1)) continue;
      const uint32_t window = rules_[r] & 0x1FF;
      const uint32_t limit = (rules_[r] >> 16) & 0x1FF;
      uint32_t accepts = 0;
      for (uint32_t k = 0; k < window && k < history_.size(); ++k)
        if (history_[history_.size() - 1 - k]) ++accepts;
      if (accepts > limit) {
        char text[160];
        std::snprintf(text, sizeof text,
                      "rule %d window exceeded: %u accepts in the last %u events (N %u), decision %" PRIu64, r,
                      accepts, window, limit, decisions_);
        return text;
      }
      ++windows_checked_;
    }
    return "";
  }

  uint64_t windowsChecked() const { return windows_checked_; }
  uint64_t runs() const { return runs_; }

 private:
  uint32_t         rules_[gv::kRules] = {};
  int              latency_ = gv::kNaturalLatency;
  bool             run_en_ = false;
  bool             start_pending_ = false;
  uint64_t         start_edge_ = 0;
  std::deque<bool> history_;
  uint64_t         decisions_ = 0;
  uint64_t         windows_checked_ = 0;
  uint64_t         runs_ = 0;
};

}  // namespace gvtb

#endif
