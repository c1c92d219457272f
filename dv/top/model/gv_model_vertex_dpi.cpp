// =============================================================================
// gv_model_vertex_dpi.cpp : DPI-C entry to the vertex model
// =============================================================================

// The arguments are the packed gv_pkg types as bit vectors, so a testbench
// imports the function as below and passes its structs with a cast.
//
//   import "DPI-C" function void gv_vertex_eval_dpi(
//     input  bit [N_TRACKS*LANE_W-1:0]     tracks,
//     input  bit [TRACK_LANES-1:0]         lane_good,
//     input  bit [$bits(track_params_t)-1:0] params,
//     output bit [$bits(track_feat_t)-1:0]   feat,
//     output bit [$bits(vertex_sum_t)-1:0]   vertex);

#include <cstdint>

#include "gv_model_vertex.h"
#include "svdpi.h"

namespace {

using gv::kTrackFeatures;
using gv::kVertexLanes;
using gv::kVertexTracks;

// Bit field of a packed vector, lsb counted from bit 0 of word 0
uint32_t field(const svBitVecVal* vector, int lsb, int width) {
  uint32_t value = 0;
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    value |= ((vector[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return value;
}

void setField(svBitVecVal* vector, int lsb, int width, uint32_t value) {
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1u) vector[bit / 32] |= mask;
    else vector[bit / 32] &= ~mask;
  }
}

// =============================================================================
// Packed layouts
// =============================================================================

// track_params_t: assoc_window[r] at 12r, eta_bound[r] at 48 + 12r, then
// weight_clip, max_chi2 and min_stubs towards the top
constexpr int kParamWindow0 = 0;
constexpr int kParamBound0  = 48;
constexpr int kParamClip    = 84;
constexpr int kParamChi2    = 94;
constexpr int kParamStubs   = 97;

// feat_t is {valid, key}, entry i at 17i
constexpr int kFeatBits = 17;

// vertex_sum_t is {z_pv, peak, assoc_count}
constexpr int kSumCount = 0;
constexpr int kSumPeak  = 5;
constexpr int kSumZpv   = 22;

}  // namespace

extern "C" void gv_vertex_eval_dpi(const svBitVecVal* tracks, const svBitVecVal* lane_good,
                                   const svBitVecVal* params, svBitVecVal* feat, svBitVecVal* vertex) {
  uint64_t words[kVertexTracks];
  for (int t = 0; t < kVertexTracks; ++t)
    words[t] = uint64_t(tracks[2 * t]) | (uint64_t(tracks[2 * t + 1]) << 32);
  bool good[kVertexLanes];
  for (int l = 0; l < kVertexLanes; ++l) good[l] = (lane_good[0] >> l) & 1u;

  gv::TrackParams p{};
  p.min_stubs   = field(params, kParamStubs, 3);
  p.max_chi2    = field(params, kParamChi2, 3);
  p.weight_clip = field(params, kParamClip, 10);
  for (int r = 0; r < 3; ++r) p.eta_bound[r] = field(params, kParamBound0 + 12 * r, 12);
  for (int r = 0; r < 4; ++r) p.assoc_window[r] = field(params, kParamWindow0 + 12 * r, 12);

  const gv::VertexResult result = gv::gv_vertex_eval(words, good, p);

  for (int i = 0; i < kTrackFeatures; ++i) {
    setField(feat, kFeatBits * i, 16, result.key[i]);
    setField(feat, kFeatBits * i + 16, 1, result.valid[i] ? 1u : 0u);
  }
  setField(vertex, kSumCount, 5, result.assoc_count);
  setField(vertex, kSumPeak, 17, result.peak);
  setField(vertex, kSumZpv, 12, uint32_t(result.z_pv) & 0xFFF);
}
