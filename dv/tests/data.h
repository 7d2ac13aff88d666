// Shared flow of the data-extraction tests: stimulus with truth, model, three rings and CH_DATA
#pragma once

#include <algorithm>
#include <cmath>
#include <functional>
#include <string>
#include <vector>

#include "host.h"
#include "msl_data.h"
#include "msl_model.h"
#include "msl_synth.h"

namespace tests {

using msl::model::kSamplesPerBlock;

// 4.092 MHz complex samples, the lowest rate the spacing rule allows, with the core at 1.5 times the sample clock
constexpr uint64_t kDataFePs = 244379;
constexpr uint64_t kDataCorePs = 162919;
constexpr double kDataRate = 4.092e6;
constexpr int kBitEpochs = 20;

const std::vector<tb::RecordField> kNavFields = {
    {"type", 0, 0, 8},           {"channel", 0, 8, 6},         {"reserved 0[15:14]", 0, 14, 2},
    {"generation", 0, 16, 2},    {"bit sync", 0, 18, 1},       {"frame sync", 0, 19, 1},
    {"inverted", 0, 20, 1},      {"reserved 0[23:21]", 0, 21, 3}, {"bit count", 0, 24, 7},
    {"reserved 0[31]", 0, 31, 1}, {"first epoch", 0, 32, 16},   {"reserved 0[63:48]", 0, 48, 16},
    {"bits", 1, 0, 64},          {"TOW", 2, 0, 17},            {"reserved 2[63:17]", 2, 17, 47},
    {"beat 3", 3, 0, 64},        {"beat 4", 4, 0, 64},         {"beat 5", 5, 0, 64},
    {"beat 6", 6, 0, 64},        {"beat 7", 7, 0, 64},
};

// Measurement record with the data-extraction beats 6 and 7 split into their fields. Built on first use,
// because the table it starts from lives in another file.
inline const std::vector<tb::RecordField>& data_meas_fields() {
  static std::vector<tb::RecordField> fields;
  if (!fields.empty()) return fields;
  for (const tb::RecordField& field : tb::kMeasFields)
    if (field.beat < 6) fields.push_back(field);
  const std::vector<tb::RecordField> data = {
      {"BIT_COUNT", 6, 0, 16},  {"BIT_EPOCH", 6, 16, 5},         {"reserved 6[23:21]", 6, 21, 3},
      {"BIT_SYNC", 6, 24, 1},   {"FRAME_SYNC", 6, 25, 1},        {"INVERTED", 6, 26, 1},
      {"reserved 6[63:27]", 6, 27, 37}, {"TOW", 7, 0, 17},       {"reserved 7[63:17]", 7, 17, 47},
  };
  fields.insert(fields.end(), data.begin(), data.end());
  return fields;
}

// A 180-degree (or any) carrier phase step of one satellite from a sample on
struct CarrierJump {
  uint64_t sample = 0;
  int satellite = 0;
  double cycles = 0.5;
};

struct DataOutcome;

struct DataPlan {
  msl::synth::Config synth;
  size_t samples = 0;
  std::vector<CarrierJump> jumps;
  std::vector<tb::ChannelSetup> channels;
  std::vector<int> sources;  // satellite of each channel
  msl::model::DataConfig data;
  msl::model::MeasConfig meas;
  unsigned epoch_ring_log2 = 8;
  unsigned meas_ring_log2 = 4;
  unsigned nav_ring_log2 = 5;
  bool read_nav = true;  // the host reads ring 2
  double gap = 0.02;
  uint32_t irq_enable = 0;
  std::vector<uint64_t> pauses;  // CH_DATA is compared at these samples
  std::vector<msl::model::SleepInterval> sleeps;  // off intervals the duty-cycle sequencer takes

  // Host actions in the middle of a block, with the stream paused and drained like a pause
  struct Action {
    uint64_t sample = 0;
    std::function<void(tb::Env&)> action;
  };
  std::vector<Action> actions;

