// Acquisition arithmetic written from doc/acquisition.rst, for the unit testbench
#pragma once

#include <cstdint>
#include <functional>
#include <vector>

namespace acq_ref {

constexpr int kHalfChips = 2046;
constexpr int kChips = 1023;
constexpr uint32_t kDecFreq = 523776000u;
constexpr uint32_t kDecRateK = 0x83333B66u;

struct Settings {
  uint32_t format = 1;  // FE_CFG.FORMAT
  uint32_t rate_k = 0x08637BD0u;
  uint32_t taps1 = 0x204, taps2 = 0x3A6, stages1 = 10, stages2 = 10;
  uint32_t seed1 = 0x3FF, seed2 = 0x3FF, source = 0, slot = 0;
  int32_t center = 0;
  uint32_t step = 128000;
  int bins = 64, coherent = 1, dwells = 1;
  uint32_t threshold = 0x180, requant = 12, code_freq = 261888000u;
};

struct Peak {
  uint64_t value = 0;
  int phase = 0, bin = 0;
};

struct Result {
  Peak peak, second;
  bool found = false;
  std::vector<uint64_t> maxv;
  std::vector<int> maxb;
};

struct Handoff {
  uint32_t chip = 0, frac = 0;
  uint32_t carr_freq = 0;
};

// (freq * K + 2^27) >> 28, low 32 bits
inline uint32_t rate_inc(uint32_t freq, uint32_t k, bool is_signed) {
  if (is_signed) {
    int64_t product = static_cast<int64_t>(static_cast<int32_t>(freq)) * static_cast<int64_t>(k);
    product += int64_t(1) << 27;
    return static_cast<uint32_t>(product >> 28);
  }
  uint64_t product = static_cast<uint64_t>(freq) * k + (uint64_t(1) << 27);
  return static_cast<uint32_t>(product >> 28);
}

inline int trig_cos(int octant) {
  static const int table[8] = {2, 1, -1, -2, -2, -1, 1, 2};
  return table[octant & 7];
}

inline int trig_sin(int octant) {
  static const int table[8] = {1, 2, 2, 1, -1, -2, -2, -1};
  return table[octant & 7];
}

// Code bits of chips 0 to 1,022 from the LFSRs, as in the numerics
inline std::vector<int> lfsr_code(const Settings& s) {
  auto mask = [](uint32_t stages) { return (1u << stages) - 1u; };
  auto parity = [](uint32_t v) { return __builtin_popcount(v) & 1; };
  uint32_t m1 = mask(s.stages1), m2 = mask(s.stages2);
  uint32_t l1 = s.seed1 & m1, l2 = s.seed2 & m2;
  std::vector<int> code(kChips);
  for (int n = 0; n < kChips; n++) {
    code[n] = static_cast<int>(((l1 >> (s.stages1 - 1)) ^ (l2 >> (s.stages2 - 1))) & 1u);
    l1 = ((l1 << 1) | static_cast<uint32_t>(parity(l1 & s.taps1 & m1))) & m1;
    l2 = ((l2 << 1) | static_cast<uint32_t>(parity(l2 & s.taps2 & m2))) & m2;
  }
  return code;
}

inline std::vector<int> memory_code(const Settings& s, const std::vector<uint64_t>& memory) {
  std::vector<int> code(kChips);
  for (int n = 0; n < kChips; n++) {
    uint32_t bit = s.slot * 1024u + static_cast<uint32_t>(n);
    code[n] = static_cast<int>((memory[bit / 64] >> (bit % 64)) & 1u);
  }
  return code;
}

// One input sample: slot nibble {I sign, I mag, Q sign, Q mag} and whether its pair is blanked
using SampleFn = std::function<void(uint64_t index, uint32_t& slot, bool& blanked)>;

inline int level(uint32_t sign, uint32_t mag) {
  int value = mag ? 3 : 1;
  return sign ? -value : value;
}

// Capture: decimated and requantized snapshot of Ns samples starting at S0
inline void capture(const Settings& s, uint64_t s0, const SampleFn& sample, std::vector<int>& qi,
                    std::vector<int>& qq) {
  int ns = kHalfChips * s.coherent * s.dwells;
  uint32_t carr_inc = rate_inc(static_cast<uint32_t>(s.center), s.rate_k, true);
  uint32_t dec_inc = rate_inc(kDecFreq, s.rate_k, false);
  std::vector<int64_t> di(ns, 0), dq(ns, 0);
  for (uint64_t i = 0;; i++) {
    uint64_t n = (i * static_cast<uint64_t>(dec_inc)) >> 32;
    if (n >= static_cast<uint64_t>(ns)) break;
    uint32_t slot = 0;
    bool blanked = false;
    sample(s0 + i, slot, blanked);
    if (blanked) continue;
    int value_i = level((slot >> 3) & 1, s.format == 0 ? 0 : (slot >> 2) & 1);
    int value_q = (s.format == 0 || s.format == 1) ? 0 : level((slot >> 1) & 1, slot & 1);
    uint32_t theta = static_cast<uint32_t>(i * carr_inc);
    int octant = static_cast<int>(theta >> 29);
    int c = trig_cos(octant), sn = trig_sin(octant);
    di[n] += value_i * c + value_q * sn;
    dq[n] += value_q * c - value_i * sn;
  }
  auto requant = [&](int64_t v) {
    int64_t magnitude = v < 0 ? -v : v;
    int mag = magnitude >= static_cast<int64_t>(s.requant) ? 3 : 1;
    return v < 0 ? -mag : mag;
  };
  qi.assign(ns, 0);
  qq.assign(ns, 0);
  for (int n = 0; n < ns; n++) {
    qi[n] = requant(di[n]);
    qq[n] = requant(dq[n]);
  }
}

inline uint32_t step_inc(const Settings& s) { return rate_inc(s.step, kDecRateK, false); }

inline int bin_offset(const Settings& s, int b) { return b - s.bins / 2; }

// Search, per-phase maximum, peak, second peak and threshold
inline Result search(const Settings& s, const std::vector<int>& code, const std::vector<int>& qi,
                     const std::vector<int>& qq) {
  int ns = static_cast<int>(qi.size());
  int per_dwell = kHalfChips * s.coherent;
  std::vector<int> half(kHalfChips);
  for (int k = 0; k < kHalfChips; k++) half[k] = code[k / 2] ? -1 : 1;
  Result r;
  r.maxv.assign(kHalfChips, 0);
  r.maxb.assign(kHalfChips, 0);
  std::vector<int> ri(ns), rq(ns);
  for (int b = 0; b < s.bins; b++) {
    uint32_t rot = static_cast<uint32_t>(bin_offset(s, b)) * step_inc(s);
    for (int n = 0; n < ns; n++) {
      uint32_t psi = static_cast<uint32_t>(n) * rot;
      int octant = static_cast<int>(psi >> 29);
      int c = trig_cos(octant), sn = trig_sin(octant);
      ri[n] = qi[n] * c + qq[n] * sn;
      rq[n] = qq[n] * c - qi[n] * sn;
    }
    for (int h = 0; h < kHalfChips; h++) {
      uint64_t nc = 0;
      for (int d = 0; d < s.dwells; d++) {
        int64_t ci = 0, cq = 0;
        for (int n = d * per_dwell; n < (d + 1) * per_dwell; n++) {
          int chip = half[(n + h) % kHalfChips];
          ci += chip * ri[n];
          cq += chip * rq[n];
        }
        nc += static_cast<uint64_t>(ci * ci + cq * cq);
      }
      if (b == 0 || nc > r.maxv[h]) {
        r.maxv[h] = nc;
        r.maxb[h] = b;
      }
    }
  }
  int h1 = 0;
  for (int h = 1; h < kHalfChips; h++) {
    if (r.maxv[h] > r.maxv[h1]) h1 = h;
  }
  int h2 = -1;
  for (int h = 0; h < kHalfChips; h++) {
    int d = h > h1 ? h - h1 : h1 - h;
    int circular = d < kHalfChips - d ? d : kHalfChips - d;
    if (circular <= 2) continue;
    if (h2 < 0 || r.maxv[h] > r.maxv[h2]) h2 = h;
  }
  r.peak = {r.maxv[h1], h1, r.maxb[h1]};
  r.second = {r.maxv[h2], h2, r.maxb[h2]};
  unsigned __int128 lhs = static_cast<unsigned __int128>(r.peak.value) * 256u;
  unsigned __int128 rhs = static_cast<unsigned __int128>(r.second.value) * s.threshold;
  r.found = lhs > rhs;
  return r;
}

inline Handoff handoff(const Settings& s, const Result& r, uint64_t s0, uint32_t block) {
  uint32_t dec_inc = rate_inc(kDecFreq, s.rate_k, false);
  uint64_t delta = static_cast<uint64_t>(block) * 1024u - s0;
  unsigned __int128 modulus = static_cast<unsigned __int128>(kHalfChips) << 32;
  unsigned __int128 h = (static_cast<unsigned __int128>(r.peak.phase) << 32) +
                        static_cast<unsigned __int128>(delta) * dec_inc;
  h %= modulus;
  Handoff out;
  out.chip = static_cast<uint32_t>(h >> 33);
  out.frac = static_cast<uint32_t>((h >> 1) & 0xFFFFFFFFu);
  out.carr_freq =
      static_cast<uint32_t>(s.center) + static_cast<uint32_t>(bin_offset(s, r.peak.bin)) * s.step;
  return out;
}

}  // namespace acq_ref
