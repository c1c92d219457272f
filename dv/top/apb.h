// =============================================================================
// apb.h : APB4 master for the top-level testbench
// =============================================================================

#ifndef GV_TB_APB_H
#define GV_TB_APB_H

#include <cstdint>
#include <deque>

namespace gvtb {

struct ApbOp {
  bool     write = false;
  uint32_t addr  = 0;
  uint32_t data  = 0;
  uint32_t strb  = 0xF;
  uint32_t prot  = 0;

  // Filled at completion
  bool     done  = false;
  bool     err   = false;
  uint32_t rdata = 0;
  uint64_t edge  = 0;
  int      waits = 0;
};

// Drives one transfer at a time: a setup edge, then access edges until PREADY
// is sampled high. A new setup follows the completing edge directly.
class ApbMaster {
 public:
  enum Phase { kIdle, kSetup, kAccess };

  void push(const ApbOp& op) { queue_.push_back(op); }
  bool idle() const { return phase_ == kIdle && queue_.empty(); }
  Phase phase() const { return phase_; }
  const ApbOp& current() const { return current_; }

  // Signals for the coming edge
  // A transfer in progress keeps its signals; a new one starts only when allowed
  template <class Top>
  void drive(Top* top, uint32_t noise, bool allow_start) {
    if (phase_ == kIdle && !queue_.empty() && allow_start) {
      current_ = queue_.front();
      queue_.pop_front();
      phase_ = kSetup;
      waits_ = 0;
    }
    const bool active = phase_ != kIdle;
    top->i_apb_psel    = active;
    top->i_apb_penable = phase_ == kAccess;
    top->i_apb_pwrite  = active ? current_.write : (noise & 1);
    top->i_apb_paddr   = active ? current_.addr : (noise & 0xFFFFC);
    top->i_apb_pwdata  = active ? current_.data : noise;
    top->i_apb_pstrb   = active ? current_.strb : ((noise >> 4) & 0xF);
    top->i_apb_pprot   = active ? current_.prot : ((noise >> 8) & 7);
  }

  // True when the access completes at this edge
  bool completes(bool pready) const { return phase_ == kAccess && pready; }

  // State change at the edge; returns the finished transfer when there is one
  bool advance(bool pready, bool pslverr, uint32_t prdata, uint64_t edge, ApbOp* finished) {
    if (phase_ == kSetup) {
      phase_ = kAccess;
      return false;
    }
    if (phase_ != kAccess) return false;
    if (!pready) {
      ++waits_;
      return false;
    }
    current_.done  = true;
    current_.err   = pslverr;
    current_.rdata = prdata;
    current_.edge  = edge;
    current_.waits = waits_;
    *finished = current_;
    phase_ = kIdle;
    return true;
  }

  // Reset abandons the transfer in progress and everything queued
  void abandon() {
    phase_ = kIdle;
    queue_.clear();
  }

  int waits() const { return waits_; }

 private:
  std::deque<ApbOp> queue_;
  ApbOp             current_;
  Phase             phase_ = kIdle;
  int               waits_ = 0;
};

}  // namespace gvtb

#endif
