// CH_TRACK changes on one channel while seven neighbours track undisturbed
#include "track.h"

namespace {

using msl::model::kSamplesPerBlock;

constexpr int kChannels = 8;
constexpr int kChanging = 3;
constexpr uint64_t kCodeLength = 1023;

msl::synth::Satellite satellite(int prn, double chips, double doppler_hz) {
  msl::synth::Satellite result;
  result.prn = prn;
  result.code_phase_chips = chips;
  result.doppler_hz = doppler_hz;
  result.cn0_dbhz = 47.0;
  result.data_seed = static_cast<uint64_t>(prn);
  return result;
}

uint32_t track_value(uint32_t spacing, uint32_t milliseconds, uint32_t profile) {
  return spacing << MSL_CH_TRACK_SPACING_SHIFT | (milliseconds - 1) << MSL_CH_TRACK_INT_LEN_SHIFT |
         profile << MSL_CH_TRACK_PROFILE_SHIFT;
}

// Writes made during one pause, seen by the block-start reads of this block onwards
struct Change {
  uint64_t block;
  std::vector<uint32_t> values;
};

// Block holding prompt boundary m, with the start phase and a constant increment
uint64_t boundary_block(const tb::ChannelSetup& setup, uint64_t increment, uint64_t epoch) {
  uint64_t start_phase = uint64_t{setup.code_chip} << 32 | setup.code_frac;
  uint64_t target = epoch * (kCodeLength << 32);
  uint64_t offset = target <= start_phase ? 0 : (target - start_phase + increment - 1) / increment;
  return setup.start_block + offset / kSamplesPerBlock;
}

}  // namespace

// 2-bit complex at 16 MHz, core at four times the sample clock
MSL_TEST(track_cfg, 62500, 15625) {
  tb::Tb& tb = env.tb;
  tests::TrackPlan plan;
  plan.synth.format = msl::synth::Format::kComplex2;
  plan.synth.sample_rate_hz = 16e6;
  plan.synth.seed = tb.options().seed + 3;
  plan.synth.satellites = {satellite(4, 210.5, -1500.0), satellite(12, 890.25, 700.0), satellite(18, 45.75, 2900.0),
                           satellite(26, 600.0, -3100.0)};
  plan.samples = 16000 * 15;

  uint32_t initial = track_value(3, 1, 0);
  for (int channel = 0; channel < kChannels; channel++) {
    uint32_t track = channel == kChanging ? initial : track_value(channel % 8, 1 + channel % 3, channel % 4);
    plan.channels.push_back(
        tests::channel_for(channel, plan.synth, plan.synth.satellites[channel % 4], 1 + channel % 3, track));
  }

  // Wider with 20 ms, narrower with profile 3, 5 ms, an unchanged rewrite, then two writes of which the last counts
  const std::vector<Change> changes = {
      {40, {track_value(6, 20, 0)}},
      {75, {track_value(1, 20, 3)}},
      {110, {track_value(1, 5, 3)}},
      {145, {track_value(1, 5, 3)}},
      {180, {track_value(7, 5, 3), track_value(2, 5, 1)}},
  };
  for (const Change& change : changes) {
    plan.actions.push_back({change.block * kSamplesPerBlock + 500, [change](tb::Env& env) {
                              for (uint32_t value : change.values) env.axil.write_ok(MSL_CH_TRACK(kChanging), value);
                              uint32_t seen = env.axil.read_ok(MSL_CH_TRACK(kChanging));
                              env.tb.check(seen == change.values.back(), "CH_TRACK reads " + tb::hex(seen) +
                                                                             " after writing " +
                                                                             tb::hex(change.values.back()));
                            }});
  }
  plan.min_records_per_channel = 12;
  tests::TrackOutcome outcome = tests::run_track(env, plan, [&changes](msl::model::Scenario& scenario) {
    for (const Change& change : changes)
      for (uint32_t value : change.values) scenario.runs[kChanging].track_writes.push_back({change.block, value});
  });

  // Setting in force at each prompt boundary, worked out from the boundary times
  const tb::ChannelSetup& changing = plan.channels[kChanging];
  uint32_t rate_k = msl::model::fe_rate_k_from_rate(plan.synth.sample_rate_hz);
  uint64_t increment = msl::model::code_inc_from_freq(changing.code_freq, rate_k);
  auto setting_at = [&](uint64_t epoch) {
    uint64_t block = boundary_block(changing, increment, epoch);
    uint32_t value = initial;
    for (const Change& change : changes)
      if (change.block <= block) value = change.values.back();
    return value;
  };

  // The model must flag exactly the records of the boundaries where the setting moved
  uint64_t complete_samples = (plan.pins.size() - 64) / kSamplesPerBlock * kSamplesPerBlock;
  int flagged = 0;
  int flagged_arrived = 0;
  for (const msl::model::EpochRecord& record : outcome.result.channels[kChanging].records) {
    uint32_t wanted = setting_at(record.epoch);
    bool moved = record.epoch > 0 && wanted != setting_at(record.epoch - 1u);
    std::string where = "model record " + std::to_string(record.epoch) + " of channel 3";
    tb.check(record.track == wanted, where + " carries CH_TRACK " + tb::hex(record.track) + ", expected " + tb::hex(wanted));
    tb.check(record.cfg_changed == moved, where + (moved ? " lacks" : " carries") + " CFG_CHANGED");
    flagged += record.cfg_changed;
    flagged_arrived += record.cfg_changed && record.post_sample + kSamplesPerBlock <= complete_samples;
  }
  tb.check(flagged == 4 && flagged_arrived == 4,
           "channel 3 has " + std::to_string(flagged) + " flagged records, " + std::to_string(flagged_arrived) +
               " of them required; four changes were made");
  for (int channel = 0; channel < kChannels; channel++) {
    if (channel == kChanging) continue;
    for (const msl::model::EpochRecord& record : outcome.result.channels[channel].records)
      tb.check(!record.cfg_changed && record.track == plan.channels[channel].track,
               "model record " + std::to_string(record.epoch) + " of untouched channel " + std::to_string(channel) +
                   " has CFG_CHANGED or a moved CH_TRACK");
  }
  uint32_t status = env.channel_status(kChanging);
  tb.check(!(status & MSL_CH_STATUS_SPACING_REFUSED_MASK), "SPACING_REFUSED on channel 3: " + tb::hex(status));
}