  // Checks that the model run gives the planned case, before any simulation time is spent
  std::function<void(tb::Tb&, const DataOutcome&)> check_model;
};

// Data-test satellite at 45 dB-Hz with its navigation data
inline msl::synth::Satellite nav_satellite(int prn, double chips, double doppler_hz, uint64_t data_seed,
                                           uint64_t first_bit, uint32_t first_tow) {
  msl::synth::Satellite satellite;
  satellite.prn = prn;
  satellite.code_phase_chips = chips;
  satellite.doppler_hz = doppler_hz;
  satellite.cn0_dbhz = 45.0;
  satellite.data_seed = data_seed;
  satellite.first_bit = first_bit;
  satellite.first_tow = first_tow;
  return satellite;
}

inline std::string channel_name(int channel) { return "channel " + std::to_string(channel); }

// What the synthesizer put into one channel's epochs
struct ChannelTruth {
  int64_t first_synth_epoch = 0;  // synthesizer epoch, counted from subframe 0, of the channel's epoch 0
  int edge = 0;                   // epoch number of a bit's first epoch, modulo 20
  uint64_t start_sample = 0;
  double samples_per_epoch = 0;
  bool inverted = false;          // carrier half a cycle off at the start
  std::vector<uint64_t> flips;    // samples at which the polarity changes
  uint32_t first_tow = 0;
  msl::synth::NavData nav{0, 0};

  uint64_t bit_of(int64_t epoch) const { return static_cast<uint64_t>((first_synth_epoch + epoch) / kBitEpochs); }
  uint32_t epoch_in_bit(int64_t epoch) const { return static_cast<uint32_t>((first_synth_epoch + epoch) % kBitEpochs); }
  uint32_t bit_count(int64_t epoch) const { return static_cast<uint32_t>(bit_of(epoch) % 300); }
  uint32_t tow(int64_t epoch) const { return first_tow + static_cast<uint32_t>(bit_of(epoch) / 300); }
  int bit(int64_t epoch) { return nav.bit(bit_of(epoch)); }
  uint64_t sample_of(int64_t epoch) const {
    return start_sample + static_cast<uint64_t>(samples_per_epoch * static_cast<double>(epoch));
  }

