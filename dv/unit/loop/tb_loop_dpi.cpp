// Seeded stimulus and reference arithmetic for the loop-engine and measurement testbenches
#include <cstdint>
#include <random>

namespace {
std::mt19937_64 generator;
}

extern "C" void tb_seed(int seed) { generator.seed(static_cast<uint64_t>(seed)); }

extern "C" unsigned int tb_random() { return static_cast<unsigned int>(generator()); }

// code_inc = (CH_CODE_FREQ * FE_RATE_K + 2^27) >> 28, unsigned 64-bit product
extern "C" unsigned int tb_code_inc(unsigned int code_freq, unsigned int rate_k) {
  const uint64_t product = static_cast<uint64_t>(code_freq) * rate_k;
  return static_cast<uint32_t>((product + (1ull << 27)) >> 28);
}

// carr_inc = (CH_CARR_FREQ * FE_RATE_K + 2^27) >>> 28, signed 64-bit product
extern "C" unsigned int tb_carr_inc(int carr_freq, unsigned int rate_k) {
  const int64_t product = static_cast<int64_t>(carr_freq) * static_cast<int64_t>(rate_k);
  return static_cast<uint32_t>((product + (int64_t{1} << 27)) >> 28);
}

// 15 * code_inc + (SPACING + 1) * 2^29 < 2^34
extern "C" int tb_spacing_legal(unsigned int code_inc, unsigned int spacing) {
  return 15ull * code_inc + (static_cast<uint64_t>(spacing + 1) << 29) < (1ull << 34);
}

// Latch k sits at the integer part of MEAS_FIRST + k * (MEAS_PERIOD_INT + MEAS_PERIOD_FRAC / 2^16)
extern "C" unsigned long long tb_latch_sample(unsigned long long first, unsigned int period_int,
                                              unsigned int period_frac, unsigned int k) {
  const unsigned __int128 period = (static_cast<unsigned __int128>(period_int) << 16) | (period_frac & 0xFFFF);
  return first + static_cast<uint64_t>((period * k) >> 16);
}
