// Programmable LFSR lengths: CODE_LFSR.STAGES read back, tracking and acquisition against the model
#include <cstdio>
#include <string>

#include "acq.h"
#include "track.h"

namespace {

// Primitive taps of seven and nine stages, so both LFSRs give m-sequences
constexpr uint32_t kShortTaps1 = 0x060;
constexpr uint32_t kShortTaps2 = 0x110;
constexpr uint32_t kShortStages1 = 7;
constexpr uint32_t kShortStages2 = 9;

// STAGES1 = 1 and STAGES2 = 12 are written and store 2 and 10. Two-stage taps 0x003 give period 3.
constexpr uint32_t kClampTaps1 = 0x003;
constexpr uint32_t kClampTaps2 = 0x3A6;
constexpr uint32_t kWrittenStages1 = 1;
constexpr uint32_t kWrittenStages2 = 12;
constexpr uint32_t kClampedStages1 = 2;
constexpr uint32_t kClampedStages2 = 10;

constexpr uint32_t kCodeLength = 1023;

uint32_t lfsr_word(uint32_t taps1, uint32_t taps2, uint32_t stages1, uint32_t stages2) {
  return taps1 << MSL_CODE_LFSR_TAPS1_SHIFT | taps2 << MSL_CODE_LFSR_TAPS2_SHIFT |
         stages1 << MSL_CODE_LFSR_STAGES1_SHIFT | stages2 << MSL_CODE_LFSR_STAGES2_SHIFT;
}

// The generator as the specification describes it for the stored fields, written out here so that the
// synthesized signal does not lean on the model's decoding of the register
msl::model::CodeLfsr stored_lfsr(uint32_t taps1, uint32_t taps2, uint32_t stages1, uint32_t stages2) {
  msl::model::CodeLfsr lfsr;
  lfsr.taps1 = taps1;
  lfsr.taps2 = taps2;
  lfsr.stages1 = stages1;
  lfsr.stages2 = stages2;
  return lfsr;
}

struct StageSetting {
  const char* name;
  uint32_t written;
  msl::model::CodeLfsr stored;
};

const StageSetting kSettings[] = {
    {"7 and 9 stages", lfsr_word(kShortTaps1, kShortTaps2, kShortStages1, kShortStages2),
     stored_lfsr(kShortTaps1, kShortTaps2, kShortStages1, kShortStages2)},
    {"1 and 12 stages written", lfsr_word(kClampTaps1, kClampTaps2, kWrittenStages1, kWrittenStages2),
     stored_lfsr(kClampTaps1, kClampTaps2, kClampedStages1, kClampedStages2)},
};

msl::synth::Satellite satellite(uint32_t seeds, const msl::model::CodeLfsr& lfsr, double chips, double doppler_hz) {
  msl::synth::Satellite result;
  result.code = msl::model::lfsr_code(lfsr, seeds, kCodeLength);
  result.code_phase_chips = chips;
  result.doppler_hz = doppler_hz;
  result.cn0_dbhz = 48.0;
  result.data_seed = seeds;
  return result;
}

void check_stored(tb::Env& env, uint32_t written, const std::string& where) {
  uint32_t expected = msl::model::code_lfsr_stored(written);
  uint32_t seen = env.axil.read_ok(MSL_CODE_LFSR);
  env.tb.check(seen == expected, where + ": CODE_LFSR written " + tb::hex(written) + " reads " + tb::hex(seen) +
                                     ", model stores " + tb::hex(expected));
}

}  // namespace

// 2-bit complex at 8 MHz, core at eight times the sample clock
MSL_TEST(code_stages, 125000, 15625) {
  tb::Tb& tb = env.tb;

  // Every STAGES value in both fields, with random taps and reserved bits
  env.bring_up();
  for (uint32_t stages = 0; stages < 16; stages++) {
    for (uint32_t other : {15 - stages, stages}) {
      uint32_t written = static_cast<uint32_t>(tb.rng().next()) &
                         ~(MSL_CODE_LFSR_STAGES1_MASK | MSL_CODE_LFSR_STAGES2_MASK);
      written |= stages << MSL_CODE_LFSR_STAGES1_SHIFT | other << MSL_CODE_LFSR_STAGES2_SHIFT;
      env.axil.write_ok(MSL_CODE_LFSR, written);
      check_stored(env, written, "STAGES1 " + std::to_string(stages) + " STAGES2 " + std::to_string(other));
    }
  }

  // One channel on each satellite and one on unused seeds, for each setting
  for (const StageSetting& setting : kSettings) {
    std::printf("%s: CODE_LFSR written %s\n", setting.name, tb::hex(setting.written).c_str());
    const uint32_t present = 0x0F3 | 0x1C5 << 10;
    const uint32_t second = 0x02D | 0x0B8 << 10;
    const uint32_t absent = 0x071 | 0x123 << 10;

    tests::TrackPlan plan;
    plan.synth.format = msl::synth::Format::kComplex2;
    plan.synth.sample_rate_hz = 8e6;
    plan.synth.seed = tb.options().seed + 7;
    plan.synth.satellites = {satellite(present, setting.stored, 311.5, 1300.0),
                             satellite(second, setting.stored, 802.25, -2200.0)};
    plan.samples = 8000 * 7;
    plan.channels.push_back(tests::channel_for(6, plan.synth, plan.synth.satellites[0], 1, 2));
    plan.channels.push_back(tests::channel_for(33, plan.synth, plan.synth.satellites[1], 2, 5));
    plan.channels.push_back(tests::channel_for(50, plan.synth, plan.synth.satellites[0], 1, 3));
    plan.channels[0].seeds = present;
    plan.channels[1].seeds = second;
    plan.channels[2].seeds = absent;
    plan.min_records_per_channel = 4;
    const uint32_t written = setting.written;
    plan.setup = [written](tb::Env& env) {
      env.axil.write_ok(MSL_CODE_LFSR, written);
      check_stored(env, written, "before the starts");
    };
    tests::TrackOutcome outcome = tests::run_track(
        env, plan, [written](msl::model::Scenario& scenario) { scenario.global.code_lfsr = written; });

    // The present codes must stand out against the unused seeds, or the bit-exact match proves little
    double reference = tests::mean_prompt_power(outcome.result.channels[2]);
    for (size_t run : {0u, 1u}) {
      double power = tests::mean_prompt_power(outcome.result.channels[run]);
      std::printf("channel %d prompt power %.0f, unused seeds %.0f\n", plan.channels[run].channel, power, reference);
      tb.check(power > 8 * reference, std::string(setting.name) + ": channel " +
                                          std::to_string(plan.channels[run].channel) +
                                          " prompt power is not far above the channel on unused seeds");
    }
    if (tb.error_count()) break;
  }
}