  // Polarity of the prompt over a whole bit, or -1 when a flip falls within a bit of it
  int polarity_of_bit(int64_t epoch) const {
    int64_t first = epoch - epoch_in_bit(epoch);
    uint64_t from = sample_of(first - kBitEpochs);
    uint64_t to = sample_of(first + 2 * kBitEpochs);
    bool value = inverted;
    for (uint64_t flip : flips) {
      if (flip >= from && flip < to) return -1;
      if (flip < from) value = !value;
    }
    return value ? 1 : 0;
  }
};

struct DataOutcome {
  msl::model::Scenario scenario;
  msl::model::Result result;
  std::vector<msl::model::DataRun> data;
  std::vector<ChannelTruth> truth;
  uint64_t epoch_matched = 0;
  uint64_t meas_matched = 0;
  uint64_t nav_matched = 0;
};

inline double synth_chips_at(const msl::synth::Satellite& satellite, double rate, uint64_t sample) {
  double chips_per_sample = msl::synth::kChipRate * (1.0 + satellite.doppler_hz / msl::synth::kL1Hz) / rate;
  return satellite.code_phase_chips + chips_per_sample * static_cast<double>(sample);
}

inline double synth_cycles_at(const msl::synth::Config& synth, const msl::synth::Satellite& satellite, uint64_t sample) {
  return satellite.carrier_phase_cycles + (synth.if_hz + satellite.doppler_hz) / synth.sample_rate_hz * static_cast<double>(sample);
}

// Open-loop channel with the satellite's code phase, frequencies and carrier phase at its start block. The
// sample index runs `offset` samples behind the synthesized stream after samples were lost in a reset.
inline tb::ChannelSetup data_channel(int channel, const msl::synth::Config& synth, const msl::synth::Satellite& satellite,
                                     uint64_t start_block, uint32_t track = 0, uint64_t offset = 0) {
  tb::ChannelSetup setup;
  setup.channel = channel;
  setup.seeds = msl::model::ca_seeds(satellite.prn);
  setup.start_block = start_block;
  setup.track = track;
  uint64_t start = start_block * kSamplesPerBlock + offset;
  double chips = std::fmod(synth_chips_at(satellite, synth.sample_rate_hz, start), 1023.0);
  setup.code_chip = static_cast<uint32_t>(std::floor(chips));
  setup.code_frac = static_cast<uint32_t>(std::ldexp(chips - std::floor(chips), 32));
  double cycles = synth_cycles_at(synth, satellite, start);
  setup.carr_phase = static_cast<uint32_t>(std::ldexp(cycles - std::floor(cycles), 32));
  setup.carr_freq = msl::synth::carr_freq_word(synth.if_hz, satellite.doppler_hz);
  setup.code_freq = msl::synth::code_freq_word(satellite.doppler_hz);
  return setup;
}

inline ChannelTruth truth_of(const DataPlan& plan, size_t run) {
  const int source = plan.sources.at(run);
  const msl::synth::Satellite& satellite = plan.synth.satellites.at(source);
  const tb::ChannelSetup& setup = plan.channels[run];
  ChannelTruth truth;
  truth.start_sample = setup.start_block * kSamplesPerBlock;
  double chips = synth_chips_at(satellite, plan.synth.sample_rate_hz, truth.start_sample);
  truth.first_synth_epoch = static_cast<int64_t>(std::floor(chips / 1023.0)) +
                            static_cast<int64_t>(satellite.first_bit) * kBitEpochs;
  truth.edge = static_cast<int>((kBitEpochs - truth.first_synth_epoch % kBitEpochs) % kBitEpochs);
  truth.samples_per_epoch = 1023.0 * plan.synth.sample_rate_hz /
                            (msl::synth::kChipRate * (1.0 + satellite.doppler_hz / msl::synth::kL1Hz));
  double offset = std::ldexp(static_cast<double>(setup.carr_phase), -32) -
                  (synth_cycles_at(plan.synth, satellite, truth.start_sample) -
                   std::floor(synth_cycles_at(plan.synth, satellite, truth.start_sample)));
  offset -= std::floor(offset);
  truth.inverted = offset > 0.25 && offset < 0.75;
  for (const CarrierJump& jump : plan.jumps)
    if (jump.satellite == source) truth.flips.push_back(jump.sample);
  truth.first_tow = satellite.first_tow;
  truth.nav = msl::synth::NavData(satellite.first_tow, satellite.data_seed);
  return truth;
}

// Epoch numbers of a channel's records without the 16-bit wrap, so that records after a duty-cycle gap keep
// their place against the synthesizer
inline std::vector<int64_t> unwrapped_epochs(const msl::model::ChannelResult& channel) {
  std::vector<int64_t> epochs;
  int64_t epoch = 0;
  for (size_t index = 0; index < channel.records.size(); index++) {
    uint16_t number = channel.records[index].epoch;
    epoch = index == 0 ? number : epoch + static_cast<uint16_t>(number - channel.records[index - 1].epoch);
    epochs.push_back(epoch);
  }
  return epochs;
}

// The model against the synthesizer: bit-sync edge, navigation bits, and BIT_COUNT, TOW and INVERTED with
// frame sync. A mismatch means the stimulus does not do what the test needs, or the model is wrong.
inline void check_truth(tb::Tb& tb, const DataPlan& plan, DataOutcome& outcome) {
  for (size_t run = 0; run < plan.channels.size(); run++) {
    const std::string name = channel_name(plan.channels[run].channel) + " model against the synthesizer: ";
    ChannelTruth& truth = outcome.truth[run];
    const msl::model::ChannelResult& channel = outcome.result.channels[run];
    const msl::model::DataRun& data = outcome.data[run];
    const std::vector<int64_t> epochs = unwrapped_epochs(channel);
    for (const msl::model::BitSyncReport& report : data.reports)
      tb.check(static_cast<int>(report.edge_pos) == truth.edge, name + "bit sync edge " + std::to_string(report.edge_pos) +
                                                                    ", synthesized " + std::to_string(truth.edge));
    size_t wrong_bits = 0;
    size_t bits = 0;
    for (const msl::model::NavRecord& record : data.nav) {
      const uint16_t last = channel.records[record.record_index].epoch;
      int64_t last_epoch = epochs[record.record_index];
      for (uint32_t bit = 0; bit < record.count; bit++) {
        uint16_t first = static_cast<uint16_t>(record.first_epoch + kBitEpochs * bit);
        int64_t epoch = last_epoch - static_cast<uint16_t>(last - first);
        int polarity = truth.polarity_of_bit(epoch);
        if (polarity < 0) continue;
        int want = truth.bit(epoch) ^ polarity ^ (record.inverted ? 1 : 0);
        wrong_bits += static_cast<int>((record.bits >> bit) & 1) != want;
        bits++;
      }
    }
    tb.check(wrong_bits == 0, name + std::to_string(wrong_bits) + " of " + std::to_string(bits) + " navigation bits differ");
    // A slip is only seen at the next preamble, so INVERTED is compared up to the first flip after the candidate
    size_t wrong_frame = 0;
    uint64_t candidate_sample = 0;
    for (size_t index = 0; index < data.steps.size(); index++) {
      const msl::model::DataStatus& status = data.steps[index].status;
      int64_t epoch = epochs[index];
      if (data.steps[index].frame_sync_event) candidate_sample = truth.sample_of(epoch - 346 * kBitEpochs);
      if (!status.frame_sync) continue;
      bool slipped = false;
      for (uint64_t flip : truth.flips) slipped |= flip > candidate_sample && flip <= truth.sample_of(epoch + 1);
      int polarity = truth.polarity_of_bit(epoch);
      wrong_frame += status.bit_count != truth.bit_count(epoch) || status.tow != truth.tow(epoch) ||
                     status.bit_epoch != truth.epoch_in_bit(epoch) ||
                     (polarity >= 0 && !slipped && status.inverted != (polarity == 1));
    }
    tb.check(wrong_frame == 0, name + std::to_string(wrong_frame) + " records with frame sync differ in BIT_COUNT, "
                                      "BIT_EPOCH, TOW or INVERTED");
  }
}

// Pin samples, with every carrier jump spliced in from a second synthesis of the same noise
inline std::vector<msl::model::PinSample> data_pins(const DataPlan& plan) {
  msl::synth::Output output = msl::synth::synthesize(plan.synth, plan.samples);
  msl::synth::Config shifted = plan.synth;
  std::vector<CarrierJump> jumps = plan.jumps;
  std::sort(jumps.begin(), jumps.end(), [](const CarrierJump& a, const CarrierJump& b) { return a.sample < b.sample; });
  for (const CarrierJump& jump : jumps) {
    shifted.satellites.at(jump.satellite).carrier_phase_cycles += jump.cycles;
    msl::synth::Output after = msl::synth::synthesize(shifted, plan.samples);
    for (size_t sample = jump.sample; sample < plan.samples; sample++) {
      output.data[sample] = after.data[sample];
      output.blank[sample] = after.blank[sample];
    }
  }
  return tb::pins_from(output);
}

// Records whose posting block ends before this sample must have reached memory
inline uint64_t complete_samples(size_t pins) { return (pins - 64) / kSamplesPerBlock * kSamplesPerBlock; }

// Model state seen by the host once every record posted before sample `limit` has passed
struct HostView {
  std::vector<uint32_t> ch_data;
  uint32_t nav_count = 0;
  uint32_t monitor = 0;
  bool frame_sync = false;
  bool frame_loss = false;
};

inline HostView model_view(const DataPlan& plan, const DataOutcome& outcome, uint64_t limit) {
  HostView view;
  for (size_t run = 0; run < plan.channels.size(); run++) {
    const msl::model::ChannelResult& channel = outcome.result.channels[run];
    const msl::model::DataRun& data = outcome.data[run];
    uint32_t value = 0;
    for (size_t index = 0; index < channel.records.size() && channel.records[index].post_sample < limit; index++) {
      const msl::model::DataStep& step = data.steps[index];
      value = step.ch_data;
      view.nav_count += step.nav_valid;
      view.frame_sync |= step.frame_sync_event;
      view.frame_loss |= step.frame_loss_event;
      if (step.bit_complete && static_cast<uint32_t>(plan.channels[run].channel) == plan.data.mon_channel)
        view.monitor = step.bit.encode();
    }
    view.ch_data.push_back(value);
  }
  return view;
}

// Host registers against the model at a pause
inline void compare_view(tb::Env& env, const DataPlan& plan, const HostView& view, const std::string& where) {
  for (size_t run = 0; run < plan.channels.size(); run++) {
    int channel = plan.channels[run].channel;
    uint32_t seen = env.axil.read_ok(MSL_CH_DATA(channel));
    env.tb.check(seen == view.ch_data[run], channel_name(channel) + " CH_DATA " + where + ": expected " +
                                                tb::hex(view.ch_data[run]) + " seen " + tb::hex(seen));
  }
  uint32_t count = env.axil.read_ok(MSL_DE_NAV_COUNT);
  env.tb.check(count == view.nav_count, "DE_NAV_COUNT " + where + ": expected " + std::to_string(view.nav_count) +
                                            " seen " + std::to_string(count));
  uint32_t monitor = env.axil.read_ok(MSL_DE_MON);
  env.tb.check(monitor == view.monitor, "DE_MON " + where + ": expected " + tb::hex(view.monitor) + " seen " + tb::hex(monitor));
  uint32_t irq = env.axil.read_ok(MSL_IRQ_STATUS);
  uint32_t want = (view.frame_sync ? MSL_IRQ_FRAME_SYNC_MASK : 0) | (view.frame_loss ? MSL_IRQ_FRAME_LOSS_MASK : 0);
  env.tb.check((irq & (MSL_IRQ_FRAME_SYNC_MASK | MSL_IRQ_FRAME_LOSS_MASK)) == want,
               "IRQ_STATUS " + where + ": " + tb::hex(irq) + ", model frame events " + tb::hex(want));
  env.tb.check(env.tb.top()->irq_o == ((irq & plan.irq_enable) != 0), "irq_o " + where + " against IRQ_STATUS " + tb::hex(irq));
}

inline DataOutcome run_data(tb::Env& env, DataPlan& plan) {
  tb::Tb& tb = env.tb;
  DataOutcome outcome;

  // Stimulus and truth
  std::vector<msl::model::PinSample> pins = data_pins(plan);
  for (size_t run = 0; run < plan.channels.size(); run++) outcome.truth.push_back(truth_of(plan, run));

  // Expected records
  msl::model::Scenario& scenario = outcome.scenario;
  scenario.global.fe_cfg = MSL_FE_FORMAT_COMPLEX2 | MSL_FE_CFG_FE_ENABLE_MASK;
  scenario.global.fe_rate_k = msl::model::fe_rate_k_from_rate(plan.synth.sample_rate_hz);
  scenario.meas = plan.meas;
  scenario.sleeps = plan.sleeps;
  for (const tb::ChannelSetup& setup : plan.channels) scenario.runs.push_back(env.channel_run(setup));
  outcome.result = msl::model::run(scenario, pins);
  for (const msl::model::ChannelResult& channel : outcome.result.channels)
    outcome.data.push_back(msl::model::run_data(plan.data, channel));

  // Host setup before any sample arrives
  for (size_t run = 0; run < plan.channels.size(); run++) {
    const msl::model::DataRun& data = outcome.data[run];
    std::printf("model %s: %zu records, bit sync at epoch %d (synthesized edge %d), %zu frame syncs, %zu losses, "
                "%zu navigation records\n",
                channel_name(plan.channels[run].channel).c_str(), data.steps.size(),
                data.reports.empty() ? -1 : static_cast<int>(data.reports[0].epoch), outcome.truth[run].edge,
                data.frame_sync_events, data.frame_loss_events, data.nav.size());
  }
  check_truth(tb, plan, outcome);
  if (plan.check_model) plan.check_model(tb, outcome);
  if (tb.error_count()) tb.fail("model or stimulus wrong, nothing simulated");
  env.bring_up();
  env.clear_status();
  env.axil.write_ok(MSL_IRQ_STATUS, MSL_IRQ_MASK);
  env.memory.set_backpressure(0.6, 0.7, 0.5);
  env.axil.write_ok(MSL_FE_RATE_K, scenario.global.fe_rate_k);
  env.axil.write_ok(MSL_FE_CFG, scenario.global.fe_cfg);
  env.axil.write_ok(MSL_DE_BIT_SYNC, plan.data.bit_sync());
  env.axil.write_ok(MSL_DE_CTRL, plan.data.ctrl());
  env.axil.write_ok(MSL_IRQ_ENABLE, plan.irq_enable);

  tb::RecordChecker epochs(tb, "epoch", tb::kEpochFields, 8);
  tb::RecordChecker measurements(tb, "meas", data_meas_fields(), 8);
  tb::RecordChecker navigation(tb, "nav", kNavFields, 8);
  tb::RingReader epoch_ring(tb, env.axil, env.memory, MSL_RING_EPOCH);
  tb::RingReader meas_ring(tb, env.axil, env.memory, MSL_RING_MEAS);
  tb::RingReader nav_ring(tb, env.axil, env.memory, MSL_RING_NAV);
  epoch_ring.configure(0x12'3400'0000ull, plan.epoch_ring_log2);
  meas_ring.configure(0x12'3500'0000ull, plan.meas_ring_log2);
  nav_ring.configure(0x12'3600'0000ull, plan.nav_ring_log2);
  epoch_ring.on_record = [&](const msl::model::RecordImage& image) { epochs.seen(image); };
  meas_ring.on_record = [&](const msl::model::RecordImage& image) { measurements.seen(image); };
  nav_ring.on_record = [&](const msl::model::RecordImage& image) { navigation.seen(image); };
  nav_ring.auto_acknowledge = plan.read_nav;
  env.epoch_ring = &epoch_ring;
  std::vector<tb::RingReader*> readers = {&epoch_ring, &meas_ring, &nav_ring};

  if (plan.meas.enable) {
    env.axil.write_ok(MSL_MEAS_PERIOD_INT, plan.meas.period_int);
    env.axil.write_ok(MSL_MEAS_PERIOD_FRAC, plan.meas.period_frac);
    env.axil.write_ok(MSL_MEAS_FIRST_LO, static_cast<uint32_t>(plan.meas.first));
    env.axil.write_ok(MSL_MEAS_FIRST_HI, static_cast<uint32_t>(plan.meas.first >> 32));
    env.axil.write_ok(MSL_MEAS_CTRL, MSL_MEAS_CTRL_ENABLE_MASK);
  }

  // Required records: every record posted in a block that the stimulus completes
  uint64_t complete = complete_samples(pins.size());
  for (size_t run = 0; run < plan.channels.size(); run++) {
    const msl::model::ChannelResult& channel = outcome.result.channels[run];
    const msl::model::DataRun& data = outcome.data[run];
    size_t marker = 0;
    for (size_t index = 0; index < channel.records.size(); index++) {
      const msl::model::EpochRecord& record = channel.records[index];
      bool needed = record.post_sample + kSamplesPerBlock <= complete;
      epochs.expect(channel.channel, msl::model::encode_epoch_record(record), needed);
      if (record.latch_marker && marker < channel.meas_records.size()) {
        measurements.expect(channel.channel,
                            msl::model::encode_meas_record(channel.meas_records[marker], data.steps[index].status), needed);
        marker++;
      }
    }
    tb.check(marker == channel.meas_records.size(), "model marks fewer records than it latches");
    for (const msl::model::NavRecord& record : data.nav) {
      bool needed = record.post_sample + kSamplesPerBlock <= complete;
      navigation.expect(channel.channel, msl::model::encode_nav_record(record), needed && plan.read_nav);
    }
  }
  navigation.allow_missing = !plan.read_nav;

  // Starts
  for (const tb::ChannelSetup& setup : plan.channels) {
    uint32_t status = env.start_channel(setup);
    tb.check((status & MSL_CH_STATUS_REFUSED_MASK) == 0,
             channel_name(setup.channel) + " start refused: CH_STATUS " + tb::hex(status));
  }

  // Stream, with CH_DATA compared at each pause and the actions run at theirs
  env.fe.load(pins);
  env.fe.set_gap_probability(plan.gap);
  std::vector<std::pair<uint64_t, const DataPlan::Action*>> stops;
  for (uint64_t pause : plan.pauses) stops.push_back({pause, nullptr});
  for (const DataPlan::Action& action : plan.actions) stops.push_back({action.sample, &action});
  std::stable_sort(stops.begin(), stops.end(),
                   [](const auto& a, const auto& b) { return a.first / kSamplesPerBlock < b.first / kSamplesPerBlock; });
  for (const auto& [pause, action] : stops) {
    uint64_t position = pause / kSamplesPerBlock * kSamplesPerBlock + kSamplesPerBlock / 2;
    if (position + 2 * kSamplesPerBlock > pins.size()) tb.fail("pause at sample " + std::to_string(position) + " is past the stimulus");
    env.fe.run_to(position);
    while (env.fe.taken() < position) env.run_polling(4000, readers);
    env.run_polling(30000, readers);
    if (action) {
      action->action(env);
      continue;
    }
    uint64_t limit = position / kSamplesPerBlock * kSamplesPerBlock;
    compare_view(env, plan, model_view(plan, outcome, limit), "at sample " + std::to_string(position));
  }
  env.stream_all(readers);
  uint64_t timeout = tb.core_cycles() + 300000;
  auto all_seen = [&] {
    return epochs.all_required_seen() && measurements.all_required_seen() && navigation.all_required_seen();
  };
  while (!all_seen() && tb.core_cycles() < timeout) env.run_polling(2000, readers);
  epochs.finish();
  measurements.finish();
  navigation.finish();
  outcome.epoch_matched = epochs.matched();
  outcome.meas_matched = measurements.matched();
  outcome.nav_matched = navigation.matched();
  tb.check(epochs.matched() > 0, "no epoch record matched");

  // Nothing lost on the tracking rings
  for (unsigned ring : {MSL_RING_EPOCH, MSL_RING_MEAS}) {
    uint32_t drops = env.axil.read_ok(MSL_RING_DROPS(ring));
    tb.check(drops == 0, "RING_DROPS(" + std::to_string(ring) + ") = " + std::to_string(drops));
  }
  uint32_t lost = env.axil.read_ok(MSL_FE_LOST);
  tb.check(lost == 0, "FE_LOST = " + std::to_string(lost));
  std::printf("matched %llu epoch, %llu measurement and %llu navigation records\n",
              static_cast<unsigned long long>(outcome.epoch_matched), static_cast<unsigned long long>(outcome.meas_matched),
              static_cast<unsigned long long>(outcome.nav_matched));

  // Channel stop clears the extraction state
  for (const tb::ChannelSetup& setup : plan.channels) env.stop_channel(setup.channel);
  env.run_polling(20000, readers);
  for (const tb::ChannelSetup& setup : plan.channels) {
    uint32_t status = env.channel_status(setup.channel);
    tb.check((status & MSL_CH_STATUS_STATE_MASK) == MSL_CH_STATE_IDLE,
             channel_name(setup.channel) + " not idle after stop: " + tb::hex(status));
    uint32_t data = env.axil.read_ok(MSL_CH_DATA(setup.channel));
    tb.check(data == 0, channel_name(setup.channel) + " CH_DATA after stop " + tb::hex(data));
  }
  env.epoch_ring = nullptr;
  return outcome;
}

}  // namespace tests
