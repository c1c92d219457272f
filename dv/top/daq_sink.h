// =============================================================================
// daq_sink.h : DAQ stream sink with backpressure for the testbench
// =============================================================================

#ifndef GV_TB_DAQ_SINK_H
#define GV_TB_DAQ_SINK_H

#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <string>

#include "lanes.h"
#include "model/gv_model.h"

namespace gvtb {

enum class DaqMode { kAlways, kRandom, kStall, kBlock };

inline bool parseDaqMode(const std::string& text, DaqMode* mode) {
  if (text == "always") *mode = DaqMode::kAlways;
  else if (text == "random") *mode = DaqMode::kRandom;
  else if (text == "stall") *mode = DaqMode::kStall;
  else if (text == "block") *mode = DaqMode::kBlock;
  else return false;
  return true;
}

inline DaqMode daqMode(const std::string& text) {
  DaqMode mode = DaqMode::kAlways;
  parseDaqMode(text, &mode);
  return mode;
}

// Port values sampled before an edge, with the ready driven for it
struct DaqPort {
  bool     valid = false;
  bool     last  = false;
  bool     ready = false;
  bool     busy  = false;
  uint32_t data[gv::kBeatWords] = {};
};

struct DaqStats {
  uint64_t records     = 0;
  uint64_t beats       = 0;
  uint64_t stall_edges = 0;
  uint64_t busy_edges  = 0;
  uint64_t busy_rises  = 0;
  uint64_t busy_falls  = 0;
  int      held_max    = 0;
};

class DaqSink {
 public:
  DaqSink(DaqMode mode, uint64_t seed) : mode_(mode), random_(seed * 104729 + 3) {}

  void     setMode(DaqMode mode) { mode_ = mode; hold_ = 0; }
  DaqMode  mode() const { return mode_; }
  const DaqStats& stats() const { return stats_; }

  // A scripted ready replaces the mode while it is set
  void setScript(std::function<bool()> script) { script_ = std::move(script); }

  // Ready for the coming edge
  bool ready() {
    if (script_) return script_();
    switch (mode_) {
      case DaqMode::kAlways: return true;
      case DaqMode::kRandom: return (random_.bits() & 1) != 0;
      case DaqMode::kStall:
        if (hold_ > 0) {
          --hold_;
          return false;
        }
        if (random_.chance(0.004)) hold_ = random_.range(40, 600);
        return random_.chance(0.9);
      case DaqMode::kBlock:
        // Long blocks of thousands of events, short open windows between them
        if (hold_ == 0) {
          open_ = !open_;
          hold_ = open_ ? random_.range(300, 2500) : random_.range(16000, 26000);
        }
        --hold_;
        return open_;
    }
    return true;
  }

  // Reset: the port must be idle and the partial record is forgotten
  std::string resetEdge(const DaqPort& port) {
    beat_ = 0;
    stalled_ = false;
    if (port.valid) return "o_daq_tvalid while i_rst_n is low";
    if (port.busy) return "o_daq_busy while i_rst_n is low";
    return "";
  }

  // Checks of one edge against the model state after the previous edge. A
  // last-beat handshake is reported to the model, which pops the record at endEdge.
  std::string edge(uint64_t e, const DaqPort& port, gv::Readout& readout) {
    char text[256];
    if (port.busy != readout.daqBusy()) {
      std::snprintf(text, sizeof text, "o_daq_busy %d, model %d (records held %d, DAQ_WATER 0x%04x)", port.busy,
                    readout.daqBusy(), readout.held(), readout.daqWater());
      return text;
    }
    if (port.busy) ++stats_.busy_edges;
    if (port.busy && !busy_last_) ++stats_.busy_rises;
    if (!port.busy && busy_last_) ++stats_.busy_falls;
    busy_last_ = port.busy;
    if (readout.held() > stats_.held_max) stats_.held_max = readout.held();

    if (!port.valid) {
      if (port.last || port.data[0] || port.data[1] || port.data[2] || port.data[3])
        return "o_daq_tdata or o_daq_tlast not zero while o_daq_tvalid is low";
    }
    if (stalled_) {
      if (!port.valid) return "o_daq_tvalid dropped before i_daq_tready";
      if (port.last != held_.last) return "o_daq_tlast changed while stalled";
      for (int j = 0; j < gv::kBeatWords; ++j)
        if (port.data[j] != held_.data[j]) return "o_daq_tdata changed while stalled";
    }
    stalled_ = port.valid && !port.ready;
    held_ = port;
    if (port.valid && !port.ready) ++stats_.stall_edges;

    const gv::DaqRecord* front = readout.daqFront();
    if (port.valid && front == nullptr) return "o_daq_tvalid with no record held";
    if (front != nullptr && beat_ == 0 && front->present_by != 0 && e >= front->present_by && !port.valid) {
      std::snprintf(text, sizeof text,
                    "record of event %u (tag 0x%04x) written into an empty FIFO at edge %" PRIu64
                    " not presented by edge %" PRIu64,
                    front->number, front->tag, front->edge, front->present_by);
      return text;
    }
    if (!(port.valid && port.ready)) return "";

    // Handshake
    ++stats_.beats;
    if (port.last != (beat_ == gv::kRecordBeats - 1)) {
      std::snprintf(text, sizeof text, "o_daq_tlast %d on beat %d of the record of event %u", port.last, beat_,
                    front->number);
      return text;
    }
    for (int j = gv::kBeatWords - 1; j >= 0; --j) {
      if (port.data[j] != front->beat[beat_][j]) {
        std::snprintf(text, sizeof text,
                      "record of event %u (tag 0x%04x, marker edge %" PRIu64 ") beat %d bits %d:%d expected "
                      "0x%08x seen 0x%08x (beat %08x_%08x_%08x_%08x)",
                      front->number, front->tag, front->marker_edge, beat_, 32 * j + 31, 32 * j,
                      front->beat[beat_][j], port.data[j], port.data[3], port.data[2], port.data[1], port.data[0]);
        return text;
      }
    }
    if (++beat_ == gv::kRecordBeats) {
      beat_ = 0;
      ++stats_.records;
      readout.daqTaken(e);
    }
    return "";
  }

  bool midRecord() const { return beat_ != 0; }

 private:
  DaqMode  mode_;
  Random   random_;
  DaqStats stats_;
  DaqPort  held_;
  bool     stalled_   = false;
  bool     busy_last_ = false;
  bool     open_      = true;
  int      hold_      = 0;
  int      beat_      = 0;
  std::function<bool()> script_;
};

}  // namespace gvtb

#endif
