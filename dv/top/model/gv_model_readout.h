// =============================================================================
// gv_model_readout.h : model of the DAQ readout, rate counters and spy
// =============================================================================

#ifndef GV_MODEL_READOUT_H
#define GV_MODEL_READOUT_H

#include <array>
#include <cstddef>
#include <cstdint>
#include <deque>
#include <vector>

namespace gv {

struct EventResult;
struct HostResult;

constexpr int      kRecordBeats  = 4;
constexpr int      kBeatWords    = 4;
constexpr int      kDaqRecords   = 32;
constexpr int      kRateAt       = 56;
constexpr int      kPresentBy    = 60;
constexpr int      kSpyEntries   = 512;
constexpr int      kSpyWords     = 188;
constexpr int      kSpyWordTag   = 112;
constexpr int      kSpyWordFlags = 113;
constexpr int      kSpyWordRec0  = 114;
constexpr int      kSpyWordTrackFlags = 130;
constexpr int      kSpyWordHole  = 131;
constexpr int      kSpyWordTrack0 = 132;
constexpr int      kSpyPageWords = 80;
constexpr int      kSpyEntryWords = kSpyWords + kSpyPageWords;
constexpr uint32_t kSpyBase      = 0x80000;
constexpr uint32_t kSpyEnd       = 0xFFFFF;
constexpr uint32_t kSpyStride    = 0x400;
constexpr uint32_t kDaqWaterReset = 0x0818;

// One decision record as it leaves on the DAQ stream
struct DaqRecord {
  uint32_t number      = 0;
  uint16_t tag         = 0;
  uint64_t marker_edge = 0;
  uint64_t edge        = 0;   // FIFO arrival, T+57
  uint64_t present_by  = 0;   // beat 0 due on the port by this edge, 0 when not bound
  uint32_t beat[kRecordBeats][kBeatWords] = {};
};

void recordBeats(const EventResult& result, uint32_t beat[kRecordBeats][kBeatWords]);
bool readoutSelfTest();

class Readout {
 public:
  // A paged spy entry belongs to the 12-lane input
  explicit Readout(bool spy_en, bool paged = false) : spy_en_(spy_en), paged_(paged) { reset(0); }

  // Hooks of the event model, in edge order
  void     reset(uint64_t edge);
  uint32_t open(uint64_t edge);
  void     read(const EventResult& result);
  void     endEdge(uint64_t edge);
  void     countClear() { drops_ = 0; }

  // Registers and the spy window. A false return leaves the address to the caller.
  bool       registerRead(uint64_t edge, uint32_t addr, HostResult* result) const;
  bool       registerWrite(uint64_t edge, uint32_t addr, uint32_t data, HostResult* result);
  HostResult spyRead(uint64_t edge, uint32_t addr) const;

  // DAQ port: the harness reports a last-beat handshake before endEdge
  const DaqRecord* daqFront() const { return fifo_.empty() ? nullptr : &fifo_.front(); }
  void     daqTaken(uint64_t edge) { taken_edge_ = edge; taken_ = true; }
  int      held() const { return int(fifo_.size()); }
  bool     daqBusy() const { return busy_; }
  bool     daqIdle() const { return fifo_.empty() && arrivals_.empty(); }
  bool     arrivalAt(uint64_t edge) const;
  uint32_t drops() const { return drops_; }
  uint64_t dropsTotal() const { return drops_total_; }
  uint64_t discarded() const { return discarded_; }
  uint32_t daqWater() const { return daq_water_; }

  // Rate counters
  uint32_t rate(int bit) const { return snapshot_[bit]; }
  uint32_t snapSeq() const { return snap_seq_; }
  bool     boundaryAt(uint64_t edge) const { return boundary_ != 0 && edge == next_boundary_; }
  uint64_t nextBoundary() const { return boundary_ != 0 ? next_boundary_ : 0; }
  bool     fireAt(uint64_t edge) const;
  uint64_t lastBoundary() const { return last_boundary_; }
  uint64_t boundaries() const { return boundaries_; }
  uint64_t boundariesOnFire() const { return boundaries_on_fire_; }

  // Spy buffer
  bool     spyFreezing() const { return freezing_; }
  bool     spyFrozen() const { return frozen_; }
  uint32_t spyCaptured() const { return captured_; }
  void     noteSetup() { setup_frozen_ = frozen_; setup_held_ = spyHeld(); setup_page_ = page_; }
  uint32_t spyPage() const { return page_; }
  uint64_t spyLastCapture() const { return any_capture_ ? last_capture_ : 0; }
  uint32_t spyHeld() const { return counted_ < uint32_t(kSpyEntries) ? counted_ : uint32_t(kSpyEntries); }
  uint32_t spyStatus() const;
  uint32_t spyWord(int entry, int word, int page = 0) const {
    return spy_[size_t(entry)][size_t(page == 0 ? word : kSpyWords + word)];
  }

 private:
  struct InFlight {
    uint32_t number      = 0;
    uint64_t marker_edge = 0;
    bool     captured    = false;
    int      entry       = 0;
  };

  struct Fire {
    uint64_t edge = 0;
    uint64_t raw  = 0;
  };

  void freeze(uint64_t edge);
  void release(uint64_t edge);

  bool spy_en_;
  bool paged_;
  bool paged() const { return paged_; }

  // Event numbering and events between open and record
  uint32_t              opened_ = 0;
  std::deque<InFlight>  in_flight_;
  std::deque<DaqRecord> arrivals_;
  std::deque<Fire>      fires_;

  // Readout FIFO
  std::deque<DaqRecord> fifo_;
  bool     taken_        = false;
  uint64_t taken_edge_   = 0;
  bool     busy_         = false;
  uint32_t daq_water_    = kDaqWaterReset;
  uint32_t drops_        = 0;
  uint64_t drops_total_  = 0;
  uint64_t discarded_    = 0;

  // Rate counters
  uint32_t boundary_      = 0;
  uint64_t next_boundary_ = 0;
  uint32_t running_[64]   = {};
  uint32_t snapshot_[64]  = {};
  uint32_t snap_seq_      = 0;
  uint64_t last_boundary_ = 0;
  uint64_t boundaries_    = 0;
  uint64_t boundaries_on_fire_ = 0;

  // Spy buffer
  bool     freezing_       = false;
  bool     frozen_         = false;
  uint64_t frozen_at_      = 0;
  uint64_t frozen_change_  = 0;
  uint32_t captured_       = 0;
  uint32_t counted_        = 0;
  bool     setup_frozen_   = false;
  uint32_t setup_held_     = 0;
  uint32_t page_           = 0;
  uint32_t setup_page_     = 0;
  uint64_t last_capture_   = 0;
  bool     any_capture_    = false;
  std::vector<std::array<uint32_t, kSpyEntryWords>> spy_;
};

}  // namespace gv

#endif
