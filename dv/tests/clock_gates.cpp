// Unit clock gates: four channels with FORCE_CLOCKS set for the first half and clear for the second
#include <array>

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

const std::array<const char*, MSL_NUM_PWR_COUNTS> kCountNames = {"cycles", "lane",  "acq",  "loop",
                                                                 "data",   "meas",  "dma",  "sched",
                                                                 "ring",   "agc",   "chan"};

// PWR_COUNT u, the high half as captured by the low read
uint64_t pwr_count(tb::Env& env, unsigned unit) {
  uint64_t low = env.axil.read_ok(MSL_PWR_COUNT_LO(unit));
  uint64_t high = env.axil.read_ok(MSL_PWR_COUNT_HI(unit));
  return high << 32 | low;
}

}  // namespace

// Records must not depend on the gates, so the model runs as for track_4ch. The cycle counter is read
// before the unit counters, so with forced clocks every unit count is at least that value, and with
// gating each one stays below it.
MSL_TEST(clock_gates, 125000, 15625) {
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

  plan.setup = [](tb::Env& env) {
    env.axil.write_ok(MSL_PWR_CTRL, MSL_PWR_CTRL_FORCE_CLOCKS_MASK | MSL_PWR_CTRL_STATS_CLEAR_MASK);
  };

  // Halfway: check the forced counts, then clear FORCE_CLOCKS and the statistics in one write
  plan.actions.push_back({plan.samples / 2, [](tb::Env& env) {
    uint64_t cycles = pwr_count(env, MSL_PWR_COUNT_CYCLES);
    env.tb.check(cycles > 0, "PWR_COUNT cycles did not move with FORCE_CLOCKS set");
    for (unsigned unit = 1; unit < MSL_NUM_PWR_COUNTS; unit++) {
      uint64_t count = pwr_count(env, unit);
      env.tb.check(count >= cycles, std::string("PWR_COUNT ") + kCountNames[unit] + " with FORCE_CLOCKS set: " +
                                        std::to_string(count) + " below the core cycles " + std::to_string(cycles));
    }
    env.axil.write_ok(MSL_PWR_CTRL, MSL_PWR_CTRL_STATS_CLEAR_MASK);
    uint32_t ctrl = env.axil.read_ok(MSL_PWR_CTRL);
    env.tb.check((ctrl & MSL_PWR_CTRL_FORCE_CLOCKS_MASK) == 0, "PWR_CTRL = " + tb::hex(ctrl) + " after the clear");
  }, false});

  // A read of the acquisition range opens its gate for a few cycles during the gated half
  plan.actions.push_back({plan.samples * 3 / 4, [](tb::Env& env) {
    env.axil.read_ok(MSL_ACQ_CTRL);
  }, false});

  tests::run_track(env, plan);

  uint64_t cycles = pwr_count(env, MSL_PWR_COUNT_CYCLES);
  std::printf("gated half: %llu core cycles\n", static_cast<unsigned long long>(cycles));
  for (unsigned unit = 1; unit < MSL_NUM_PWR_COUNTS; unit++) {
    uint64_t count = pwr_count(env, unit);
    env.tb.check(count > 0 && count < cycles, std::string("PWR_COUNT ") + kCountNames[unit] + " with gating: " +
                                                  std::to_string(count) + " of " + std::to_string(cycles) +
                                                  " core cycles");
    std::printf("  %-5s enabled %llu cycles (%.2f %%)\n", kCountNames[unit], static_cast<unsigned long long>(count),
                100.0 * static_cast<double>(count) / static_cast<double>(cycles));
  }
}
