// =============================================================================
// gv_model_vertex.cpp : model of the primary vertex and track features
// =============================================================================

#include "gv_model_vertex.h"

#include <algorithm>
#include <cstdlib>

namespace gv {

namespace {

int signed12(uint32_t value) {
  value &= 0xFFF;
  return (value & 0x800) ? int(value) - 4096 : int(value);
}

uint16_t saturate16(uint32_t value) { return uint16_t(std::min<uint32_t>(value, 0xFFFF)); }

// Track fields of the object word
struct Track {
  bool     usable = false;
  uint16_t pt     = 0;
  uint16_t eta    = 0;
  uint16_t phi    = 0;
  int      z0     = 0;
  int      region = 0;
};

}  // namespace

// =============================================================================
// Word and key helpers
// =============================================================================

int trackZ0(uint64_t word) { return signed12(uint32_t(word)); }

int z0Bin(int z0) { return (z0 + 2048) >> 6; }

int binCentre(int bin) { return -2048 + 64 * bin + 32; }

uint16_t z0Key(int z0) {
  const uint32_t code = uint32_t(z0) & 0xFFF;
  return uint16_t(code ^ 0x800);
}

uint64_t trackWord(bool present, uint16_t pt, int eta, uint16_t phi, int z0, int stubs, int chi2, bool negative) {
  const uint32_t quality = (uint32_t(z0) & 0xFFF) | (uint32_t(stubs & 7) << 12) | (uint32_t(chi2 & 7) << 15) |
                           (uint32_t(negative ? 1 : 0) << 18);
  return (uint64_t(present ? 1 : 0) << 63) | (uint64_t(kTrackType) << 60) | (uint64_t(pt) << 44) |
         (uint64_t(uint32_t(eta) & 0xFFF) << 32) | (uint64_t(phi & 0xFFF) << 20) | quality;
}

TrackParams trackParamsFromWords(const uint32_t words[kTrackParamWords]) {
  TrackParams p{};
  p.min_stubs   = words[0] & 7;
  p.max_chi2    = (words[0] >> 4) & 7;
  p.weight_clip = (words[0] >> 16) & 0x3FF;
  for (int r = 0; r < 3; ++r) p.eta_bound[r] = words[1 + r] & 0xFFF;
  for (int r = 0; r < 4; ++r) p.assoc_window[r] = words[4 + r] & 0xFFF;
  return p;
}

void trackParamsToWords(const TrackParams &p, uint32_t words[kTrackParamWords]) {
  words[0] = (p.min_stubs & 7) | ((p.max_chi2 & 7) << 4) | ((p.weight_clip & 0x3FF) << 16);
  for (int r = 0; r < 3; ++r) words[1 + r] = p.eta_bound[r] & 0xFFF;
  for (int r = 0; r < 4; ++r) words[4 + r] = p.assoc_window[r] & 0xFFF;
}

// =============================================================================
// Vertex and features
// =============================================================================

VertexResult gv_vertex_eval(const uint64_t tracks[28], const bool lane_good[4], const TrackParams &p) {
  const unsigned min_stubs = p.min_stubs & 7;
  const unsigned max_chi2  = p.max_chi2 & 7;
  const unsigned clip      = p.weight_clip & 0x3FF;

  VertexResult result{};

  // Usable tracks
  Track track[kVertexTracks];
  for (int t = 0; t < kVertexTracks; ++t) {
    const uint64_t word = tracks[t];
    const bool present = (word >> 63) & 1;
    const int type = int((word >> 60) & 7);
    const unsigned stubs = unsigned((word >> 12) & 7);
    const unsigned chi2 = unsigned((word >> 15) & 7);
    Track& k = track[t];
    k.usable = present && type == kTrackType && lane_good[t / 7] && stubs >= min_stubs && chi2 <= max_chi2;
    k.pt     = uint16_t(word >> 44);
    k.eta    = uint16_t((word >> 32) & 0xFFF);
    k.phi    = uint16_t((word >> 20) & 0xFFF);
    k.z0     = trackZ0(word);

    const int eta_abs = std::abs(signed12(k.eta));
    k.region = 3;
    for (int r = 2; r >= 0; --r)
      if (eta_abs < int(p.eta_bound[r] & 0xFFF)) k.region = r;
  }

  // Bin sums
  unsigned bin[kZBins] = {};
  for (const Track& k : track)
    if (k.usable) bin[z0Bin(k.z0)] += std::min<unsigned>(k.pt, clip);

  // Window sums and the offset of each window's heaviest bin: the middle bin
  // wins a tie, then the lower outer bin
  unsigned window[kZBins] = {};
  int offset[kZBins] = {};
  for (int w = 0; w < kZBins; ++w) {
    const bool has_lower = w > 0;
    const bool has_upper = w < kZBins - 1;
    window[w] = bin[w] + (has_lower ? bin[w - 1] : 0) + (has_upper ? bin[w + 1] : 0);
    int best = 0;
    unsigned heaviest = bin[w];
    if (has_lower && bin[w - 1] > heaviest) {
      best = -1;
      heaviest = bin[w - 1];
    }
    if (has_upper && bin[w + 1] > heaviest) best = 1;
    offset[w] = best;
  }

  // Arg-max, lowest window on a tie
  int winner = 0;
  for (int w = 1; w < kZBins; ++w)
    if (window[w] > window[winner]) winner = w;
  result.exists = window[winner] > 0;
  result.peak   = result.exists ? window[winner] : 0;
  result.z_pv   = result.exists ? binCentre(winner + offset[winner]) : 0;

  // Association, counts, sums and the leading tracks
  unsigned assoc_pt = 0;
  unsigned usable_pt = 0;
  int lead[2] = {-1, -1};
  for (int t = 0; t < kVertexTracks; ++t) {
    const Track& k = track[t];
    if (!k.usable) continue;
    ++result.usable_count;
    usable_pt += k.pt;
    if (result.exists && unsigned(std::abs(k.z0 - result.z_pv)) <= (p.assoc_window[k.region] & 0xFFF)) {
      ++result.assoc_count;
      assoc_pt += k.pt;
    }
    if (lead[0] < 0 || k.pt > track[lead[0]].pt) {
      lead[1] = lead[0];
      lead[0] = t;
    } else if (lead[1] < 0 || k.pt > track[lead[1]].pt) {
      lead[1] = t;
    }
  }

  // Feature keys, zero where invalid
  auto set = [&](int entry, bool valid, uint32_t key) {
    result.valid[entry] = valid;
    result.key[entry] = valid ? uint16_t(key) : 0;
  };
  const bool any = result.usable_count > 0;
  set(kTfZpv, result.exists, z0Key(result.z_pv));
  set(kTfPeak, result.exists, saturate16(result.peak));
  set(kTfAssocCount, result.exists, result.assoc_count);
  set(kTfAssocPt, result.exists, saturate16(assoc_pt));
  set(kTfUsableCount, any, result.usable_count);
  set(kTfUsablePt, any, saturate16(usable_pt));
  for (int i = 0; i < 2; ++i) {
    const int first = i == 0 ? kTfLead0 : kTfLead1;
    const bool valid = lead[i] >= 0;
    const Track& k = valid ? track[lead[i]] : track[0];
    set(first + kLeadPt, valid, k.pt);
    set(first + kLeadEta, valid, (k.eta ^ 0x800) & 0xFFF);
    set(first + kLeadPhi, valid, k.phi);
    set(first + kLeadDz, valid && result.exists, uint32_t(std::abs(k.z0 - result.z_pv)));
  }
  set(14, false, 0);
  set(15, false, 0);
  return result;
}

}  // namespace gv
