// =============================================================================
// gv_model_vertex.h : model of the primary vertex and track features
// =============================================================================

#ifndef GV_MODEL_VERTEX_H
#define GV_MODEL_VERTEX_H

#include <cstdint>

namespace gv {

// =============================================================================
// Track group
// =============================================================================

constexpr int kVertexTracks     = 28;
constexpr int kVertexLanes      = 4;
constexpr int kTrackFeatures    = 16;
constexpr int kTrackType        = 6;
constexpr int kZBins            = 64;
constexpr int kEtaRegions       = 4;
constexpr int kTrackParamWords  = 8;

// Entries of the group, counted from feature 128
enum TrackFeature {
  kTfZpv = 0,
  kTfPeak,
  kTfAssocCount,
  kTfAssocPt,
  kTfUsableCount,
  kTfUsablePt,
  kTfLead0,
  kTfLead1 = kTfLead0 + 4,
};

// Offsets within the four entries of a leading track
enum LeadField { kLeadPt = 0, kLeadEta, kLeadPhi, kLeadDz };

// Track selection and association of one bank
struct TrackParams {
  unsigned min_stubs;
  unsigned max_chi2;
  unsigned weight_clip;
  unsigned eta_bound[3];
  unsigned assoc_window[4];
};

struct VertexResult {
  bool     exists;
  int      z_pv;
  unsigned peak;
  unsigned assoc_count;
  unsigned usable_count;
  uint16_t key[16];
  bool     valid[16];
};

// tracks[t] is track t = 7 * (lane - 8) + word, zero when its lane is not good
VertexResult gv_vertex_eval(const uint64_t tracks[28], const bool lane_good[4], const TrackParams &p);

// Parameters from the eight table words at 0xC300, and back
TrackParams trackParamsFromWords(const uint32_t words[kTrackParamWords]);
void        trackParamsToWords(const TrackParams &p, uint32_t words[kTrackParamWords]);

// Track word of the lane format, quality field from z0, stubs, chi2 and charge
uint64_t trackWord(bool present, uint16_t pt, int eta, uint16_t phi, int z0, int stubs, int chi2, bool negative);

// Helpers of the track group
int      trackZ0(uint64_t word);
int      z0Bin(int z0);
int      binCentre(int bin);
uint16_t z0Key(int z0);

}  // namespace gv

#endif
