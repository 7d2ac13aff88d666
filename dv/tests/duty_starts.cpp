// Channel starts near an off interval: at the end of WAKE, and in OFF with the first block before Boff
#include <cstdio>
#include <string>
#include <vector>

#include "loops.h"
#include "power.h"
#include "track.h"

using tests::mid_block;

namespace {

using msl::model::kSamplesPerBlock;
using msl::model::SleepInterval;

// Open-loop channels on four satellites, 2-bit complex at 8 MHz, with `background` of them started at block 2 to
// sleep through the interval like any other
tests::TrackPlan starts_plan(tb::Env& env, uint64_t blocks, int background) {
  tests::TrackPlan plan;
  plan.synth.format = msl::synth::Format::kComplex2;
  plan.synth.sample_rate_hz = 8e6;
  plan.synth.seed = env.tb.options().seed + 610;
  plan.synth.satellites = {tests::loop_satellite(4, 210.5, -1800.0, 47.0), tests::loop_satellite(9, 611.25, 950.0, 45.0),
                           tests::loop_satellite(16, 77.75, 2600.0, 49.0), tests::loop_satellite(27, 903.0, -400.0, 46.0)};
  plan.samples = blocks * kSamplesPerBlock + 64;
  plan.ring_size_log2 = 8;
  for (int index = 0; index < background; index++)
    plan.channels.push_back(tests::channel_for(3 + 4 * index, plan.synth, plan.synth.satellites[index % 4], 2,
                                               tests::track_word(index % 4, 1, 0)));
  return plan;
}

// A channel started by an action, aligned to its satellite at its start block
struct LateStart {
  int run = 0;
  int channel = 0;
  uint64_t start_block = 0;
  uint64_t writer_block = 0;  // where the start is placed
};

LateStart add_late(tests::TrackPlan& plan, int channel, uint64_t start_block, uint64_t writer_block) {
  LateStart late;
  late.run = static_cast<int>(plan.channels.size());
  late.channel = channel;
  late.start_block = start_block;
  late.writer_block = writer_block;
  plan.channels.push_back(tests::channel_for(channel, plan.synth, plan.synth.satellites[channel % 4], start_block,
                                             tests::track_word(2, 1, 0)));
  plan.skip_start.push_back(late.run);
  return late;
}

// The model takes each late start at the middle of its writer block
void place_starts(msl::model::Scenario& scenario, const std::vector<LateStart>& starts) {
  for (const LateStart& late : starts) scenario.runs[late.run].start_index = mid_block(late.writer_block);
}

void start(tb::Env& env, const LateStart& late) {
  env.axil.write_ok(MSL_CH_CMD(late.channel), MSL_CH_CMD_START);
  env.tb.note("channel " + std::to_string(late.channel) + " started at core cycle " + std::to_string(env.tb.core_cycles()) +
              ", start block " + std::to_string(late.start_block));
}

// CH_STATUS against the model, with the state one of `states`, or the model's when none is given
void expect_status(tb::Env& env, const tests::TrackPlan& plan, const LateStart& late, std::vector<uint32_t> states,
                   const std::string& where) {
  uint32_t expected = tests::model_status(*plan.result, late.run);
  if (states.empty()) states.push_back(expected & MSL_CH_STATUS_STATE_MASK);
  uint32_t status = env.channel_status(late.channel);
  bool state_right = false;
  for (uint32_t state : states) state_right |= (status & MSL_CH_STATUS_STATE_MASK) == state;
  env.tb.check(state_right && (status & ~MSL_CH_STATUS_STATE_MASK) == (expected & ~MSL_CH_STATUS_STATE_MASK),
               "channel " + std::to_string(late.channel) + " " + where + ": CH_STATUS " + tb::hex(status) +
                   ", model " + tb::hex(expected));
}

uint32_t power_state(tb::Env& env) { return env.axil.read_ok(MSL_PWR_STATUS) & MSL_PWR_STATUS_STATE_MASK; }

// Reads PWR_STATUS back to back until it shows `state`
void wait_state(tb::Env& env, uint32_t state, uint64_t limit_cycles, const std::string& what) {
  uint64_t end = env.tb.core_cycles() + limit_cycles;
  while (power_state(env) != state)
    if (env.tb.core_cycles() > end) env.tb.fail("sequencer never reached " + what);
}

uint64_t writer_block(tb::Env& env) { return env.sample_index() / kSamplesPerBlock; }

const msl::model::ChannelResult& model_of(const msl::model::Result& result, const LateStart& late) {
  return result.channels[late.run];
}

size_t records_before(const msl::model::ChannelResult& channel, uint64_t block) {
  size_t count = 0;
  for (const msl::model::EpochRecord& record : channel.records) count += record.post_sample <= block * kSamplesPerBlock;
  return count;
}

// After the wake: sequencer in ON, every running channel active, nothing refused or stopped
void add_wake_check(tests::TrackPlan& plan, const SleepInterval& interval, std::vector<int> channels) {
  plan.actions.push_back({mid_block(interval.wake_block + 1), [interval, channels](tb::Env& env) {
                            std::string where = "after the wake at block " + std::to_string(interval.wake_block);
                            uint32_t state = power_state(env);
                            env.tb.check(state == msl::model::kPwrOn, where + ": PWR_STATUS " + tb::hex(state));
                            for (int channel : channels) {
                              uint32_t status = env.channel_status(channel);
                              env.tb.check((status & MSL_CH_STATUS_STATE_MASK) == MSL_CH_STATE_ACTIVE,
                                           where + ": channel " + std::to_string(channel) + " CH_STATUS " +
                                               tb::hex(status));
                            }
                            uint32_t irq = env.axil.read_ok(MSL_IRQ_STATUS);
                            env.tb.check(!(irq & (MSL_IRQ_REFUSED_MASK | MSL_IRQ_CHAN_STOP_MASK)),
                                         where + ": IRQ_STATUS " + tb::hex(irq));
                            uint64_t stopped = env.axil.read64_ok(MSL_CH_STOPPED_LO);
                            env.tb.check(stopped == 0, where + ": CH_STOPPED " + tb::hex(stopped, 16));
                          }});
}

}  // namespace

