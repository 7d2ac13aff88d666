// Reference arithmetic of propagation and rescale, and the testbench random source
#include <cstdint>
#include <random>

#include "svdpi.h"

namespace {

using u128 = unsigned __int128;
using s128 = __int128;

std::mt19937_64 rng;

constexpr u128 Frac = u128(1) << 32;

// floor(v / 2^k) for a signed value
s128 floor_shift(s128 v, int k) {
  const s128 unit = s128(1) << k;
  if (v >= 0) return v / unit;
  return -((-v + unit - 1) / unit);
}

// Low 32 bits of a signed value, and floor(v / 2^32) modulo 2^32
uint32_t low_word(s128 v) { return uint32_t(u128(v)); }
uint32_t high_word(s128 v) { return uint32_t(u128(floor_shift(v, 32))); }

uint32_t scale_code(uint32_t x, uint32_t r) {
  return uint32_t((u128(x) * r + (u128(1) << 23)) >> 24);
}

uint32_t scale_carr(uint32_t x, uint32_t r) {
  return uint32_t(u128(floor_shift(s128(int32_t(x)) * r + (s128(1) << 23), 24)));
}

}  // namespace

extern "C" void prop_seed(int seed) { rng.seed(uint64_t(seed) * 0x9e3779b97f4a7c15ull + 1); }

extern "C" long long prop_rand() { return (long long)rng(); }

// Wake: skip N = 1024 x blocks samples at the increments in force
extern "C" void prop_wake_ref(int chip, int frac, int code_inc, int carr_phase, int carr_inc,
                              int carr_cycles, int epoch, int rates_pending, int next_code,
                              int next_carr, int blocks, int length, int* chip_o, int* frac_o,
                              int* code_inc_o, int* carr_phase_o, int* carr_inc_o,
                              int* carr_cycles_o, int* epoch_o, int* has_epoch_o) {
  const uint32_t ci = rates_pending ? uint32_t(next_code) : uint32_t(code_inc);
  const uint32_t ki = rates_pending ? uint32_t(next_carr) : uint32_t(carr_inc);
  const u128 n = u128(1024) * uint32_t(blocks);
  const u128 l = uint32_t(length);

  const u128 p = u128(uint32_t(chip)) * Frac + uint32_t(frac);
  const u128 t = p + u128(ci) * n;
  const u128 c = t / Frac;
  const u128 e = c / l;
  const u128 chip_new = c - e * l;
  const u128 frac_new = t % Frac;

  const s128 q = s128(uint32_t(carr_phase)) + s128(int32_t(ki)) * s128(n);

  *chip_o = int(uint32_t(chip_new));
  *frac_o = int(uint32_t(frac_new));
  *code_inc_o = int(ci);
  *carr_inc_o = int(ki);
  *carr_phase_o = int(low_word(q));
  *carr_cycles_o = int(uint32_t(carr_cycles) + high_word(q));
  *epoch_o = int((uint32_t(epoch) + uint32_t(e)) & 0xffffu);
  *has_epoch_o = (chip_new * Frac + frac_new + u128(ci) * 1024) >= l * Frac;
}

// Rescale: scale the increments by R, then advance the phases over D / 256 samples
extern "C" void prop_rescale_ref(int chip, int frac, int code_inc, int carr_phase, int carr_inc,
                                 int carr_cycles, int epoch, int prompt_behind, int late_behind,
                                 int rates_pending, int next_code, int next_carr, int length,
                                 int scale, int dead, int advance, int* chip_o, int* frac_o,
                                 int* code_inc_o, int* carr_phase_o, int* carr_inc_o,
                                 int* carr_cycles_o, int* epoch_o, int* prompt_behind_o,
                                 int* late_behind_o, int* next_code_o, int* next_carr_o,
                                 int* has_epoch_o, int* wrap_o, int* advance_ok_o) {
  const uint32_t r = uint32_t(scale);
  const uint32_t d = advance ? uint32_t(dead) : 0;
  const u128 l = uint32_t(length);

  const uint32_t code_new = scale_code(uint32_t(code_inc), r);
  const uint32_t carr_new = scale_carr(uint32_t(carr_inc), r);
  uint32_t next_code_new = uint32_t(next_code);
  uint32_t next_carr_new = uint32_t(next_carr);
  if (rates_pending) {
    next_code_new = scale_code(uint32_t(next_code), r);
    next_carr_new = scale_carr(uint32_t(next_carr), r);
  }

  const u128 a_code = (u128(code_new) * d) >> 8;
  const s128 a_carr = floor_shift(s128(int32_t(carr_new)) * d, 8);

  u128 t = u128(uint32_t(chip)) * Frac + uint32_t(frac) + a_code;
  uint32_t epoch_new = uint32_t(epoch);
  int pb = prompt_behind;
  int lb = late_behind;
  int wrap = 0;
  if (advance && t >= l * Frac) {
    t -= l * Frac;
    epoch_new = (epoch_new + 1) & 0xffffu;
    lb = (lb + 1) & 1;
    pb = 1;
    wrap = 1;
  }
  const u128 chip_new = (t / Frac) & 0x3ff;
  const u128 frac_new = t % Frac;

  const s128 q = s128(uint32_t(carr_phase)) + a_carr;
  const uint32_t force = rates_pending ? next_code_new : code_new;

  *chip_o = int(uint32_t(chip_new));
  *frac_o = int(uint32_t(frac_new));
  *code_inc_o = int(code_new);
  *carr_inc_o = int(carr_new);
  *carr_phase_o = int(low_word(q));
  *carr_cycles_o = int(uint32_t(carr_cycles) + high_word(q));
  *epoch_o = int(epoch_new);
  *prompt_behind_o = pb;
  *late_behind_o = lb;
  *next_code_o = int(next_code_new);
  *next_carr_o = int(next_carr_new);
  *has_epoch_o = pb || (chip_new * Frac + frac_new + u128(force) * 1023) >= l * Frac;
  *wrap_o = wrap;
  *advance_ok_o = !advance || a_code < l * (Frac / 2);
}
