// Seeded GPS L1 C/A signal synthesizer producing raw front-end pin samples
#pragma once

#include <cstddef>
#include <cstdint>
#include <vector>

namespace msl {
namespace synth {

constexpr double kChipRate = 1.023e6;
constexpr double kL1Hz = 1575.42e6;
constexpr int kCodeLength = 1023;
constexpr int kEpochsPerBit = 20;
constexpr int kSubframeBits = 300;
constexpr int kWordBits = 30;

enum class Format { kReal1 = 0, kReal2 = 1, kComplex2 = 2 };

// Small xoshiro256** with a splitmix64 seeder, so streams are identical across libraries
class Random {
 public:
  explicit Random(uint64_t seed);
  uint64_t next();
  double uniform();   // [0, 1)
  double gaussian();  // zero mean, unit variance

 private:
  uint64_t state_[4];
  bool has_spare_ = false;
  double spare_ = 0;
};

// LNAV-like navigation data: subframes 1 to 5 with TLM, HOW and parity
class NavData {
 public:
  NavData(uint32_t first_tow, uint64_t seed);
  int bit(uint64_t index);  // 0 or 1, bit index since the start of the first subframe
  std::vector<uint8_t> subframe(uint64_t number);  // 300 bits as transmitted
  uint32_t first_tow() const { return first_tow_; }

 private:
  uint32_t first_tow_;
  uint64_t seed_;
  uint64_t cached_number_ = UINT64_MAX;
  std::vector<uint8_t> cached_;
};

// IS-GPS-200 parity of one 30-bit word. data holds d1..d24 in bits 23..0, the
// previous word's D29 and D30 are given. Returns the six parity bits D25..D30
// in bits 5..0.
uint32_t gps_parity(uint32_t data, int previous_d29, int previous_d30);

// Encodes a 24-bit data field into the 30-bit transmitted word (D1 in bit 29)
uint32_t gps_encode_word(uint32_t data, int previous_d29, int previous_d30);

// Checks the parity of a transmitted word
bool gps_check_word(uint32_t word, int previous_d29, int previous_d30);

struct Satellite {
  int prn = 1;                      // 1..32 for the C/A code, ignored when code is given
  std::vector<uint8_t> code;        // optional custom code bits (0/1), replaces the C/A code
  double code_phase_chips = 0;      // code phase at sample 0, may exceed the code length
  double doppler_hz = 0;            // carrier Doppler; the code rate is scaled by 1 + doppler / L1
  double carrier_phase_cycles = 0;  // at sample 0
  double cn0_dbhz = 45;
  bool data = true;                 // navigation bits on
  uint32_t first_tow = 100;         // HOW time of week of the first subframe
  uint64_t first_bit = 0;           // data bit that holds sample 0
  uint64_t data_seed = 1;
};

struct Pulse {
  uint64_t start = 0;     // sample
  uint32_t length = 0;    // samples
  double amplitude = 20;  // in noise sigma
  bool pin = false;       // also raise fe_blank_i over the pulse
};

// Sample `first` is the first one at the new rate. It comes dead_s later than one old sample
// period after the sample before it, and later samples follow at the new rate.
struct RateChange {
  uint64_t first = 0;
  double sample_rate_hz = 0;
  double dead_s = 0;
};

struct Config {
  Format format = Format::kComplex2;
  double sample_rate_hz = 8e6;
  double if_hz = 0;
  double threshold_sigma = 1.0;  // 2-bit magnitude threshold
  bool noise = true;
  bool invert_spectrum = false;  // conjugate the signal, as a front end with the high-side mixer would
  uint64_t seed = 1;
  std::vector<Satellite> satellites;
  std::vector<Pulse> pulses;  // in start order
  std::vector<RateChange> rate_changes;  // in sample order
};

struct Output {
  std::vector<uint8_t> data;   // 4-bit pin values
  std::vector<uint8_t> blank;  // fe_blank_i per sample
};

// Signal amplitude per real component for a C/N0 against unit noise at this rate
double amplitude_for_cn0(double cn0_dbhz, double sample_rate_hz, Format format);

// C/A code bits of one PRN (1023 bits, 0/1), from the G1 and G2 registers
std::vector<uint8_t> ca_code(int prn);

// Quantizes one complex value to the 4-bit pin format
uint8_t quantize(double i_value, double q_value, Format format, double threshold);

// Time of a sample in periods of the first sample rate, so sample n is at n without rate changes
double sample_position(const Config& config, uint64_t sample);

// Sample rate in force at a sample
double sample_rate_at(const Config& config, uint64_t sample);

// Produces count samples starting at sample 0
Output synthesize(const Config& config, size_t count);

// Frequency words for the channel registers matching a satellite at this rate and IF
int32_t carr_freq_word(double if_hz, double doppler_hz);  // CH_CARR_FREQ, 1/256 Hz
uint32_t code_freq_word(double doppler_hz);               // CH_CODE_FREQ, 1/256 chip/s

}  // namespace synth
}  // namespace msl
