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
// PADDR, PWRITE and PPROT are held through a transfer, and PWDATA and PSTRB
// through a write only. A read drives PSTRB low and a new PWDATA at every
// clock, since APB leaves PWDATA free in a read.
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
      if (!current_.write) current_.strb = 0;
      phase_ = kSetup;
      waits_ = 0;
    }
    const bool active = phase_ != kIdle;
    const bool write = active && current_.write;

    // PWDATA of a read, never repeated at the next clock
    uint32_t free_data = noise;
    if (phase_ == kAccess && free_data == last_data_) free_data = ~free_data;
    last_data_ = free_data;

    top->i_apb_psel    = active;
    top->i_apb_penable = phase_ == kAccess;
    top->i_apb_pwrite  = active ? current_.write : (noise & 1);
    top->i_apb_paddr   = active ? current_.addr : (noise & 0xFFFFC);
    top->i_apb_pwdata  = write ? current_.data : free_data;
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
  Phase             phase_     = kIdle;
  int               waits_     = 0;
  uint32_t          last_data_ = 0;
};

// =============================================================================
// Table window addresses
// =============================================================================

// Byte addresses of the table window as the interface specification lays
// them out (section 14.5), independent of the model's own table layout
namespace window {

constexpr uint32_t kBase        = 0x10000;
constexpr uint32_t kEnd         = 0x7FFFF;
constexpr uint32_t kLaneBase    = 0x40000;
constexpr uint32_t kLaneStride  = 0x2000;
constexpr uint32_t kLaneOffsets = 2048;
constexpr uint32_t kLeafOffset  = 1024;
constexpr uint32_t kClassOffset = 1280;
constexpr uint32_t kBaseScore   = 0xC000;
constexpr uint32_t kCut         = 0xC040;
constexpr uint32_t kTrigger     = 0xC100;
constexpr uint32_t kPrescale    = 0xC200;
constexpr uint32_t kTrackParams = 0xC300;

// Bits that a node word keeps
constexpr uint32_t kSplitMask     = 0xFFFFFFFF;
constexpr uint32_t kThresholdMask = 0x81FFFFFF;

constexpr int32_t kThresholdMin = -16777216;
constexpr int32_t kThresholdMax = 16777215;

inline uint32_t lane(int lane, uint32_t offset) { return kLaneBase + kLaneStride * uint32_t(lane) + 4 * offset; }

// Node n of level k is at heap index h = 2^k - 1 + n. Word 0 is the split
// word, word 1 the threshold word.
inline uint32_t heap(int level, int node) { return (1u << level) - 1 + uint32_t(node); }
inline uint32_t node(int lane_number, int tree, uint32_t heap_index, int word) {
  return lane(lane_number, 128 * uint32_t(tree) + 2 * heap_index + uint32_t(word));
}
inline uint32_t leafRow(int lane_number, int tree, int row) {
  return lane(lane_number, kLeafOffset + 32 * uint32_t(tree) + uint32_t(row));
}
inline uint32_t classWord(int lane_number) { return lane(lane_number, kClassOffset); }

// Model-wide word w (0xC000 and up) is at byte address 4w
inline uint32_t wide(uint32_t word) { return 4 * word; }

inline uint32_t splitWord(int fa, int fb, int wa, int wb) {
  return uint32_t(fa & 0xFF) | (uint32_t(fb & 0xFF) << 8) | (uint32_t(wa & 0xFF) << 16) | (uint32_t(wb & 0xFF) << 24);
}
// Cut word: 7:0 index, 8 src (1 feature), 9 op (1 less than)
inline uint32_t cutWord(uint32_t index, bool feature, bool less) {
  return (index & 0xFF) | (uint32_t(feature) << 8) | (uint32_t(less) << 9);
}

inline uint32_t thresholdWord(int32_t threshold, bool dflt) {
  return (uint32_t(threshold) & 0x1FFFFFF) | (uint32_t(dflt) << 31);
}

// A node that always goes right, whatever its features
inline uint32_t rightSplit() { return splitWord(0, 0, 0, 0); }
inline uint32_t rightThreshold() { return thresholdWord(kThresholdMin, false); }

inline bool inLaneBlock(uint32_t addr, int lanes) {
  return addr >= kLaneBase && addr < kLaneBase + kLaneStride * uint32_t(lanes);
}

}  // namespace window

}  // namespace gvtb

#endif
