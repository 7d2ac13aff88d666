// Bit sync and frame sync across duty-cycle gaps, against the model and the synthesized bits
#include <cstdio>
#include <string>
#include <vector>

#include "data.h"
#include "power.h"
#include "track.h"

namespace {

using msl::model::kSamplesPerBlock;
using tests::DataPlan;
using tests::kBitEpochs;
using tests::kDataCorePs;
using tests::kDataFePs;

// Two open-loop channels at 4.092 MHz, the second with its carrier half a cycle off
DataPlan duty_plan(tb::Env& env, double seconds, uint64_t first_bit_a, uint64_t first_bit_b) {
  DataPlan plan;
  plan.synth.format = msl::synth::Format::kComplex2;
  plan.synth.sample_rate_hz = tests::kDataRate;
  plan.synth.seed = env.tb.options().seed + 31;
  plan.samples = static_cast<size_t>(seconds * tests::kDataRate) / kSamplesPerBlock * kSamplesPerBlock + 64;
  plan.synth.satellites = {tests::nav_satellite(6, 300.0, 1100.0, 5, first_bit_a, 2000),
                           tests::nav_satellite(21, 4100.0, -1700.0, 8, first_bit_b, 9000)};
  const int channels[] = {3, 40};
  for (int source = 0; source < 2; source++) {
    tb::ChannelSetup setup = tests::data_channel(channels[source], plan.synth, plan.synth.satellites[source], 2);
    setup.carr_phase += static_cast<uint32_t>(std::ldexp(0.5 * source, 32));
    plan.channels.push_back(setup);
    plan.sources.push_back(source);
  }
  plan.data.enable = true;
  plan.data.count = 6;
  plan.data.margin = 3;
  plan.data.mon_channel = 40;
  plan.meas.enable = true;
  plan.meas.first = 600000;
  plan.meas.period_int = 1023000;
  plan.irq_enable = MSL_IRQ_FRAME_SYNC_MASK | MSL_IRQ_FRAME_LOSS_MASK;
  return plan;
}

// What the model run shows about one channel's gaps, against the synthesized signal
struct GapView {
  std::vector<size_t> gaps;  // first record after each gap
  size_t bit_sync = SIZE_MAX;
  size_t frame_sync = SIZE_MAX;
  size_t gaps_before_bit_sync = 0;
  size_t gaps_after_bit_sync = 0;
  size_t gaps_while_frame_synced = 0;
  bool nav_after_gap = false;           // a navigation-bit record written after a gap with bit sync
  bool meas_after_gap = false;          // a measurement record after a gap with bit sync
  bool frame_nav_after_gap = false;     // the same with frame sync
  bool frame_meas_after_gap = false;
};

// The truth of the gaps: every epoch jump is a gap that is not a whole number of bits, and every record with bit
// sync has the synthesizer's epoch within its bit
GapView check_gaps(tb::Tb& tb, const DataPlan& plan, const tests::DataOutcome& outcome, size_t run) {
  const std::string name = tests::channel_name(plan.channels[run].channel) + ": ";
  const msl::model::ChannelResult& channel = outcome.result.channels[run];
  const msl::model::DataRun& data = outcome.data[run];
  const tests::ChannelTruth& truth = outcome.truth[run];
  const std::vector<int64_t> epochs = tests::unwrapped_epochs(channel);
  GapView view;
  size_t wrong_epoch = 0;
  size_t last_gap = SIZE_MAX;
  for (size_t index = 0; index < data.steps.size(); index++) {
    const msl::model::DataStep& step = data.steps[index];
    if (index > 0 && epochs[index] - epochs[index - 1] > 1) {
      int64_t distance = epochs[index] - epochs[index - 1];
      if (distance % kBitEpochs == 0)
        tb.fail(name + "gap of " + std::to_string(distance) + " epochs at record " + std::to_string(index) +
                " is a whole number of bits");
      view.gaps.push_back(index);
      last_gap = index;
      if (view.bit_sync == SIZE_MAX) view.gaps_before_bit_sync++;
      else view.gaps_after_bit_sync++;
      if (step.status.frame_sync && data.steps[index - 1].status.frame_sync) view.gaps_while_frame_synced++;
    }
    if (step.report_valid) view.bit_sync = index;
    if (step.frame_sync_event && view.frame_sync == SIZE_MAX) view.frame_sync = index;
    if (step.status.bit_sync)
      wrong_epoch += step.status.bit_epoch != truth.epoch_in_bit(epochs[index]);
    bool after_gap = last_gap != SIZE_MAX && view.bit_sync != SIZE_MAX && last_gap > view.bit_sync;
    if (after_gap && step.nav_valid) {
      view.nav_after_gap = true;
      view.frame_nav_after_gap |= step.nav.frame_sync && view.frame_sync < last_gap;
    }
    if (after_gap && channel.records[index].latch_marker) {
      view.meas_after_gap = true;
      view.frame_meas_after_gap |= step.status.frame_sync && view.frame_sync < last_gap;
    }
  }
  tb.check(wrong_epoch == 0, name + std::to_string(wrong_epoch) +
                                 " records with bit sync differ from the synthesizer in BIT_EPOCH");
  std::printf("model %s%zu gaps, %zu before bit sync, %zu after it, %zu with frame sync held\n", name.c_str(),
              view.gaps.size(), view.gaps_before_bit_sync, view.gaps_after_bit_sync, view.gaps_while_frame_synced);
  return view;
}

// The periodic part: 320 on blocks and 413 blocks off and settling, about 80 ms and 103 ms, cut by the latches
tests::Burst periodic_burst(uint64_t enable, uint64_t clear) {
  tests::Burst burst;
  burst.enable = enable;
  burst.clear = clear;
  burst.config.on_blocks = 320;
  burst.config.off_blocks = 403;
  burst.config.wake_blocks = 10;
  burst.config.guard = 12288;
  return burst;
}

}  // namespace

