// Pulse blanking from the pin, from the detector and from both, with AGC windows checked as they close
#include <algorithm>
#include <memory>
#include <set>

#include "track.h"

namespace {

using msl::model::kSamplesPerBlock;
using msl::model::kSamplesPerWord;

constexpr double kSampleRate = 16e6;
constexpr size_t kSamples = 16000 * 6;
constexpr uint32_t kAgcWindow = 61;
constexpr uint64_t kDelaySamples = 2 * msl::model::kBlankDelayPairs;

msl::synth::Satellite satellite(int prn, double chips, double doppler_hz) {
  msl::synth::Satellite result;
  result.prn = prn;
  result.code_phase_chips = chips;
  result.doppler_hz = doppler_hz;
  result.cn0_dbhz = 50.0;
  result.data_seed = static_cast<uint64_t>(prn);
  return result;
}

uint32_t fe_blank(uint32_t window_pairs, uint32_t threshold) {
  return (window_pairs - 1) << MSL_FE_BLANK_WINDOW_SHIFT | threshold << MSL_FE_BLANK_THRESHOLD_SHIFT;
}

// Pin pulses on awkward boundaries, spread one every few hundred samples
std::vector<msl::synth::Pulse> pin_pulses(uint64_t first, uint64_t last, double amplitude) {
  std::vector<msl::synth::Pulse> pulses;
  int kind = 0;
  for (uint64_t near = first; near < last; near += 2900, kind++) {
    uint64_t word = near / kSamplesPerWord * kSamplesPerWord;
    uint64_t block = near / kSamplesPerBlock * kSamplesPerBlock + kSamplesPerBlock;
    msl::synth::Pulse pulse;
    pulse.pin = true;
    pulse.amplitude = amplitude;
    switch (kind % 8) {
      case 0: pulse.start = word + kSamplesPerWord - 2, pulse.length = 4; break;   // across a word boundary
      case 1: pulse.start = word + 5, pulse.length = 2; break;                     // across a pair boundary
      case 2: pulse.start = word + 9, pulse.length = 1; break;                     // second sample of a pair
      case 3: pulse.start = word + 12, pulse.length = 1; break;                    // first sample of a pair
      case 4: pulse.start = word + kSamplesPerWord - 1, pulse.length = 2; break;   // last and first pair of two words
      case 5: pulse.start = block - 3, pulse.length = 6; break;                    // across a block boundary
      case 6: pulse.start = word + 3, pulse.length = 37; break;                    // several words, odd ends
      default: pulse.start = word + 7, pulse.length = 18; break;
    }
    pulses.push_back(pulse);
  }
  return pulses;
}

// Strong pulses that fill every magnitude bit they cover
std::vector<msl::synth::Pulse> strong_pulses(uint64_t first, uint64_t last) {
  std::vector<msl::synth::Pulse> pulses;
  int kind = 0;
  for (uint64_t near = first; near < last; near += 3300, kind++) {
    uint64_t word = near / kSamplesPerWord * kSamplesPerWord;
    uint64_t block = near / kSamplesPerBlock * kSamplesPerBlock + kSamplesPerBlock;
    msl::synth::Pulse pulse;
    pulse.amplitude = 20.0;
    switch (kind % 5) {
      case 0: pulse.start = word + kSamplesPerWord - 11, pulse.length = 22; break;  // across a word boundary
      case 1: pulse.start = block - 9, pulse.length = 20; break;                    // across a block boundary
      case 2: pulse.start = word + 1, pulse.length = 25; break;
      case 3: pulse.start = word + 6, pulse.length = 60; break;
      default: pulse.start = word + 13, pulse.length = 31; break;
    }
    pulses.push_back(pulse);
  }
  return pulses;
}

// Pairs touched by the pin pulses or by the strong ones, computed here rather than taken from the model
std::set<uint64_t> pulse_pairs(const std::vector<msl::synth::Pulse>& pulses, bool pin) {
  std::set<uint64_t> pairs;
  for (const msl::synth::Pulse& pulse : pulses) {
    if (pulse.pin != pin) continue;
    for (uint64_t sample = pulse.start; sample < pulse.start + pulse.length; sample++) pairs.insert(sample / 2);
  }
  return pairs;
}

struct Phase {
  const char* name;
  uint32_t fe_cfg;
  uint32_t fe_blank;
  std::vector<msl::synth::Pulse> pulses;
};

void run_phase(tb::Env& env, const Phase& phase, int number) {
  tb::Tb& tb = env.tb;
  std::printf("phase %s\n", phase.name);

  tests::TrackPlan plan;
  plan.synth.format = msl::synth::Format::kComplex2;
  plan.synth.sample_rate_hz = kSampleRate;
  plan.synth.seed = tb.options().seed + 31 * static_cast<uint64_t>(number);
  plan.synth.satellites = {satellite(2, 87.5, -1500.0), satellite(10, 610.25, 900.0), satellite(19, 1001.0, 2750.0),
                           satellite(31, 333.75, -3400.0)};
  plan.synth.pulses = phase.pulses;
  plan.samples = kSamples;
  plan.fe_cfg = MSL_FE_FORMAT_COMPLEX2 | phase.fe_cfg;
  plan.fe_blank = phase.fe_blank;
  plan.agc_window = kAgcWindow;
  plan.ring_base = 0x20'0000'0000ull + 0x40000ull * static_cast<uint64_t>(number);
  for (int index = 0; index < 4; index++)
    plan.channels.push_back(tests::channel_for(8 * index + 1, plan.synth, plan.synth.satellites[index], 1 + index,
                                               static_cast<uint32_t>(2 * index + number) % 8));
  plan.min_records_per_channel = 3;

  // Stimulus built here so the model front end can be asked about any prefix of it
  msl::synth::Output output = msl::synth::synthesize(plan.synth, plan.samples);
  plan.pins = tb::pins_from(output);
  auto global = std::make_shared<msl::model::GlobalConfig>();
  global->fe_cfg = plan.fe_cfg | MSL_FE_CFG_FE_ENABLE_MASK;
  global->fe_blank = plan.fe_blank;
  global->agc_window = plan.agc_window;
  auto pins = std::make_shared<std::vector<msl::model::PinSample>>(plan.pins);

  // Model blank masks against the pulses
  msl::model::FrontEnd whole(*global);
  whole.push(pins->data(), pins->size());
  std::set<uint64_t> pin_pairs = pulse_pairs(phase.pulses, true);
  std::set<uint64_t> strong_pairs = pulse_pairs(phase.pulses, false);
  bool pin_on = phase.fe_cfg & MSL_FE_CFG_BLANK_PIN_MASK;
  bool detector_on = phase.fe_cfg & MSL_FE_CFG_BLANK_DET_MASK;
  uint64_t blanked_pairs = 0;
  uint64_t detector_pairs = 0;
  for (const msl::model::RingWord& word : whole.words()) {
    for (int pair = 0; pair < msl::model::kPairsPerWord; pair++) {
      uint64_t index = word.index * msl::model::kPairsPerWord + pair;
      bool blanked = (word.blank >> pair) & 1;
      bool by_pin = pin_on && pin_pairs.count(index);
      blanked_pairs += blanked;
      detector_pairs += blanked && !by_pin;
      if (by_pin && !blanked) tb.error(std::string(phase.name) + ": model leaves pin-blanked pair " + std::to_string(index) + " open");
      if (!detector_on && blanked && !by_pin)
        tb.error(std::string(phase.name) + ": model blanks pair " + std::to_string(index) + " with the detector off");
      if (detector_on && strong_pairs.count(index) && !blanked)
        tb.error(std::string(phase.name) + ": detector misses strong pulse pair " + std::to_string(index));
    }
  }
  std::printf("%s: model blanks %llu pairs, %llu of them by the detector\n", phase.name,
              static_cast<unsigned long long>(blanked_pairs), static_cast<unsigned long long>(detector_pairs));
  tb.check(blanked_pairs > 100, std::string(phase.name) + ": stimulus blanks too little to test anything");
  tb.check(!detector_on || detector_pairs > 50, std::string(phase.name) + ": detector hardly fires");

  // Every few thousand samples the stream pauses and the AGC registers must match the model's last window
  auto checks = std::make_shared<int>(0);
  for (uint64_t pause = 9000 + 137 * static_cast<uint64_t>(number); pause + 4000 < kSamples; pause += 11003) {
    plan.actions.push_back({pause, [pause, global, pins, checks, &phase](tb::Env& env) {
                              msl::model::FrontEnd prefix(*global);
                              prefix.push(pins->data(), pause);
                              const std::vector<msl::model::AgcWindow>& windows = prefix.agc_windows();
                              std::string where = std::string(phase.name) + " at sample " + std::to_string(pause);
                              uint64_t index = env.sample_index();
                              env.tb.check(index == prefix.next_sample_index() &&
                                               index == (pause - kDelaySamples) / kSamplesPerWord * kSamplesPerWord,
                                           where + ": SAMPLE_INDEX " + std::to_string(index) + ", model " +
                                               std::to_string(prefix.next_sample_index()));
                              uint32_t seq = env.axil.read_ok(MSL_AGC_SEQ);
                              env.tb.check(seq == windows.size(), where + ": AGC_SEQ " + std::to_string(seq) +
                                                                      ", model " + std::to_string(windows.size()));
                              if (windows.empty()) return;
                              const msl::model::AgcWindow& window = windows.back();
                              const uint32_t addresses[] = {MSL_AGC_I_MAG, MSL_AGC_Q_MAG, MSL_AGC_I_NEG, MSL_AGC_Q_NEG,
                                                            MSL_AGC_BLANKED};
                              const uint32_t wanted[] = {window.i_mag, window.q_mag, window.i_neg, window.q_neg,
                                                         window.blanked};
                              const char* names[] = {"AGC_I_MAG", "AGC_Q_MAG", "AGC_I_NEG", "AGC_Q_NEG", "AGC_BLANKED"};
                              for (int field = 0; field < 5; field++) {
                                uint32_t seen = env.axil.read_ok(addresses[field]);
                                env.tb.check(seen == wanted[field], where + ": " + names[field] + " of window " +
                                                                        std::to_string(window.seq) + " expected " +
                                                                        std::to_string(wanted[field]) + " seen " +
                                                                        std::to_string(seen));
                              }
                              ++*checks;
                            }});
  }

  tests::run_track(env, plan);
  std::printf("%s: AGC registers checked against the model at %d pauses\n", phase.name, *checks);
  tb.check(*checks >= 6, std::string(phase.name) + ": only " + std::to_string(*checks) + " AGC checks ran");
}

}  // namespace

