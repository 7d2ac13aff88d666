// Core to sample clock ratios from 1.5 upward, one channel bit-exact at each
#include <cmath>
#include <cstdlib>

#include "track.h"

namespace {

int plus_count(tb::Env& env, const char* name, int fallback) {
  std::string prefix = std::string(name) + "=";
  const char* match = env.tb.top()->contextp()->commandArgsPlusMatch(prefix.c_str());
  if (!match || !*match) return fallback;
  return std::atoi(match + prefix.size() + 1);
}

}  // namespace

// The first run sits at the 1.5 floor without gaps; the rest draw their ratio from the seed
MSL_TEST(ratios, 125000, 83333) {
  tb::Tb& tb = env.tb;
  int runs = std::max(1, plus_count(env, "runs", 4));
  uint64_t fe_ps = tb.fe_clock().period_ps;
  for (int run = 0; run < runs; run++) {
    double ratio = run == 0 ? 1.5 : run == 1 ? 1.5 + 0.2 * tb.rng().uniform() : 1.5 + 14.0 * tb.rng().uniform();
    uint64_t core_ps = static_cast<uint64_t>(std::floor(static_cast<double>(fe_ps) / ratio));
    tb.set_periods(core_ps, fe_ps);
    std::printf("run %d: core %llu ps, fe %llu ps, ratio %.4f\n", run, static_cast<unsigned long long>(core_ps),
                static_cast<unsigned long long>(fe_ps), static_cast<double>(fe_ps) / static_cast<double>(core_ps));

    tests::TrackPlan plan;
    plan.synth.format = msl::synth::Format::kComplex2;
    plan.synth.sample_rate_hz = 8e6;
    plan.synth.seed = tb.options().seed * 31 + run;
    msl::synth::Satellite satellite;
    satellite.prn = 1 + static_cast<int>(tb.rng().below(32));
    satellite.code_phase_chips = 1023.0 * tb.rng().uniform();
    satellite.doppler_hz = 8000.0 * tb.rng().uniform() - 4000.0;
    satellite.cn0_dbhz = 48.0;
    satellite.data_seed = static_cast<uint64_t>(run + 1);
    plan.synth.satellites = {satellite};
    plan.samples = 8000 * 6;
    plan.gap = run == 0 ? 0.0 : 0.02 * static_cast<double>(run % 3);
    plan.ring_size_log2 = 4;
    plan.ring_base = 0x0A'0000'0000ull + 0x100000ull * static_cast<uint64_t>(run);
    plan.channels = {tests::channel_for(static_cast<int>(tb.rng().below(64)), plan.synth, satellite,
                                        1 + tb.rng().below(3), static_cast<uint32_t>(tb.rng().below(8)))};
    plan.min_records_per_channel = 3;
    tests::run_track(env, plan);
    if (tb.error_count()) break;
  }
}
