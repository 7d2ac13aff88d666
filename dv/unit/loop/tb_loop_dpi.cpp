// Seeded stimulus and reference arithmetic for the loop-engine and measurement testbenches
#include <cstdint>
#include <algorithm>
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

// Tracking loops of one channel, written from the numerics document
namespace {

struct Profile {
  int64_t dll = 2048, k1 = 6523, k2 = 131, fll = 6523;
  bool assist = false;
  uint32_t handoff_start = 400, handoff_wake = 50;
  int64_t pll_threshold = 96, fll_threshold = 96;
  uint32_t count = 20, shift = 3;
};

enum Mode { kOpen = 0, kFll = 1, kPll = 2 };

struct Channel {
  bool started = false;
  uint16_t last = 0;
  int grid = 0;
  uint32_t sum_early = 0, sum_late = 0;
  int32_t sum_i = 0, sum_q = 0;
  bool window_complete = false;
  int32_t prev_i = 0, prev_q = 0;
  bool prev_valid = false;
  int32_t cell_i = 0, cell_q = 0;
  uint32_t cell_wide = 0;
  bool cell_complete = false;
  int32_t doppler = 0;
  uint32_t pll_count = 0, fll_count = 0;
  uint16_t entry = 0;
  int mode = kFll;
  bool pll_lock = false, fll_lock = false, wake = false, synced = false, mu_valid = false;
  uint16_t mu = 0;
  bool sync_armed = false;
  uint16_t sync_epoch = 0;
  int sync_edge = 0;
};

Profile profiles[4];
int32_t if_freq = 0;
uint32_t code_nominal = 261888000u;
Channel channels[64];

int32_t wrap_signed(int64_t value, int bits) {
  const uint64_t mask = (uint64_t{1} << bits) - 1;
  uint64_t v = static_cast<uint64_t>(value) & mask;
  if (v >> (bits - 1)) v |= ~mask;
  return static_cast<int32_t>(static_cast<int64_t>(v));
}

int64_t floor_shift(int64_t value, int k) { return value >> k; }  // arithmetic on int64

int64_t absolute(int64_t value) { return value < 0 ? -value : value; }

int32_t sat32(int64_t value) {
  if (value > INT32_MAX) return INT32_MAX;
  if (value < INT32_MIN) return INT32_MIN;
  return static_cast<int32_t>(value);
}

int32_t quotient(int64_t num, int64_t den) {
  if (den == 0) return 0;
  int64_t magnitude = (absolute(num) << 15) / den;
  if (magnitude > 32767) magnitude = 32767;
  return num < 0 ? static_cast<int32_t>(-magnitude) : static_cast<int32_t>(magnitude);
}

uint32_t envelope(int64_t i, int64_t q) {
  const int64_t a = absolute(i), b = absolute(q);
  return static_cast<uint32_t>(std::max(a, b) + (std::min(a, b) >> 2));
}

int32_t reduce_term(int64_t prompt) {
  int64_t value = prompt >> 3;
  if (value > 1023) value = 1023;
  if (value < -1024) value = -1024;
  return static_cast<int32_t>(value);
}

int bit_length(uint32_t value) {
  int length = 0;
  while (value) {
    length++;
    value >>= 1;
  }
  return length;
}

uint32_t carr_rate_inc(int64_t freq, uint32_t rate_k) {
  return static_cast<uint32_t>((freq * static_cast<int64_t>(rate_k) + (int64_t{1} << 27)) >> 28);
}

uint32_t code_rate_inc(uint32_t freq, uint32_t rate_k) {
  return static_cast<uint32_t>((static_cast<uint64_t>(freq) * rate_k + (uint64_t{1} << 27)) >> 28);
}

}  // namespace