// 2-bit complex at 16 MHz, core at four times the sample clock
MSL_TEST(blanking, 62500, 15625) {
  const uint32_t pin = MSL_FE_CFG_BLANK_PIN_MASK;
  const uint32_t detector = MSL_FE_CFG_BLANK_DET_MASK;

  // Pin pulses with no extra power, so only the pin can blank them
  Phase pin_phase{"pin", pin, fe_blank(8, 28), pin_pulses(1500, kSamples - 200, 0.0)};

  // Strong pulses with the pin held low; a threshold far above the noise fires only on them
  Phase strong_phase{"detector", detector, fe_blank(8, 28), strong_pulses(1200, kSamples - 200)};

  // A short window just above the noise, so the detector fires often and at every alignment
  Phase noisy_phase{"detector near the noise", detector, fe_blank(3, 8), strong_pulses(2000, kSamples - 200)};

  // Both sources at the widest window, some pulses overlapping
  std::vector<msl::synth::Pulse> mixed = pin_pulses(1500, kSamples - 200, 1.5);
  std::vector<msl::synth::Pulse> strong = strong_pulses(1700, kSamples - 200);
  strong[3].start = mixed[4].start - 20;
  mixed.insert(mixed.end(), strong.begin(), strong.end());
  std::sort(mixed.begin(), mixed.end(),
            [](const msl::synth::Pulse& a, const msl::synth::Pulse& b) { return a.start < b.start; });
  Phase both_phase{"pin and detector", pin | detector, fe_blank(16, 40), mixed};

  const Phase* phases[] = {&pin_phase, &strong_phase, &noisy_phase, &both_phase};
  int number = 0;
  for (const Phase* phase : phases) {
    run_phase(env, *phase, number++);
    if (env.tb.error_count()) break;
  }
}
