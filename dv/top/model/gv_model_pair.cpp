// =============================================================================
// gv_model_pair.cpp : pairwise entries and the mass-squared code
// =============================================================================

#include <cmath>

#include "gv_model.h"

namespace gv {

namespace {

constexpr int kSinhSegments = 128;
constexpr int kSinSegments  = 65;
constexpr int kDirect       = 32;
constexpr double kPi        = 3.14159265358979323846;

// Pair table as leading-object numbers
constexpr int kPairObjects[kPairs][2] = {
    {0, 1}, {0, 2}, {0, 3}, {1, 2}, {1, 3}, {2, 3}, {4, 5}, {6, 7}, {8, 9}, {0, 4}, {0, 5}, {1, 4},
    {1, 5}, {0, 6}, {0, 7}, {1, 6}, {1, 7}, {0, 8}, {1, 8}, {4, 6}, {4, 7}, {5, 6}, {4, 8}, {6, 8}};

double sinhTerm(double d) { return std::pow(std::sinh(d / 512.0), 2); }
double sinTerm(double t) { return std::pow(std::sin(kPi * t / 4096.0), 2); }

double rnd(double x) { return std::floor(x + 0.5); }

// E(y): 2^E <= y (1 + 2^-24) < 2^(E+1)
int binade(double y) {
  int exponent = 0;
  std::frexp(y * (1.0 + std::ldexp(1.0, -24)), &exponent);
  return exponent - 1;
}

MassTable makeTable(double (*v)(double), int segments) {
  MassTable table;
  table.segment.assign(size_t(segments), MassEntry());
  table.direct.assign(kDirect, MassEntry());
  for (int i = 1; i < segments; ++i) {
    const double v0 = v(32.0 * i);
    const double vh = v(32.0 * i + 16.0);
    const double v1 = v(32.0 * i + 32.0);
    const int e = binade(v0);
    MassEntry& entry = table.segment[size_t(i)];
    entry.base  = int64_t(rnd(std::ldexp(v0, 15 - e)));
    entry.slope = int64_t(rnd(std::ldexp((4.0 * vh - 3.0 * v0 - v1) / 32.0, 23 - e)));
    entry.curve = int64_t(rnd(std::ldexp((v0 - 2.0 * vh + v1) / 512.0, 23 - e)));
    entry.exp   = e + 32;
  }
  for (int f = 1; f < kDirect; ++f) {
    const int e = binade(v(f));
    MassEntry& entry = table.direct[size_t(f)];
    entry.base = int64_t(rnd(std::ldexp(v(f), 15 - e)));
    entry.exp  = e + 32;
  }
  return table;
}

int bitLength(uint64_t value) {
  int bits = 0;
  while (value != 0) {
    ++bits;
    value >>= 1;
  }
  return bits;
}

}  // namespace

const MassTable& sinhTable() {
  static const MassTable table = makeTable(sinhTerm, kSinhSegments);
  return table;
}

const MassTable& sinTable() {
  static const MassTable table = makeTable(sinTerm, kSinSegments);
  return table;
}

MassTerm massTerm(const MassTable& table, uint32_t argument) {
  MassTerm term;
  if (argument == 0) return term;
  const uint32_t segment = argument >> 5;
  const int64_t offset = argument & 31;
  if (segment == 0) {
    term.mantissa = uint64_t(table.direct[offset].base);
    term.exp      = table.direct[offset].exp;
    return term;
  }
  const MassEntry& entry = table.segment[segment];
  const int64_t sum = entry.base * 256 + offset * entry.slope + offset * offset * entry.curve;
  term.mantissa = uint64_t(sum) >> 8;
  term.exp      = entry.exp;
  return term;
}

uint16_t massCode(uint16_t pt_a, uint16_t pt_b, uint16_t deta, uint16_t dphi) {
  const uint64_t product = uint64_t(pt_a) * pt_b;
  if (product == 0 || (deta == 0 && dphi == 0)) return 0;

  // Terms and their sum at the larger exponent
  const MassTerm eta_term = massTerm(sinhTable(), deta);
  const MassTerm phi_term = massTerm(sinTable(), dphi);
  const bool eta_base = eta_term.exp >= phi_term.exp;
  const MassTerm& base = eta_base ? eta_term : phi_term;
  const MassTerm& other = eta_base ? phi_term : eta_term;
  const uint64_t sum = base.mantissa + (other.mantissa >> (base.exp - other.exp));
  const int sum_shift = bitLength(sum) - 16;
  const uint64_t sum_cut = sum >> sum_shift;

  // pT product normalized to 16 bits
  const int p = bitLength(product) - 1;
  const uint64_t product_cut = p >= 15 ? product >> (p - 15) : product << (15 - p);

  // Product and rounding to 10 significant bits
  const uint64_t x_value = sum_cut * product_cut;
  int x = bitLength(x_value) - 1;
  uint64_t rounded = (x_value >> (x - 9)) + ((x_value >> (x - 10)) & 1);
  if (rounded == 1024) {
    rounded = 512;
    ++x;
  }
  const int exponent = x + p + sum_shift + base.exp + 4;
  return uint16_t(512 * exponent + int(rounded - 512));
}

double massValue(uint16_t code) {
  const int exponent = code >> 9;
  if (exponent == 0) return 0.0;
  return (512.0 + (code & 511)) / 512.0 * std::ldexp(1.0, exponent - 64);
}

void pairFeatures(const Object lead[kLeadObjects], bool pairwise_en, Feature* out) {
  for (int p = 0; p < kPairs; ++p) {
    const Object& a = lead[kPairObjects[p][0]];
    const Object& b = lead[kPairObjects[p][1]];
    Feature* entry = out + 56 + 3 * p;
    const bool valid = pairwise_en && a.valid && b.valid;
    for (int k = 0; k < 3; ++k) entry[k] = Feature();
    if (!valid) continue;
    const uint16_t deta = deltaEta(a.eta, b.eta);
    const uint16_t dphi = deltaPhi(a.phi, b.phi);
    entry[0] = Feature{true, deta};
    entry[1] = Feature{true, dphi};
    entry[2] = Feature{true, massCode(a.pt, b.pt, deta, dphi)};
  }
}

}  // namespace gv
