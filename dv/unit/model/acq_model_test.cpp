// Self-tests of the acquisition model against direct recomputation from the rules
#include <cmath>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "msl_acq.h"
#include "msl_acq_truth.h"
#include "msl_model.h"
#include "msl_synth.h"

using namespace msl;

namespace {

int passed = 0;
int failed = 0;

void check(bool condition, const std::string& name) {
  if (condition) {
    ++passed;
  } else {
    ++failed;
    std::printf("FAIL %s\n", name.c_str());
  }
}

std::string format(const char* pattern, long long a, long long b = 0, long long c = 0) {
  char text[256];
  std::snprintf(text, sizeof(text), pattern, a, b, c);
  return text;
}

const int kCos[8] = {2, 1, -1, -2, -2, -1, 1, 2};
const int kSin[8] = {1, 2, 2, 1, -1, -2, -2, -1};

struct Stream {
  model::GlobalConfig global;
  std::vector<model::RingWord> words;
  synth::Config synth;
};

Stream make_stream(synth::Format fe_format, double rate, double if_hz, std::vector<synth::Satellite> satellites,
                   size_t samples, uint64_t seed, bool noise = true, std::vector<synth::Pulse> pulses = {}) {
  Stream stream;
  stream.synth.format = fe_format;
  stream.synth.sample_rate_hz = rate;
  stream.synth.if_hz = if_hz;
  stream.synth.seed = seed;
  stream.synth.noise = noise;
  stream.synth.satellites = satellites;
  stream.synth.pulses = pulses;
  stream.global.fe_cfg = static_cast<uint32_t>(fe_format) | (pulses.empty() ? 0 : 0x20);
  stream.global.fe_rate_k = model::fe_rate_k_from_rate(rate);
  const synth::Output output = synth::synthesize(stream.synth, samples);
  std::vector<model::PinSample> pins(samples);
  for (size_t n = 0; n < samples; ++n) pins[n] = {output.data[n], output.blank[n] != 0};
  model::FrontEnd front_end(stream.global);
  front_end.push(pins.data(), pins.size());
  stream.words = front_end.words();
  return stream;
}

synth::Satellite satellite(int prn, double chips, double doppler, double cn0) {
  synth::Satellite result;
  result.prn = prn;
  result.code_phase_chips = chips;
  result.doppler_hz = doppler;
  result.cn0_dbhz = cn0;
  result.data_seed = static_cast<uint64_t>(prn);
  return result;
}

int value_of(bool sign_bit, bool magnitude_bit, bool two_bit) {
  const int magnitude = (two_bit && magnitude_bit) ? 3 : 1;
  return sign_bit ? -magnitude : magnitude;
}

// Increments, bins and the snapshot start

void test_arithmetic() {
  model::AcqSettings settings;
  const Stream empty = make_stream(synth::Format::kComplex2, 32e6, 0, {}, 64, 1);
  const model::AcqOutcome outcome =
      model::run_acquisition(empty.global, settings, model::SampleStore(empty.words), 0);
  check(model::code_inc_from_freq(model::kAcqDecFreq, 0x08637BD0u) == 274609471u, "dec_inc at 32 MHz");
  check(model::kAcqRotatorRateK == static_cast<uint32_t>(std::llround(std::ldexp(1.0, 52) / 2046000.0)),
        "rotator rate constant");
  const double wanted = 500.0 / 2046000.0 * std::ldexp(1.0, 32);
  check(std::fabs(outcome.step_inc - wanted) <= 1.0, format("step_inc for 500 Hz is %lld", outcome.step_inc));
  check(model::acq_bin_offset(64, 0) == -32 && model::acq_bin_offset(64, 63) == 31, "64 bins run from -32 to +31");
  check(model::acq_bin_offset(5, 0) == -2 && model::acq_bin_offset(5, 4) == 2, "5 bins run from -2 to +2");
  model::AcqSettings next;
  next.snapshot = 0;
  check(model::acq_start_sample(next, 5000) == 5120, "zero snapshot starts at the next block");
  check(model::acq_start_sample(next, 5120) == 6144, "zero snapshot on a block edge starts one block later");
  next.snapshot = 5;
  check(model::acq_start_sample(next, 5000) == 5120, "snapshot with only bits 3:0 set starts at the next block");
  next.snapshot = 0x1234567F;
  check(model::acq_start_sample(next, 0) == 0x12345670, "snapshot start bits 3:0 cleared");
  check(next.search_word() == (64u | 1u << 8 | 1u << 16), "ACQ_SEARCH encoding");
  model::AcqSettings reset;
  check(reset.search_word() == model::kAcqSearchReset, "ACQ_SEARCH reset value is 64 bins, 1 ms, 1 dwell");
}

// Exact correlation against a direct sum

void test_correlation() {
  std::mt19937 random(5);
  std::vector<int32_t> x_i(model::kAcqHalfChips);
  std::vector<int32_t> x_q(model::kAcqHalfChips);
  std::vector<int8_t> chips(model::kAcqHalfChips);
  for (int k = 0; k < model::kAcqHalfChips; ++k) {
    x_i[k] = static_cast<int32_t>(random() % 19) - 9;
    x_q[k] = static_cast<int32_t>(random() % 19) - 9;
    chips[k] = (random() & 1) ? 1 : -1;
  }
  std::vector<int64_t> out_i;
  std::vector<int64_t> out_q;
  model::acq_correlate(x_i, x_q, chips, &out_i, &out_q);
  int wrong = 0;
  for (int h = 0; h < model::kAcqHalfChips; ++h) {
    int64_t sum_i = 0;
    int64_t sum_q = 0;
    for (int j = 0; j < model::kAcqHalfChips; ++j) {
      sum_i += x_i[j] * chips[(j + h) % model::kAcqHalfChips];
      sum_q += x_q[j] * chips[(j + h) % model::kAcqHalfChips];
    }
    wrong += sum_i != out_i[h] || sum_q != out_q[h];
  }
  check(wrong == 0, format("transform correlation equals the direct sum (%lld phases differ)", wrong));

  // Full-scale input gives the largest sum of the width table
  std::fill(x_i.begin(), x_i.end(), 9);
  std::fill(x_q.begin(), x_q.end(), -9);
  for (int k = 0; k < model::kAcqHalfChips; ++k) chips[k] = 1;
  model::acq_correlate(x_i, x_q, chips, &out_i, &out_q);
  check(out_i[7] == 18414 && out_q[2000] == -18414, "full-scale millisecond sum is 18,414");
}

// Capture recomputed sample by sample with running accumulators

void check_capture(const char* name, const Stream& stream, const model::AcqSettings& settings, uint64_t start) {
  const model::SampleStore store(stream.words);
  const model::AcqOutcome outcome = model::run_acquisition(stream.global, settings, store, start);
  check(outcome.error == 0, std::string(name) + ": capture without error");
  if (outcome.error) return;

  const uint32_t fe_format = stream.global.fe_cfg & 3;
  const size_t decimated = static_cast<size_t>(model::kAcqHalfChips) * settings.coherent_ms * settings.dwells;
  std::vector<int> sum_i(decimated, 0);
  std::vector<int> sum_q(decimated, 0);
  uint32_t theta = 0;
  uint32_t position = 0;
  size_t index = 0;
  for (uint64_t sample = start; index < decimated; ++sample) {
    const uint8_t slot = store.slot(sample);
    const int value_i = value_of(slot & 8, slot & 4, fe_format != 0);
    const int value_q = fe_format == 2 ? value_of(slot & 2, slot & 1, true) : 0;
    if (!store.blanked(sample)) {
      const uint32_t octant = theta >> 29;
      sum_i[index] += value_i * kCos[octant] + value_q * kSin[octant];
      sum_q[index] += value_q * kCos[octant] - value_i * kSin[octant];
    }
    theta += outcome.carr_inc;
    const uint32_t before = position;
    position += outcome.dec_inc;
    if (position < before) ++index;
  }
  int wrong_sum = 0;
  int wrong_code = 0;
  const int threshold = static_cast<int>(settings.requant);
  for (size_t n = 0; n < decimated; ++n) {
    wrong_sum += sum_i[n] != outcome.decimated_i[n] || sum_q[n] != outcome.decimated_q[n];
    auto code = [threshold](int value) { return (value < 0 ? -1 : 1) * (std::abs(value) >= threshold ? 3 : 1); };
    wrong_code += code(sum_i[n]) != outcome.snapshot_i[n] || code(sum_q[n]) != outcome.snapshot_q[n];
  }
  check(wrong_sum == 0, std::string(name) + format(": decimated sums (%lld differ)", wrong_sum));
  check(wrong_code == 0, std::string(name) + format(": requantized codes (%lld differ)", wrong_code));
}

void test_capture() {
  model::AcqSettings settings;
  settings.bins = 1;
  settings.center_freq = synth::carr_freq_word(2e6, 1500);
  settings.requant = 6;
  check_capture("1-bit real 8 MHz", make_stream(synth::Format::kReal1, 8e6, 2e6, {satellite(3, 10, 1500, 50)}, 30000, 2),
                settings, 1024);
  settings.requant = 9;
  check_capture("2-bit real 5.714 MHz",
                make_stream(synth::Format::kReal2, 40e6 / 7, 2e6, {satellite(3, 10, 1500, 50)}, 30000, 3), settings,
                2048 + 16 * 5);
  settings.center_freq = synth::carr_freq_word(0, -3000);
  settings.requant = 16;
  check_capture("2-bit complex 32 MHz", make_stream(synth::Format::kComplex2, 32e6, 0, {satellite(9, 500, -3000, 45)}, 80000, 4),
                settings, 16 * 77);
  settings.requant = 0;
  std::vector<synth::Pulse> pulses = {{4000, 300, 20, true}, {9000, 17, 20, true}};
  check_capture("blanked pairs and a zero threshold",
                make_stream(synth::Format::kComplex2, 4.092e6, 0, {satellite(9, 500, -3000, 45)}, 20000, 5, true, pulses),
                settings, 1024);
}

// Hypotheses recomputed from the definitions

void test_hypotheses() {
  const Stream stream =
      make_stream(synth::Format::kComplex2, 8e6, 0, {satellite(7, 321.4, 1200, 48)}, 8000 * 8 + 4096, 6);
  model::AcqSettings settings;
  settings.code = model::ca_seeds(7);
  settings.center_freq = synth::carr_freq_word(0, 1000);
  settings.bin_step = 256 * 150;
  settings.bins = 5;
  settings.coherent_ms = 2;
  settings.dwells = 3;
  settings.requant = 8;
  const model::SampleStore store(stream.words);
  const model::AcqOutcome outcome = model::run_acquisition(stream.global, settings, store, 2048);
  check(outcome.error == 0, "hypothesis run without error");
  if (outcome.error) return;

  const std::vector<uint8_t> bits = synth::ca_code(7);
  auto chip = [&bits](int half) { return bits[half / 2] ? -1 : 1; };
  std::vector<std::pair<int, int>> cells = {{0, 0}, {2045, 4}, {1023, 2}, {static_cast<int>(outcome.peak_phase), static_cast<int>(outcome.peak_bin)}};
  std::mt19937 random(9);
  for (int k = 0; k < 12; ++k) cells.push_back({static_cast<int>(random() % 2046), static_cast<int>(random() % 5)});
  int wrong = 0;
  for (const auto& [phase, bin] : cells) {
    const uint32_t rot_inc = static_cast<uint32_t>((bin - 2) * static_cast<int64_t>(outcome.step_inc));
    uint64_t noncoherent = 0;
    uint32_t psi = 0;
    size_t n = 0;
    for (uint32_t dwell = 0; dwell < settings.dwells; ++dwell) {
      int64_t coherent_i = 0;
      int64_t coherent_q = 0;
      for (uint32_t ms = 0; ms < settings.coherent_ms; ++ms) {
        for (int j = 0; j < model::kAcqHalfChips; ++j, ++n) {
          const uint32_t octant = psi >> 29;
          psi += rot_inc;
          const int rotated_i = outcome.snapshot_i[n] * kCos[octant] + outcome.snapshot_q[n] * kSin[octant];
          const int rotated_q = outcome.snapshot_q[n] * kCos[octant] - outcome.snapshot_i[n] * kSin[octant];
          const int c = chip(static_cast<int>((n + phase) % model::kAcqHalfChips));
          coherent_i += c * rotated_i;
          coherent_q += c * rotated_q;
        }
      }
      noncoherent += static_cast<uint64_t>(coherent_i * coherent_i + coherent_q * coherent_q);
    }
    wrong += noncoherent != outcome.noncoherent[static_cast<size_t>(bin) * model::kAcqHalfChips + phase];
  }
  check(wrong == 0, format("non-coherent sums of %lld cells recomputed (%lld differ)", cells.size(), wrong));

  // Maximum table, peak and second peak by brute force
  bool table_ok = true;
  for (int h = 0; h < model::kAcqHalfChips; ++h) {
    uint64_t best = 0;
    uint32_t best_bin = 0;
    for (uint32_t bin = 0; bin < settings.bins; ++bin) {
      const uint64_t value = outcome.noncoherent[bin * model::kAcqHalfChips + h];
      if (value > best || bin == 0) {
        if (bin == 0 || value > best) best_bin = bin;
        best = std::max(best, value);
      }
    }
    table_ok &= outcome.table_value[h] == best && outcome.table_bin[h] == best_bin;
  }
  check(table_ok, "per-phase maximum and lowest bin");
  uint32_t peak = 0;
  for (uint32_t h = 1; h < model::kAcqHalfChips; ++h)
    if (outcome.table_value[h] > outcome.table_value[peak]) peak = h;
  int second = -1;
  for (int h = 0; h < model::kAcqHalfChips; ++h) {
    const int distance = std::abs(h - static_cast<int>(peak));
    if (std::min(distance, model::kAcqHalfChips - distance) <= 2) continue;
    if (second < 0 || outcome.table_value[h] > outcome.table_value[second]) second = h;
  }
  check(outcome.peak_phase == peak && outcome.peak == outcome.table_value[peak], "peak is the lowest largest phase");
  check(second >= 0 && outcome.second_phase == static_cast<uint32_t>(second) &&
            outcome.second == outcome.table_value[second] && outcome.second_bin == outcome.table_bin[second],
        "second peak more than one chip away");
  const synth::AcqTruth truth = synth::acq_truth(stream.synth.satellites[0], 8e6, 2048);
  check(synth::code_distance(outcome.peak_phase / 2.0, truth.code_chips) <= 0.5 && outcome.peak_bin == 3,
        format("48 dB-Hz satellite found at phase %lld bin %lld", outcome.peak_phase, outcome.peak_bin));
  check(outcome.found, "48 dB-Hz satellite over a 1.5 threshold");

  // Threshold compare at the exact ratio
  model::AcqSettings exact = settings;
  const uint64_t ratio = outcome.peak * 256 / outcome.second;
  exact.threshold = static_cast<uint32_t>(ratio);
  const bool above = outcome.peak * 256 > outcome.second * ratio;
  check(model::run_acquisition(stream.global, exact, store, 2048).found == above, "threshold at the ratio");
  exact.threshold = static_cast<uint32_t>(ratio + 1);
  check(!model::run_acquisition(stream.global, exact, store, 2048).found, "threshold just above the ratio");
}

// Full-scale snapshot and 20 ms in every split

void test_full_scale() {
  synth::Satellite strong = satellite(1, 0, 0, 120);
  strong.code = std::vector<uint8_t>(1023, 0);
  strong.data = false;
  const Stream stream = make_stream(synth::Format::kComplex2, 4.092e6, 0, {strong}, 4092 * 21, 8, false);
  model::AcqSettings settings;
  settings.code = model::AcqSettings::code_word(0, 1, 0);  // code memory slot 0, all zero bits: every chip +1
  settings.bins = 1;
  settings.requant = 1;
  model::GlobalConfig global = stream.global;
  const model::SampleStore store(stream.words);
  for (const auto& [coherent, dwells] : std::vector<std::pair<uint32_t, uint32_t>>{{1, 20}, {20, 1}, {4, 5}}) {
    settings.coherent_ms = coherent;
    settings.dwells = dwells;
    const model::AcqOutcome outcome = model::run_acquisition(global, settings, store, 0);
    const uint64_t bound = 40920ull * 40920ull * 90ull;
    check(outcome.error == 0 && outcome.peak <= bound && outcome.peak < (1ull << 38) && outcome.largest_ms <= 18414 &&
              outcome.largest_coherent <= 368280,
          format("full scale %lld ms x %lld: sums inside the width table", coherent, dwells));
    check(outcome.peak >= (1ull << 32) || coherent < 4, format("full scale %lld ms x %lld: peak uses the high byte", coherent, dwells));
  }
}

// Settings refused with BAD_CONFIG

void test_bad_config() {
  const Stream stream = make_stream(synth::Format::kComplex2, 8e6, 0, {}, 8000, 9);
  const model::SampleStore store(stream.words);
  struct Case {
    const char* name;
    uint32_t bins, coherent, dwells, length;
    double rate;
  };
  const Case cases[] = {{"0 bins", 0, 1, 1, 1023, 8e6},        {"65 bins", 65, 1, 1, 1023, 8e6},
                        {"coherent 0", 4, 0, 1, 1023, 8e6},    {"dwells 0", 4, 1, 0, 1023, 8e6},
                        {"21 ms", 4, 7, 3, 1023, 8e6},         {"code length 1000", 4, 1, 1, 1000, 8e6},
                        {"rate below 4.092 MHz", 4, 1, 1, 1023, 4.0e6}, {"rate above 262 MHz", 4, 1, 1, 1023, 270e6}};
  for (const Case& entry : cases) {
    model::GlobalConfig global = stream.global;
    global.code_length = entry.length;
    global.fe_rate_k = model::fe_rate_k_from_rate(entry.rate);
    model::AcqSettings settings;
    settings.bins = entry.bins;
    settings.coherent_ms = entry.coherent;
    settings.dwells = entry.dwells;
    check(model::run_acquisition(global, settings, store, 0).error == model::kAcqErrorBadConfig,
          std::string("BAD_CONFIG for ") + entry.name);
  }
  model::GlobalConfig global = stream.global;
  global.fe_rate_k = model::fe_rate_k_from_rate(4.092e6);
  model::AcqSettings settings;
  settings.bins = 1;
  check(model::run_acquisition(global, settings, store, 0).error == 0, "4.092 MHz is accepted");
}

// Hand-off arithmetic, with the example of the specification

void test_handoff() {
  model::AcqSettings settings;
  settings.code = model::AcqSettings::code_word(model::ca_seeds(12), 1, 9);
  settings.center_freq = -256 * 1500;
  settings.bin_step = 256 * 500;
  settings.bins = 7;
  settings.handoff_chan = 45;
  settings.code_freq = 261888123;
  model::AcqOutcome outcome;
  outcome.start_sample = 0;
  outcome.dec_inc = 274609471u;
  outcome.peak_phase = 100;
  outcome.peak_bin = 6;
  const model::AcqHandoff handoff = model::acq_handoff(settings, outcome, 2);
  check(handoff.code_chip == 115 && handoff.code_frac == 0x78D4FC00u,
        format("example hand-off gives chip %lld frac 0x%llx", handoff.code_chip, handoff.code_frac));
  check(handoff.carr_freq == -256 * 1500 + 3 * 256 * 500, "carrier frequency of bin 6 of 7");
  check(handoff.channel == 45 && handoff.code_source == 1 && handoff.code_slot == 9 &&
            handoff.seeds == model::ca_seeds(12) && handoff.code_freq == 261888123 && handoff.start_block == 2,
        "hand-off channel, code and frequency fields");

  // The phase wraps at 2,046 half chips
  outcome.peak_phase = 2045;
  outcome.start_sample = 16 * 3;
  const model::AcqHandoff wrapped = model::acq_handoff(settings, outcome, 100);
  const double half_chips = std::fmod(2045.0 + (100.0 * 1024 - 48) * 274609471.0 / 4294967296.0, 2046.0);
  const double chips = wrapped.code_chip + wrapped.code_frac / 4294967296.0;
  check(std::fabs(chips - half_chips / 2) < 1e-6, "hand-off phase folded modulo 1,023 chips");

  const model::ChannelRun run = model::acq_handoff_run(handoff, true, 0x2B);
  check(run.cfg == (1u | 9u << 1 | 1u << 5) && run.track == 0x2B && run.carr_phase == 0 && run.start_block == 2,
        "channel run of a hand-off");
}

// Cold search of a 40 dB-Hz satellite over 20 dwells finds it

void test_detection() {
  int hits = 0;
  const int trials = 4;
  for (int trial = 0; trial < trials; ++trial) {
    const synth::Satellite sat = synth::trial_satellite(100 + trial, 40, -16000, 15500);
    const Stream stream = make_stream(synth::Format::kComplex2, 8e6, 0, {sat}, 8000 * 20 + 4096, 200 + trial);
    model::AcqSettings settings;
    settings.code = model::ca_seeds(sat.prn);
    settings.dwells = 20;
    settings.requant = 8;
    const model::AcqOutcome outcome = model::run_acquisition(stream.global, settings, model::SampleStore(stream.words), 1024);
    const synth::AcqTruth truth = synth::acq_truth(sat, 8e6, 1024);
    const int bin = static_cast<int>(std::lround(truth.doppler_hz / 500.0)) + 32;
    const bool hit = outcome.peak_bin == static_cast<uint32_t>(bin) &&
                     synth::code_distance(outcome.peak_phase / 2.0, truth.code_chips) <= 0.5;
    hits += hit;
    if (!hit)
      std::printf("miss: truth bin %d phase %.3f chips, %s\n", bin, truth.code_chips, model::describe(outcome).c_str());
  }
  check(hits >= trials - 1, format("40 dB-Hz, 1 ms x 20 dwells: %lld of %lld found", hits, trials));
}

}  // namespace

int main() {
  test_arithmetic();
  test_correlation();
  test_capture();
  test_hypotheses();
  test_full_scale();
  test_bad_config();
  test_handoff();
  test_detection();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
