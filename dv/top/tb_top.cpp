// =============================================================================
// tb_top.cpp : top-level testbench against the reference model
// =============================================================================

#include <array>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <fstream>
#include <functional>
#include <map>
#include <memory>
#include <sstream>
#include <string>
#include <vector>

#include "Vgv_top.h"
#include "apb.h"
#include "daq_sink.h"
#include "lanes.h"
#include "model/gv_model.h"
#include "model/model_selftest.h"
#include "preload.h"
#include "rule_check.h"
#include "trace.h"
#include "verilated.h"
#if VM_COVERAGE
#include <unistd.h>

#include "verilated_cov.h"
#endif

#ifndef GV_TREE_LANES
#define GV_TREE_LANES 32
#endif
#ifndef GV_PAIRWISE_EN
#define GV_PAIRWISE_EN 1
#endif
#ifndef GV_SPY_EN
#define GV_SPY_EN 1
#endif
#ifndef GV_MULTICLASS_EN
#define GV_MULTICLASS_EN 1
#endif
#ifndef GV_TRACK_EN
#define GV_TRACK_EN 1
#endif
#ifndef GV_OBJ_LANES
#define GV_OBJ_LANES 8
#endif

namespace gvtb {

constexpr uint32_t kLaneMask = (1u << kPortLanes) - 1;

// Smallest LATENCY of the interface specification (section 3.2), kept apart
// from the model's own constant so that literal checks do not share its faults
constexpr int kLatencyMin = 58;

// =============================================================================
// Options and ensemble files
// =============================================================================

struct Options {
  std::string test      = "physics";
  std::string ensemble;
  std::string ensemble2;
  std::string ensdir    = "build/top/ensembles";
  std::string reset_at  = "clear";
  std::string daq       = "always";
  std::string spy       = "full";
  int         events    = 200;
  uint64_t    seed      = 1;
  int         latency   = kLatencyMin;
  uint64_t    max_cycles = 0;
  double      fault_rate  = 0.45;
  int         fault_lanes = 2;
  int         spy_entries = 0;
  std::string dump;
  std::string objects;
  std::string trace;
  std::string nodes;
  std::string track_params = "mixed";
  std::string preload;
};

std::string plusarg(int argc, char** argv, const char* name, const std::string& fallback) {
  const std::string prefix = std::string("+") + name + "=";
  for (int i = 1; i < argc; ++i)
    if (std::strncmp(argv[i], prefix.c_str(), prefix.size()) == 0) return argv[i] + prefix.size();
  return fallback;
}

bool hasPlusarg(int argc, char** argv, const char* name) {
  const std::string prefix = std::string("+") + name;
  for (int i = 1; i < argc; ++i)
    if (std::strncmp(argv[i], prefix.c_str(), prefix.size()) == 0) return true;
  return false;
}

// Byte address of a word of an ensemble file
inline uint32_t ensembleAddr(uint32_t word) { return gv::tableByte(word); }

struct Ensemble {
  std::string name;
  std::vector<std::pair<uint32_t, uint32_t>> words;
  uint64_t veto_mask = 0;
  uint64_t accept_mask = 0;
};

bool loadEnsemble(const std::string& path, Ensemble* ensemble, std::string* error) {
  std::ifstream file(path);
  if (!file) {
    *error = "cannot open ensemble file " + path;
    return false;
  }
  ensemble->name = path;
  std::string line;
  int number = 0;
  while (std::getline(file, line)) {
    ++number;
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    std::string first, second, extra;
    fields >> first >> second;
    if (first.empty() || second.empty() || (fields >> extra)) {
      *error = path + ":" + std::to_string(number) + ": cannot parse \"" + line + "\"";
      return false;
    }
    char* end = nullptr;
    const unsigned long long value = std::strtoull(second.c_str(), &end, 0);
    if (*end != '\0') {
      *error = path + ":" + std::to_string(number) + ": bad value \"" + second + "\"";
      return false;
    }
    if (first == "veto_mask") {
      ensemble->veto_mask = value;
    } else if (first == "accept_mask") {
      ensemble->accept_mask = value;
    } else {
      const unsigned long word = std::strtoul(first.c_str(), &end, 0);
      if (*end != '\0' || word >= gv::kTableWords || value > 0xFFFFFFFFull) {
        *error = path + ":" + std::to_string(number) + ": bad table word line \"" + line + "\"";
        return false;
      }
      ensemble->words.emplace_back(uint32_t(word), uint32_t(value));
    }
  }
  if (ensemble->words.empty()) {
    *error = path + ": no table words";
    return false;
  }
  return true;
}

// Input words of whole events for +objects=FILE: the build's object words
// (56, or 96 in the 12-lane input) in hex a line, or those with the 28 track
// words after them
bool loadObjects(const std::string& path, std::vector<EventObjects>* events,
                 std::vector<std::array<uint64_t, gv::kTracks>>* tracks, std::string* error) {
  std::ifstream file(path);
  if (!file) {
    *error = "cannot open object file " + path;
    return false;
  }
  std::string line;
  int number = 0;
  while (std::getline(file, line)) {
    ++number;
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    std::array<uint64_t, kBuildSlots + gv::kTracks> words{};
    std::string field;
    int count = 0;
    while (fields >> field) {
      char* end = nullptr;
      const unsigned long long value = std::strtoull(field.c_str(), &end, 16);
      if (*end != '\0' || count >= kBuildSlots + gv::kTracks) {
        *error = path + ":" + std::to_string(number) + ": bad object line";
        return false;
      }
      words[size_t(count++)] = value;
    }
    if (count != kBuildSlots && count != kBuildSlots + gv::kTracks) {
      *error = path + ":" + std::to_string(number) + ": expected " + std::to_string(kBuildSlots) +
               " object words, or " + std::to_string(kBuildSlots + gv::kTracks) + " with the track words";
      return false;
    }
    if (count > kBuildSlots && tracks->size() != events->size()) {
      *error = path + ":" + std::to_string(number) + ": track words on some lines only";
      return false;
    }
    EventObjects objects{};
    std::copy(words.begin(), words.begin() + kBuildSlots, objects.begin());
    events->push_back(objects);
    if (count > kBuildSlots) {
      std::array<uint64_t, gv::kTracks> event_tracks{};
      std::copy(words.begin() + kBuildSlots, words.end(), event_tracks.begin());
      tracks->push_back(event_tracks);
    }
  }
  if (!tracks->empty() && tracks->size() != events->size()) {
    *error = path + ": track words on some lines only";
    return false;
  }
  if (events->empty()) {
    *error = path + ": no events";
    return false;
  }
  return true;
}

// =============================================================================
// Bench
// =============================================================================

struct ExpectedDecision {
  uint64_t edge        = 0;
  uint64_t marker_edge = 0;
  uint32_t number      = 0;
  uint16_t tag         = 0;
  bool     accept      = false;
};

struct Stats {
  uint64_t events = 0, accepts = 0, vetoed = 0, records = 0, seq_err = 0, discarded = 0, dropped = 0;
  uint64_t lanes_good = 0, lane_flag[4] = {};
  uint32_t lanes_flagged = 0;
  uint64_t vertices = 0, usable_tracks = 0, associated_tracks = 0, track_lanes_bad = 0, track_entries_valid = 0;
  uint64_t raw_seen = 0, prescaled_seen = 0, saturated = 0;
  uint64_t latency_min = ~0ull, latency_max = 0;
  uint64_t window_waits[5] = {};
};

class Bench {
 public:
  Bench(const Options& options, const gv::BuildConfig& config, VerilatedContext* context)
      : options_(options),
        model_(config),
        random_(options.seed * 7919 + 17),
        traffic_(options.seed, TrafficConfig()),
        daq_(daqMode(options.daq), options.seed) {
    top_ = std::make_unique<Vgv_top>(context);
    max_cycles_ = options.max_cycles;
    chooseTrackParams(options.track_params, options.seed);
    if (!options.dump.empty()) openDump(config);
    if (!options.trace.empty()) trace_ = std::make_unique<Trace>(options.trace);
    if (options.preload == "ram") {
      preload_ = std::make_unique<RamPreload>(context, config.tree_lanes);
      if (!preload_->error().empty()) fail("preload: " + preload_->error());
    }
  }

  ~Bench() {
    top_->final();
    if (dump_ != nullptr) std::fclose(dump_);
  }

  gv::Model& model() { return model_; }
  Traffic& traffic() { return traffic_; }
  DaqSink& daq() { return daq_; }
  uint64_t edge() const { return edge_; }
  Stats& stats() { return stats_; }
  const Options& options() const { return options_; }
  Trace* trace() { return trace_.get(); }
  RamPreload* preload() { return preload_.get(); }
  void setResetLow(bool low) { rst_n_ = !low; }
  void abandonApb() { apb_.abandon(); }
  void setTrafficConfig(const TrafficConfig& config) { traffic_.setConfig(config); }
  void setMaxCycles(uint64_t cycles) {
    if (max_cycles_ == 0) max_cycles_ = cycles;
  }

