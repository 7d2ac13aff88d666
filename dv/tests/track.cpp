// Open-loop tracking of synthesized satellites, records compared with the model
#include "track.h"

namespace {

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

// 2-bit complex at 8 MHz, core at 8 times the sample clock
MSL_TEST(track_1ch, 125000, 15625) {
  tests::TrackPlan plan;
  plan.synth.format = msl::synth::Format::kComplex2;
  plan.synth.sample_rate_hz = 8e6;
  plan.synth.seed = env.tb.options().seed;
  plan.synth.satellites = {satellite(5, 300.25, 1234.0, 50.0)};
  plan.samples = 8000 * 13;
  plan.ring_size_log2 = 4;
  plan.channels = {tests::channel_for(0, plan.synth, plan.synth.satellites[0], 2)};
  plan.min_records_per_channel = 10;
  tests::run_track(env, plan);
}

// Four channels on three satellites and one empty code, 2-bit complex at 8 MHz
MSL_TEST(track_4ch, 125000, 15625) {
  tests::TrackPlan plan;
  plan.synth.format = msl::synth::Format::kComplex2;
  plan.synth.sample_rate_hz = 8e6;
  plan.synth.seed = env.tb.options().seed + 4;
  plan.synth.satellites = {satellite(3, 12.5, -2100.0, 48.0), satellite(17, 700.75, 450.0, 45.0),
                           satellite(29, 1022.9, 3300.0, 52.0)};
  plan.samples = 8000 * 8;
  plan.channels = {tests::channel_for(5, plan.synth, plan.synth.satellites[0], 1),
                   tests::channel_for(20, plan.synth, plan.synth.satellites[1], 3, 2),
                   tests::channel_for(41, plan.synth, plan.synth.satellites[2], 2, 7),
                   tests::channel_for(63, plan.synth, satellite(11, 0.0, 0.0, 0.0), 4, 3)};
  plan.min_records_per_channel = 4;
  tests::run_track(env, plan);
}

// Every channel at 32 MHz for a few epochs; the core runs at 450 MHz
MSL_TEST(track_64ch, 31250, 2222) {
  tests::TrackPlan plan;
  plan.synth.format = msl::synth::Format::kComplex2;
  plan.synth.sample_rate_hz = 32e6;
  plan.synth.seed = env.tb.options().seed + 64;
  for (int prn = 1; prn <= 8; prn++) plan.synth.satellites.push_back(satellite(prn, 100.0 * prn + 0.3, 400.0 * prn - 1800.0, 46.0));
  plan.samples = 32000 * 4;
  for (int channel = 0; channel < 64; channel++) {
    const msl::synth::Satellite& source = plan.synth.satellites[channel % 8];
    msl::synth::Satellite aimed = source;
    aimed.code_phase_chips += 0.05 * (channel / 8);
    plan.channels.push_back(tests::channel_for(channel, plan.synth, aimed, 1 + channel % 4, channel % 8));
  }
  plan.ring_size_log2 = 8;
  plan.min_records_per_channel = 2;
  tests::run_track(env, plan);
}
