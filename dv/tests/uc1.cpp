// Use case 1: continuous tracking from an assisted start, four channels at 35 dB-Hz,
// 1-bit real IF at 40/7 MHz, core at 1.5 times the sample clock
#include <algorithm>
#include <cstdio>

#include "loops.h"

namespace {

struct Uc1Options {
  uint32_t handoff_ms = 1500;
  double settle_s = 0.2;  // from the handoff to the start of the hold
  double hold_s = 2.0;
  double doppler_errors[4] = {40.0, -35.0, 25.0, -40.0};
  double code_errors[4] = {0.2, -0.15, 0.1, -0.2};
};

constexpr double kSampleRate = 40e6 / 7;
constexpr double kIf = 1.25e6;
constexpr double kRmsLimit = 1.10;
constexpr double kSlipLimit = 0.25;

void judge(tb::Tb& tb, const tests::TrackPlan& plan, const Uc1Options& options,
           const msl::model::LoopRegisters& registers, const msl::model::Scenario& compared,
           const msl::model::Result& result) {
  // The same channels again with the per-sample trace, in fixed point and in double precision
  const msl::model::SampleStore store(result.words);
  msl::model::Scenario scenario = compared;
  msl::model::FixedLoops fixed(registers, scenario.global.fe_rate_k);
  msl::model::DoubleLoops exact(registers, scenario.global.fe_rate_k);
  scenario.loop = fixed.hook();
  scenario.loop_double = exact.hook();

  std::printf("channel  handoff ms  PLL lock held  carrier excursion  code rms fixed  code rms double  ratio\n");
  double fixed_squares = 0;
  double double_squares = 0;
  int measured = 0;
  for (int run = 0; run < 4; run++) {
    const msl::synth::Satellite& satellite = plan.synth.satellites[run];
    tests::TruthRecorder fixed_truth(satellite, plan.synth);
    tests::TruthRecorder double_truth(satellite, plan.synth);
    msl::model::ChannelResult traced = msl::model::run_channel(
        scenario, run, store, result.channels[run].generation,
        [&](const msl::model::SampleTrace& row) { fixed_truth(row); });
    msl::model::run_channel_double(scenario, run, store,
                                   [&](const msl::model::SampleTrace& row) { double_truth(row); });
    tb.check(traced.records.size() == result.channels[run].records.size(),
             "the traced model run differs from the compared one");

    // Hold window, in epochs after the handoff
    const std::vector<msl::model::EpochRecord>& records = result.channels[run].records;
    int64_t handoff = tests::first_pll_record(result.channels[run]);
    std::string name = "channel " + std::to_string(run);
    if (handoff < 0) {
      tb.error(name + " never hands off to the PLL");
      continue;
    }
    tb.check(handoff >= options.handoff_ms, name + " hands off before the programmed FLL time");
    int64_t first = handoff + static_cast<int64_t>(options.settle_s * 1000);
    int64_t last = first + static_cast<int64_t>(options.hold_s * 1000) - 1;
    if (last >= static_cast<int64_t>(records.size())) {
      tb.error(name + " has no records to the end of the hold window");
      continue;
    }

    // Lock by the design's own flags, then against the true carrier phase
    int64_t unlocked = 0;
    for (int64_t index = handoff; index <= last; index++)
      unlocked += !(records[index].loop.mode == msl::model::kLoopModePll && records[index].loop.lock);
    int64_t worst_epoch = 0;
    double excursion = tests::carrier_excursion(fixed_truth.epochs(), first, last, &worst_epoch);
    double fixed_rms = tests::code_rms(fixed_truth.epochs(), first, last);
    double double_rms = tests::code_rms(double_truth.epochs(), first, last);
    std::printf("%7d  %10lld  %13s  %17.3f  %14.4f  %15.4f  %5.3f\n", run, static_cast<long long>(handoff),
                unlocked ? "no" : "yes", excursion, fixed_rms, double_rms, fixed_rms / double_rms);

    tb.check(unlocked == 0, name + " is out of PLL lock in " + std::to_string(unlocked) + " records of the hold");
    tb.check(excursion < kSlipLimit, name + " carrier phase slipped against the truth (excursion " +
                                         std::to_string(excursion) + " cycles by epoch " +
                                         std::to_string(worst_epoch) + ")");
    fixed_squares += fixed_rms * fixed_rms;
    double_squares += double_rms * double_rms;
    measured++;
  }

  // One channel's rms over 2 s of a 1 Hz DLL rests on a handful of independent samples, so the
  // limit applies to the rms over all four channels
  double fixed_rms = std::sqrt(fixed_squares / std::max(measured, 1));
  double double_rms = std::sqrt(double_squares / std::max(measured, 1));
  double ratio = fixed_rms / double_rms;
  std::printf("code-phase rms error over %d channels: fixed point %.4f chips, double precision %.4f chips, ratio %.3f\n",
              measured, fixed_rms, double_rms, ratio);
  tb.check(measured == 4, "the code-phase error is measured on " + std::to_string(measured) + " channels only");
  tb.check(std::isfinite(ratio) && ratio <= kRmsLimit, "fixed-point code rms " + std::to_string(fixed_rms) +
                                                           " chips is not within 10% of the double-precision " +
                                                           std::to_string(double_rms));
}

void run_uc1(tb::Env& env, const Uc1Options& options) {
  tb::Tb& tb = env.tb;
  tests::TrackPlan plan;
  plan.synth.format = msl::synth::Format::kReal1;
  plan.synth.sample_rate_hz = kSampleRate;
  plan.synth.if_hz = kIf;
  plan.synth.seed = tb.options().seed + 1000;
  plan.synth.satellites = {tests::loop_satellite(3, 120.4, -2200.0, 35.0, 0.15),
                           tests::loop_satellite(11, 411.7, 900.0, 35.0, 0.6),
                           tests::loop_satellite(19, 702.2, 2600.0, 35.0, 0.35),
                           tests::loop_satellite(24, 950.9, -700.0, 35.0, 0.85)};
  double seconds = options.handoff_ms / 1000.0 + options.settle_s + options.hold_s + 0.05;
  plan.samples = static_cast<size_t>(kSampleRate * seconds);
  plan.fe_cfg = MSL_FE_FORMAT_REAL1;
  plan.gap = 0.0;
  uint32_t track = 7 | 1 << MSL_CH_TRACK_INT_LEN_SHIFT;  // half-chip spacing, 2 ms windows, profile 0
  for (int channel = 0; channel < 4; channel++)
    plan.channels.push_back(tests::closed_channel(channel, plan.synth, plan.synth.satellites[channel], 2, track,
                                                  options.code_errors[channel], options.doppler_errors[channel]));
  plan.min_records_per_channel = static_cast<size_t>(seconds * 900);

  // About 20 Hz of PLL and 1 Hz of DLL. The FLL is kept slow (about 0.8 Hz), because at 35 dB-Hz
  // with 1-bit samples a faster one hands the PLL a frequency error of several hertz.
  tests::LoopGains gains;
  gains.kd = 2.0;
  gains.k1 = 8.48;
  gains.k2 = 0.452;
  gains.kf = 0.5;
  gains.handoff_start_ms = options.handoff_ms;
  msl::model::LoopRegisters registers;
  registers.profiles.fill(gains.profile());
  registers.if_freq = msl::synth::carr_freq_word(kIf, 0.0);

  // Lock and code-phase error against the truth, from the model before the design runs
  plan.check_model = [&](const msl::model::Scenario& compared, const msl::model::Result& result) {
    judge(tb, plan, options, registers, compared, result);
  };
  tests::run_loops(env, plan, registers);
}

}  // namespace

// The hold of the full case, outside CI (make uc1)
MSL_TEST(uc1, 175000, 116666) { run_uc1(env, Uc1Options()); }

// The same scenario, shortened for CI: smaller start errors, a shorter FLL time and hold
MSL_TEST(uc1_short, 175000, 116666) {
  Uc1Options options;
  options.handoff_ms = 150;
  options.settle_s = 0.1;
  options.hold_s = 0.25;
  for (double& error : options.doppler_errors) error /= 8;
  for (double& error : options.code_errors) error /= 2;
  run_uc1(env, options);
}