  // Lanes that the build receives, whose flags and counters can be non-zero
  int receivedLanes() const { return model_.config().track_en ? kPortLanes : kObjLanesBuild; }

  // Track selection that loadTables writes into each bank
  const gv::TrackParams& trackParams(int bank) const { return track_params_[bank]; }
  void setTrackParams(int bank, const gv::TrackParams& params) { track_params_[bank] = params; }

  [[noreturn]] void fail(const std::string& text) {
    std::printf("MISMATCH at edge %" PRIu64 ": %s\n", edge_, text.c_str());
    std::printf("TEST FAILED\n");
    std::fflush(stdout);
    top_->final();
    if (dump_ != nullptr) std::fclose(dump_);
    std::exit(1);
  }

  void failField(const char* unit, const ExpectedDecision* decision, const char* field, uint64_t expected,
                 uint64_t seen) {
    char text[320];
    if (decision != nullptr) {
      std::snprintf(text, sizeof text,
                    "%s of event %u (tag 0x%04x, marker edge %" PRIu64 "): %s expected 0x%" PRIx64 " seen 0x%" PRIx64,
                    unit, decision->number, decision->tag, decision->marker_edge, field, expected, seen);
    } else {
      std::snprintf(text, sizeof text, "%s: %s expected 0x%" PRIx64 " seen 0x%" PRIx64, unit, field, expected,
                    seen);
    }
    fail(text);
  }

  // ===========================================================================
  // One clock
  // ===========================================================================

