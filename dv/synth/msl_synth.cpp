// Seeded GPS L1 C/A signal synthesizer producing raw front-end pin samples
#include "msl_synth.h"

#include <cmath>
#include <stdexcept>

namespace msl {
namespace synth {

namespace {

constexpr double kTwoPi = 6.283185307179586476925;
constexpr uint32_t kPreamble = 0x8B;  // 10001011
constexpr int kWordsPerSubframe = 10;
constexpr int kDataBits = 24;
constexpr int kSubframeIds = 5;
constexpr uint32_t kTowMask = (1u << 17) - 1;

// G2 delays of IS-GPS-200 Table 3-Ia for PRN 1..32
constexpr int kG2Delay[32] = {5,   6,   7,   8,   17,  18,  139, 140, 141, 251, 252, 254, 255, 256, 257, 258,
                              469, 470, 471, 472, 473, 474, 509, 512, 513, 514, 515, 516, 859, 860, 861, 862};

uint64_t splitmix64(uint64_t* state) {
  uint64_t z = (*state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

// Parity masks over d1..d24 (d1 in bit 23) for D25..D30
constexpr int kParityTerms[6][15] = {
    {1, 2, 3, 5, 6, 10, 11, 12, 13, 14, 17, 18, 20, 23, 0},
    {2, 3, 4, 6, 7, 11, 12, 13, 14, 15, 18, 19, 21, 24, 0},
    {1, 3, 4, 5, 7, 8, 12, 13, 14, 15, 16, 19, 20, 22, 0},
    {2, 4, 5, 6, 8, 9, 13, 14, 15, 16, 17, 20, 21, 23, 0},
    {1, 3, 5, 6, 7, 9, 10, 14, 15, 16, 17, 18, 21, 22, 24},
    {3, 5, 6, 8, 9, 10, 11, 13, 15, 19, 22, 23, 24, 0, 0},
};

// D25, D27 and D30 start from D29 of the previous word, the others from D30
constexpr bool kUsesD29[6] = {true, false, true, false, false, true};

uint32_t data_bit(uint32_t data, int index) { return (data >> (kDataBits - index)) & 1; }

}  // namespace

// Random numbers

Random::Random(uint64_t seed) {
  uint64_t state = seed;
  for (uint64_t& word : state_) word = splitmix64(&state);
}

uint64_t Random::next() {
  const uint64_t result = rotl(state_[1] * 5, 7) * 9;
  const uint64_t shifted = state_[1] << 17;
  state_[2] ^= state_[0];
  state_[3] ^= state_[1];
  state_[1] ^= state_[2];
  state_[0] ^= state_[3];
  state_[2] ^= shifted;
  state_[3] = rotl(state_[3], 45);
  return result;
}

double Random::uniform() { return static_cast<double>(next() >> 11) * 0x1.0p-53; }

double Random::gaussian() {
  if (has_spare_) {
    has_spare_ = false;
    return spare_;
  }
  double u;
  double v;
  double s;
  do {
    u = 2.0 * uniform() - 1.0;
    v = 2.0 * uniform() - 1.0;
    s = u * u + v * v;
  } while (s >= 1.0 || s == 0.0);
  const double scale = std::sqrt(-2.0 * std::log(s) / s);
  spare_ = v * scale;
  has_spare_ = true;
  return u * scale;
}

// Parity

uint32_t gps_parity(uint32_t data, int previous_d29, int previous_d30) {
  uint32_t parity = 0;
  for (int bit = 0; bit < 6; ++bit) {
    uint32_t value = kUsesD29[bit] ? previous_d29 : previous_d30;
    for (int term : kParityTerms[bit]) {
      if (term) value ^= data_bit(data, term);
    }
    parity = (parity << 1) | (value & 1);
  }
  return parity;
}

uint32_t gps_encode_word(uint32_t data, int previous_d29, int previous_d30) {
  const uint32_t mask = (1u << kDataBits) - 1;
  const uint32_t sent = (previous_d30 ? ~data : data) & mask;
  return (sent << 6) | gps_parity(data & mask, previous_d29, previous_d30);
}

bool gps_check_word(uint32_t word, int previous_d29, int previous_d30) {
  const uint32_t mask = (1u << kDataBits) - 1;
  const uint32_t sent = (word >> 6) & mask;
  const uint32_t data = (previous_d30 ? ~sent : sent) & mask;
  return gps_parity(data, previous_d29, previous_d30) == (word & 0x3F);
}

// Navigation data

NavData::NavData(uint32_t first_tow, uint64_t seed) : first_tow_(first_tow), seed_(seed) {}

std::vector<uint8_t> NavData::subframe(uint64_t number) {
  Random random(seed_ ^ (number * 0x9E3779B97F4A7C15ull));
  const uint32_t id = static_cast<uint32_t>(number % kSubframeIds) + 1;
  const uint32_t tow = (first_tow_ + static_cast<uint32_t>(number)) & kTowMask;

  std::vector<uint8_t> bits;
  bits.reserve(kSubframeBits);
  int previous_d29 = 0;
  int previous_d30 = 0;
  for (int word = 0; word < kWordsPerSubframe; ++word) {
    uint32_t data = 0;
    bool solve_tail = false;
    if (word == 0) {
      data = (kPreamble << 16) | ((static_cast<uint32_t>(random.next()) & 0x3FFF) << 2);
    } else if (word == 1) {
      data = (tow << 7) | (id << 2);
      solve_tail = true;
    } else {
      data = static_cast<uint32_t>(random.next()) & ((1u << kDataBits) - 1);
      solve_tail = word == kWordsPerSubframe - 1;
    }

    // Words 2 and 10 end in D29 = D30 = 0, set through d23 and d24
    if (solve_tail) {
      for (uint32_t tail = 0; tail < 4; ++tail) {
        const uint32_t candidate = (data & ~3u) | tail;
        if ((gps_encode_word(candidate, previous_d29, previous_d30) & 3) == 0) {
          data = candidate;
          break;
        }
      }
    }

    const uint32_t sent = gps_encode_word(data, previous_d29, previous_d30);
    for (int bit = kWordBits - 1; bit >= 0; --bit) bits.push_back(static_cast<uint8_t>((sent >> bit) & 1));
    previous_d29 = (sent >> 1) & 1;
    previous_d30 = sent & 1;
  }
  return bits;
}

int NavData::bit(uint64_t index) {
  const uint64_t number = index / kSubframeBits;
  if (number != cached_number_) {
    cached_ = subframe(number);
    cached_number_ = number;
  }
  return cached_[index % kSubframeBits];
}

// Codes and quantization

std::vector<uint8_t> ca_code(int prn) {
  if (prn < 1 || prn > 32) throw std::out_of_range("PRN must be 1..32");
  std::vector<uint8_t> g1(kCodeLength);
  std::vector<uint8_t> g2(kCodeLength);
  uint32_t r1 = 0x3FF;
  uint32_t r2 = 0x3FF;
  for (int chip = 0; chip < kCodeLength; ++chip) {
    g1[chip] = (r1 >> 9) & 1;
    g2[chip] = (r2 >> 9) & 1;
    const uint32_t feedback1 = ((r1 >> 2) ^ (r1 >> 9)) & 1;
    const uint32_t feedback2 = ((r2 >> 1) ^ (r2 >> 2) ^ (r2 >> 5) ^ (r2 >> 7) ^ (r2 >> 8) ^ (r2 >> 9)) & 1;
    r1 = ((r1 << 1) | feedback1) & 0x3FF;
    r2 = ((r2 << 1) | feedback2) & 0x3FF;
  }
  std::vector<uint8_t> code(kCodeLength);
  const int delay = kG2Delay[prn - 1];
  for (int chip = 0; chip < kCodeLength; ++chip) {
    code[chip] = g1[chip] ^ g2[(chip + kCodeLength - delay) % kCodeLength];
  }
  return code;
}

double amplitude_for_cn0(double cn0_dbhz, double sample_rate_hz, Format format) {
  const double cn0 = std::pow(10.0, cn0_dbhz / 10.0);
  const double factor = format == Format::kComplex2 ? 2.0 : 4.0;
  return std::sqrt(factor * cn0 / sample_rate_hz);
}

uint8_t quantize(double i_value, double q_value, Format format, double threshold) {
  const uint8_t i_sign = i_value < 0 ? 1 : 0;
  const uint8_t i_mag = std::fabs(i_value) > threshold ? 1 : 0;
  const uint8_t q_sign = q_value < 0 ? 1 : 0;
  const uint8_t q_mag = std::fabs(q_value) > threshold ? 1 : 0;
  switch (format) {
    case Format::kReal1:
      return static_cast<uint8_t>(i_sign << 3);
    case Format::kReal2:
      return static_cast<uint8_t>((i_sign << 3) | (i_mag << 2));
    default:
      return static_cast<uint8_t>((i_sign << 3) | (i_mag << 2) | (q_sign << 1) | q_mag);
  }
}

int32_t carr_freq_word(double if_hz, double doppler_hz) {
  return static_cast<int32_t>(std::llround((if_hz + doppler_hz) * 256.0));
}

uint32_t code_freq_word(double doppler_hz) {
  return static_cast<uint32_t>(std::llround(kChipRate * (1.0 + doppler_hz / kL1Hz) * 256.0));
}

// Time line

double sample_position(const Config& config, uint64_t sample) {
  double base = 0;
  uint64_t first = 0;
  double step = 1.0;
  for (const RateChange& change : config.rate_changes) {
    if (change.first > sample) break;
    base += step * static_cast<double>(change.first - 1 - first) + 1.0 + change.dead_s * config.sample_rate_hz;
    first = change.first;
    step = config.sample_rate_hz / change.sample_rate_hz;
  }
  return base + step * static_cast<double>(sample - first);
}

double sample_rate_at(const Config& config, uint64_t sample) {
  double rate = config.sample_rate_hz;
  for (const RateChange& change : config.rate_changes)
    if (change.first <= sample) rate = change.sample_rate_hz;
  return rate;
}

// Synthesis

Output synthesize(const Config& config, size_t count) {
  struct Source {
    std::vector<int8_t> chips;
    double amplitude;
    double code_phase;
    double code_step;
    double carrier_phase;
    double carrier_step;
    bool data;
    uint64_t first_bit;
    NavData nav;
  };

  const bool complex = config.format == Format::kComplex2;
  std::vector<Source> sources;
  for (const Satellite& satellite : config.satellites) {
    const std::vector<uint8_t> bits = satellite.code.empty() ? ca_code(satellite.prn) : satellite.code;
    std::vector<int8_t> chips(bits.size());
    for (size_t n = 0; n < bits.size(); ++n) chips[n] = bits[n] ? -1 : 1;
    const double code_rate = kChipRate * (1.0 + satellite.doppler_hz / kL1Hz);
    sources.push_back(Source{chips, amplitude_for_cn0(satellite.cn0_dbhz, config.sample_rate_hz, config.format),
                             satellite.code_phase_chips, code_rate / config.sample_rate_hz,
                             satellite.carrier_phase_cycles, (config.if_hz + satellite.doppler_hz) / config.sample_rate_hz,
                             satellite.data, satellite.first_bit, NavData(satellite.first_tow, satellite.data_seed)});
  }

  Random random(config.seed);
  Output output;
  output.data.resize(count);
  output.blank.assign(count, 0);
  size_t pulse = 0;

  // Rate segments: position = base + step x (n - first), in periods of the first rate
  size_t change = 0;
  double base = 0;
  uint64_t first = 0;
  double step = 1.0;
  double scale = 1.0;

  for (size_t n = 0; n < count; ++n) {
    double i_value = 0;
    double q_value = 0;

    while (change < config.rate_changes.size() && config.rate_changes[change].first == n) {
      const RateChange& next = config.rate_changes[change++];
      base += step * static_cast<double>(n - 1 - first) + 1.0 + next.dead_s * config.sample_rate_hz;
      first = n;
      step = config.sample_rate_hz / next.sample_rate_hz;
      scale = std::sqrt(step);
    }
    const double position = base + step * static_cast<double>(n - first);

    // Satellites
    for (Source& source : sources) {
      const double phase = source.code_phase + source.code_step * position;
      const double length = static_cast<double>(source.chips.size());
      const double wrapped = phase - length * std::floor(phase / length);
      double value = scale * source.amplitude * source.chips[static_cast<size_t>(wrapped) % source.chips.size()];
      if (source.data) {
        const double bit_chips = length * kEpochsPerBit;
        const uint64_t bit = source.first_bit + static_cast<uint64_t>(std::floor(phase / bit_chips));
        if (source.nav.bit(bit)) value = -value;
      }
      const double carrier = source.carrier_phase + source.carrier_step * position;
      const double angle = kTwoPi * (carrier - std::floor(carrier));
      i_value += value * std::cos(angle);
      q_value += value * std::sin(angle);
    }
    if (!complex) q_value = 0;

    // Noise
    if (config.noise) {
      i_value += random.gaussian();
      if (complex) q_value += random.gaussian();
    }

    // Pulses
    while (pulse < config.pulses.size() && n >= config.pulses[pulse].start + config.pulses[pulse].length) ++pulse;
    for (size_t p = pulse; p < config.pulses.size() && config.pulses[p].start <= n; ++p) {
      const Pulse& burst = config.pulses[p];
      if (n >= burst.start + burst.length) continue;
      const double sign = (random.next() & 1) ? -1.0 : 1.0;
      i_value += sign * burst.amplitude;
      if (complex) q_value -= sign * burst.amplitude;
      if (burst.pin) output.blank[n] = 1;
    }

    // Spectral inversion of the front end
    if (config.invert_spectrum) {
      if (complex) {
        q_value = -q_value;
      } else if (n & 1) {
        i_value = -i_value;
      }
    }

    output.data[n] = quantize(i_value, q_value, config.format, config.threshold_sigma);
  }
  return output;
}

}  // namespace synth
}  // namespace msl
