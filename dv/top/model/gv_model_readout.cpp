// =============================================================================
// gv_model_readout.cpp : DAQ records, readout FIFO, rate counters, spy
// =============================================================================

#include "gv_model_readout.h"

#include "gv_model.h"

namespace gv {

// =============================================================================
// Decision record beats
// =============================================================================

void recordBeats(const EventResult& result, uint32_t beat[kRecordBeats][kBeatWords]) {
  uint64_t lo[kRecordBeats];
  uint64_t hi[kRecordBeats];

  lo[0] = result.raw;
  hi[0] = (uint64_t(result.accept) << 8) | (uint64_t(result.vetoed) << 9) | (uint64_t(result.bank & 1) << 10) |
          (uint64_t(result.seq_err) << 11) | (uint64_t(result.rule_flags & 0xF) << 12) |
          (uint64_t(result.lane_flag_word()) << 16) | (uint64_t(result.tag) << 48);

  lo[1] = result.prescaled;
  hi[1] = uint64_t(uint32_t(result.scores[0])) | (uint64_t(uint32_t(result.scores[1])) << 32);

  lo[2] = uint64_t(uint32_t(result.scores[2])) | (uint64_t(uint32_t(result.scores[3])) << 32);
  hi[2] = result.number;

  lo[3] = uint64_t(result.track_flag_word()) | (uint64_t(uint32_t(result.vertex.z_pv) & 0xFFF) << 16) |
          (uint64_t(result.vertex.peak & 0x1FFFF) << 32) | (uint64_t(result.vertex.assoc_count & 0x1F) << 56);
  hi[3] = result.dense_flag_word();

  for (int b = 0; b < kRecordBeats; ++b) {
    beat[b][0] = uint32_t(lo[b]);
    beat[b][1] = uint32_t(lo[b] >> 32);
    beat[b][2] = uint32_t(hi[b]);
    beat[b][3] = uint32_t(hi[b] >> 32);
  }
}

// =============================================================================
// Event hooks
// =============================================================================

void Readout::reset(uint64_t edge) {
  (void)edge;
  discarded_ += arrivals_.size() + fifo_.size();
  opened_ = 0;
  in_flight_.clear();
  arrivals_.clear();
  fires_.clear();

  fifo_.clear();
  taken_     = false;
  busy_      = false;
  daq_water_ = kDaqWaterReset;
  drops_     = 0;

  boundary_      = 0;
  next_boundary_ = 0;
  for (int i = 0; i < 64; ++i) {
    running_[i]  = 0;
    snapshot_[i] = 0;
  }
  snap_seq_ = 0;

  freezing_      = false;
  frozen_        = false;
  frozen_at_     = 0;
  frozen_change_ = 0;
  captured_      = 0;
  counted_       = 0;
  setup_frozen_  = false;
  setup_held_    = 0;
  page_          = 0;
  setup_page_    = 0;
  any_capture_   = false;
  spy_.assign(kSpyEntries, std::array<uint32_t, kSpyEntryWords>{});
}

uint32_t Readout::open(uint64_t edge) {
  InFlight event;
  event.number      = opened_++;
  event.marker_edge = edge;
  event.captured    = spy_en_ && !freezing_ && !frozen_;
  if (event.captured) {
    event.entry = int(captured_ % kSpyEntries);
    ++captured_;
    last_capture_ = edge;
    any_capture_  = true;
  }
  in_flight_.push_back(event);
  return event.number;
}

void Readout::read(const EventResult& result) {
  DaqRecord record;
  record.number      = result.number;
  record.tag         = result.tag;
  record.marker_edge = result.marker_edge;
  record.edge        = result.record_edge;
  recordBeats(result, record.beat);
  arrivals_.push_back(record);
  fires_.push_back({result.marker_edge + kRateAt, result.raw});

  for (const auto& event : in_flight_) {
    if (event.number != result.number || !event.captured) continue;
    ++counted_;
    auto& words = spy_[size_t(event.entry)];
    // Slots 56 and up are page 1, which follows page 0 in the entry
    const int slots = paged() ? kSlotsMax : kSlots;
    for (int s = 0; s < slots; ++s) {
      const size_t word = s < kSlots ? size_t(2 * s) : size_t(kSpyWords + 2 * (s - kSlots));
      words[word]     = uint32_t(result.words[s]);
      words[word + 1] = uint32_t(result.words[s] >> 32);
    }
    words[kSpyWordTag] = uint32_t(result.tag) | (uint32_t(result.bank & 1) << 16) | (uint32_t(result.seq_err) << 17);
    words[kSpyWordFlags] = result.lane_flag_word();
    for (int b = 0; b < kRecordBeats; ++b)
      for (int j = 0; j < kBeatWords; ++j) words[size_t(kSpyWordRec0 + kBeatWords * b + j)] = record.beat[b][j];
    words[kSpyWordTrackFlags] = result.track_flag_word() | (result.dense_flag_word() << 16);
    for (int t = 0; t < kTracks; ++t) {
      words[size_t(kSpyWordTrack0 + 2 * t)]     = uint32_t(result.tracks[t]);
      words[size_t(kSpyWordTrack0 + 2 * t + 1)] = uint32_t(result.tracks[t] >> 32);
    }
  }
}

void Readout::endEdge(uint64_t edge) {
  // Rate counters
  uint64_t raw = 0;
  while (!fires_.empty() && fires_.front().edge <= edge) {
    if (fires_.front().edge == edge) raw = fires_.front().raw;
    fires_.pop_front();
  }
  const bool boundary = boundaryAt(edge);
  for (int i = 0; i < 64; ++i) {
    const uint32_t fire = uint32_t((raw >> i) & 1);
    if (boundary) {
      snapshot_[i] = running_[i];
      running_[i] = fire;
    } else {
      running_[i] += fire;
    }
  }
  if (boundary) {
    ++snap_seq_;
    next_boundary_ += boundary_;
    last_boundary_ = edge;
    ++boundaries_;
    if (raw != 0) ++boundaries_on_fire_;
  }

  // Readout FIFO: a record arriving at a full FIFO is dropped even when the last beat
  // of the oldest record is taken at the same edge
  const size_t held_before = fifo_.size();
  while (!arrivals_.empty() && arrivals_.front().edge <= edge) {
    DaqRecord record = arrivals_.front();
    arrivals_.pop_front();
    if (record.edge != edge) continue;
    if (held_before >= size_t(kDaqRecords)) {
      ++drops_;
      ++drops_total_;
      continue;
    }
    record.present_by = held_before == 0 ? edge + (kPresentBy - kRecordAt) : 0;
    fifo_.push_back(record);
  }
  if (taken_ && taken_edge_ == edge && !fifo_.empty()) fifo_.pop_front();
  taken_ = false;

  const uint32_t high = daq_water_ & 0x3F;
  const uint32_t low = (daq_water_ >> 8) & 0x3F;
  const uint32_t count = uint32_t(fifo_.size());
  if (count >= high) busy_ = true;
  else if (count <= low) busy_ = false;

  // Spy: decision capture ends with the record of the last captured event
  while (!in_flight_.empty() && in_flight_.front().marker_edge + kRecordAt <= edge) in_flight_.pop_front();
  if (freezing_ && edge == frozen_at_) {
    freezing_      = false;
    frozen_        = true;
    frozen_change_ = edge;
  }
}

bool Readout::arrivalAt(uint64_t edge) const {
  for (const auto& record : arrivals_)
    if (record.edge == edge) return true;
  return false;
}

bool Readout::fireAt(uint64_t edge) const {
  for (const auto& fire : fires_)
    if (fire.edge == edge && fire.raw != 0) return true;
  return false;
}

// =============================================================================
// Spy buffer
// =============================================================================

void Readout::freeze(uint64_t edge) {
  freezing_ = true;
  frozen_at_ = edge + 1;
  for (const auto& event : in_flight_)
    if (event.captured && event.marker_edge + kRecordAt > frozen_at_) frozen_at_ = event.marker_edge + kRecordAt;
  frozen_change_ = edge;
}

// The marker of the release edge is captured into the cleared buffer, although
// the event model opened it before this write.
void Readout::release(uint64_t edge) {
  frozen_        = false;
  frozen_change_ = edge;
  captured_      = 0;
  counted_       = 0;
  page_          = 0;
  any_capture_   = false;
  spy_.assign(kSpyEntries, std::array<uint32_t, kSpyEntryWords>{});
  if (!in_flight_.empty() && in_flight_.back().marker_edge == edge && !in_flight_.back().captured) {
    in_flight_.back().captured = true;
    in_flight_.back().entry = 0;
    captured_ = 1;
    last_capture_ = edge;
    any_capture_ = true;
  }
}

uint32_t Readout::spyStatus() const {
  if (!spy_en_) return 0;
  const uint32_t newest = counted_ == 0 ? 0 : (counted_ - 1) % kSpyEntries;
  return (freezing_ ? 1u : 0u) | (frozen_ ? 2u : 0u) | (spyHeld() << 2) | (newest << 16);
}

// FROZEN and the entries held are those seen by the setup phase (noteSetup)
HostResult Readout::spyRead(uint64_t edge, uint32_t addr) const {
  (void)edge;
  HostResult result;
  if (!spy_en_) {
    result.err = true;
    return result;
  }
  const uint32_t offset = addr - kSpyBase;
  const uint32_t entry = offset / kSpyStride;
  const uint32_t word = (offset % kSpyStride) / 4;
  const bool page_word = setup_page_ == 0 ? word < uint32_t(kSpyWords) && word != uint32_t(kSpyWordHole)
                                            : word < uint32_t(kSpyPageWords);
  const bool served = setup_frozen_ && page_word && entry < setup_held_;
  result.err = !served;
  if (served) result.value = spy_[entry][setup_page_ == 0 ? word : kSpyWords + word];
  return result;
}

// =============================================================================
// Registers
// =============================================================================

bool Readout::registerRead(uint64_t edge, uint32_t addr, HostResult* result) const {
  (void)edge;
  *result = HostResult();
  if (addr >= kRegRate0 && addr < kRegRate0 + 4 * 64) {
    result->value = snapshot_[(addr - kRegRate0) / 4];
    return true;
  }
  switch (addr) {
    case kRegBoundary: result->value = boundary_; return true;
    case kRegSnapSeq: result->value = snap_seq_; return true;
    case kRegSpyCtrl: result->value = 0; return true;
    case kRegSpyStatus: result->value = spyStatus(); return true;
    case kRegDaqWater: result->value = daq_water_; return true;
    case kRegDaqStatus: result->value = uint32_t(fifo_.size()) | (busy_ ? 0x100u : 0u); return true;
    case kRegDaqDrops: result->value = drops_; return true;
    case kRegSpyPage:
      if (!paged()) return false;
      result->value = spy_en_ ? page_ : 0;
      return true;
    default: return false;
  }
}

bool Readout::registerWrite(uint64_t edge, uint32_t addr, uint32_t data, HostResult* result) {
  *result = HostResult();
  result->check_mask = 0;
  switch (addr) {
    case kRegBoundary:
      boundary_ = data;
      next_boundary_ = edge + data;
      return true;
    case kRegDaqWater: daq_water_ = data & 0x3F3F; return true;
    case kRegSpyPage:
      if (!paged()) return false;
      if (!spy_en_ || !setup_frozen_) result->err = true;
      else page_ = data & 1;
      return true;
    case kRegSpyCtrl: {
      const uint32_t command = data & 3;
      if (!spy_en_) {
        result->err = true;
      } else if (frozen_change_ == edge && frozen_) {
        // FROZEN is set at this edge, so the write still sees FREEZING
        result->err = true;
      } else if (command == 1 && !freezing_ && !frozen_) {
        freeze(edge);
      } else if (command == 2 && frozen_) {
        release(edge);
      } else {
        result->err = true;
      }
      return true;
    }
    default: return false;
  }
}

}  // namespace gv