// Starts with their first block before W around the end of WAKE, all with the same records as a start taken long
// before the interval: one inside the interval taken in WAKE, one before Boff taken in WAKE, which reaches Boff
// after the end of WAKE, one inside and one before Boff taken as soon as PWR_STATUS reads ON again, one in the
// settling blocks taken just before W, and one at Boff taken 64 blocks behind the writer, which only its wake
// block keeps from an overrun. Eight channels asleep make WAKE long enough for the first two.
MSL_TEST(duty_start_wake_end, 125000, 15625) {
  tb::Tb& tb = env.tb;
  tests::Burst burst;
  burst.enable = 4;
  burst.config.on_blocks = 12;
  burst.config.off_blocks = 48;
  burst.config.wake_blocks = 6;
  burst.clear = burst.enable + burst.config.on_blocks + 2;
  msl::model::DutyPlan first = msl::model::plan_duty(burst.config, {{burst.enable, true}, {burst.clear, false}}, {}, 200);
  tests::require(tb, first.intervals.size() == 1, "one off interval");
  const SleepInterval interval = first.intervals[0];
  const uint64_t final_block = interval.wake_block + 36;
  const uint64_t blocks = final_block + 6;

  tests::TrackPlan plan = starts_plan(env, blocks, 8);
  std::vector<int> background = tests::channel_numbers(plan);
  msl::model::DutyPlan duty = tests::add_bursts(tb, plan, {burst}, {}, blocks);
  const uint64_t off = interval.off_block;
  const uint64_t on = interval.on_block;
  const uint64_t wake = interval.wake_block;
  LateStart in_wake = add_late(plan, 40, off + 2, on);
  LateStart early_in_wake = add_late(plan, 45, off - 4, on);
  LateStart after_wake = add_late(plan, 41, wake - 1, on);
  LateStart early_after_wake = add_late(plan, 42, off - 10, on);
  LateStart settling = add_late(plan, 43, on + 1, wake - 1);
  LateStart behind = add_late(plan, 44, off, wake + 10);
  const std::vector<LateStart> starts = {in_wake, early_in_wake, after_wake, early_after_wake, settling, behind};
  std::printf("Boff %llu Bon %llu W %llu\n", static_cast<unsigned long long>(off), static_cast<unsigned long long>(on),
              static_cast<unsigned long long>(wake));

  // Windows written in OFF, starts placed at the end of WAKE
  tests::add_off_check(plan, interval, background);
  plan.actions.push_back({mid_block(off + 4), [&plan, starts](tb::Env& env) {
                            for (const LateStart& late : starts) env.load_channel(plan.channels[late.run]);
                          }});
  plan.actions.push_back(
      {mid_block(on - 1),
       [&plan, on, in_wake, early_in_wake, after_wake, early_after_wake](tb::Env& env) {
         tb::Tb& tb = env.tb;
         env.fe.run_to(mid_block(on + 1));
         env.axil.set_ready_probability(1.0);
         wait_state(env, msl::model::kPwrWake, 3 * 8 * kSamplesPerBlock, "WAKE");
         start(env, in_wake);
         start(env, early_in_wake);
         uint32_t state = power_state(env);
         tests::require(tb, state == msl::model::kPwrWake, "two starts taken in WAKE, PWR_STATUS reads " + tb::hex(state));
         wait_state(env, msl::model::kPwrOn, 20000, "ON after WAKE");
         start(env, after_wake);
         start(env, early_after_wake);
         uint64_t block = writer_block(env);
         tests::require(tb, block == on, "starts at the end of WAKE in block " + std::to_string(on) + ", writer in " +
                                      std::to_string(block));
         for (const LateStart& late : {in_wake, early_in_wake, after_wake, early_after_wake})
           expect_status(env, plan, late, {MSL_CH_STATE_ACTIVE, MSL_CH_STATE_SLEEPING}, "after its start");
       },
       false});
  for (const LateStart& late : {settling, behind})
    plan.actions.push_back({mid_block(late.writer_block), [&plan, late](tb::Env& env) {
                              start(env, late);
                              uint64_t block = writer_block(env);
                              tests::require(env.tb, block == late.writer_block,
                                      "start of channel " + std::to_string(late.channel) + " in block " +
                                          std::to_string(late.writer_block) + ", writer in " + std::to_string(block));
                              expect_status(env, plan, late, {MSL_CH_STATE_ACTIVE, MSL_CH_STATE_SLEEPING},
                                            "after its start");
                            },
                            false});
  std::vector<int> awake = background;
  for (const LateStart& late : {in_wake, early_in_wake, after_wake, early_after_wake, settling})
    awake.push_back(late.channel);
  add_wake_check(plan, interval, awake);
  tests::add_count_check(plan, duty, burst.enable, final_block);
  plan.actions.push_back({mid_block(final_block), [&plan, starts](tb::Env& env) {
                            for (const LateStart& late : starts) expect_status(env, plan, late, {}, "at the end");
                          }});
  tests::sort_actions(plan);

  plan.check_model = [&](const msl::model::Scenario&, const msl::model::Result& result) {
    for (const LateStart& late : {in_wake, after_wake, settling, behind}) {
      const msl::model::ChannelResult& channel = model_of(result, late);
      tests::require(tb, channel.cause == msl::model::kCauseNone && channel.sleep_blocks == std::vector<uint64_t>{late.start_block} &&
                      records_before(channel, wake) == 0 && channel.records.size() >= 4,
              "channel " + std::to_string(late.channel) + " propagated from its start block and tracking from W");
    }
    for (const LateStart& late : {early_in_wake, early_after_wake}) {
      const msl::model::ChannelResult& channel = model_of(result, late);
      tests::require(tb, channel.cause == msl::model::kCauseNone && channel.sleep_blocks == std::vector<uint64_t>{off},
              "channel " + std::to_string(late.channel) + " asleep at Boff");
    }
    tests::require(tb, records_before(model_of(result, early_after_wake), off) >= 1,
            "a record before Boff from the start taken after WAKE");
    tests::require(tb, behind.start_block + msl::model::kOverrunAge <= behind.writer_block,
            "a start block inside the interval that the writer is 63 blocks past");
  };
  tests::run_track(env, plan, [starts, &duty](msl::model::Scenario& scenario) {
    scenario.sleeps = duty.intervals;
    place_starts(scenario, starts);
  });
}

