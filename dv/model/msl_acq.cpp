// Acquisition engine: capture, decimation, requantization, search, scan and hand-off arithmetic
#include "msl_acq.h"

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>


namespace msl {
namespace model {

namespace {

constexpr int kFftSize = 4096;
constexpr int kFftLog2 = 12;
constexpr double kTwoPi = 6.283185307179586476925;

using Complex = std::complex<double>;

uint64_t bits(uint64_t value, int high, int low) {
  const int width = high - low + 1;
  return (value >> low) & ((1ull << width) - 1);
}

// Radix-2 transform of kFftSize points; sign +1 is the backward direction
class Fft {
 public:
  Fft() : twiddle_(kFftSize / 2), reversed_(kFftSize) {
    for (int k = 0; k < kFftSize / 2; ++k) twiddle_[k] = std::polar(1.0, -kTwoPi * k / kFftSize);
    for (int k = 0; k < kFftSize; ++k) {
      int value = 0;
      for (int bit = 0; bit < kFftLog2; ++bit) value |= ((k >> bit) & 1) << (kFftLog2 - 1 - bit);
      reversed_[k] = value;
    }
  }

  void transform(std::vector<Complex>* data, bool backward) const {
    std::vector<Complex>& a = *data;
    for (int k = 0; k < kFftSize; ++k) {
      if (k < reversed_[k]) std::swap(a[k], a[reversed_[k]]);
    }
    for (int length = 2; length <= kFftSize; length <<= 1) {
      const int half = length / 2;
      const int stride = kFftSize / length;
      for (int base = 0; base < kFftSize; base += length) {
        for (int k = 0; k < half; ++k) {
          Complex w = twiddle_[k * stride];
          if (backward) w = std::conj(w);
          const Complex u = a[base + k];
          const Complex v = a[base + k + half] * w;
          a[base + k] = u + v;
          a[base + k + half] = u - v;
        }
      }
    }
  }