  void tick() {
    const uint64_t e = edge_;
    Vgv_top* top = top_.get();
    const uint64_t noise = random_.bits();

    // Inputs for this edge
    top->i_rst_n = rst_n_;
    const bool daq_ready = daq_.ready();
    top->i_daq_tready = daq_ready;
    apb_.drive(top, uint32_t(noise), rst_n_);
    if (rst_n_ && apb_.phase() == ApbMaster::kSetup) model_.readout().noteSetup();

    traffic_.generate(e, markers_, lanes_);
    while (!markers_.empty() && markers_.front().first < e) fail("marker scheduled in the past");
    const bool marker = !markers_.empty() && markers_.front().first == e;
    const uint16_t tag = marker ? markers_.front().second : uint16_t(noise >> 32);
    if (marker) markers_.pop_front();
    top->i_evt_marker = marker;
    top->i_evt_tag = tag;

    bool valid[kPortLanes] = {};
    bool start[kPortLanes] = {};
    uint64_t data[kPortLanes] = {};
    uint32_t valid_bits = 0, start_bits = 0;
    for (int l = 0; l < kPortLanes; ++l) {
      LaneItem item;
      if (lanes_[l].next(e, &item)) {
        valid[l] = true;
        start[l] = item.start;
        data[l] = item.data;
      } else {
        start[l] = (random_.bits() & 3) == 0;
        data[l] = random_.bits();
      }
      valid_bits |= uint32_t(valid[l]) << l;
      start_bits |= uint32_t(start[l]) << l;
      top->i_lane_data[2 * l] = uint32_t(data[l]);
      top->i_lane_data[2 * l + 1] = uint32_t(data[l] >> 32);
    }
    top->i_lane_valid = valid_bits;
    top->i_lane_start = start_bits;
    if (trace_) trace_->clock(e, rst_n_, marker, tag, valid_bits, start_bits, data, daq_ready,
                              rst_n_ && model_.readout().daqBusy());

    top->i_clk = 0;
    top->eval();

    // Outputs at this edge
    const bool dec_valid = top->o_dec_valid;
    const bool dec_accept = top->o_dec_accept;
    const uint32_t dec_tag = top->o_dec_tag;
    const bool pready = top->o_apb_pready;
    const bool pslverr = top->o_apb_pslverr;
    const uint32_t prdata = top->o_apb_prdata;
    DaqPort daq;
    daq.valid = top->o_daq_tvalid;
    daq.last  = top->o_daq_tlast;
    daq.busy  = top->o_daq_busy;
    daq.ready = daq_ready;
    for (int j = 0; j < gv::kBeatWords; ++j) daq.data[j] = top->o_daq_tdata[j];

    if (e > 0) checkPorts(e, dec_valid, dec_accept, dec_tag, pready, pslverr, prdata);
    if (e > 0 && rst_n_ && apb_.phase() == ApbMaster::kAccess) checkApbInputPaths(pready, pslverr, prdata);
    if (e > 0) {
      const uint64_t taken = daq_.stats().records;
      const gv::DaqRecord* front = model_.readout().daqFront();
      const gv::DaqRecord record = front != nullptr ? *front : gv::DaqRecord();
      const std::string problem = rst_n_ ? daq_.edge(e, daq, model_.readout()) : daq_.resetEdge(daq);
      if (!problem.empty()) fail("DAQ port: " + problem);
      if (trace_ && daq_.stats().records != taken) trace_->record(record);
    }

    // Model at this edge
    gv::HostResult expected;
    const bool apb_done = rst_n_ && apb_.completes(pready);
    const ApbOp op = apb_.current();
    const bool swap_write = rst_n_ && apb_.phase() == ApbMaster::kAccess && op.write && op.addr == gv::kRegSwapCtrl;
    const bool wait_state_edge = swap_write && apb_.waits() == 0;
    if (swap_write && pready == wait_state_edge) {
      char text[128];
      std::snprintf(text, sizeof text, "APB write of SWAP_CTRL: PREADY %d in access clock %d, expected one wait state",
                    int(pready), apb_.waits() + 1);
      fail(text);
    }
    if (!rst_n_) {
      model_.reset(e);
      rule_check_.reset();
      dropExpectations(e);
    } else {
      if (apb_.phase() == ApbMaster::kSetup) model_.hostSetup(e, op.addr);
      if (apb_done && !op.write) expected = model_.hostRead(e, op.addr);
      if (marker) model_.marker(e, tag);
      for (int l = 0; l < kPortLanes; ++l)
        if (valid[l]) model_.laneWord(e, l, start[l], data[l]);
      model_.endEdge(e);
      if (wait_state_edge) model_.hostWaitState(e, op.addr, op.data, op.strb);
      if (apb_done && op.write) expected = model_.hostWrite(e, op.addr, op.data, op.strb);
      if (!model_.error().empty()) fail("model: " + model_.error());
      takeResults();
    }
    stats_.records   = daq_.stats().records;
    stats_.dropped   = model_.readout().dropsTotal();
    stats_.discarded = model_.readout().discarded();

    if (e > 0 && rst_n_) checkDecision(e, dec_valid, dec_accept, dec_tag);
    if (e > 0 && rst_n_ && dec_valid) {
      const std::string rule_error = rule_check_.decision(e, dec_accept);
      if (!rule_error.empty()) fail("trigger rule checker: " + rule_error);
    }

    ApbOp finished;
    if (rst_n_ && apb_.advance(pready, pslverr, prdata, e, &finished)) {
      rule_check_.hostDone(finished);
      checkApb(finished, expected);
      if (apb_log_ != nullptr) apb_log_->push_back(finished);
      if (trace_) trace_->transfer(finished, expected, 1 - model_.bankSel());
    }
    if (apb_.waits() > 16) fail("APB transfer stalled for more than 16 wait states");

    top->i_clk = 1;
    top->eval();
    ++edge_;
    if (max_cycles_ != 0 && edge_ > max_cycles_) fail("watchdog: cycle limit reached");
  }

  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; ++i) tick();
  }

  // ===========================================================================
  // Port checks
  // ===========================================================================

  void checkPorts(uint64_t e, bool dec_valid, bool dec_accept, uint32_t dec_tag, bool pready, bool pslverr,
                  uint32_t prdata) {
    (void)e;
    if (!rst_n_) {
      if (dec_valid) failField("reset", nullptr, "o_dec_valid while i_rst_n is low", 0, 1);
      if (pready) failField("reset", nullptr, "o_apb_pready while i_rst_n is low", 0, 1);
      if (pslverr) failField("reset", nullptr, "o_apb_pslverr while i_rst_n is low", 0, 1);
    }
    if (!dec_valid && (dec_accept || dec_tag != 0))
      failField("decision port", nullptr, "o_dec_accept/o_dec_tag while o_dec_valid is low", 0,
                (uint64_t(dec_accept) << 16) | dec_tag);
    const bool write_access = top_->i_apb_psel && top_->i_apb_penable && top_->i_apb_pwrite;
    if ((!pready || write_access) && prdata != 0)
      failField("APB", nullptr, "o_apb_prdata while PREADY is low or on a write", 0, prdata);
    if (!pready && pslverr) failField("APB", nullptr, "o_apb_pslverr while PREADY is low", 0, 1);
  }

  // The APB response must not depend on the marker, tag or lane inputs of
  // the same edge, so they are inverted, the outputs compared, and restored.
  void checkApbInputPaths(bool pready, bool pslverr, uint32_t prdata) {
    Vgv_top* top = top_.get();
    const uint8_t marker = top->i_evt_marker;
    const uint16_t tag = top->i_evt_tag;
    const uint32_t valid = top->i_lane_valid;
    const uint32_t start = top->i_lane_start;
    top->i_evt_marker = !marker;
    top->i_evt_tag = uint16_t(~tag);
    top->i_lane_valid = ~valid & kLaneMask;
    top->i_lane_start = ~start & kLaneMask;
    top->eval();
    const bool seen_ready = top->o_apb_pready;
    const bool seen_error = top->o_apb_pslverr;
    const uint32_t seen_data = top->o_apb_prdata;
    top->i_evt_marker = marker;
    top->i_evt_tag = tag;
    top->i_lane_valid = valid;
    top->i_lane_start = start;
    top->eval();
    if (seen_ready != pready || seen_error != pslverr || seen_data != prdata) {
      char text[200];
      std::snprintf(text, sizeof text,
                    "APB response changed with the marker, tag and lane inputs inverted: PREADY %d to %d, "
                    "PSLVERR %d to %d, PRDATA 0x%08x to 0x%08x",
                    int(pready), int(seen_ready), int(pslverr), int(seen_error), prdata, seen_data);
      fail(text);
    }
  }

  void checkDecision(uint64_t e, bool valid, bool accept, uint32_t tag) {
    while (!expected_decisions_.empty() && expected_decisions_.front().edge < e) {
      const ExpectedDecision lost = expected_decisions_.front();
      failField("decision", &lost, "expected decision edge already passed", lost.edge, e);
    }
    const bool due = !expected_decisions_.empty() && expected_decisions_.front().edge == e;
    if (!due) {
      if (valid) failField("decision port", nullptr, "o_dec_valid with no decision due", 0, 1);
      return;
    }
    const ExpectedDecision d = expected_decisions_.front();
    expected_decisions_.pop_front();
    if (!valid) failField("decision", &d, "o_dec_valid", 1, 0);
    if (accept != d.accept) failField("decision", &d, "o_dec_accept", d.accept, accept);
    if (tag != d.tag) failField("decision", &d, "o_dec_tag", d.tag, tag);
    if (trace_) trace_->decision(d.edge, d.accept, d.tag);
    if (dump_ != nullptr) dumpDecision(d, accept);
    const uint64_t latency = e - d.marker_edge;
    stats_.latency_min = std::min(stats_.latency_min, latency);
    stats_.latency_max = std::max(stats_.latency_max, latency);
    if (accept) ++stats_.accepts;
  }

  void checkApb(const ApbOp& op, const gv::HostResult& expected) {
    char what[96];
    std::snprintf(what, sizeof what, "APB %s of 0x%05x (data 0x%08x, strobes 0x%x)", op.write ? "write" : "read",
                  op.addr, op.data, op.strb);
    const bool table = (op.addr >= window::kBase && op.addr <= window::kEnd) ||
                       (op.addr >= gv::kSpyBase && op.addr <= gv::kSpyEnd);
    const bool registers = op.addr < window::kBase;
    const int register_waits = op.write && op.addr == gv::kRegSwapCtrl ? 1 : 0;
    if (registers && op.waits != register_waits)
      failField(what, nullptr, "wait states", uint64_t(register_waits), uint64_t(op.waits));
    if (table && (op.waits < 1 || op.waits > 4))
      failField(what, nullptr, "wait states (1 to 4)", 1, uint64_t(op.waits));
    if (table) ++stats_.window_waits[op.waits];
    if (expected.err_known && op.err != expected.err) failField(what, nullptr, "PSLVERR", expected.err, op.err);
    if (!op.write) {
      if (op.err && op.rdata != 0) failField(what, nullptr, "PRDATA of a refused read", 0, op.rdata);
      if (!op.err && (op.rdata & expected.check_mask) != (expected.value & expected.check_mask))
        failField(what, nullptr, "PRDATA", expected.value & expected.check_mask, op.rdata & expected.check_mask);
    }
    last_apb_ = op;
    last_apb_expected_ = expected;
  }

  void describe(const gv::EventResult& x) {
    std::printf("expected event %u tag 0x%04x bank %d marker edge %" PRIu64 ":\n", x.number, x.tag, x.bank,
                x.marker_edge);
    for (int l = 0; l < kPortLanes; ++l)
      std::printf("  lane %d good %d flags 0x%x\n", l, x.lane_good[l], x.flags[l].nibble());
    std::printf("  vertex %d z_PV %d peak %u associated %u usable %u\n", int(x.vertex.exists), x.vertex.z_pv,
                x.vertex.peak, x.vertex.assoc_count, x.vertex.usable_count);
    std::printf("  scores %d %d %d %d raw 0x%016" PRIx64 " prescaled 0x%016" PRIx64 "\n", x.scores[0],
                x.scores[1], x.scores[2], x.scores[3], x.raw, x.prescaled);
    std::printf("  counts %d %d %d %d, HT %u\n", x.counts[0], x.counts[1], x.counts[2], x.counts[3],
                x.feat[52].key);
  }

  // ===========================================================================
  // Decision dump
  // ===========================================================================

  // One line per decided event: number, tag, the accept seen at the port, the
  // good lanes (12 bits, 16 in the 12-lane input), the run start, the build's
  // object words and the 28 track words of the aligned read
  void openDump(const gv::BuildConfig& config) {
    dump_ = std::fopen(options_.dump.c_str(), "w");
    if (dump_ == nullptr) fail("cannot write the decision dump " + options_.dump);
    std::fprintf(dump_, "# Gravina-BDT decision dump\n");
    std::fprintf(dump_, "build tree_lanes %d pairwise %d multiclass %d track %d obj_lanes %d\n", config.tree_lanes,
                 int(config.pairwise_en), int(config.multiclass_en), int(config.track_en), kObjLanesBuild);
    std::fprintf(dump_, "ensemble %s\n", options_.ensemble.c_str());
  }

  void dumpDecision(const ExpectedDecision& d, bool accept) {
    const auto found = dump_inputs_.find(d.number);
    if (found == dump_inputs_.end()) fail("decision dump: no inputs recorded for the event");
    const gv::EventResult& x = found->second;
    uint32_t good = 0;
    for (int l = 0; l < kPortLanes; ++l) good |= uint32_t(x.lane_good[l]) << l;
    std::fprintf(dump_, "event %u %04x %d %0*x %d", x.number, x.tag, int(accept), kPortLanes / 4, good,
                 int(x.run_first));
    for (int s = 0; s < kBuildSlots; ++s) std::fprintf(dump_, " %016" PRIx64, x.words[s]);
    for (int t = 0; t < gv::kTracks; ++t) std::fprintf(dump_, " %016" PRIx64, x.tracks[t]);
    std::fprintf(dump_, "\n");
    dump_inputs_.erase(found);
  }

  // ===========================================================================
  // Expectations
  // ===========================================================================

  void takeResults() {
    while (model_.pendingResults()) {
      const gv::EventResult& x = model_.frontResult();
      ExpectedDecision d{x.decision_edge, x.marker_edge, x.number, x.tag, x.accept};
      expected_decisions_.push_back(d);
      ++stats_.events;
      if (x.vetoed) ++stats_.vetoed;
      if (x.seq_err) ++stats_.seq_err;
      for (int l = 0; l < kPortLanes; ++l) {
        if (x.lane_good[l]) ++stats_.lanes_good;
        if (x.flags[l].absent) ++stats_.lane_flag[0];
        if (x.flags[l].crc) ++stats_.lane_flag[1];
        if (x.flags[l].tag) ++stats_.lane_flag[2];
        if (x.flags[l].skew) ++stats_.lane_flag[3];
        if (x.flags[l].nibble() != 0) stats_.lanes_flagged |= 1u << l;
        if (trackLane(l) && x.flags[l].nibble() != 0) ++stats_.track_lanes_bad;
      }
      if (x.vertex.exists) ++stats_.vertices;
      for (int i = gv::kTrackFeature0; i < gv::kFeatures; ++i) stats_.track_entries_valid += x.feat[i].valid;
      stats_.usable_tracks += x.vertex.usable_count;
      stats_.associated_tracks += x.vertex.assoc_count;
      if (result_hook_) result_hook_(x);
      if (dump_ != nullptr) dump_inputs_[x.number] = x;
      stats_.raw_seen |= x.raw;
      stats_.prescaled_seen |= x.prescaled;
      for (int c = 0; c < gv::kClasses; ++c)
        if (x.scores[c] == gv::kScoreMax || x.scores[c] == gv::kScoreMin) ++stats_.saturated;
      model_.popResult();
    }
  }

  void dropExpectations(uint64_t reset_edge) {
    while (!expected_decisions_.empty() && expected_decisions_.back().edge >= reset_edge)
      expected_decisions_.pop_back();
  }

  const std::deque<std::pair<uint64_t, uint16_t>>& scheduledMarkers() const { return markers_; }

  // Scripted stimulus beside the traffic generator, markers kept in edge order
  void addMarker(uint64_t edge, uint16_t tag) {
    if (edge <= edge_) fail("stimulus error: scripted marker in the past");
    auto place = markers_.begin();
    while (place != markers_.end() && place->first < edge) ++place;
    if (place != markers_.end() && place->first == edge) fail("stimulus error: two markers at one edge");
    markers_.insert(place, {edge, tag});
  }
  LaneDriver& lane(int l) { return lanes_[l]; }
  void setResultHook(std::function<void(const gv::EventResult&)> hook) { result_hook_ = std::move(hook); }
  const std::function<void(const gv::EventResult&)>& resultHook() const { return result_hook_; }
  const RuleChecker& ruleChecker() const { return rule_check_; }

  bool markerScheduledAt(uint64_t e) const {
    for (const auto& m : markers_)
      if (m.first == e) return true;
    return false;
  }

  bool decisionDueAt(uint64_t e, bool with_records = true) const {
    for (const auto& d : expected_decisions_)
      if (d.edge == e) return true;
    return with_records && model_.readout().arrivalAt(e);
  }

  bool expectationsEmpty() const { return expected_decisions_.empty() && model_.readout().daqIdle(); }

  // ===========================================================================
  // Host transfers
  // ===========================================================================

  ApbOp transfer(const ApbOp& op) {
    apb_.push(op);
    uint64_t limit = edge_ + 64;
    while (!apb_.idle()) {
      tick();
      if (edge_ > limit) fail("APB transfer did not complete within 64 clocks");
    }
    return last_apb_;
  }

  ApbOp write(uint32_t addr, uint32_t data, uint32_t strb = 0xF) {
    ApbOp op;
    op.write = true;
    op.addr = addr;
    op.data = data;
    op.strb = strb;
    op.prot = uint32_t(random_.bits() & 7);
    return transfer(op);
  }

  ApbOp read(uint32_t addr) {
    ApbOp op;
    op.addr = addr;
    op.prot = uint32_t(random_.bits() & 7);
    return transfer(op);
  }

  const gv::HostResult& lastExpected() const { return last_apb_expected_; }

  // Completed transfers are appended to log while it is set
  void logApb(std::vector<ApbOp>* log) { apb_log_ = log; }

  // Queue without waiting, for back-to-back loads
  void queue(const ApbOp& op) { apb_.push(op); }
  void waitApb() {
    while (!apb_.idle()) tick();
  }
  bool apbIdle() const { return apb_.idle(); }

  // ===========================================================================
  // Traffic
  // ===========================================================================

  bool stimulusDone() const {
    if (traffic_.running() || !markers_.empty()) return false;
    for (const auto& lane : lanes_)
      if (!lane.empty()) return false;
    return true;
  }

  void waitStimulus() {
    while (!stimulusDone()) {
      tick();
      daqChores();
    }
  }

  // Under backpressure, DAQ_STATUS and DAQ_DROPS are read during traffic, and
  // DAQ_WATER moves under the random and stall modes
  void daqChores() {
    if (daq_.mode() == DaqMode::kAlways || !apb_.idle() || edge_ % 2048 != 0) return;
    ApbOp op;
    op.addr = gv::kRegDaqStatus;
    apb_.push(op);
    op.addr = gv::kRegDaqDrops;
    apb_.push(op);
    if (daq_.mode() == DaqMode::kBlock || edge_ % 8192 != 0) return;
    const uint32_t high = uint32_t(random_.range(4, 32));
    op.write = true;
    op.addr = gv::kRegDaqWater;
    op.data = (edge_ % 16384 == 0) ? gv::kDaqWaterReset : (uint32_t(random_.range(0, int(high))) << 8) | high;
    apb_.push(op);
  }

  // The DAQ sink takes every beat while draining, then returns to its mode
  void drain() {
    waitStimulus();
    const DaqMode mode = daq_.mode();
    daq_.setMode(DaqMode::kAlways);
    uint64_t limit = edge_ + gv::kLatencyMax + 64 + 4 * gv::kDaqRecords;
    while (!expectationsEmpty() || model_.busy(edge_)) {
      tick();
      if (edge_ > limit) fail("events or records still pending long after the last marker");
    }
    run(16);
    daq_.setMode(mode);
  }

 private:
  Options                   options_;
  gv::Model                 model_;
  Random                    random_;
  Traffic                   traffic_;
  std::unique_ptr<Vgv_top>  top_;
  DaqSink                   daq_;
  ApbMaster                 apb_;
  LaneDriver                lanes_[kPortLanes];
  std::deque<std::pair<uint64_t, uint16_t>> markers_;
  std::deque<ExpectedDecision> expected_decisions_;
  ApbOp                     last_apb_;
  gv::HostResult            last_apb_expected_;
  Stats                     stats_;
  RuleChecker               rule_check_;
  std::function<void(const gv::EventResult&)> result_hook_;
  std::vector<ApbOp>*       apb_log_ = nullptr;
  uint64_t                  edge_ = 0;
  uint64_t                  max_cycles_ = 0;
  bool                      rst_n_ = false;
  FILE*                     dump_ = nullptr;
  std::unique_ptr<Trace>    trace_;
  std::unique_ptr<RamPreload> preload_;
  std::map<uint32_t, gv::EventResult> dump_inputs_;
  gv::TrackParams           track_params_[2] = {};

  // Bank 1, which most tests run on, takes a nominal selection and bank 0
  // one drawn from the seed (+track_params=mixed). "nominal" and "random"
  // give both banks the one kind.
  void chooseTrackParams(const std::string& style, uint64_t seed) {
    Random random(seed * 2654435761u + 11);
    for (int bank = 0; bank < 2; ++bank) {
      const bool drawn = style == "random" || (style == "mixed" && bank == 0);
      track_params_[bank] = drawn ? drawnTrackParams(random) : nominalTrackParams();
    }
  }

  static gv::TrackParams nominalTrackParams() {
    gv::TrackParams p{};
    p.min_stubs = 4;
    p.max_chi2 = 4;
    p.weight_clip = 256;
    const unsigned bounds[3] = {256, 435, 614};
    const unsigned windows[4] = {15, 20, 30, 45};
    for (int r = 0; r < 3; ++r) p.eta_bound[r] = bounds[r];
    for (int r = 0; r < 4; ++r) p.assoc_window[r] = windows[r];
    return p;
  }

  // Now and then a limit: no selection, nothing passing, clip 0 or full,
  // bounds out of order, windows 0 or 4095
  static gv::TrackParams drawnTrackParams(Random& random) {
    gv::TrackParams p{};
    p.min_stubs = unsigned(random.chance(0.1) ? random.range(0, 7) : random.range(2, 5));
    p.max_chi2 = unsigned(random.chance(0.1) ? random.range(0, 7) : random.range(3, 7));
    const int clip = random.range(0, 9);
    p.weight_clip = unsigned(clip == 0 ? 1023 : clip == 1 ? random.range(0, 8) : random.range(20, 1023));
    unsigned bound = unsigned(random.range(100, 400));
    for (int r = 0; r < 3; ++r) {
      p.eta_bound[r] = bound;
      bound += unsigned(random.range(0, 400));
      if (random.chance(0.1)) p.eta_bound[r] = unsigned(random.range(0, 4095));
    }
    for (int r = 0; r < 4; ++r) {
      p.assoc_window[r] = unsigned(random.range(5, 80));
      if (random.chance(0.05)) p.assoc_window[r] = random.chance(0.5) ? 0u : 4095u;
    }
    return p;
  }
};