// Starts taken in OFF with their first block before Boff: one just before Boff, one 62 blocks behind the writer, which
// runs 60 blocks out of the woken ring, one 63 blocks behind, which is overrun at once, and one inside the interval
// beside them. With 66 off blocks the first two would be overrun if they waited for the ring to wake at Bon.
MSL_TEST(duty_start_off_early, 125000, 15625) {
  tb::Tb& tb = env.tb;
  tests::Burst burst;
  burst.enable = 2;
  burst.config.on_blocks = 64;
  burst.config.off_blocks = 66;
  burst.config.wake_blocks = 4;
  burst.clear = burst.enable + burst.config.on_blocks + 4;
  msl::model::DutyPlan first = msl::model::plan_duty(burst.config, {{burst.enable, true}, {burst.clear, false}}, {}, 300);
  tests::require(tb, first.intervals.size() == 1, "one off interval");
  const SleepInterval interval = first.intervals[0];
  const uint64_t final_block = interval.wake_block + 36;
  const uint64_t blocks = final_block + 6;

  tests::TrackPlan plan = starts_plan(env, blocks, 4);
  plan.min_records_per_channel = 0;
  std::vector<int> background = tests::channel_numbers(plan);
  msl::model::DutyPlan duty = tests::add_bursts(tb, plan, {burst}, {}, blocks);
  const uint64_t off = interval.off_block;
  const uint64_t at = off + 2;
  LateStart near = add_late(plan, 50, off - 3, at);
  LateStart oldest = add_late(plan, 51, at - (msl::model::kOverrunAge - 1), at);
  LateStart overrun = add_late(plan, 52, at - msl::model::kOverrunAge, at);
  LateStart inside = add_late(plan, 53, off + 1, at);
  const std::vector<LateStart> starts = {near, oldest, overrun, inside};
  std::printf("Boff %llu Bon %llu W %llu, starts in block %llu\n", static_cast<unsigned long long>(off),
              static_cast<unsigned long long>(interval.on_block), static_cast<unsigned long long>(interval.wake_block),
              static_cast<unsigned long long>(at));

  // Windows written in OFF, then the four starts in one block
  plan.actions.push_back({mid_block(at - 1), [&plan, starts](tb::Env& env) {
                            uint32_t state = power_state(env);
                            tests::require(env.tb, state == msl::model::kPwrOff, "OFF a block after Boff, PWR_STATUS " + tb::hex(state));
                            for (const LateStart& late : starts) env.load_channel(plan.channels[late.run]);
                          }});
  plan.actions.push_back({mid_block(at),
                          [&plan, at, starts, near, oldest, overrun, inside](tb::Env& env) {
                            tb::Tb& tb = env.tb;
                            uint32_t state = power_state(env);
                            tests::require(tb, state == msl::model::kPwrOff, "starts in OFF, PWR_STATUS " + tb::hex(state));
                            for (const LateStart& late : starts) start(env, late);
                            uint64_t block = writer_block(env);
                            tests::require(tb, block == at, "starts in block " + std::to_string(at) + ", writer in " +
                                                         std::to_string(block));
                            for (const LateStart& late : {near, oldest, inside})
                              expect_status(env, plan, late, {MSL_CH_STATE_ACTIVE, MSL_CH_STATE_SLEEPING},
                                            "after its start in OFF");
                            expect_status(env, plan, overrun, {MSL_CH_STATE_IDLE}, "after its start in OFF");
                            state = power_state(env);
                            tb.check(state == msl::model::kPwrOff, "PWR_STATUS " + tb::hex(state) + " after the starts");

                            // The overrun is reported like any other, and cleared for the checks that follow
                            uint64_t stopped = env.axil.read64_ok(MSL_CH_STOPPED_LO);
                            uint32_t irq = env.axil.read_ok(MSL_IRQ_STATUS);
                            tb.check(stopped == (1ull << overrun.channel), "CH_STOPPED " + tb::hex(stopped, 16) +
                                                                                  " after an overrun start");
                            tb.check((irq & MSL_IRQ_CHAN_STOP_MASK) && !(irq & MSL_IRQ_REFUSED_MASK),
                                     "IRQ_STATUS " + tb::hex(irq) + " after an overrun start");
                            env.axil.write_ok(MSL_CH_STOPPED_LO, static_cast<uint32_t>(stopped));
                            env.axil.write_ok(MSL_CH_STOPPED_HI, static_cast<uint32_t>(stopped >> 32));
                            env.axil.write_ok(MSL_IRQ_STATUS, MSL_IRQ_CHAN_STOP_MASK);
                          },
                          false});
  std::vector<int> running = background;
  for (const LateStart& late : {near, oldest, inside}) running.push_back(late.channel);
  tests::add_off_check(plan, interval, running);
  add_wake_check(plan, interval, running);
  tests::add_count_check(plan, duty, burst.enable, final_block);
  plan.actions.push_back({mid_block(final_block), [&plan, starts](tb::Env& env) {
                            for (const LateStart& late : starts) expect_status(env, plan, late, {}, "at the end");
                          }});
  tests::sort_actions(plan);

  plan.check_model = [&](const msl::model::Scenario&, const msl::model::Result& result) {
    for (const LateStart& late : {near, oldest}) {
      const msl::model::ChannelResult& channel = model_of(result, late);
      tests::require(tb, channel.cause == msl::model::kCauseNone && channel.sleep_blocks == std::vector<uint64_t>{off},
              "channel " + std::to_string(late.channel) + " runs its blocks before Boff and sleeps there");
    }
    for (const msl::model::ChannelResult& channel : result.channels)
      tests::require(tb, channel.cause == msl::model::kCauseOverrun || channel.records.size() >= 4,
              "four records or more from channel " + std::to_string(channel.channel));
    tests::require(tb, records_before(model_of(result, oldest), off) >= 6, "records before Boff from the oldest start");
    tests::require(tb, model_of(result, overrun).cause == msl::model::kCauseOverrun && model_of(result, overrun).records.empty(),
            "the start 63 blocks behind overrun at once");
    tests::require(tb, model_of(result, inside).sleep_blocks == std::vector<uint64_t>{inside.start_block},
            "the start inside the interval propagated from its start block");
  };
  tests::run_track(env, plan, [starts, &duty](msl::model::Scenario& scenario) {
    scenario.sleeps = duty.intervals;
    place_starts(scenario, starts);
  });
}
