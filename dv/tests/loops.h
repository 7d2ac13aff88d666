// Closed-loop tracking tests: loop registers, channels with a start error, and lock checks
#pragma once

#include <cmath>
#include <memory>
#include <string>
#include <vector>

#include "loop_truth.h"
#include "msl_loops.h"
#include "track.h"

namespace tests {

// Gains in physical units, turned into a profile's register words
struct LoopGains {
  double kd = 2.0;
  double k1 = 6.37;
  double k2 = 0.128;
  double kf = 6.37;
  bool assist = false;
  uint32_t handoff_start_ms = 400;
  uint32_t handoff_wake_ms = 50;
  uint32_t pll_threshold = 96;
  uint32_t fll_threshold = 96;
  uint32_t count = 20;
  uint32_t cn0_shift = 3;

  msl::model::LoopProfile profile() const {
    auto word = [](double gain) { return static_cast<uint32_t>(std::lround(gain * 1024.0)) & 0x7FFF; };
    msl::model::LoopProfile result;
    result.dll_gain = word(kd);
    result.pll_k1 = word(k1);
    result.pll_k2 = word(k2);
    result.fll_gain = word(kf) | (assist ? 1u << 16 : 0u);
    result.handoff_ms = handoff_wake_ms << 16 | handoff_start_ms;
    result.lock = count << 16 | fll_threshold << 8 | pll_threshold;
    result.cn0 = cn0_shift;
    return result;
  }
};

inline void write_loop_registers(tb::Env& env, const msl::model::LoopRegisters& registers) {
  for (int p = 0; p < msl::model::kProfiles; p++) {
    const msl::model::LoopProfile& profile = registers.profiles[p];
    env.axil.write_ok(MSL_LOOP_DLL_GAIN(p), profile.dll_gain);
    env.axil.write_ok(MSL_LOOP_PLL_K1(p), profile.pll_k1);
    env.axil.write_ok(MSL_LOOP_PLL_K2(p), profile.pll_k2);
    env.axil.write_ok(MSL_LOOP_FLL_GAIN(p), profile.fll_gain);
    env.axil.write_ok(MSL_LOOP_HANDOFF_MS(p), profile.handoff_ms);
    env.axil.write_ok(MSL_LOOP_LOCK(p), profile.lock);
    env.axil.write_ok(MSL_LOOP_CN0(p), profile.cn0);
  }
  env.axil.write_ok(MSL_LOOP_IF, static_cast<uint32_t>(registers.if_freq));
  env.axil.write_ok(MSL_LOOP_CODE_FREQ, registers.code_freq);
}

// Closed-loop channel on a satellite, started with a code error in chips and a Doppler error in Hz
inline tb::ChannelSetup closed_channel(int channel, const msl::synth::Config& synth,
                                       const msl::synth::Satellite& satellite, uint64_t start_block, uint32_t track,
                                       double code_error, double doppler_error) {
  msl::synth::Satellite aimed = satellite;
  aimed.code_phase_chips += code_error;
  if (aimed.code_phase_chips < 0) aimed.code_phase_chips += msl::synth::kCodeLength;
  tb::ChannelSetup setup = channel_for(channel, synth, aimed, start_block, track);
  setup.open_loop = false;
  setup.carr_freq = msl::synth::carr_freq_word(synth.if_hz, satellite.doppler_hz + doppler_error);
  setup.code_freq = msl::synth::code_freq_word(satellite.doppler_hz + doppler_error);
  return setup;
}

inline msl::synth::Satellite loop_satellite(int prn, double chips, double doppler_hz, double cn0_dbhz,
                                            double carrier_cycles = 0.0) {
  msl::synth::Satellite result;
  result.prn = prn;
  result.code_phase_chips = chips;
  result.doppler_hz = doppler_hz;
  result.cn0_dbhz = cn0_dbhz;
  result.carrier_phase_cycles = carrier_cycles;
  result.data_seed = static_cast<uint64_t>(prn);
  return result;
}

// Records that the testbench waits for: the same rule as run_track
inline bool record_required(const TrackPlan& plan, const msl::model::EpochRecord& record) {
  uint64_t complete = (plan.pins.size() - 64) / msl::model::kSamplesPerBlock * msl::model::kSamplesPerBlock;
  return record.post_sample + msl::model::kSamplesPerBlock <= complete;
}

// LOOP_LOL, IRQ_STATUS.LOSS_OF_LOCK and irq_o against the loss-of-lock records of the model.
// A start clears the channel's bit, so only the last run of each channel counts for LOOP_LOL.
inline void check_loss_of_lock(tb::Env& env, const TrackPlan& plan, const TrackOutcome& outcome) {
  uint64_t expected = 0;
  bool any = false;
  bool decided = true;
  for (size_t run = 0; run < outcome.result.channels.size(); run++) {
    const msl::model::ChannelResult& channel = outcome.result.channels[run];
    if (channel.refused) continue;
    uint64_t bit = uint64_t{1} << channel.channel;
    expected &= ~bit;
    for (const msl::model::EpochRecord& record : channel.records) {
      if (!record.fields.loss_of_lock) continue;
      if (!record_required(plan, record)) {
        decided = false;
        continue;
      }
      expected |= bit;
      any = true;
    }
  }
  if (!decided) {
    env.tb.note("a loss of lock falls after the last complete block, so LOOP_LOL is not checked");
    return;
  }
  uint64_t seen = env.axil.read_ok(MSL_LOOP_LOL_LO) | uint64_t{env.axil.read_ok(MSL_LOOP_LOL_HI)} << 32;
  env.tb.check(seen == expected, "LOOP_LOL expected " + tb::hex(expected, 16) + " seen " + tb::hex(seen, 16));
  uint32_t irq = env.axil.read_ok(MSL_IRQ_STATUS);
  env.tb.check(((irq & MSL_IRQ_LOSS_OF_LOCK_MASK) != 0) == any,
               std::string("IRQ_STATUS.LOSS_OF_LOCK ") + (any ? "expected" : "not expected") + ", IRQ_STATUS " +
                   tb::hex(irq));
}

// Runs a closed-loop plan with the fixed-point loops in the model, then checks the loss-of-lock state
inline TrackOutcome run_loops(tb::Env& env, TrackPlan& plan, const msl::model::LoopRegisters& registers,
                              const std::function<void(msl::model::Scenario&)>& adjust = nullptr,
                              const std::function<void(msl::model::FixedLoops&)>& prepare = nullptr) {
  std::function<void(tb::Env&)> extra = plan.setup;
  plan.setup = [registers, extra](tb::Env& env) {
    write_loop_registers(env, registers);
    if (extra) extra(env);
  };
  std::unique_ptr<msl::model::FixedLoops> loops;
  TrackOutcome outcome = run_track(env, plan, [&](msl::model::Scenario& scenario) {
    loops = std::make_unique<msl::model::FixedLoops>(registers, scenario.global.fe_rate_k);
    if (prepare) prepare(*loops);
    scenario.loop = loops->hook();
    if (adjust) adjust(scenario);
  });
  check_loss_of_lock(env, plan, outcome);
  return outcome;
}

// First record in PLL mode, or -1
inline int64_t first_pll_record(const msl::model::ChannelResult& channel) {
  for (size_t index = 0; index < channel.records.size(); index++)
    if (channel.records[index].loop.mode == msl::model::kLoopModePll) return static_cast<int64_t>(index);
  return -1;
}

}  // namespace tests