 private:
  std::vector<Complex> twiddle_;
  std::vector<int> reversed_;
};

const Fft& fft() {
  static const Fft instance;
  return instance;
}

// Forward transform of the code repeated twice, the fixed operand of every correlation
std::vector<Complex> code_spectrum(const std::vector<int8_t>& chips) {
  std::vector<Complex> spectrum(kFftSize, Complex(0, 0));
  const int length = static_cast<int>(chips.size());
  for (int k = 0; k < 2 * length; ++k) spectrum[k] = Complex(chips[k % length], 0);
  fft().transform(&spectrum, false);
  return spectrum;
}

void correlate_with(const std::vector<Complex>& code, const int32_t* x_i, const int32_t* x_q, int length,
                    int64_t* out_i, int64_t* out_q) {
  std::vector<Complex> data(kFftSize, Complex(0, 0));
  for (int k = 0; k < length; ++k) data[k] = Complex(x_i[k], x_q[k]);
  fft().transform(&data, true);
  for (int k = 0; k < kFftSize; ++k) data[k] *= code[k];
  fft().transform(&data, true);
  for (int k = 0; k < length; ++k) {
    out_i[k] = std::llround(data[k].real() / kFftSize);
    out_q[k] = std::llround(data[k].imag() / kFftSize);
  }
}

int sample_i(uint8_t slot, uint32_t format) {
  const int magnitude = (format != kFormatReal1 && (slot & 0x4)) ? 3 : 1;
  return (slot & 0x8) ? -magnitude : magnitude;
}

int sample_q(uint8_t slot, uint32_t format) {
  if (format != kFormatComplex2) return 0;
  const int magnitude = (slot & 0x1) ? 3 : 1;
  return (slot & 0x2) ? -magnitude : magnitude;
}

int8_t requantize(int32_t value, uint32_t threshold) {
  const int8_t magnitude = static_cast<uint32_t>(std::abs(value)) >= threshold ? 3 : 1;
  return value < 0 ? static_cast<int8_t>(-magnitude) : magnitude;
}

uint32_t circular_distance(uint32_t first, uint32_t second) {
  const uint32_t distance = first > second ? first - second : second - first;
  return std::min<uint32_t>(distance, kAcqHalfChips - distance);
}

}  // namespace

// Settings

uint32_t AcqSettings::search_word() const {
  return (bins & 0x7F) | (coherent_ms & 0x1F) << 8 | (dwells & 0x1F) << 16;
}

uint32_t AcqSettings::ctrl_word(bool start) const {
  return (start ? kAcqCtrlStart : 0) | (handoff ? kAcqCtrlHandoff : 0);
}

uint32_t AcqSettings::code_word(uint32_t seeds, uint32_t source, uint32_t slot) {
  return (seeds & 0xFFFFF) | (source & 1) << 20 | (slot & 0xF) << 21;
}

int32_t acq_bin_offset(uint32_t bins, uint32_t bin) {
  return static_cast<int32_t>(bin) - static_cast<int32_t>(bins / 2);
}

int64_t acq_bin_freq(const AcqSettings& settings, uint32_t bin) {
  return static_cast<int64_t>(settings.center_freq) +
         static_cast<int64_t>(acq_bin_offset(settings.bins, bin)) * static_cast<int64_t>(settings.bin_step);
}

uint64_t acq_start_sample(const AcqSettings& settings, uint64_t sample_index) {
  const uint64_t start = settings.snapshot & ~uint64_t{0xF};
  if (start == 0) return (sample_index / kSamplesPerBlock + 1) * kSamplesPerBlock;
  return start;
}

// Search

AcqOutcome run_acquisition(const GlobalConfig& global, const AcqSettings& settings, const SampleStore& store,
                           uint64_t start_sample) {
  AcqOutcome outcome;
  outcome.start_sample = start_sample;
  outcome.carr_inc = carr_inc_from_freq(settings.center_freq, global.fe_rate_k);
  outcome.dec_inc = code_inc_from_freq(kAcqDecFreq, global.fe_rate_k);
  outcome.step_inc = static_cast<uint32_t>((static_cast<uint64_t>(settings.bin_step) * kAcqRotatorRateK + (1ull << 27)) >> 28);

  // Settings check
  const uint32_t bins = settings.bins & 0x7F;
  const uint32_t coherent = settings.coherent_ms & 0x1F;
  const uint32_t dwells = settings.dwells & 0x1F;
  const uint32_t length = global.code_length & 0x3FF;
  if (bins == 0 || bins > kAcqMaxBins || coherent == 0 || dwells == 0 || coherent * dwells > kAcqMaxMs ||
      length != 1023 || outcome.dec_inc < (1u << 25) || outcome.dec_inc > (1u << 31)) {
    outcome.error = kAcqErrorBadConfig;
    return outcome;
  }
  const int milliseconds = static_cast<int>(coherent * dwells);
  const size_t decimated = static_cast<size_t>(kAcqHalfChips) * milliseconds;

  // Capture: wipe-off at the centre, integrate-and-dump at 2.046 MHz
  uint32_t format = FeCfg::decode(global.fe_cfg).format;
  if (format == 3) format = kFormatComplex2;
  outcome.decimated_i.assign(decimated, 0);
  outcome.decimated_q.assign(decimated, 0);
  for (uint64_t input = 0;; ++input) {
    const uint64_t index = (input * outcome.dec_inc) >> 32;
    if (index >= decimated) break;
    const uint64_t sample = start_sample + input;
    if (!store.has(sample)) {
      outcome.error = kAcqErrorOverrun;
      return outcome;
    }
    if (store.blanked(sample)) continue;
    const uint8_t slot = store.slot(sample);
    const int value_i = sample_i(slot, format);
    const int value_q = sample_q(slot, format);
    const uint32_t theta = static_cast<uint32_t>(input * outcome.carr_inc);
    const uint32_t octant = theta >> 29;
    const int cosine = cos_table(octant);
    const int sine = sin_table(octant);
    outcome.decimated_i[index] += static_cast<int16_t>(value_i * cosine + value_q * sine);
    outcome.decimated_q[index] += static_cast<int16_t>(value_q * cosine - value_i * sine);
  }

  // Requantization
  const uint32_t threshold = settings.requant & 0xFFF;
  outcome.snapshot_i.resize(decimated);
  outcome.snapshot_q.resize(decimated);
  for (size_t n = 0; n < decimated; ++n) {
    outcome.snapshot_i[n] = requantize(outcome.decimated_i[n], threshold);
    outcome.snapshot_q[n] = requantize(outcome.decimated_q[n], threshold);
  }

  // Half-chip code
  const uint32_t source = bits(settings.code, 20, 20);
  const uint32_t slot = bits(settings.code, 24, 21);
  const std::vector<uint8_t> code_bits =
      source ? memory_code(global.code_memory, slot, 1023)
             : lfsr_code(CodeLfsr::decode(global.code_lfsr), bits(settings.code, 19, 0), 1023);
  std::vector<int8_t> half_chips(kAcqHalfChips);
  for (int k = 0; k < kAcqHalfChips; ++k) half_chips[k] = code_bits[k / 2] ? -1 : 1;
  const std::vector<Complex> spectrum = code_spectrum(half_chips);

  // Rotator, correlations, coherent and non-coherent sums
  outcome.noncoherent.assign(static_cast<size_t>(bins) * kAcqHalfChips, 0);
  std::vector<int32_t> rotated_i(kAcqHalfChips);
  std::vector<int32_t> rotated_q(kAcqHalfChips);
  std::vector<int64_t> ms_i(kAcqHalfChips);
  std::vector<int64_t> ms_q(kAcqHalfChips);
  std::vector<int64_t> coherent_i(kAcqHalfChips);
  std::vector<int64_t> coherent_q(kAcqHalfChips);
  for (uint32_t bin = 0; bin < bins; ++bin) {
    const uint32_t rot_inc = static_cast<uint32_t>(static_cast<int64_t>(acq_bin_offset(bins, bin)) * outcome.step_inc);
    uint64_t* sums = &outcome.noncoherent[static_cast<size_t>(bin) * kAcqHalfChips];
    for (uint32_t dwell = 0; dwell < dwells; ++dwell) {
      std::fill(coherent_i.begin(), coherent_i.end(), 0);
      std::fill(coherent_q.begin(), coherent_q.end(), 0);
      for (uint32_t ms = 0; ms < coherent; ++ms) {
        const size_t first = static_cast<size_t>(dwell * coherent + ms) * kAcqHalfChips;
        for (int k = 0; k < kAcqHalfChips; ++k) {
          const uint64_t n = first + k;
          const uint32_t octant = static_cast<uint32_t>(n * rot_inc) >> 29;
          const int cosine = cos_table(octant);
          const int sine = sin_table(octant);
          rotated_i[k] = outcome.snapshot_i[n] * cosine + outcome.snapshot_q[n] * sine;
          rotated_q[k] = outcome.snapshot_q[n] * cosine - outcome.snapshot_i[n] * sine;
        }
        correlate_with(spectrum, rotated_i.data(), rotated_q.data(), kAcqHalfChips, ms_i.data(), ms_q.data());
        for (int h = 0; h < kAcqHalfChips; ++h) {
          outcome.largest_ms = std::max<int32_t>(outcome.largest_ms, static_cast<int32_t>(std::max(std::llabs(ms_i[h]), std::llabs(ms_q[h]))));
          coherent_i[h] += ms_i[h];
          coherent_q[h] += ms_q[h];
        }
      }
      for (int h = 0; h < kAcqHalfChips; ++h) {
        outcome.largest_coherent = std::max<int32_t>(
            outcome.largest_coherent, static_cast<int32_t>(std::max(std::llabs(coherent_i[h]), std::llabs(coherent_q[h]))));
        sums[h] += static_cast<uint64_t>(coherent_i[h] * coherent_i[h] + coherent_q[h] * coherent_q[h]);
      }
    }
  }

  // Per-phase maximum, lowest bin on a tie
  outcome.table_value.assign(kAcqHalfChips, 0);
  outcome.table_bin.assign(kAcqHalfChips, 0);
  for (int h = 0; h < kAcqHalfChips; ++h) {
    for (uint32_t bin = 0; bin < bins; ++bin) {
      const uint64_t value = outcome.noncoherent[static_cast<size_t>(bin) * kAcqHalfChips + h];
      if (bin == 0 || value > outcome.table_value[h]) {
        outcome.table_value[h] = value;
        outcome.table_bin[h] = bin;
      }
    }
  }

  // Peak, second peak more than one chip away, threshold
  for (uint32_t h = 0; h < kAcqHalfChips; ++h) {
    if (h == 0 || outcome.table_value[h] > outcome.peak) {
      outcome.peak = outcome.table_value[h];
      outcome.peak_phase = h;
    }
  }
  outcome.peak_bin = outcome.table_bin[outcome.peak_phase];
  bool any = false;
  for (uint32_t h = 0; h < kAcqHalfChips; ++h) {
    if (circular_distance(h, outcome.peak_phase) <= 2) continue;
    if (!any || outcome.table_value[h] > outcome.second) {
      outcome.second = outcome.table_value[h];
      outcome.second_phase = h;
      any = true;
    }
  }
  outcome.second_bin = outcome.table_bin[outcome.second_phase];
  const unsigned __int128 left = static_cast<unsigned __int128>(outcome.peak) * 256;
  const unsigned __int128 right = static_cast<unsigned __int128>(outcome.second) * (settings.threshold & 0xFFFF);
  outcome.found = left > right;
  return outcome;
}

AcqHandoff acq_handoff(const AcqSettings& settings, const AcqOutcome& outcome, uint64_t start_block) {
  AcqHandoff handoff;
  handoff.channel = static_cast<int>(settings.handoff_chan & 0x3F);
  handoff.code_source = bits(settings.code, 20, 20);
  handoff.code_slot = bits(settings.code, 24, 21);
  handoff.seeds = bits(settings.code, 19, 0);
  handoff.start_block = start_block;

  // Phase carried from S0 to the first sample of the start block at the decimation rate
  const unsigned __int128 modulus = static_cast<unsigned __int128>(kAcqHalfChips) << 32;
  const uint64_t delta = start_block * kSamplesPerBlock - outcome.start_sample;
  const unsigned __int128 phase =
      ((static_cast<unsigned __int128>(outcome.peak_phase) << 32) + static_cast<unsigned __int128>(delta) * outcome.dec_inc) %
      modulus;
  handoff.code_chip = static_cast<uint32_t>(phase >> 33);
  handoff.code_frac = static_cast<uint32_t>(phase >> 1);
  handoff.carr_freq = static_cast<int32_t>(static_cast<uint32_t>(acq_bin_freq(settings, outcome.peak_bin)));
  handoff.code_freq = settings.code_freq;
  return handoff;
}

ChannelRun acq_handoff_run(const AcqHandoff& handoff, bool open_loop, uint32_t track) {
  ChannelRun run;
  run.channel = handoff.channel;
  ChCfg cfg;
  cfg.code_source = handoff.code_source;
  cfg.code_slot = handoff.code_slot;
  cfg.open_loop = open_loop;
  run.cfg = cfg.encode();
  run.track = track;
  run.seeds = handoff.seeds;
  run.start_block = handoff.start_block;
  run.code_chip = handoff.code_chip;
  run.code_frac = handoff.code_frac;
  run.carr_phase = 0;
  run.carr_freq = handoff.carr_freq;
  run.code_freq = handoff.code_freq;
  return run;
}

std::vector<AcqRegister> acq_result_registers(const AcqOutcome& outcome, uint32_t extra_status) {
  const uint32_t status = kAcqStatusDone | (outcome.found ? kAcqStatusFound : 0) | extra_status;
  return {
      {kAcqPeakLo, "ACQ_PEAK_LO", static_cast<uint32_t>(outcome.peak)},
      {kAcqPeakHi, "ACQ_PEAK_HI", static_cast<uint32_t>(outcome.peak >> 32) & 0xFF},
      {kAcqPeakPhase, "ACQ_PEAK_PHASE", outcome.peak_phase | outcome.second_phase << 16},
      {kAcqPeakBin, "ACQ_PEAK_BIN", outcome.peak_bin | outcome.second_bin << 16},
      {kAcqSecondLo, "ACQ_SECOND_LO", static_cast<uint32_t>(outcome.second)},
      {kAcqSecondHi, "ACQ_SECOND_HI", static_cast<uint32_t>(outcome.second >> 32) & 0xFF},
      {kAcqStatus, "ACQ_STATUS", status},
      {kAcqStartLo, "ACQ_START_LO", static_cast<uint32_t>(outcome.start_sample)},
      {kAcqStartHi, "ACQ_START_HI", static_cast<uint32_t>(outcome.start_sample >> 32)},
  };
}

std::string describe(const AcqOutcome& outcome) {
  char text[256];
  std::snprintf(text, sizeof(text),
                "error %u peak %llu at phase %u bin %u, second %llu at phase %u bin %u, found %d, S0 %llu",
                outcome.error, static_cast<unsigned long long>(outcome.peak), outcome.peak_phase, outcome.peak_bin,
                static_cast<unsigned long long>(outcome.second), outcome.second_phase, outcome.second_bin,
                outcome.found ? 1 : 0, static_cast<unsigned long long>(outcome.start_sample));
  return text;
}

void acq_correlate(const std::vector<int32_t>& x_i, const std::vector<int32_t>& x_q, const std::vector<int8_t>& chips,
                   std::vector<int64_t>* out_i, std::vector<int64_t>* out_q) {
  const int length = static_cast<int>(chips.size());
  out_i->assign(length, 0);
  out_q->assign(length, 0);
  correlate_with(code_spectrum(chips), x_i.data(), x_q.data(), length, out_i->data(), out_q->data());
}

}  // namespace model
}  // namespace msl
