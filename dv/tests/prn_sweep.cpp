// Every GPS C/A PRN on its own channel, with five of them present in the signal
#include <set>

#include "track.h"

namespace {

constexpr int kPrns = 32;
constexpr uint32_t kCodeLength = 1023;

msl::synth::Satellite satellite(int prn, double chips, double doppler_hz, double cn0_dbhz) {
  msl::synth::Satellite result;
  result.prn = prn;
  result.code_phase_chips = chips;
  result.doppler_hz = doppler_hz;
  result.cn0_dbhz = cn0_dbhz;
  result.data_seed = static_cast<uint64_t>(prn);
  return result;
}

}  // namespace

// 2-bit complex at 8 MHz, core at eight times the sample clock
MSL_TEST(prn_sweep, 125000, 15625) {
  tb::Tb& tb = env.tb;

  // The seed helper must give the same chips as the G1/G2 generator and the two-tap phase selector
  msl::model::CodeLfsr lfsr;
  for (int prn = 1; prn <= kPrns; prn++) {
    std::vector<uint8_t> from_seeds = msl::model::lfsr_code(lfsr, msl::model::ca_seeds(prn), kCodeLength);
    tb.check(from_seeds == msl::synth::ca_code(prn) && from_seeds == msl::model::ca_code_phase_selector(prn),
             "PRN " + std::to_string(prn) + ": CH_SEEDS " + tb::hex(msl::model::ca_seeds(prn)) +
                 " does not give the C/A code");
  }
  if (tb.error_count()) tb.fail("seed helper disagrees with the C/A code");

  tests::TrackPlan plan;
  plan.synth.format = msl::synth::Format::kComplex2;
  plan.synth.sample_rate_hz = 8e6;
  plan.synth.seed = tb.options().seed + 32;
  const std::set<int> present = {2, 9, 14, 23, 30};
  for (int prn : present) plan.synth.satellites.push_back(satellite(prn, 37.3 * prn + 11.0, 250.0 * prn - 4000.0, 47.0));
  plan.samples = 8000 * 7;

  // Channel c tracks PRN c + 1; absent PRNs get a made-up phase and Doppler
  size_t next = 0;
  for (int channel = 0; channel < kPrns; channel++) {
    int prn = channel + 1;
    msl::synth::Satellite aimed = present.count(prn) ? plan.synth.satellites[next++]
                                                     : satellite(prn, 29.5 * prn + 100.0, 500.0 * (prn % 7) - 1500.0, 0.0);
    plan.channels.push_back(
        tests::channel_for(channel, plan.synth, aimed, 1 + channel % 3, static_cast<uint32_t>(channel % 8)));
  }
  plan.ring_size_log2 = 7;
  plan.min_records_per_channel = 4;
  tests::TrackOutcome outcome = tests::run_track(env, plan);

  // Present PRNs must stand far above every absent one
  double weakest_present = 1e300;
  double strongest_absent = 0;
  for (int channel = 0; channel < kPrns; channel++) {
    double power = tests::mean_prompt_power(outcome.result.channels[channel]);
    if (present.count(channel + 1)) {
      weakest_present = std::min(weakest_present, power);
    } else {
      strongest_absent = std::max(strongest_absent, power);
    }
  }
  std::printf("prompt power: weakest present PRN %.0f, strongest absent PRN %.0f\n", weakest_present, strongest_absent);
  tb.check(weakest_present > 8 * strongest_absent, "present PRNs are not far above the absent ones in prompt power");
}
