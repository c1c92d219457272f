// =============================================================================
// trace.h : stimulus and expected values for the netlist testbench
// =============================================================================

#ifndef GV_TB_TRACE_H
#define GV_TB_TRACE_H

#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "apb.h"
#include "model/gv_model.h"

namespace gvtb {

// The netlist testbench reads these files with $readmemh, one packed word a
// line. Clock lines hold the inputs of the reset edges and of every edge from
// the start of traffic on. Host transfers are listed in order with their
// expected response, and the testbench runs the handshake itself. Decisions
// and records hold the values that the model expects at the ports.
//
// The RAM image file keeps its size (one image per lane, bank and table of
// 256 words) and stays zero, so the testbench's preload leaves every table
// to the host writes.
class Trace {
 public:
  static constexpr int kImageLanes  = 8;
  static constexpr int kImageTables = 4;
  static constexpr int kImageWords  = 256;

  explicit Trace(const std::string& dir)
      : dir_(dir), image_(size_t(kImageLanes * 2 * kImageTables * kImageWords), 0) {}

  uint64_t trafficStart() const { return traffic_start_; }
  bool trafficStarted() const { return traffic_started_; }

  void beginTraffic(uint64_t edge) {
    traffic_started_ = true;
    traffic_start_ = edge;
  }

  // ===========================================================================
  // Lines
  // ===========================================================================

  void clock(uint64_t edge, bool rst_n, bool marker, uint16_t tag, uint32_t valid, uint32_t start,
             const uint64_t* data, bool daq_ready, bool busy) {
    if (rst_n && !traffic_started_) return;
    char text[200];
    const unsigned flags = (unsigned(rst_n) << 3) | (unsigned(marker) << 2) | (unsigned(daq_ready) << 1) |
                           unsigned(busy);
    const unsigned lanes = (1u << gv::kLanes) - 1;
    std::snprintf(text, sizeof text, "%08x%01x%04x%03x%03x", unsigned(edge), flags, tag, valid & lanes,
                  start & lanes);
    std::string line = text;
    for (int l = gv::kLanes - 1; l >= 0; --l) {
      std::snprintf(text, sizeof text, "%016" PRIx64, data[l]);
      line += text;
    }
    clocks_.push_back(line);
    last_edge_ = edge;
  }

  // Register accesses have their wait states fixed by the datasheet, table
  // accesses take one to four, and a refused table access may take none
  void transfer(const ApbOp& op, const gv::HostResult& expected, int window_bank) {
    const uint64_t setup = op.edge - 1 - uint64_t(op.waits);
    const bool exact = traffic_started_ && setup >= traffic_start_;
    const bool ram = !exact && op.write && !op.err && imageWrite(window_bank, op.addr, op.data);
    const bool table = op.addr >= window::kBase;
    int waits_min = 0, waits_max = 0;
    if (table) {
      waits_min = (expected.err_known && expected.err) ? 0 : 1;
      waits_max = 4;
    } else if (op.write && op.addr == gv::kRegSwapCtrl) {
      waits_min = waits_max = 1;
    }
    const unsigned flags = (unsigned(exact) << 3) | (unsigned(op.write) << 2) |
                           (unsigned(expected.err_known) << 1) | unsigned(expected.err);
    const uint32_t mask = op.write ? 0u : expected.check_mask;
    char text[96];
    std::snprintf(text, sizeof text, "%08x%01x%01x%01x%05x%08x%01x%01x%08x%08x", unsigned(setup), flags, waits_min,
                  waits_max, op.addr & 0xFFFFF, op.data, op.strb & 0xF, (unsigned(ram) << 3) | (op.prot & 0x7),
                  expected.value & mask, mask);
    transfers_.push_back(text);
  }

  void decision(uint64_t edge, bool accept, uint16_t tag) {
    char text[32];
    std::snprintf(text, sizeof text, "%08x%01x%04x", unsigned(edge), unsigned(accept), tag);
    decisions_.push_back(text);
  }

  void record(const gv::DaqRecord& record) {
    char text[32];
    std::snprintf(text, sizeof text, "%08x%08x", record.number, unsigned(record.present_by));
    std::string line = text;
    for (int b = gv::kRecordBeats - 1; b >= 0; --b) {
      for (int j = gv::kBeatWords - 1; j >= 0; --j) {
        std::snprintf(text, sizeof text, "%08x", record.beat[b][j]);
        line += text;
      }
    }
    records_.push_back(line);
  }

  // ===========================================================================
  // Files
  // ===========================================================================

  bool write(uint64_t events, std::string* error) const {
    const std::vector<std::string> sizes = {
        hex(clocks_.size()), hex(transfers_.size()), hex(decisions_.size()), hex(records_.size()),
        hex(traffic_start_), hex(last_edge_),        hex(events)};
    std::vector<std::string> image;
    for (uint32_t word : image_) image.push_back(hex(word));
    return writeFile("sizes.memh", sizes, error) && writeFile("clocks.memh", clocks_, error) &&
           writeFile("transfers.memh", transfers_, error) && writeFile("decisions.memh", decisions_, error) &&
           writeFile("records.memh", records_, error) && writeFile("rams.memh", image, error);
  }

 private:
  // The node tables now hold sibling pairs that span several macros, and
  // their macro layout is not part of the interface specification, so no
  // table write is placed in the image. Every table word is then written
  // over the host port in the netlist run as well.
  bool imageWrite(int bank, uint32_t addr, uint32_t data) {
    (void)bank;
    (void)addr;
    (void)data;
    return false;
  }

  static std::string hex(uint64_t value) {
    char text[16];
    std::snprintf(text, sizeof text, "%08x", unsigned(value));
    return text;
  }

  bool writeFile(const char* name, const std::vector<std::string>& lines, std::string* error) const {
    const std::string path = dir_ + "/" + name;
    FILE* file = std::fopen(path.c_str(), "w");
    if (file == nullptr) {
      *error = "cannot write " + path;
      return false;
    }
    for (const std::string& line : lines) std::fprintf(file, "%s\n", line.c_str());
    // An empty list still needs one word for $readmemh
    if (lines.empty()) std::fprintf(file, "0\n");
    const bool ok = std::fclose(file) == 0;
    if (!ok) *error = "cannot write " + path;
    return ok;
  }

  std::string              dir_;
  bool                     traffic_started_ = false;
  uint64_t                 traffic_start_   = 0;
  uint64_t                 last_edge_       = 0;
  std::vector<std::string> clocks_;
  std::vector<std::string> transfers_;
  std::vector<std::string> decisions_;
  std::vector<std::string> records_;
  std::vector<uint32_t>    image_;
};

}  // namespace gvtb

#endif