// Readout checks and scenarios, defined with the tests
void spySample(Bench& bench, int entries);
void compareReadout(Bench& bench);
void printReadout(Bench& bench);
void requireReadout(Bench& bench);
int  testRate(Bench& bench);
int  testSpy(Bench& bench);

// =============================================================================
// Scenario steps
// =============================================================================

void resetFor(Bench& bench, int cycles) {
  bench.setResetLow(true);
  bench.run(uint64_t(cycles));
  bench.setResetLow(false);
}

void expectRead(Bench& bench, uint32_t addr, uint32_t value) {
  const ApbOp op = bench.read(addr);
  if (op.err || op.rdata != value) {
    char what[64];
    std::snprintf(what, sizeof what, "read of 0x%05x", addr);
    bench.failField(what, nullptr, "value", value, op.err ? 0xDEAD0000DEADull : op.rdata);
  }
}

// Track selection of the bank that the window addresses, from the harness.
// The words are written in every build, and read back.
void loadTrackParams(Bench& bench) {
  uint32_t words[gv::kTrackParamWords];
  gv::trackParamsToWords(bench.trackParams(1 - bench.model().bankSel()), words);
  for (int i = 0; i < gv::kTrackParamWords; ++i) {
    ApbOp op;
    op.write = true;
    op.addr = window::wide(window::kTrackParams + uint32_t(i));
    op.data = words[i];
    bench.queue(op);
  }
  for (int i = 0; i < gv::kTrackParamWords; ++i) {
    ApbOp op;
    op.addr = window::wide(window::kTrackParams + uint32_t(i));
    bench.queue(op);
  }
  bench.waitApb();
}