// Two channels reach bit sync over four on intervals and keep their bit edges through four more gaps of 54 to
// 105 epochs, with measurement and navigation-bit records after each wake. About 1.2 s of signal.
MSL_TEST(nav_duty, kDataFePs, kDataCorePs) {
  tb::Tb& tb = env.tb;
  DataPlan plan = duty_plan(env, 1.2, 40, 90);
  const uint64_t enable_block = 4;
  const uint64_t final_block = plan.samples / kSamplesPerBlock - 4;
  msl::model::DutyPlan duty =
      tests::add_bursts(tb, plan, {periodic_burst(enable_block, UINT64_MAX)}, plan.meas, plan.samples / kSamplesPerBlock);
  plan.sleeps = duty.intervals;
  tests::require(tb, duty.intervals.size() >= 7, "seven off intervals");
  tests::add_off_check(plan, duty.intervals[0]);
  tests::add_off_check(plan, duty.intervals[4]);
  tests::add_count_check(plan, duty, enable_block, final_block);
  for (double at : {0.3, 0.6, 0.9}) plan.pauses.push_back(static_cast<uint64_t>(at * tests::kDataRate));

  plan.check_model = [&plan](tb::Tb& tb, const tests::DataOutcome& outcome) {
    for (size_t run = 0; run < plan.channels.size(); run++) {
      GapView view = check_gaps(tb, plan, outcome, run);
      const std::string name = tests::channel_name(plan.channels[run].channel);
      tests::require(tb, outcome.data[run].reports.size() == 1 && view.gaps_before_bit_sync >= 2,
              name + " bit sync after at least two gaps");
      tests::require(tb, view.gaps_after_bit_sync >= 3 && view.nav_after_gap && view.meas_after_gap,
              name + " three gaps after bit sync, with navigation-bit and measurement records after them");
    }
  };
  tests::DataOutcome outcome = tests::run_data(env, plan);
  tb.check(outcome.nav_matched >= 6 && outcome.meas_matched >= 6, "too few records matched to mean anything");
}