extern "C" void tb_loop_profile(int p, int dll, int k1, int k2, int fll, int assist, int start,
                                int wake, int pll_threshold, int fll_threshold, int count,
                                int shift) {
  Profile& profile = profiles[p & 3];
  profile.dll = dll & 0x7FFF;
  profile.k1 = k1 & 0x7FFF;
  profile.k2 = k2 & 0x7FFF;
  profile.fll = fll & 0x7FFF;
  profile.assist = assist & 1;
  profile.handoff_start = start & 0xFFFF;
  profile.handoff_wake = wake & 0xFFFF;
  profile.pll_threshold = pll_threshold & 0xFF;
  profile.fll_threshold = fll_threshold & 0xFF;
  profile.count = count & 0x1F;
  profile.shift = shift & 7;
}

extern "C" void tb_loop_globals(int intermediate, unsigned int nominal) {
  if_freq = intermediate;
  code_nominal = nominal;
}

// A start clears the state and sets D = clamp(CH_CARR_FREQ - LOOP_IF, -2^23, 2^23 - 1) << 8
extern "C" void tb_loop_start(int chan, int carr_freq) {
  Channel& ch = channels[chan & 63];
  ch = Channel{};
  int64_t difference = static_cast<int64_t>(carr_freq) - if_freq;
  difference = std::min<int64_t>(std::max<int64_t>(difference, -(int64_t{1} << 23)), (int64_t{1} << 23) - 1);
  ch.doppler = static_cast<int32_t>(difference * 256);
}

extern "C" void tb_loop_sync(int chan, int epoch, int edge) {
  Channel& ch = channels[chan & 63];
  ch.sync_armed = true;
  ch.sync_epoch = static_cast<uint16_t>(epoch);
  ch.sync_edge = edge;
}