// Preloaded words read back through the window, so that a wrong macro image
// fails the run
void readBackPreload(Bench& bench, RamPreload& preload) {
  const uint64_t words = preload.wordsWritten();
  const auto sample = preload.sample(64, bench.options().seed + bench.edge());
  for (const auto& word : sample) {
    const ApbOp op = bench.read(ensembleAddr(word.first));
    if (op.err || op.rdata != word.second) {
      char what[64];
      std::snprintf(what, sizeof what, "preloaded word 0x%05x", ensembleAddr(word.first));
      bench.failField(what, nullptr, "value read back", word.second, op.err ? 0xDEAD0000DEADull : op.rdata);
    }
  }
  std::printf("preload: %" PRIu64 " table words in %d macros, %zu read back\n", words, preload.macros(),
              sample.size());
}

// The ensemble's words, then the harness's track selection unless the
// ensemble sets its own. With +preload=ram the words of the RAM tables go
// straight into the inactive bank's macros while no event runs, and a load
// during a run stays on the window.
void loadTables(Bench& bench, const Ensemble& ensemble) {
  bench.waitApb();
  gv::Model& model = bench.model();
  RamPreload* preload = bench.preload();
  if (model.runEnabled() || model.busy(bench.edge()) || model.swapArmed() || model.swapDrain(bench.edge()))
    preload = nullptr;
  const int bank = 1 - model.bankSel();

  // Lane blocks past the build's lanes are skipped, as their writes are refused
  const int lanes = model.config().tree_lanes;
  bool track_words = false;
  for (const auto& word : ensemble.words) {
    const uint32_t addr = ensembleAddr(word.first);
    if (addr >= window::kLaneBase && !window::inLaneBlock(addr, lanes)) continue;
    if (word.first >= window::kTrackParams && word.first < window::kTrackParams + gv::kTrackParamWords)
      track_words = true;
    if (preload != nullptr && preload->write(bank, word.first, word.second)) {
      model.pokeTable(bank, word.first, word.second);
      continue;
    }
    ApbOp op;
    op.write = true;
    op.addr = addr;
    op.data = word.second;
    bench.queue(op);
  }
  bench.waitApb();
  if (!track_words) loadTrackParams(bench);
  if (preload != nullptr) readBackPreload(bench, *preload);
}

// Table words given by byte address, written back to back
void loadWords(Bench& bench, const std::vector<std::pair<uint32_t, uint32_t>>& words) {
  for (const auto& word : words) {
    ApbOp op;
    op.write = true;
    op.addr = word.first;
    op.data = word.second;
    bench.queue(op);
  }
  bench.waitApb();
}

// A sample of the loaded words read back, unused bits included
void readBack(Bench& bench, const Ensemble& ensemble, int count, uint64_t seed) {
  Random random(seed);
  for (int i = 0; i < count; ++i) {
    const auto& word = ensemble.words[size_t(random.range(0, int(ensemble.words.size()) - 1))];
    const uint32_t addr = ensembleAddr(word.first);
    if (addr >= window::kLaneBase && !window::inLaneBlock(addr, bench.model().config().tree_lanes)) continue;
    const ApbOp op = bench.read(addr);
    if (op.err) bench.failField("table read back", nullptr, "PSLVERR", 0, 1);
  }
}

void configure(Bench& bench, int bank, int latency, uint64_t veto, uint64_t accept) {
  bench.write(gv::kRegBankSel, uint32_t(bank));
  bench.write(gv::kRegLatency, uint32_t(latency));
  bench.write(gv::kRegVetoLo, uint32_t(veto));
  bench.write(gv::kRegVetoHi, uint32_t(veto >> 32));
  bench.write(gv::kRegAcceptLo, uint32_t(accept));
  bench.write(gv::kRegAcceptHi, uint32_t(accept >> 32));
  for (int r = 0; r < gv::kRules; ++r) bench.write(gv::kRegRule0 + 4 * r, 0);
  const uint32_t readback[] = {gv::kRegBankSel,   gv::kRegLatency,   gv::kRegVetoLo, gv::kRegVetoHi,
                               gv::kRegAcceptLo,  gv::kRegAcceptHi,  gv::kRegRule0};
  for (uint32_t addr : readback) bench.read(addr);
  if (bench.model().latency() != latency || bench.model().bankSel() != bank)
    bench.fail("run constants were not taken by the model; the configuration ran while busy");
}

void enableRun(Bench& bench, bool enable) { bench.write(gv::kRegCtrl, enable ? 1 : 0); }

// CTRL write that completes at a marker edge, so the marker sees the old RUN_EN
void enableRunOnMarker(Bench& bench, bool enable) {
  while (!(bench.apbIdle() && bench.markerScheduledAt(bench.edge() + 1))) bench.tick();
  const uint64_t marker = bench.edge() + 1;
  const uint32_t events = bench.model().eventsCounter();
  const uint32_t idle = bench.model().markerIdles();
  const ApbOp op = bench.write(gv::kRegCtrl, enable ? 1 : 0);
  if (op.edge != marker) bench.fail("stimulus error: CTRL write did not complete at the marker edge");
  const bool opened = bench.model().eventsCounter() == events + 1 && bench.model().markerIdles() == idle;
  const bool idled = bench.model().eventsCounter() == events && bench.model().markerIdles() == idle + 1;
  if (enable ? !idled : !opened) bench.fail("stimulus error: the marker at the CTRL write edge saw the new RUN_EN");
}

// Counter registers after the traffic has drained
void compareCounters(Bench& bench) {
  bench.run(gv::kQuietEdges + 2);
  const uint32_t globals[] = {gv::kRegEvents,     gv::kRegAccepts, gv::kRegMarkerDrop,
                              gv::kRegMarkerIdle, gv::kRegTagSeq,  gv::kRegLastTag};
  for (uint32_t addr : globals) {
    bench.read(addr);
    if (bench.lastExpected().check_mask != 0xFFFFFFFF) bench.fail("counter read while traffic was not quiet");
  }
  compareReadout(bench);
  for (int l = 0; l < kPortLanes; ++l) {
    for (int c = 0; c < gv::kLaneCounters; ++c) {
      const uint32_t count = bench.model().laneCounter(l, c);
      const ApbOp op = bench.read(gv::kRegLaneCnt0 + gv::kLaneCntStride * l + 4 * c);
      if (op.err || op.rdata != count) {
        static const char* names[] = {"ABSENT", "CRC", "TAG", "SKEW", "STRAY", "TRUNC"};
        char what[64];
        std::snprintf(what, sizeof what, "lane %d %s counter", l, names[c]);
        bench.failField(what, nullptr, "value", count, op.rdata);
      }
    }
  }
}