// Bit sync across the gaps of the periodic part, then continuous tracking from the first preamble (bit 300 of
// both satellites) to frame sync at bit 646, in phase on channel 3 and inverted on channel 40. A second burst of
// longer on intervals follows, and frame sync must hold across its gaps with BIT_COUNT and TOW moved on by the
// epochs skipped. About 9.2 s of signal, so it runs outside CI.
MSL_TEST(nav_duty_frame, kDataFePs, kDataCorePs) {
  tb::Tb& tb = env.tb;
  DataPlan plan = duty_plan(env, 9.2, 265, 263);
  const uint64_t enable_block = 4;
  const uint64_t final_block = plan.samples / kSamplesPerBlock - 4;
  tests::Burst held;
  held.enable = 30800;
  held.config.on_blocks = 1200;
  held.config.off_blocks = 733;
  held.config.wake_blocks = 10;
  held.config.guard = 12288;
  msl::model::DutyPlan duty =
      tests::add_bursts(tb, plan, {periodic_burst(enable_block, 2700), held}, plan.meas, plan.samples / kSamplesPerBlock);
  plan.sleeps = duty.intervals;
  tests::require(tb, duty.intervals.size() >= 7, "seven off intervals");
  tests::add_off_check(plan, duty.intervals[1]);
  tests::add_off_check(plan, duty.intervals.back());
  tests::add_count_check(plan, duty, enable_block, final_block);
  for (double at = 1.0; at < 9.0; at += 1.0) plan.pauses.push_back(static_cast<uint64_t>(at * tests::kDataRate));

  plan.check_model = [&plan](tb::Tb& tb, const tests::DataOutcome& outcome) {
    for (size_t run = 0; run < plan.channels.size(); run++) {
      GapView view = check_gaps(tb, plan, outcome, run);
      const std::string name = tests::channel_name(plan.channels[run].channel);
      const msl::model::DataRun& data = outcome.data[run];
      const std::vector<int64_t> epochs = tests::unwrapped_epochs(outcome.result.channels[run]);
      tests::require(tb, data.reports.size() == 1 && view.gaps_before_bit_sync >= 2, name + " bit sync after at least two gaps");
      tests::require(tb, view.frame_sync != SIZE_MAX && data.frame_sync_events == 1 && data.frame_loss_events == 0,
              name + " one frame sync and no loss");
      const msl::model::DataStep& synced = data.steps[view.frame_sync];
      tests::require(tb, outcome.truth[run].bit_of(epochs[view.frame_sync]) == 646 &&
                      synced.status.inverted == outcome.truth[run].inverted,
              name + " frame sync at bit 646 of the synthesized data with the synthesized polarity");
      tests::require(tb, view.gaps_while_frame_synced >= 3 && view.frame_nav_after_gap && view.frame_meas_after_gap,
              name + " three gaps with frame sync held, with navigation-bit and measurement records after them");
    }
  };
  tests::DataOutcome outcome = tests::run_data(env, plan);
  tb.check(outcome.nav_matched >= 16 && outcome.meas_matched >= 60, "too few records matched to mean anything");
}

// Use case 3 with the least signal the frame-sync rules allow: one channel, bit sync after about 0.2 s, the first
// preamble (bit 300) right after it, and frame sync at bit 646 once the preamble of bit 600 and the next TOW are
// confirmed. A latch just after frame sync gives a measurement record with BIT_COUNT and TOW. About 7.2 s of signal.
MSL_TEST(nav_frame_short, kDataFePs, kDataCorePs) {
  tb::Tb& tb = env.tb;
  DataPlan plan;
  plan.synth.format = msl::synth::Format::kComplex2;
  plan.synth.sample_rate_hz = tests::kDataRate;
  plan.synth.seed = env.tb.options().seed + 31;
  plan.samples = static_cast<size_t>(7.225 * tests::kDataRate) / kSamplesPerBlock * kSamplesPerBlock + 64;
  plan.synth.satellites = {tests::nav_satellite(6, 300.0, 1100.0, 5, 288, 2000)};
  plan.channels.push_back(tests::data_channel(3, plan.synth, plan.synth.satellites[0], 2));
  plan.sources.push_back(0);
  plan.data.enable = true;
  plan.data.count = 6;
  plan.data.margin = 3;
  plan.data.mon_channel = 3;
  plan.meas.enable = true;
  plan.meas.first = 818400;
  plan.meas.period_int = 2046000;
  plan.irq_enable = MSL_IRQ_FRAME_SYNC_MASK | MSL_IRQ_FRAME_LOSS_MASK;
  plan.pauses = {static_cast<uint64_t>(3.5 * tests::kDataRate), static_cast<uint64_t>(7.21 * tests::kDataRate)};

  plan.check_model = [](tb::Tb& tb, const tests::DataOutcome& outcome) {
    const msl::model::DataRun& data = outcome.data[0];
    const msl::model::ChannelResult& channel = outcome.result.channels[0];
    const tests::ChannelTruth& truth = outcome.truth[0];
    size_t synced = SIZE_MAX;
    for (size_t index = 0; index < data.steps.size(); index++)
      if (data.steps[index].frame_sync_event) synced = index;
    tests::require(tb, data.reports.size() == 1 && truth.bit_of(static_cast<int64_t>(data.reports[0].epoch)) < 300,
            "bit sync before the first preamble");
    tests::require(tb, synced != SIZE_MAX, "frame sync");
    tests::require(tb, data.frame_sync_events == 1 && data.frame_loss_events == 0 &&
                    truth.bit_of(tests::unwrapped_epochs(channel)[synced]) == 646 && !data.steps[synced].status.inverted,
            "frame sync at bit 646 in normal polarity");
    bool marked_after = false;
    for (size_t index = synced; index < channel.records.size(); index++) marked_after |= channel.records[index].latch_marker;
    tests::require(tb, marked_after, "a measurement record after frame sync");
  };
  tests::DataOutcome outcome = tests::run_data(env, plan);
  tb.check(outcome.nav_matched >= 6 && outcome.meas_matched >= 14, "too few records matched to mean anything");
}