// One record. result: 0 mode, 1 lock, 2 cn0, 3 update, 4 code_inc (rate_k_a), 5 carr_inc
// (rate_k_a), 6 code_inc (rate_k_b), 7 carr_inc (rate_k_b), 8 nu_valid, 9 fll_lock, 10 pll_lock,
// 11 loss, 12 bit_sync, 13 wake, 14 grid, 15 pll_count, 16 fll_count, 17 tau, 18 phi, 19 nu,
// 20 cn0_ratio, 21 doppler, 22 code_freq, 23 carr_freq
extern "C" void tb_loop_record(int chan, int epoch_in, int early_i, int early_q, int prompt_i,
                               int prompt_q, int late_i, int late_q, int int_len_m1, int profile_index,
                               int cfg_changed, unsigned int rate_k_a, unsigned int rate_k_b,
                               unsigned int* result) {
  Channel& ch = channels[chan & 63];
  const Profile& pf = profiles[profile_index & 3];
  const uint16_t n = static_cast<uint16_t>(epoch_in);
  const int length = (int_len_m1 & 31) + 1;

  // Terms
  const uint32_t ae = envelope(early_i, early_q);
  const uint32_t al = envelope(late_i, late_q);
  const int32_t ci = reduce_term(prompt_i);
  const int32_t cq = reduce_term(prompt_q);
  const uint32_t cw = static_cast<uint32_t>(ci * ci + cq * cq);

  // Grid
  const bool first = !ch.started;
  const uint16_t d = static_cast<uint16_t>(n - ch.last);
  const bool sync_apply = ch.started && ch.sync_armed &&
                          static_cast<uint16_t>(n - static_cast<uint16_t>(ch.sync_epoch + 2)) < 0x8000;
  int b;
  if (first) {
    b = 0;
  } else if (sync_apply) {
    const uint32_t x = ch.sync_epoch + 20u - static_cast<uint32_t>(ch.sync_edge) +
                       static_cast<uint16_t>(n - ch.sync_epoch);
    b = static_cast<int>(x % 20);
  } else {
    b = static_cast<int>((static_cast<uint32_t>(ch.grid) + d) % 20);
  }
  const int w = b % length;
  const bool window_end = (w == length - 1) || (b == 19);
  const bool restart = first || sync_apply || cfg_changed || d > w;
  const bool cell_restart = first || sync_apply || d > b;
  const bool cell_end = b == 19;
  const bool drop_prev = first || sync_apply || cfg_changed || d != 1;

  // Window and cell sums
  if (restart) {
    ch.sum_early = ae & 0xFFFFFF;
    ch.sum_late = al & 0xFFFFFF;
    ch.sum_i = wrap_signed(prompt_i, 24);
    ch.sum_q = wrap_signed(prompt_q, 24);
    ch.window_complete = w == 0;
  } else {
    ch.sum_early = (ch.sum_early + ae) & 0xFFFFFF;
    ch.sum_late = (ch.sum_late + al) & 0xFFFFFF;
    ch.sum_i = wrap_signed(static_cast<int64_t>(ch.sum_i) + prompt_i, 24);
    ch.sum_q = wrap_signed(static_cast<int64_t>(ch.sum_q) + prompt_q, 24);
    ch.window_complete = ch.window_complete && d == 1;
  }
  if (cell_restart) {
    ch.cell_i = ci;
    ch.cell_q = cq;
    ch.cell_wide = cw;
    ch.cell_complete = b == 0;
  } else {
    ch.cell_i += ci;
    ch.cell_q += cq;
    ch.cell_wide += cw;
    ch.cell_complete = ch.cell_complete && d == 1;
  }
  if (drop_prev) ch.prev_valid = false;
  ch.grid = b;
  ch.last = n;

  // Discriminators
  const bool update = window_end;
  const bool nu_valid = window_end && ch.window_complete && ch.prev_valid;
  const int32_t tau = quotient(static_cast<int64_t>(ch.sum_early) - ch.sum_late,
                               static_cast<int64_t>(ch.sum_early) + ch.sum_late);
  const int32_t phi = quotient(ch.sum_i < 0 ? -static_cast<int64_t>(ch.sum_q) : ch.sum_q,
                               absolute(ch.sum_i) + absolute(ch.sum_q));
  int32_t nu = 0;
  {
    const uint32_t v = static_cast<uint32_t>((ch.sum_i < 0 ? ~ch.sum_i : ch.sum_i) |
                                             (ch.sum_q < 0 ? ~ch.sum_q : ch.sum_q)) &
                       0xFFFFFF;
    const int k = std::max(0, bit_length(v) - 9);
    const int32_t i2 = ch.sum_i >> k;
    const int32_t q2 = ch.sum_q >> k;
    if (nu_valid) {
      const int64_t cross = static_cast<int64_t>(ch.prev_i) * q2 - static_cast<int64_t>(ch.prev_q) * i2;
      const int64_t dot = static_cast<int64_t>(ch.prev_i) * i2 + static_cast<int64_t>(ch.prev_q) * q2;
      nu = quotient(dot < 0 ? -cross : cross, absolute(cross) + absolute(dot));
    }
    if (window_end) {
      ch.prev_i = i2;
      ch.prev_q = q2;
      ch.prev_valid = ch.window_complete;
    }
  }
  const bool cn0_valid = cell_end && ch.cell_complete;
  int32_t ratio = 0;
  if (cn0_valid) {
    ratio = quotient(static_cast<int64_t>(ch.cell_i) * ch.cell_i + static_cast<int64_t>(ch.cell_q) * ch.cell_q,
                     static_cast<int64_t>(ch.cell_wide) * 32);
  }

  // Wake
  if (!first && d >= 2) {
    ch.mode = kFll;
    ch.entry = n;
    ch.wake = true;
    ch.pll_count = 0;
    ch.pll_lock = false;
  }
  const int mode = ch.mode;
  ch.started = true;
  if (sync_apply) {
    ch.synced = true;
    ch.sync_armed = false;
  }

  // Filters
  int32_t carrier_doppler = ch.doppler;
  int64_t carr_freq = 0, code_freq = 0;
  if (update) {
    const int64_t t1 = floor_shift(pf.k1 * phi, 9);
    const int64_t t2 = floor_shift(pf.k2 * phi, 9);
    const int64_t tf = floor_shift(pf.fll * nu, 9);
    const int64_t td = floor_shift(pf.dll * tau, 17);
    int32_t next = ch.doppler;
    if (mode == kPll) next = sat32(static_cast<int64_t>(next) + t2);
    if (nu_valid && (mode == kFll || pf.assist)) next = sat32(static_cast<int64_t>(next) + tf);
    ch.doppler = next;
    carrier_doppler = mode == kPll ? sat32(static_cast<int64_t>(next) + t1) : next;
    carr_freq = wrap_signed(static_cast<int64_t>(if_freq) + (carrier_doppler >> 8), 32);
    const int64_t high = static_cast<int64_t>(static_cast<int16_t>(static_cast<uint32_t>(next) >> 16)) * 10894;
    const int64_t low = static_cast<int64_t>(static_cast<uint32_t>(next) & 0xFFFF) * 10894;
    const int64_t aid = (high + (low >> 16)) >> 16;
    code_freq = static_cast<uint32_t>(static_cast<int64_t>(code_nominal) + aid + td);
  }

  // Lock detectors
  const uint32_t limit = pf.count;
  auto step = [limit](bool pass, uint32_t& count, bool& lock) {
    count = pass ? std::min(count + 1, limit) : (count ? count - 1 : 0);
    if (count == limit) {
      lock = true;
    } else if (count == 0) {
      lock = false;
    }
  };
  if (update && nu_valid) step(absolute(nu) <= pf.fll_threshold * 128, ch.fll_count, ch.fll_lock);
  bool loss = false;
  if (update && mode == kPll) {
    const bool before = ch.pll_lock;
    step(absolute(phi) <= pf.pll_threshold * 128, ch.pll_count, ch.pll_lock);
    loss = before && !ch.pll_lock;
  }
  if (cn0_valid) {
    if (ch.mu_valid) {
      ch.mu = static_cast<uint16_t>(ch.mu + ((static_cast<int32_t>(ratio) - ch.mu) >> pf.shift));
    } else {
      ch.mu = static_cast<uint16_t>(ratio);
    }
    ch.mu_valid = true;
  }

  // Handoff and loss of lock
  const uint16_t elapsed = static_cast<uint16_t>(n - ch.entry);
  const uint32_t handoff = ch.wake ? pf.handoff_wake : pf.handoff_start;
  if (update && mode == kFll && elapsed >= handoff && ch.fll_lock) {
    ch.mode = kPll;
    ch.pll_count = limit;
    ch.pll_lock = true;
    ch.wake = false;
  }
  if (loss) {
    ch.mode = kFll;
    ch.entry = n;
    ch.wake = false;
    ch.fll_count = 0;
    ch.fll_lock = false;
  }

  result[0] = static_cast<unsigned>(ch.mode);
  result[1] = ch.mode == kPll ? ch.pll_lock : ch.fll_lock;
  result[2] = ch.mu;
  result[3] = update;
  result[4] = code_rate_inc(static_cast<uint32_t>(code_freq), rate_k_a);
  result[5] = carr_rate_inc(carr_freq, rate_k_a);
  result[6] = code_rate_inc(static_cast<uint32_t>(code_freq), rate_k_b);
  result[7] = carr_rate_inc(carr_freq, rate_k_b);
  result[8] = update && nu_valid;
  result[9] = ch.fll_lock;
  result[10] = ch.pll_lock;
  result[11] = loss;
  result[12] = ch.synced;
  result[13] = ch.wake;
  result[14] = static_cast<unsigned>(ch.grid);
  result[15] = ch.pll_count;
  result[16] = ch.fll_count;
  result[17] = update ? static_cast<uint16_t>(tau) : 0;
  result[18] = update ? static_cast<uint16_t>(phi) : 0;
  result[19] = update ? static_cast<uint16_t>(nu) : 0;
  result[20] = static_cast<uint16_t>(ratio);
  result[21] = static_cast<uint32_t>(ch.doppler);
  result[22] = update ? static_cast<uint32_t>(code_freq) : 0;
  result[23] = update ? static_cast<uint32_t>(carr_freq) : 0;
}