void printStats(Bench& bench) {
  const Stats& s = bench.stats();
  const uint64_t received = uint64_t(bench.receivedLanes());
  std::printf("events %" PRIu64 ", records %" PRIu64 ", discarded by reset %" PRIu64 ", accepts %" PRIu64
              ", vetoed %" PRIu64 ", tag sequence flags %" PRIu64 "\n",
              s.events, s.records, s.discarded, s.accepts, s.vetoed, s.seq_err);
  std::printf("good lanes %" PRIu64 " of %" PRIu64 ", flags absent %" PRIu64 " crc %" PRIu64 " tag %" PRIu64
              " skew %" PRIu64 "\n",
              s.lanes_good, s.events * received, s.lane_flag[0], s.lane_flag[1], s.lane_flag[2], s.lane_flag[3]);
  std::printf("track lanes flagged %" PRIu64 ", vertex in %" PRIu64 " events, usable tracks %" PRIu64
              ", associated %" PRIu64 "\n",
              s.track_lanes_bad, s.vertices, s.usable_tracks, s.associated_tracks);
  std::printf("raw bits seen 0x%016" PRIx64 ", prescaled bits seen 0x%016" PRIx64 ", saturated scores %" PRIu64
              "\n",
              s.raw_seen, s.prescaled_seen, s.saturated);
  std::printf("marker drops %u, idle markers %u, clocks %" PRIu64 "\n", bench.model().markerDrops(),
              bench.model().markerIdles(), bench.edge());
  std::printf("table and spy accesses with 1, 2, 3 and 4 wait states: %" PRIu64 ", %" PRIu64 ", %" PRIu64
              ", %" PRIu64 "\n",
              s.window_waits[1], s.window_waits[2], s.window_waits[3], s.window_waits[4]);
  printReadout(bench);
}

Ensemble requireEnsemble(Bench& bench, const std::string& name) {
  if (name.empty()) bench.fail("no ensemble given (+ensemble=NAME)");
  std::string path = name;
  if (path.find('/') == std::string::npos) path = bench.options().ensdir + "/" + name + ".txt";
  Ensemble ensemble;
  std::string error;
  if (!loadEnsemble(path, &ensemble, &error)) bench.fail(error);
  return ensemble;
}

// Reset, load the inactive bank, select it and enable the run
Ensemble bringUp(Bench& bench, int latency, bool check_reset_values) {
  resetFor(bench, 4);
  expectRead(bench, gv::kRegId, gv::kIdValue);
  if (check_reset_values) {
    const uint32_t registers[] = {gv::kRegBuild,    gv::kRegCtrl,     gv::kRegStatus,    gv::kRegLatency,
                                  gv::kRegBankSel,  gv::kRegVetoLo,   gv::kRegVetoHi,    gv::kRegAcceptLo,
                                  gv::kRegAcceptHi, gv::kRegRule0,    gv::kRegRule0 + 4, gv::kRegRule0 + 8,
                                  gv::kRegRule0 + 12, gv::kRegBoundary, gv::kRegDaqWater, gv::kRegLastTag,
                                  gv::kRegEvents,   gv::kRegAccepts,  gv::kRegMarkerDrop, gv::kRegMarkerIdle,
                                  gv::kRegTagSeq,   gv::kRegSnapSeq,  gv::kRegSpyCtrl,   gv::kRegSpyStatus,
                                  gv::kRegDaqStatus, gv::kRegDaqDrops, gv::kRegRate0,    gv::kRegRate0 + 252};
    bench.run(gv::kQuietEdges + 2);
    for (uint32_t addr : registers) bench.read(addr);
    if (kDenseBuild) bench.read(gv::kRegSpyPage);
    for (int l = 0; l < kPortLanes; ++l)
      for (int c = 0; c < gv::kLaneCounters; ++c) bench.read(gv::kRegLaneCnt0 + gv::kLaneCntStride * l + 4 * c);
  }
  const Ensemble ensemble = requireEnsemble(bench, bench.options().ensemble);
  loadTables(bench, ensemble);
  readBack(bench, ensemble, 64, bench.options().seed);
  configure(bench, 1, latency, ensemble.veto_mask, ensemble.accept_mask);
  enableRun(bench, true);
  return ensemble;
}

uint64_t budget(int events, int spacing) { return uint64_t(events) * uint64_t(spacing) + 400000; }

// =============================================================================
// Tests
// =============================================================================

TrafficConfig physicsTraffic() { return TrafficConfig(); }

TrafficConfig degradedTraffic(const Options& options) {
  TrafficConfig config;
  config.full_rate      = 0.5;
  config.min_spacing    = 9;
  config.max_spacing    = 30;
  config.fault_event    = options.fault_rate;
  config.max_fault_lanes = options.fault_lanes;
  config.p_crc          = 3;
  config.p_tag          = 2;
  config.p_lane_field   = 1;
  config.p_late         = 2;
  config.p_early        = 1;
  config.p_missing      = 2;
  config.p_truncate     = 1;
  config.p_no_start     = 1;
  config.p_orphan       = 1;
  config.p_gaps         = 2;
  config.p_duplicate    = 1;
  config.p_crc_nibble   = 1;
  config.p_tag_nibble   = 2;
  config.p_std_frame    = 1;
  config.p_tag_jump     = 0.03;
  config.p_close_marker = 0.03;
  config.p_exchange     = 0.02;
  return config;
}

void requireAllGood(Bench& bench) {
  const Stats& s = bench.stats();
  if (s.lanes_good != s.events * uint64_t(bench.receivedLanes()))
    bench.fail("stimulus error: a lane was not good in a clean test");
}

// Tracks reach the vertex in some events and not in others, and none is
// usable when every object is absent
void requireTracks(Bench& bench, Content content) {
  const Stats& s = bench.stats();
  if (!bench.model().config().track_en) {
    if (s.usable_tracks != 0 || s.track_lanes_bad != 0 || s.track_entries_valid != 0)
      bench.fail("model: a track used, flagged or in a valid entry without track lanes");
    return;
  }
  if (content == Content::kEmpty) {
    if (s.usable_tracks != 0) bench.fail("stimulus error: a usable track in an event of absent objects");
    return;
  }
  if (s.events >= 200 && (s.vertices == 0 || s.vertices == s.events))
    bench.fail("coverage: a vertex in every event or in none");
}

void requireDecisions(Bench& bench) {
  const Stats& s = bench.stats();
  if (s.events == 0 || s.records + s.dropped + s.discarded != s.events)
    bench.fail("not every event produced a checked record, a counted drop or a discard by reset");
  requireReadout(bench);
  if (s.accepts == 0 || s.accepts == s.events)
    std::printf("note: accept is constant over this run (%" PRIu64 " of %" PRIu64 ")\n", s.accepts, s.events);
}

int testTraffic(Bench& bench, const TrafficConfig& config, Content content) {
  const Options& o = bench.options();
  TrafficConfig traffic = config;
  traffic.content = content;
  bench.setTrafficConfig(traffic);
  bench.setMaxCycles(budget(o.events, 24));
  if (!o.objects.empty()) {
    std::vector<EventObjects> events;
    std::vector<std::array<uint64_t, gv::kTracks>> tracks;
    std::string error;
    if (!loadObjects(o.objects, &events, &tracks, &error)) bench.fail(error);
    bench.traffic().setObjects(events);
    if (!tracks.empty()) bench.traffic().setTracks(tracks);
  }
  bringUp(bench, o.latency, o.test == "powerup");
  bench.traffic().start(bench.edge() + 20, o.events);
  bench.drain();
  compareCounters(bench);
  printStats(bench);
  requireDecisions(bench);
  if (o.test == "latency" || o.test == "physics" || o.test == "powerup" || o.test == "empty") requireAllGood(bench);
  requireTracks(bench, content);
  if (o.test == "latency") {
    const Stats& s = bench.stats();
    std::printf("latency: LATENCY %d, marker to o_dec_valid %" PRIu64 " to %" PRIu64 " clocks, variation %" PRIu64
                " over %" PRIu64 " events\n",
                o.latency, s.latency_min, s.latency_max, s.latency_max - s.latency_min, s.events);
    if (o.latency == kLatencyMin)
      std::printf("natural latency: %" PRIu64 " clocks (%.1f ns at 533 MHz)\n", s.latency_min,
                  double(s.latency_min) * 1000.0 / 533.0);
    if (s.latency_max != s.latency_min || s.latency_min != uint64_t(o.latency)) bench.fail("latency varied");
  }
  if (o.test == "degraded") {
    const Stats& s = bench.stats();
    const gv::Model& m = bench.model();
    uint32_t stray = 0, trunc = 0;
    for (int l = 0; l < kPortLanes; ++l) {
      stray += m.laneCounter(l, gv::kCntStray);
      trunc += m.laneCounter(l, gv::kCntTrunc);
    }
    const FaultStats& f = bench.traffic().faults();
    std::printf("faults: crc %d tag %d lane %d late %d early %d missing %d truncated %d no-start %d orphan %d "
                "gaps %d duplicate %d tag-jump %d close-marker %d; STRAY %u TRUNC %u\n",
                f.crc, f.tag, f.lane_field, f.late, f.early, f.missing, f.truncate, f.no_start, f.orphan, f.gaps,
                f.duplicate, f.tag_jump, f.close_marker, stray, trunc);
    if (s.lane_flag[0] == 0 || s.lane_flag[1] == 0 || s.lane_flag[2] == 0 || s.lane_flag[3] == 0 ||
        s.seq_err == 0 || m.markerDrops() == 0 || stray == 0 || trunc == 0)
      bench.fail("coverage: the degraded run missed a flag, a counter or a marker case");
    if (m.config().track_en && s.track_lanes_bad == 0) bench.fail("coverage: no fault reached a track lane");
    if (kDenseBuild) {
      std::printf("dense faults: crc nibble %d, tag nibble in words 0-3 %d %d %d %d, standard frame %d, "
                  "exchanged pairs %d; lanes flagged 0x%04x\n",
                  f.crc_nibble, f.tag_nibble[0], f.tag_nibble[1], f.tag_nibble[2], f.tag_nibble[3], f.std_frame,
                  f.exchange, s.lanes_flagged);
      if (s.lanes_flagged != kLaneMask || f.crc_nibble == 0 || f.std_frame == 0 || f.exchange == 0 ||
          f.tag_nibble[0] == 0 || f.tag_nibble[1] == 0 || f.tag_nibble[2] == 0 || f.tag_nibble[3] == 0)
        bench.fail("coverage: the degraded run missed a lane or a dense frame fault");
    }
  }
  // Without track lanes, spy entries read whole: track words and beat 3 zero
  if (!bench.model().config().track_en && bench.model().config().spy_en) spySample(bench, 12);
  if (o.test == "powerup") {
    // Counter clear with the run still enabled
    bench.write(gv::kRegCtrl, 3);
    compareCounters(bench);
    expectRead(bench, gv::kRegEvents, 0);
  }
  return 0;
}