// An acquisition search of each setting over one snapshot, results against the model
MSL_TEST(code_stages_acq, 125000, 15625) {
  tb::Tb& tb = env.tb;
  const double rate = 8e6;
  const uint32_t seeds[] = {0x1B4 | 0x2E7 << 10, 0x0C9 | 0x351 << 10};

  msl::synth::Config synth;
  synth.format = msl::synth::Format::kComplex2;
  synth.sample_rate_hz = rate;
  synth.seed = tb.options().seed + 19;
  synth.satellites = {satellite(seeds[0], kSettings[0].stored, 517.3, 1480.0),
                      satellite(seeds[1], kSettings[1].stored, 88.6, -2520.0)};
  synth.satellites[0].cn0_dbhz = 49.0;
  synth.satellites[1].cn0_dbhz = 49.0;
  tests::AcqStimulus stimulus = tests::acq_stimulus(synth, 8000 * 5);
  stimulus.global.code_lfsr = kSettings[0].written;

  tests::AcqHost host(env);
  env.bring_up();
  env.clear_status();
  host.configure_front_end(stimulus);
  env.fe.load(stimulus.pins);
  env.fe.run_to(0);
  check_stored(env, kSettings[0].written, kSettings[0].name);

  msl::model::AcqSettings settings;
  settings.code = msl::model::AcqSettings::code_word(seeds[0], 0, 0);
  settings.center_freq = msl::synth::carr_freq_word(0, 1000);
  settings.bins = 8;
  settings.coherent_ms = 1;
  settings.dwells = 2;
  settings.requant = 8;
  settings.snapshot = 2 * 1024 + 16 * 213;

  // First search with capture behind the writer
  env.fe.set_gap_probability(0.1);
  tests::stream_to(env, 1500);
  host.program(settings);
  tb.check(host.start(settings) == 0, "START write answered with an error");
  env.fe.run();
  uint32_t status = host.wait_done(2000000);
  tb.check((status >> msl::model::kAcqStatusErrorShift & 7) == 0, "first search ended with ACQ_STATUS " + tb::hex(status));
  const msl::model::AcqOutcome first = msl::model::run_acquisition(stimulus.global, settings,
                                                                    msl::model::SampleStore(stimulus.words),
                                                                    settings.snapshot);
  host.check_results(first, kSettings[0].name);
  tests::check_acq_truth(env, settings, first, synth.satellites[0], rate, 0, kSettings[0].name);
  std::printf("%s: %s\n", kSettings[0].name, msl::model::describe(first).c_str());

  // Second setting from ring history, written out of range
  msl::model::GlobalConfig global = stimulus.global;
  global.code_lfsr = kSettings[1].written;
  env.axil.write_ok(MSL_CODE_LFSR, kSettings[1].written);
  check_stored(env, kSettings[1].written, kSettings[1].name);
  settings.code = msl::model::AcqSettings::code_word(seeds[1], 0, 0);
  settings.center_freq = msl::synth::carr_freq_word(0, -2000);
  settings.snapshot += 16 * 37;
  host.program(settings);
  tb.check(host.start(settings) == 0, "second START answered with an error");
  status = host.wait_done(2000000);
  tb.check((status >> msl::model::kAcqStatusErrorShift & 7) == 0, "second search ended with ACQ_STATUS " + tb::hex(status));
  const msl::model::AcqOutcome second =
      msl::model::run_acquisition(global, settings, msl::model::SampleStore(stimulus.words), settings.snapshot);
  host.check_results(second, kSettings[1].name);
  tests::check_acq_truth(env, settings, second, synth.satellites[1], rate, 0, kSettings[1].name);
  std::printf("%s: %s\n", kSettings[1].name, msl::model::describe(second).c_str());
}
