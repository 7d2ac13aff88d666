// Shared flow of the tracking tests: synthesize, model, stream and compare records
#pragma once

#include <algorithm>
#include <cmath>
#include <functional>
#include <string>
#include <vector>

#include "host.h"
#include "msl_model.h"
#include "msl_synth.h"

namespace tests {

struct TrackPlan {
  msl::synth::Config synth;
  size_t samples = 0;
  std::vector<msl::model::PinSample> pins;  // used as is when not empty
  uint32_t fe_cfg = MSL_FE_FORMAT_COMPLEX2;  // FE_ENABLE is added
  uint32_t fe_blank = 0;
  uint32_t agc_window = 0;
  std::vector<tb::ChannelSetup> channels;
  double aw_ready = 0.5;
  double w_ready = 0.6;
  double b_valid = 0.4;
  double gap = 0.1;
  unsigned ring_size_log2 = 6;
  uint64_t ring_base = 0x12'3456'0000ull;
  size_t min_records_per_channel = 1;

  // Host actions at a sample count; the stimulus pauses there and the core drains first
  // unless drain is false, in which case the action runs as soon as the pins have taken the sample
  struct Action {
    uint64_t sample;
    std::function<void(tb::Env&)> action;
    bool drain = true;
  };
  std::vector<Action> actions;
  std::function<void(tb::Env&)> setup;  // register writes after bring-up, before the starts
  // Checks that the model's records cover the intended case, run before the design is
  std::function<void(const msl::model::Scenario&, const msl::model::Result&)> check_model;
  std::vector<int> skip_start;  // runs started by an action instead of at the beginning
  bool allow_missing = false;   // records may be dropped, compare the ones that arrive
  // Records that may or may not arrive, for example those of a block that races a host stop
  std::function<bool(size_t run, const msl::model::EpochRecord& record)> optional;
  const msl::model::Result* result = nullptr;  // the model's answer, for actions
};

struct TrackOutcome {
  msl::model::Result result;
  msl::model::Scenario scenario;
};

// CH_TRACK word from the correlator spacing, the coherent window in milliseconds and the loop profile
inline uint32_t track_word(uint32_t spacing, uint32_t window_ms, uint32_t profile) {
  return spacing << MSL_CH_TRACK_SPACING_SHIFT | (window_ms - 1) << MSL_CH_TRACK_INT_LEN_SHIFT |
         profile << MSL_CH_TRACK_PROFILE_SHIFT;
}

// Sample in the middle of a block, where host actions are placed
inline uint64_t mid_block(uint64_t block) {
  return block * msl::model::kSamplesPerBlock + msl::model::kSamplesPerBlock / 2;
}

inline uint64_t period_ps(double rate) { return static_cast<uint64_t>(std::llround(1e12 / rate)); }

inline uint32_t fixed24(double value) { return static_cast<uint32_t>(std::llround(std::ldexp(value, 24))); }

inline double code_chips_at(const msl::synth::Satellite& satellite, double sample_rate_hz, uint64_t sample) {
  double chips_per_sample = msl::synth::kChipRate * (1.0 + satellite.doppler_hz / msl::synth::kL1Hz) / sample_rate_hz;
  return std::fmod(satellite.code_phase_chips + chips_per_sample * static_cast<double>(sample), 1023.0);
}

// Channel aligned to a synthesized satellite at the first sample of its start block
inline tb::ChannelSetup channel_for(int channel, const msl::synth::Config& synth, const msl::synth::Satellite& satellite,
                                    uint64_t start_block, uint32_t track = 0) {
  tb::ChannelSetup setup;
  setup.channel = channel;
  setup.seeds = msl::model::ca_seeds(satellite.prn);
  setup.start_block = start_block;
  setup.track = track;
  double chips = code_chips_at(satellite, synth.sample_rate_hz, start_block * msl::model::kSamplesPerBlock);
  setup.code_chip = static_cast<uint32_t>(std::floor(chips));
  setup.code_frac = static_cast<uint32_t>(std::ldexp(chips - std::floor(chips), 32));
  setup.carr_freq = msl::synth::carr_freq_word(synth.if_hz, satellite.doppler_hz);
  setup.code_freq = msl::synth::code_freq_word(satellite.doppler_hz);
  return setup;
}

// Channel aligned to a satellite at the first sample of its start block, with the code phase taken on a time line
// that may hold rate switches, and optional code and Doppler errors. A start beyond a switch block is written in
// the old rate's units, which the switch scales.
inline tb::ChannelSetup channel_on(int channel, const msl::synth::Config& synth, const msl::synth::Satellite& satellite,
                                   uint64_t start_block, uint32_t track, double code_error = 0.0,
                                   double doppler_error = 0.0) {
  tb::ChannelSetup setup;
  setup.channel = channel;
  setup.seeds = msl::model::ca_seeds(satellite.prn);
  setup.start_block = start_block;
  setup.track = track;
  double chips_per_position =
      msl::synth::kChipRate * (1.0 + satellite.doppler_hz / msl::synth::kL1Hz) / synth.sample_rate_hz;
  double chips = satellite.code_phase_chips + code_error +
                 chips_per_position * msl::synth::sample_position(synth, start_block * msl::model::kSamplesPerBlock);
  chips -= 1023.0 * std::floor(chips / 1023.0);
  setup.code_chip = static_cast<uint32_t>(std::floor(chips));
  setup.code_frac = static_cast<uint32_t>(std::ldexp(chips - std::floor(chips), 32));
  setup.carr_freq = msl::synth::carr_freq_word(synth.if_hz, satellite.doppler_hz + doppler_error);
  setup.code_freq = msl::synth::code_freq_word(satellite.doppler_hz + doppler_error);
  return setup;
}

// The stimulus must give the case the test is about, or the test proves nothing
inline void require(tb::Tb& tb, bool condition, const std::string& what) {
  if (!condition) tb.fail("stimulus misses the planned case: " + what);
}

// Mean prompt power of a channel's model records
inline double mean_prompt_power(const msl::model::ChannelResult& channel) {
  double sum = 0;
  for (const msl::model::EpochRecord& record : channel.records)
    sum += static_cast<double>(record.prompt_i) * record.prompt_i + static_cast<double>(record.prompt_q) * record.prompt_q;
  return channel.records.empty() ? 0 : sum / static_cast<double>(channel.records.size());
}

// Actions in sample order, as run_track takes them
inline void sort_actions(TrackPlan& plan) {
  std::stable_sort(plan.actions.begin(), plan.actions.end(),
                   [](const TrackPlan::Action& a, const TrackPlan::Action& b) { return a.sample < b.sample; });
}

inline TrackOutcome& finish_track(tb::Env& env, TrackPlan& plan, TrackOutcome& outcome, tb::RingReader& ring);

inline TrackOutcome run_track(tb::Env& env, TrackPlan& plan,
                              const std::function<void(msl::model::Scenario&)>& adjust = nullptr) {
  tb::Tb& tb = env.tb;
  TrackOutcome outcome;

  // Stimulus
  if (plan.pins.empty()) {
    msl::synth::Output output = msl::synth::synthesize(plan.synth, plan.samples);
    plan.pins = tb::pins_from(output);
  }

  // Expected records
  msl::model::Scenario& scenario = outcome.scenario;
  scenario.global.fe_cfg = plan.fe_cfg | MSL_FE_CFG_FE_ENABLE_MASK;
  scenario.global.fe_blank = plan.fe_blank;
  scenario.global.fe_rate_k = msl::model::fe_rate_k_from_rate(plan.synth.sample_rate_hz);
  scenario.global.agc_window = plan.agc_window;
  for (const tb::ChannelSetup& setup : plan.channels) scenario.runs.push_back(env.channel_run(setup));
  if (adjust) adjust(scenario);
  outcome.result = msl::model::run(scenario, plan.pins);
  if (plan.check_model) plan.check_model(scenario, outcome.result);
  plan.result = &outcome.result;

  // Host setup before any sample arrives
  env.bring_up();
  env.clear_status();
  env.memory.set_backpressure(plan.aw_ready, plan.w_ready, plan.b_valid);
  env.axil.write_ok(MSL_FE_RATE_K, scenario.global.fe_rate_k);
  env.axil.write_ok(MSL_FE_BLANK, plan.fe_blank);
  env.axil.write_ok(MSL_FE_CFG, scenario.global.fe_cfg);
  if (plan.agc_window) env.axil.write_ok(MSL_AGC_WINDOW, plan.agc_window);
  tb::RecordChecker checker(tb, "epoch", tb::kEpochFields, 8);
  checker.allow_missing = plan.allow_missing || static_cast<bool>(plan.optional);
  tb::RingReader ring(tb, env.axil, env.memory, MSL_RING_EPOCH);
  ring.configure(plan.ring_base, plan.ring_size_log2);
  ring.on_record = [&](const msl::model::RecordImage& image) { checker.seen(image); };
  env.epoch_ring = &ring;
  if (plan.setup) plan.setup(env);

  // The last blocks may still be in the delay line or in flight when the stimulus ends
  uint64_t complete_samples = (plan.pins.size() - 64) / msl::model::kSamplesPerBlock * msl::model::kSamplesPerBlock;
  for (size_t run = 0; run < plan.channels.size(); run++) {
    const msl::model::ChannelResult& channel = outcome.result.channels[run];
    size_t required = 0;
    for (const msl::model::EpochRecord& record : channel.records) {
      bool needed = record.post_sample + msl::model::kSamplesPerBlock <= complete_samples;
      if (plan.optional && plan.optional(run, record)) needed = false;
      required += needed;
      checker.expect(channel.channel, msl::model::encode_epoch_record(record), needed && !plan.allow_missing);
    }
    if (required < plan.min_records_per_channel)
      tb.fail("model gives only " + std::to_string(required) + " records for channel " + std::to_string(channel.channel));
  }

  // Starts
  for (size_t run = 0; run < plan.channels.size(); run++) {
    if (std::find(plan.skip_start.begin(), plan.skip_start.end(), static_cast<int>(run)) != plan.skip_start.end())
      continue;
    uint32_t status = env.start_channel(plan.channels[run]);
    bool refused = outcome.result.channels[run].refused;
    tb.check(((status & MSL_CH_STATUS_REFUSED_MASK) != 0) == refused,
             "channel " + std::to_string(plan.channels[run].channel) + " start gave CH_STATUS " + tb::hex(status) +
                 (refused ? ", model refuses it" : ", model accepts it"));
  }

  // Stream and collect
  env.fe.load(plan.pins);
  env.fe.set_gap_probability(plan.gap);
  for (const TrackPlan::Action& step : plan.actions) {
    env.fe.run_to(step.sample);
    if (step.drain) {
      while (env.fe.taken() < step.sample) env.run_polling(2000, {&ring});
      env.run_polling(20000, {&ring});
    } else {
      // Poll the ring until shortly before the sample, then step single cycles without polling
      uint64_t near = step.sample > 4096 ? step.sample - 4096 : 0;
      while (env.fe.taken() < near) env.run_polling(2000, {&ring});
      while (env.fe.taken() < step.sample) env.tb.run_core_cycles(1);
    }
    step.action(env);
  }
  env.stream_all({&ring});
  uint64_t timeout = tb.core_cycles() + 200000;
  while (!checker.all_required_seen() && tb.core_cycles() < timeout) env.run_polling(2000, {&ring});
  checker.finish();
  tb.check(checker.matched() > 0, "no record matched");

  // Nothing lost on the way
  if (plan.allow_missing) return finish_track(env, plan, outcome, ring);
  uint32_t drops = env.axil.read_ok(MSL_RING_DROPS(MSL_RING_EPOCH));
  tb.check(drops == 0, "RING_DROPS(0) = " + std::to_string(drops));
  uint32_t ring_status = env.axil.read_ok(MSL_RING_STATUS(MSL_RING_EPOCH)) & ~MSL_RING_STATUS_BUSY_MASK;
  tb.check(ring_status == 0, "RING_STATUS(0) = " + tb::hex(ring_status));
  uint32_t lost = env.axil.read_ok(MSL_FE_LOST);
  tb.check(lost == 0, "FE_LOST = " + std::to_string(lost));
  uint32_t irq = env.axil.read_ok(MSL_IRQ_STATUS);
  tb.check((irq & (MSL_IRQ_CHAN_STOP_MASK | MSL_IRQ_STREAM_BREAK_MASK | MSL_IRQ_RING_ERROR_MASK)) == 0,
           "IRQ_STATUS = " + tb::hex(irq));
  std::printf("%llu epoch records matched over %zu channel runs\n", static_cast<unsigned long long>(checker.matched()),
              plan.channels.size());

  // AGC windows against the model
  if (plan.agc_window) {
    const std::vector<msl::model::AgcWindow>& windows = outcome.result.agc;
    uint32_t seq = env.axil.read_ok(MSL_AGC_SEQ);
    tb.check(seq + 2 >= windows.size() && seq <= windows.size() && seq > 0,
             "AGC_SEQ " + std::to_string(seq) + " with " + std::to_string(windows.size()) + " model windows");
    if (seq > 0 && seq <= windows.size()) {
      const msl::model::AgcWindow& window = windows[seq - 1];
      const std::pair<uint32_t, uint32_t> counts[] = {{MSL_AGC_I_MAG, window.i_mag}, {MSL_AGC_Q_MAG, window.q_mag},
                                                      {MSL_AGC_I_NEG, window.i_neg}, {MSL_AGC_Q_NEG, window.q_neg},
                                                      {MSL_AGC_BLANKED, window.blanked}};
      const char* names[] = {"AGC_I_MAG", "AGC_Q_MAG", "AGC_I_NEG", "AGC_Q_NEG", "AGC_BLANKED"};
      for (int index = 0; index < 5; index++) {
        uint32_t seen = env.axil.read_ok(counts[index].first);
        tb.check(seen == counts[index].second, std::string(names[index]) + " of window " + std::to_string(seq) +
                                                   ": expected " + std::to_string(counts[index].second) + " seen " +
                                                   std::to_string(seen));
      }
    }
  }

  return finish_track(env, plan, outcome, ring);
}

// CH_STATUS the model gives for an accepted run once its start has settled. A run still active shows the cause of
// the channel's last stop.
inline uint32_t model_status(const msl::model::Result& result, size_t run) {
  const msl::model::ChannelResult& channel = result.channels[run];
  uint32_t cause = channel.cause;
  for (size_t earlier = run; cause == msl::model::kCauseNone && earlier-- > 0;)
    if (result.channels[earlier].channel == channel.channel) cause = result.channels[earlier].cause;
  uint32_t state = channel.cause == msl::model::kCauseNone ? MSL_CH_STATE_ACTIVE : MSL_CH_STATE_IDLE;
  return state | channel.generation << MSL_CH_STATUS_GEN_SHIFT | cause << MSL_CH_STATUS_CAUSE_SHIFT;
}

inline TrackOutcome& finish_track(tb::Env& env, TrackPlan& plan, TrackOutcome& outcome, tb::RingReader& ring) {
  tb::Tb& tb = env.tb;

  // Host stops, every channel returns to idle
  for (const tb::ChannelSetup& setup : plan.channels) env.stop_channel(setup.channel);
  env.run_polling(20000, {&ring});
  for (const tb::ChannelSetup& setup : plan.channels) {
    uint32_t status = env.channel_status(setup.channel);
    tb.check((status & MSL_CH_STATUS_STATE_MASK) == MSL_CH_STATE_IDLE,
             "channel " + std::to_string(setup.channel) + " not idle after stop: " + tb::hex(status));
  }
  env.epoch_ring = nullptr;
  plan.result = nullptr;
  return outcome;
}

}  // namespace tests