// Reset in mid-traffic, then reprogramming and a new run on the surviving tables
int testReset(Bench& bench) {
  const Options& o = bench.options();
  bench.setTrafficConfig(physicsTraffic());
  bench.setMaxCycles(budget(o.events * 2, 8));
  const Ensemble ensemble = bringUp(bench, o.latency, false);
  bench.traffic().setSkew(0, 0);
  bench.traffic().start(bench.edge() + 20, 1000000);

  // Let half of the events run, then pick a reset that ends on a marker edge
  while (bench.stats().events < uint64_t(o.events / 2)) bench.tick();
  // The reset lasts 2 to 9 clocks, starts while a table read waits for PREADY
  // and ends on a marker edge. Its first edge either avoids a due decision or,
  // with +reset_at=decision, meets one.
  const bool on_decision = o.reset_at == "decision";
  int reset_cycles = 0;
  while (reset_cycles == 0) {
    const uint64_t first = bench.edge() + 2;
    const bool due = on_decision ? bench.decisionDueAt(first, false) : bench.decisionDueAt(first);
    if (bench.apbIdle() && due == on_decision) {
      for (int cycles = 2 + int(o.seed % 8), tries = 0; tries < 8; ++tries, cycles = 2 + (cycles - 1) % 8) {
        if (bench.markerScheduledAt(first + uint64_t(cycles))) {
          reset_cycles = cycles;
          break;
        }
      }
    }
    if (reset_cycles == 0) bench.tick();
  }
  ApbOp held;
  held.addr = window::lane(0, uint32_t(1 + o.seed % 125));
  bench.queue(held);
  bench.run(2);
  if (bench.apbIdle()) bench.fail("stimulus error: the table read completed before the reset");

  // Lane 0 has skew 0, so its start word meets the marker at the release edge
  const uint64_t release = bench.edge() + uint64_t(reset_cycles);
  bench.setResetLow(true);
  while (bench.edge() < release) bench.tick();
  bench.abandonApb();
  bench.setResetLow(false);

  // APB setup phase, marker and lane start word at the first edge after reset
  ApbOp op;
  op.addr = gv::kRegLatency;
  bench.queue(op);
  bench.waitApb();
  if (bench.lastExpected().value != uint32_t(kLatencyMin)) bench.fail("model kept LATENCY over reset");
  if (bench.model().markerIdles() == 0) bench.fail("stimulus error: no marker at the first edge after reset");

  bench.run(40);
  const int latency = o.latency == kLatencyMin ? 80 : kLatencyMin;
  configure(bench, 1, latency, ensemble.veto_mask, ensemble.accept_mask);
  enableRunOnMarker(bench, true);
  const uint64_t before = bench.stats().events;
  while (bench.stats().events < before + uint64_t(o.events / 2)) bench.tick();
  bench.traffic().stop();
  bench.drain();
  compareCounters(bench);
  printStats(bench);
  requireDecisions(bench);
  return 0;
}

// Run constants refused during traffic and while busy, taken when idle
int testRunConstants(Bench& bench) {
  const Options& o = bench.options();
  bench.setTrafficConfig(physicsTraffic());
  bench.setMaxCycles(budget(o.events * 2, 8) + 400000);

  // Both banks loaded, so BANK_SEL can move
  resetFor(bench, 4);
  const Ensemble first = requireEnsemble(bench, o.ensemble);
  const Ensemble second = requireEnsemble(bench, o.ensemble2.empty() ? o.ensemble : o.ensemble2);
  loadTables(bench, second);
  bench.write(gv::kRegBankSel, 1);
  loadTables(bench, first);
  configure(bench, 1, o.latency, first.veto_mask, first.accept_mask);

  // Register map corners
  bench.write(gv::kRegId, 0);
  bench.write(gv::kRegLatency, 60, 0x7);
  bench.write(gv::kRegLatency + 1, 60);
  bench.write(gv::kRegLatency, 56);
  bench.write(gv::kRegRule0, 0x80010000u);
  bench.write(gv::kRegRule0 + 4, 0x80010101u);
  bench.read(0x05C);
  bench.read(0x10C);
  bench.read(gv::kRegLaneCnt0 + 0x18);
  bench.read(0xC0000);
  bench.read(0x80000);
  bench.read(0x10000);
  bench.write(0x2FFFC, 1);
  bench.read(window::node(0, 0, 63, 0));
  bench.write(window::node(0, 7, 63, 1), 1);
  bench.write(window::lane(0, window::kClassOffset + 1), 1);
  bench.write(window::wide(window::kTrigger + 3), 1);
  bench.write(window::wide(window::kBaseScore + 4), 1);
  expectRead(bench, gv::kRegLatency, uint32_t(o.latency));

  // LATENCY below the natural latency refused, the natural latency taken
  if (!bench.write(gv::kRegLatency, uint32_t(kLatencyMin - 1)).err) bench.fail("LATENCY write of 57 was not refused");
  expectRead(bench, gv::kRegLatency, uint32_t(o.latency));
  if (bench.write(gv::kRegLatency, uint32_t(kLatencyMin)).err) bench.fail("LATENCY write of 58 was refused");
  expectRead(bench, gv::kRegLatency, uint32_t(kLatencyMin));
  if (bench.write(gv::kRegLatency, uint32_t(o.latency)).err) bench.fail("LATENCY write was refused while idle");

  enableRun(bench, true);
  bench.traffic().start(bench.edge() + 20, 1000000);
  while (bench.stats().events < uint64_t(o.events / 3)) bench.tick();

  // Writes during traffic
  const uint32_t constants[] = {gv::kRegLatency,  gv::kRegBankSel,   gv::kRegVetoLo,    gv::kRegVetoHi,
                                gv::kRegAcceptLo, gv::kRegAcceptHi,  gv::kRegRule0,     gv::kRegRule0 + 4,
                                gv::kRegRule0 + 8, gv::kRegRule0 + 12};
  auto new_value = [&](uint32_t addr) -> uint32_t {
    if (addr == gv::kRegLatency) return uint32_t(bench.model().latency() == 99 ? 100 : 99);
    if (addr == gv::kRegBankSel) return uint32_t(1 - bench.model().bankSel());
    if (addr >= gv::kRegRule0) return 0x00050010u;
    return 0x5A5A0000u ^ addr;
  };
  for (uint32_t addr : constants) {
    if (bench.model().runConstantWritable(bench.edge() + 2)) bench.fail("stimulus error: run constant writable");
    const ApbOp op = bench.write(addr, new_value(addr));
    if (!op.err) bench.fail("run constant write during traffic was not refused");
    bench.read(addr);
    bench.read(gv::kRegStatus);
    bench.read(gv::kRegCtrl);
  }

  // Writes while busy, right after the run is disabled at a marker edge
  enableRunOnMarker(bench, false);
  for (uint32_t addr : constants) {
    if (!bench.model().busy(bench.edge() + 2)) bench.fail("stimulus error: no event in flight");
    const ApbOp op = bench.write(addr, new_value(addr));
    if (!op.err) bench.fail("run constant write while busy was not refused");
  }
  for (uint32_t addr : constants) bench.read(addr);

  // Idle: the same writes are taken
  while (bench.model().busy(bench.edge()) || bench.model().busyBoundary(bench.edge())) bench.tick();
  bench.run(4);
  bench.read(gv::kRegStatus);
  uint32_t values[10];
  for (int i = 0; i < 10; ++i) {
    values[i] = new_value(constants[i]);
    if (constants[i] == gv::kRegVetoLo) values[i] = uint32_t(second.veto_mask);
    if (constants[i] == gv::kRegVetoHi) values[i] = uint32_t(second.veto_mask >> 32);
    if (constants[i] == gv::kRegAcceptLo) values[i] = uint32_t(second.accept_mask);
    if (constants[i] == gv::kRegAcceptHi) values[i] = uint32_t(second.accept_mask >> 32);
    const ApbOp op = bench.write(constants[i], values[i]);
    if (op.err) bench.fail("run constant write while idle was refused");
  }
  for (int i = 0; i < 10; ++i) expectRead(bench, constants[i], values[i]);

  // New run on the other bank with the new constants, enabled at a marker edge
  enableRunOnMarker(bench, true);
  const uint64_t before = bench.stats().events;
  while (bench.stats().events < before + uint64_t(o.events / 2)) bench.tick();
  bench.traffic().stop();
  bench.drain();
  compareCounters(bench);
  printStats(bench);
  requireDecisions(bench);
  return 0;
}

}  // namespace gvtb

#include "tb_rules.h"
#include "tb_swap.h"
#include "tb_gls.h"
#include "tests_readout.h"
#include "tb_edge.h"
#include "tb_oblique.h"
#include "tb_track.h"
#include "tb_dense.h"

// =============================================================================
// Main
// =============================================================================

// Coverage data is written while the model is alive, one file per process
// because the agreement script starts several runs at once. A run with no model
// still writes a file, so every run leaves one.
void writeCoverage(VerilatedContext* context) {
#if VM_COVERAGE
  if (const char* dir = std::getenv("GV_COVERAGE_DIR"))
    context->coverageFilename(std::string(dir) + "/top_" + std::to_string(getpid()) + ".dat");
  context->coveragep()->write();
#else
  (void)context;
#endif
}

int main(int argc, char** argv) {
  using namespace gvtb;
  Options o;
  o.test      = plusarg(argc, argv, "test", o.test);
  o.ensemble  = plusarg(argc, argv, "ensemble", "");
  o.ensemble2 = plusarg(argc, argv, "ensemble2", "");
  o.ensdir    = plusarg(argc, argv, "ensdir", o.ensdir);
  o.reset_at  = plusarg(argc, argv, "reset_at", o.reset_at);
  o.daq       = plusarg(argc, argv, "daq", o.daq);
  o.spy       = plusarg(argc, argv, "spy", o.spy);
  o.fault_rate  = std::atof(plusarg(argc, argv, "fault_rate", "0.45").c_str());
  o.fault_lanes = std::atoi(plusarg(argc, argv, "fault_lanes", "2").c_str());
  o.spy_entries = std::atoi(plusarg(argc, argv, "spy_entries", "0").c_str());
  o.events    = std::atoi(plusarg(argc, argv, "events", "200").c_str());
  o.seed      = std::strtoull(plusarg(argc, argv, "seed", "1").c_str(), nullptr, 0);
  o.latency   = std::atoi(plusarg(argc, argv, "latency", std::to_string(kLatencyMin)).c_str());
  o.max_cycles = std::strtoull(plusarg(argc, argv, "maxcycles", "0").c_str(), nullptr, 0);
  o.dump      = plusarg(argc, argv, "dump", "");
  o.objects   = plusarg(argc, argv, "objects", "");
  o.trace     = plusarg(argc, argv, "trace", "");
  o.nodes     = plusarg(argc, argv, "nodes", "");
  o.track_params = plusarg(argc, argv, "track_params", o.track_params);
  o.preload   = plusarg(argc, argv, "preload", "");
  if (!o.preload.empty() && o.preload != "ram") {
    std::printf("unknown +preload=%s (ram)\nTEST FAILED\n", o.preload.c_str());
    return 1;
  }
  if (!o.preload.empty() && !o.trace.empty()) {
    std::printf("+preload=ram leaves table writes out of the +trace stimulus\nTEST FAILED\n");
    return 1;
  }
  if (o.track_params != "mixed" && o.track_params != "nominal" && o.track_params != "random") {
    std::printf("unknown +track_params=%s (mixed, nominal or random)\nTEST FAILED\n", o.track_params.c_str());
    return 1;
  }

  std::printf("test %s, seed %" PRIu64 ", events %d, LATENCY %d, build TREE_LANES %d PAIRWISE %d SPY %d "
              "MULTICLASS %d TRACK %d OBJ_LANES %d\n",
              o.test.c_str(), o.seed, o.events, o.latency, GV_TREE_LANES, GV_PAIRWISE_EN, GV_SPY_EN,
              GV_MULTICLASS_EN, GV_TRACK_EN, GV_OBJ_LANES);

  DaqMode daq_mode;
  if (!parseDaqMode(o.daq, &daq_mode)) {
    std::printf("unknown +daq=%s (always, random, stall or block)\nTEST FAILED\n", o.daq.c_str());
    return 1;
  }
  if (o.daq != "always") std::printf("DAQ backpressure: %s\n", o.daq.c_str());

  if (!gv::modelSelfTest() || !gv::readoutSelfTest()) {
    std::printf("TEST FAILED\n");
    return 1;
  }
  if (o.test == "selftest") {
    auto context = std::make_unique<VerilatedContext>();
    context->commandArgs(argc, argv);
    writeCoverage(context.get());
    std::printf("TEST PASSED\n");
    return 0;
  }

  auto context = std::make_unique<VerilatedContext>();
  if (!hasPlusarg(argc, argv, "verilator+rand+reset")) context->randReset(2);
  if (!hasPlusarg(argc, argv, "verilator+seed")) context->randSeed(int(o.seed & 0x7FFFFFFF));
  context->commandArgs(argc, argv);

  gv::BuildConfig config;
  config.tree_lanes    = GV_TREE_LANES;
  config.pairwise_en   = GV_PAIRWISE_EN;
  config.spy_en        = GV_SPY_EN;
  config.multiclass_en = GV_MULTICLASS_EN;
  config.track_en      = GV_TRACK_EN;
#if GV_OBJ_LANES != 8
  config.obj_lanes     = GV_OBJ_LANES;
#endif

  Bench bench(o, config, context.get());

  // Scores evaluated again from the tables, for tests that set no result hook
  std::unique_ptr<TreeCheck> tree_check;
  if (!o.nodes.empty()) {
    if (o.nodes != "check" && o.nodes != "oblique" && o.nodes != "mixed") {
      std::printf("unknown +nodes=%s (check, oblique or mixed)\nTEST FAILED\n", o.nodes.c_str());
      return 1;
    }
    tree_check = std::make_unique<TreeCheck>(bench, o.nodes);
  }

  // Vertices against the generated ones, +vertex=check or +vertex=swap
  std::unique_ptr<VertexCheck> vertex_check;
  const std::string vertex_mode = plusarg(argc, argv, "vertex", "");
  if (!vertex_mode.empty()) {
    if (vertex_mode != "check" && vertex_mode != "swap") {
      std::printf("unknown +vertex=%s (check or swap)\nTEST FAILED\n", vertex_mode.c_str());
      return 1;
    }
    vertex_check = std::make_unique<VertexCheck>(bench, vertex_mode);
  }

  if (o.test == "physics" || o.test == "powerup" || o.test == "latency") {
    testTraffic(bench, physicsTraffic(), Content::kPhysics);
  } else if (o.test == "empty") {
    testTraffic(bench, physicsTraffic(), Content::kEmpty);
  } else if (o.test == "degraded") {
    testTraffic(bench, degradedTraffic(o), Content::kPhysics);
  } else if (o.test == "reset") {
    testReset(bench);
  } else if (o.test == "runconst") {
    testRunConstants(bench);
  } else if (o.test == "rate") {
    testRate(bench);
  } else if (o.test == "spy") {
    testSpy(bench);
  } else if (o.test == "gls") {
    gvtb::SwapTest swap(bench);
    gvtb::testGls(swap);
  } else if (gvtb::runSwapTest(bench, argc, argv) || gvtb::runRuleTest(bench, argc, argv) ||
             gvtb::runEdgeTest(bench) || gvtb::runObliqueTest(bench) || gvtb::runTrackTest(bench) ||
             gvtb::runDenseTest(bench)) {
  } else {
    std::printf("unknown test \"%s\"\nTEST FAILED\n", o.test.c_str());
    return 1;
  }

  if (tree_check) tree_check->finish();
  if (vertex_check) vertex_check->finish();
  writeCoverage(context.get());
  std::printf("TEST PASSED\n");
  return 0;
}
