// Duty-cycled tracking, latch guard, power registers and use case 4
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <set>
#include <utility>

#include "loops.h"
#include "msl_data.h"
#include "power.h"

using tests::mid_block;
using tests::track_word;

namespace {

using msl::model::DutyConfig;
using msl::model::DutyOutcome;
using msl::model::DutyPlan;
using msl::model::DutyWrite;
using msl::model::kSamplesPerBlock;
using tests::kPwrStatus;

int plus_value(tb::Env& env, const char* name, int fallback) {
  std::string prefix = std::string(name) + "=";
  const char* match = env.tb.top()->contextp()->commandArgsPlusMatch(prefix.c_str());
  if (!match || !*match) return fallback;
  return std::atoi(match + prefix.size() + 1);
}

// Twelve closed-loop channels on six satellites, 2-bit complex at 8 MHz
tests::TrackPlan twelve_channels(tb::Env& env, uint64_t blocks) {
  tests::TrackPlan plan;
  plan.synth.format = msl::synth::Format::kComplex2;
  plan.synth.sample_rate_hz = 8e6;
  plan.synth.seed = env.tb.options().seed + 400;
  for (int prn : {2, 7, 12, 18, 24, 31})
    plan.synth.satellites.push_back(
        tests::loop_satellite(prn, 90.0 * prn + 0.4, 230.0 * prn - 3100.0, 46.0, 0.07 * prn));
  plan.samples = blocks * kSamplesPerBlock;
  for (int channel = 0; channel < 12; channel++) {
    const msl::synth::Satellite& source = plan.synth.satellites[channel % 6];
    plan.channels.push_back(tests::closed_channel(channel * 5, plan.synth, source, 2, track_word(7, 1, 0),
                                                  0.04 * (channel % 3) - 0.04, 6.0 * (channel % 4) - 9.0));
  }
  plan.ring_size_log2 = 8;
  return plan;
}

msl::model::LoopRegisters fll_profiles() {
  tests::LoopGains gains;
  gains.kf = 12.0;
  gains.handoff_start_ms = 40;
  gains.handoff_wake_ms = 20;
  msl::model::LoopRegisters registers;
  registers.profiles.fill(gains.profile());
  return registers;
}

// Reads PWR_STATUS back to back until it shows `until`, and returns the states in the order seen
std::vector<uint32_t> watch_states(tb::Env& env, uint32_t until, uint64_t limit_cycles) {
  env.axil.set_ready_probability(1.0);
  std::vector<uint32_t> seen;
  uint64_t end = env.tb.core_cycles() + limit_cycles;
  while (env.tb.core_cycles() < end) {
    uint32_t state = env.axil.read_ok(kPwrStatus) & 3;
    if (seen.empty() || seen.back() != state) seen.push_back(state);
    if (state == until) break;
  }
  env.axil.set_ready_probability(0.7);
  return seen;
}

std::string states_text(const std::vector<uint32_t>& states) {
  std::string text;
  for (uint32_t state : states) text += std::string(text.empty() ? "" : " ") + tests::state_name(state);
  return text;
}

// Every channel of the plan in one state
void expect_channel_state(tb::Env& env, const tests::TrackPlan& plan, uint32_t state, const std::string& where) {
  for (const tb::ChannelSetup& setup : plan.channels) {
    uint32_t status = env.channel_status(setup.channel);
    env.tb.check((status & MSL_CH_STATUS_STATE_MASK) == state, "channel " + std::to_string(setup.channel) + " " +
                                                                   where + ": CH_STATUS " + tb::hex(status));
  }
}

// Off interval checks: mid-OFF and after the wake, placed as drained pauses
void add_interval_checks(tests::TrackPlan& plan, const msl::model::SleepInterval& interval, bool irq_expected) {
  plan.actions.push_back({mid_block(interval.off_block + 2), [interval, &plan](tb::Env& env) {
                            std::string where = "in the off interval from block " + std::to_string(interval.off_block);
                            uint32_t state = env.axil.read_ok(kPwrStatus);
                            env.tb.check(state == msl::model::kPwrOff, where + ": PWR_STATUS " + tb::hex(state));
                            uint32_t off_block = env.axil.read_ok(tests::kPwrOffBlock);
                            uint32_t wake_block = env.axil.read_ok(tests::kPwrWakeBlock);
                            env.tb.check(off_block == interval.off_block && wake_block == interval.wake_block,
                                         where + ": PWR_OFF_BLOCK " + std::to_string(off_block) + " PWR_WAKE_BLOCK " +
                                             std::to_string(wake_block) + ", model " +
                                             std::to_string(interval.off_block) + " and " +
                                             std::to_string(interval.wake_block));
                            uint32_t irq = env.axil.read_ok(MSL_IRQ_STATUS);
                            env.tb.check(!(irq & tests::kIrqWake), where + ": IRQ_STATUS.WAKE before the wake");
                            expect_channel_state(env, plan, MSL_CH_STATE_SLEEPING, where);
                          }});
  plan.actions.push_back({mid_block(interval.wake_block + 1), [interval, irq_expected, &plan](tb::Env& env) {
                            std::string where = "after the wake at block " + std::to_string(interval.wake_block);
                            uint32_t state = env.axil.read_ok(kPwrStatus);
                            env.tb.check(state == msl::model::kPwrOn, where + ": PWR_STATUS " + tb::hex(state));
                            uint32_t irq = env.axil.read_ok(MSL_IRQ_STATUS);
                            env.tb.check(irq & tests::kIrqWake, where + ": IRQ_STATUS.WAKE not set " + tb::hex(irq));
                            if (irq_expected)
                              env.tb.check(env.tb.top()->irq_o == 1, where + ": irq_o low with WAKE enabled");
                            env.axil.write_ok(MSL_IRQ_STATUS, tests::kIrqWake);
                            env.tb.run_core_cycles(4);
                            irq = env.axil.read_ok(MSL_IRQ_STATUS);
                            env.tb.check(!(irq & tests::kIrqWake), where + ": IRQ_STATUS.WAKE survives W1C");
                            expect_channel_state(env, plan, MSL_CH_STATE_ACTIVE, where);
                          }});
}

// Measurement and navigation rings beside the epoch ring of run_track, with data extraction on
struct SideRings {
  msl::model::DataConfig data;
  std::unique_ptr<tb::RingReader> meas_ring;
  std::unique_ptr<tb::RingReader> nav_ring;
  std::unique_ptr<tb::RecordChecker> meas;
  std::unique_ptr<tb::RecordChecker> nav;
  size_t meas_expected = 0;
  size_t nav_expected = 0;
  std::map<const msl::model::ChannelRun*, msl::model::DataChannel> feed;

  // Bit sync from the data-extraction model into the loop model, as the design couples them
  void couple(msl::model::FixedLoops& loops) {
    loops.bit_sync = [this](const msl::model::ChannelRun& run, const msl::model::EpochRecord& record,
                            msl::model::LoopBitSync* report) {
      auto found = feed.try_emplace(&run, data).first;
      msl::model::DataStep step = found->second.push(record);
      if (!step.report_valid) return false;
      report->generation = step.report.generation;
      report->epoch = step.report.epoch;
      report->edge = step.report.edge_pos;
      return true;
    };
  }

  void setup(tb::Env& env, const tests::TrackPlan& plan, const msl::model::MeasConfig& meas_config) {
    meas = std::make_unique<tb::RecordChecker>(env.tb, "meas", tests_meas_fields(), 8);
    nav = std::make_unique<tb::RecordChecker>(env.tb, "nav", nav_fields(), 8);
    const uint64_t complete = (plan.pins.size() - 64) / kSamplesPerBlock * kSamplesPerBlock;
    for (const msl::model::ChannelResult& channel : plan.result->channels) {
      msl::model::DataRun steps = msl::model::run_data(data, channel);
      size_t marker = 0;
      for (size_t index = 0; index < channel.records.size(); index++) {
        const msl::model::EpochRecord& record = channel.records[index];
        if (!record.latch_marker || marker >= channel.meas_records.size()) continue;
        bool needed = record.post_sample + kSamplesPerBlock <= complete;
        meas->expect(channel.channel, msl::model::encode_meas_record(channel.meas_records[marker], steps.steps[index].status),
                     needed);
        meas_expected += needed;
        marker++;
      }
      for (const msl::model::NavRecord& record : steps.nav) {
        bool needed = record.post_sample + kSamplesPerBlock <= complete;
        nav->expect(channel.channel, msl::model::encode_nav_record(record), needed);
        nav_expected += needed;
      }
    }
    meas_ring = std::make_unique<tb::RingReader>(env.tb, env.axil, env.memory, MSL_RING_MEAS);
    nav_ring = std::make_unique<tb::RingReader>(env.tb, env.axil, env.memory, MSL_RING_NAV);
    meas_ring->configure(0x21'0000'0000ull, 6);
    nav_ring->configure(0x21'0010'0000ull, 8);
    tb::RecordChecker* meas_checker = meas.get();
    tb::RecordChecker* nav_checker = nav.get();
    meas_ring->on_record = [meas_checker](const msl::model::RecordImage& image) { meas_checker->seen(image); };
    nav_ring->on_record = [nav_checker](const msl::model::RecordImage& image) { nav_checker->seen(image); };
    env.axil.write_ok(MSL_DE_BIT_SYNC, data.bit_sync());
    env.axil.write_ok(MSL_DE_CTRL, data.ctrl());
    if (meas_config.enable) {
      env.axil.write_ok(MSL_MEAS_PERIOD_INT, meas_config.period_int);
      env.axil.write_ok(MSL_MEAS_PERIOD_FRAC, meas_config.period_frac);
      env.axil.write_ok(MSL_MEAS_FIRST_LO, static_cast<uint32_t>(meas_config.first));
      env.axil.write_ok(MSL_MEAS_FIRST_HI, static_cast<uint32_t>(meas_config.first >> 32));
      env.axil.write_ok(MSL_MEAS_CTRL, MSL_MEAS_CTRL_ENABLE_MASK);
    }
  }

  void finish(tb::Env& env) {
    if (!meas_ring) env.tb.fail("measurement and navigation rings were never configured");
    meas_ring->poll();
    nav_ring->poll();
    meas->finish();
    nav->finish();
    env.tb.check(meas->matched() >= meas_expected, "measurement records matched " + std::to_string(meas->matched()) +
                                                       " of " + std::to_string(meas_expected));
    env.tb.check(nav->matched() >= nav_expected, "navigation records matched " + std::to_string(nav->matched()) + " of " +
                                                     std::to_string(nav_expected));
    for (unsigned ring : {MSL_RING_MEAS, MSL_RING_NAV}) {
      uint32_t drops = env.axil.read_ok(MSL_RING_DROPS(ring));
      env.tb.check(drops == 0, "RING_DROPS(" + std::to_string(ring) + ") = " + std::to_string(drops));
    }
    std::printf("%llu measurement and %llu navigation records matched\n",
                static_cast<unsigned long long>(meas->matched()), static_cast<unsigned long long>(nav->matched()));
  }

  // Field tables of the data-extraction tests, repeated here so this file needs no second copy of data.h
  static const std::vector<tb::RecordField>& tests_meas_fields() {
    static std::vector<tb::RecordField> fields;
    if (!fields.empty()) return fields;
    for (const tb::RecordField& field : tb::kMeasFields)
      if (field.beat < 6) fields.push_back(field);
    fields.insert(fields.end(), {{"BIT_COUNT", 6, 0, 16},
                                 {"BIT_EPOCH", 6, 16, 5},
                                 {"reserved 6[23:21]", 6, 21, 3},
                                 {"BIT_SYNC", 6, 24, 1},
                                 {"FRAME_SYNC", 6, 25, 1},
                                 {"INVERTED", 6, 26, 1},
                                 {"reserved 6[63:27]", 6, 27, 37},
                                 {"TOW", 7, 0, 17},
                                 {"reserved 7[63:17]", 7, 17, 47}});
    return fields;
  }
  static const std::vector<tb::RecordField>& nav_fields() {
    static const std::vector<tb::RecordField> fields = {
        {"type", 0, 0, 8},       {"channel", 0, 8, 6},     {"generation", 0, 16, 2}, {"bit sync", 0, 18, 1},
        {"frame sync", 0, 19, 1}, {"inverted", 0, 20, 1},   {"bit count", 0, 24, 7},  {"first epoch", 0, 32, 16},
        {"bits", 1, 0, 64},       {"TOW", 2, 0, 17},        {"beat 3", 3, 0, 64},     {"beat 4", 4, 0, 64},
        {"beat 5", 5, 0, 64},     {"beat 6", 6, 0, 64},     {"beat 7", 7, 0, 64},
    };
    return fields;
  }
};

// The first interval is watched cycle by cycle, so that every state shows in PWR_STATUS. Records of the last
// blocks before Boff still pass the loop engine, data extraction and the DMA writer while the sequencer is in
// SLEEP, and OFF must wait for them: every burst has its write response before PWR_STATUS first reads OFF, and
// none starts until the sequencer has left OFF.
void add_state_watch(tests::TrackPlan& plan, const msl::model::SleepInterval& interval) {
  struct Watch {
    std::vector<tb::AxiBurst> bursts;
    uint64_t first_sleep = 0;  // core cycle of the first read showing SLEEP
    uint64_t first_off = 0;    // and of the first read showing OFF
  };
  auto watch = std::make_shared<Watch>();
  plan.actions.push_back({interval.off_block * kSamplesPerBlock - 700,
                          [interval, watch](tb::Env& env) {
                            env.memory.on_complete = [watch](const tb::AxiBurst& burst) {
                              watch->bursts.push_back(burst);
                            };
                            env.fe.run_to(mid_block(interval.off_block + 1));
                            std::vector<uint32_t> seen;
                            env.axil.set_ready_probability(1.0);
                            uint64_t end = env.tb.core_cycles() + 200000;
                            while (env.tb.core_cycles() < end) {
                              uint32_t state = env.axil.read_ok(kPwrStatus) & 3;
                              if (seen.empty() || seen.back() != state) seen.push_back(state);
                              if (state == msl::model::kPwrSleep && !watch->first_sleep)
                                watch->first_sleep = env.tb.core_cycles();
                              if (state == msl::model::kPwrOff) {
                                watch->first_off = env.tb.core_cycles();
                                break;
                              }
                            }
                            env.axil.set_ready_probability(0.7);
                            std::printf("PWR_STATUS around Boff %llu: %s\n",
                                        static_cast<unsigned long long>(interval.off_block), states_text(seen).c_str());
                            env.tb.check(seen == std::vector<uint32_t>({0, 1, 2}),
                                         "PWR_STATUS around Boff went " + states_text(seen) + ", expected ON SLEEP OFF");
                          },
                          false});
  plan.actions.push_back({interval.on_block * kSamplesPerBlock - 700,
                          [interval, watch](tb::Env& env) {
                            size_t in_sleep = 0;
                            for (const tb::AxiBurst& burst : watch->bursts) {
                              in_sleep += burst.b_cycle > watch->first_sleep && burst.b_cycle <= watch->first_off;
                              env.tb.check(burst.b_cycle <= watch->first_off,
                                           "burst to " + tb::hex(burst.address, 10) + " accepted at core cycle " +
                                               std::to_string(burst.aw_cycle) + " answered at " +
                                               std::to_string(burst.b_cycle) + ", after PWR_STATUS read OFF at " +
                                               std::to_string(watch->first_off));
                            }
                            std::printf("%zu bursts answered while PWR_STATUS read SLEEP, the last %llu cycles before "
                                        "it read OFF\n",
                                        in_sleep,
                                        static_cast<unsigned long long>(
                                            watch->bursts.empty() ? 0 : watch->first_off - watch->bursts.back().b_cycle));
                            env.tb.check(in_sleep > 0, "no record was written while the sequencer was in SLEEP, so "
                                                       "the wait for the DMA writer is not shown");
                            env.memory.on_complete = nullptr;
                            env.fe.run_to(mid_block(interval.on_block + 1));
                            std::vector<uint32_t> seen = watch_states(env, msl::model::kPwrOn, 200000);
                            std::printf("PWR_STATUS around Bon %llu: %s\n",
                                        static_cast<unsigned long long>(interval.on_block), states_text(seen).c_str());
                            env.tb.check(seen == std::vector<uint32_t>({2, 3, 0}),
                                         "PWR_STATUS around Bon went " + states_text(seen) + ", expected OFF WAKE ON");
                          },
                          false});
}

// With the measurement gate open on every cycle, its count equals the core count at its read. Two reads in a row
// are answered the same number of cycles apart, so that is the core count read just before it plus the cycles
// between the two answers. Low halves only, the runs are far shorter than 2^32 cycles.
void check_meas_always_open(tb::Env& env) {
  const uint32_t core = env.axil.read_ok(tests::pwr_count_lo(0));
  const uint64_t core_answer = env.tb.core_cycles();
  const uint32_t meas = env.axil.read_ok(tests::pwr_count_lo(5));
  const uint32_t expected = core + static_cast<uint32_t>(env.tb.core_cycles() - core_answer);
  env.tb.check(meas == expected, "measurement clock enabled on " + std::to_string(meas) +
                                     " cycles since the statistics clear, the core ran " + std::to_string(expected));
}

}  // namespace

// Twelve closed-loop channels through three off intervals, one of them cut by a latch and one candidate skipped,
// with the core at 450 MHz
MSL_TEST(duty_12ch, 125000, 2222) {
  tb::Tb& tb = env.tb;
  DutyConfig config;
  config.on_blocks = 12;
  config.off_blocks = 8;
  config.wake_blocks = 2;
  config.guard = 18432;
  const uint64_t enable_block = 4;
  msl::model::MeasConfig meas;
  meas.enable = true;
  meas.first = 64 * kSamplesPerBlock + 512;
  meas.period_int = 400000;

  DutyPlan duty = msl::model::plan_duty(config, {{enable_block, true}}, meas, 400);
  if (duty.intervals.size() < 3) tb.fail("model gives fewer than three off intervals");
  const uint64_t last_wake = duty.intervals[2].wake_block;
  const uint64_t final_block = last_wake + 3;
  const uint64_t blocks = final_block + 3;
  duty = msl::model::plan_duty(config, {{enable_block, true}}, meas, blocks);
  tests::print_plan(duty);
  bool cut = false;
  bool skipped = false;
  for (const msl::model::DutyDecision& decision : duty.decisions) {
    cut |= decision.outcome == DutyOutcome::kCut;
    skipped |= decision.outcome == DutyOutcome::kSkipped;
  }
  tb.check(cut && skipped, "the latch neither cuts an interval nor skips a candidate in the model");
  tb.check(duty.timing_dependent.empty(), "a decision depends on timing in the model");

  // The latch watch holds the measurement gate open from the statistics clear to the end
  constexpr uint64_t kWatchLead = 68 * kSamplesPerBlock;
  tb.check(meas.first < enable_block * kSamplesPerBlock + kWatchLead &&
               meas.first + msl::model::kLatchAdvanceSamples > blocks * kSamplesPerBlock,
           "the writer leaves the latch watch window during the run");

  tests::TrackPlan plan = twelve_channels(env, blocks);
  plan.min_records_per_channel = 8;
  auto rings = std::make_shared<SideRings>();
  rings->data.enable = true;
  plan.setup = [rings, meas, &plan](tb::Env& env) {
    rings->setup(env, plan, meas);
    env.axil.write_ok(MSL_IRQ_ENABLE, tests::kIrqWake);
  };

  // Statistics cleared and the sequencer enabled with the writer in the enable block
  plan.actions.push_back({mid_block(enable_block), [config](tb::Env& env) {
                            tests::write_duty_config(env, config);
                            env.axil.write_ok(tests::kPwrCtrl, tests::kDutyEnable | tests::kStatsClear);
                            uint32_t control = env.axil.read_ok(tests::kPwrCtrl);
                            env.tb.check(control == tests::kDutyEnable, "PWR_CTRL reads " + tb::hex(control));
                          }});
  add_state_watch(plan, duty.intervals[0]);
  for (const msl::model::SleepInterval& interval : duty.intervals)
    if (interval.wake_block + 2 < blocks) add_interval_checks(plan, interval, true);

  // Statistics against the model and the lane share of use case 4
  plan.actions.push_back({mid_block(final_block), [&duty, enable_block, final_block, &plan](tb::Env& env) {
                            tests::PwrCounters counters = tests::read_pwr_counters(env);
                            tests::print_shares("duty_12ch", counters);
                            tests::check_shares(env.tb, "duty_12ch", counters);
                            check_meas_always_open(env);
                            uint64_t started = final_block - enable_block;
                            uint64_t off = duty.off_blocks_between(enable_block, final_block);
                            env.tb.check(counters.on_blocks + counters.off_blocks == started && counters.off_blocks == off,
                                         "PWR_ON_COUNT " + std::to_string(counters.on_blocks) + " PWR_OFF_COUNT " +
                                             std::to_string(counters.off_blocks) + ", model " +
                                             std::to_string(started - off) + " and " + std::to_string(off));
                            double lane = 100.0 * counters.share(1);
                            std::printf("duty_12ch lane %.2f %%\n", lane);
                            env.tb.check(counters.cycles[1] > 0 && lane <= 3.0, "lane enabled on more than 3 % of cycles");
                            expect_channel_state(env, plan, MSL_CH_STATE_ACTIVE, "at the end");
                            uint64_t stopped = env.axil.read64_ok(MSL_CH_STOPPED_LO);
                            env.tb.check(stopped == 0, "CH_STOPPED " + tb::hex(stopped, 16));
                          }});
  tests::sort_actions(plan);

  tests::run_loops(env, plan, fll_profiles(),
                   [&duty, meas](msl::model::Scenario& scenario) {
                     scenario.sleeps = duty.intervals;
                     scenario.meas = meas;
                   },
                   [rings](msl::model::FixedLoops& loops) { rings->couple(loops); });
  rings->finish(env);
  uint32_t irq = env.axil.read_ok(MSL_IRQ_STATUS);
  tb.check(!(irq & (MSL_IRQ_CHAN_STOP_MASK | MSL_IRQ_STREAM_BREAK_MASK)), "IRQ_STATUS " + tb::hex(irq));
}

// Latches at the start, in the middle and at the end of the guarded window of a candidate, and a latch whose
// successor S' lies in the window of the reset guard. Each case is its own burst of DUTY_ENABLE.
MSL_TEST(duty_latch, 125000, 41666) {
  tb::Tb& tb = env.tb;
  const uint32_t small_guard = 20480;
  const uint32_t large_guard = 65536;
  DutyConfig config;
  config.on_blocks = 12;
  config.off_blocks = 8;
  config.wake_blocks = 2;
  const uint64_t span = config.off_blocks + config.wake_blocks;

  msl::model::MeasConfig meas;
  meas.enable = true;
  meas.first = 40 * kSamplesPerBlock + 512;
  meas.period_int = 129 * kSamplesPerBlock;
  auto latch = [&meas](uint64_t k) { return msl::model::latch_sample(meas, k); };

  // Candidate of each case from its latch
  struct Case {
    const char* name;
    uint32_t guard;
    uint64_t candidate;
  };
  const Case cases[] = {
      {"start", small_guard, (latch(0) + small_guard) / kSamplesPerBlock},
      {"middle", small_guard, latch(1) / kSamplesPerBlock - span / 2},
      {"end", small_guard, (latch(2) - small_guard) / kSamplesPerBlock + 1 - span},
      {"next latch", large_guard, (latch(3) + large_guard + 512) / kSamplesPerBlock},
  };
  DutyPlan duty;
  tests::TrackPlan plan;
  std::vector<std::pair<uint64_t, uint64_t>> bursts;
  for (const Case& test_case : cases) {
    DutyConfig segment = config;
    segment.guard = test_case.guard;
    uint64_t enable = test_case.candidate - config.on_blocks;
    uint64_t clear = test_case.candidate + 30;
    bursts.push_back({enable, clear});
    DutyPlan part = msl::model::plan_duty(segment, {{enable, true}, {clear, false}}, meas, clear + 40);
    std::printf("case %s: candidate %llu\n", test_case.name, static_cast<unsigned long long>(test_case.candidate));
    tests::print_plan(part);
    tb.check(part.timing_dependent.empty(), std::string("case ") + test_case.name + " depends on timing in the model");
    duty.decisions.insert(duty.decisions.end(), part.decisions.begin(), part.decisions.end());
    duty.intervals.insert(duty.intervals.end(), part.intervals.begin(), part.intervals.end());
    uint32_t guard = test_case.guard;
    plan.actions.push_back({mid_block(enable), [guard, config](tb::Env& env) {
                              DutyConfig written = config;
                              written.guard = guard;
                              tests::write_duty_config(env, written);
                              env.axil.write_ok(tests::kPwrCtrl, tests::kDutyEnable);
                            }});
    plan.actions.push_back({mid_block(clear), [](tb::Env& env) { env.axil.write_ok(tests::kPwrCtrl, 0); }});
  }

  // The cases must come out as planned
  auto decision_at = [&duty](uint64_t candidate) -> const msl::model::DutyDecision* {
    for (const msl::model::DutyDecision& decision : duty.decisions)
      if (decision.candidate == candidate) return &decision;
    return nullptr;
  };
  const msl::model::DutyDecision* start = decision_at(cases[0].candidate);
  const msl::model::DutyDecision* start_next = decision_at(cases[0].candidate + 1);
  const msl::model::DutyDecision* middle = decision_at(cases[1].candidate);
  const msl::model::DutyDecision* end = decision_at(cases[2].candidate);
  const msl::model::DutyDecision* next = decision_at(cases[3].candidate);
  tb.check(start && start->outcome == DutyOutcome::kSkipped && start_next && start_next->outcome == DutyOutcome::kTaken,
           "a latch at the start of the window does not postpone the interval by one block");
  tb.check(middle && middle->outcome == DutyOutcome::kSkipped, "a latch in the middle does not skip the candidate");
  tb.check(end && end->outcome == DutyOutcome::kCut && end->wake_block + 1 == end->candidate + span,
           "a latch at the end does not cut one block");
  tb.check(next && next->outcome == DutyOutcome::kSkipped && next->latch == latch(4),
           "the next latch S' is not the one checked");

  const uint64_t blocks = bursts.back().second + 4;
  plan.synth.format = msl::synth::Format::kComplex2;
  plan.synth.sample_rate_hz = 8e6;
  plan.synth.seed = tb.options().seed + 410;
  for (int prn : {5, 13, 21})
    plan.synth.satellites.push_back(tests::loop_satellite(prn, 70.0 * prn + 0.2, 180.0 * prn - 2000.0, 47.0, 0.1 * prn));
  plan.samples = blocks * kSamplesPerBlock;
  for (int channel = 0; channel < 6; channel++)
    plan.channels.push_back(tests::closed_channel(10 + 9 * channel, plan.synth, plan.synth.satellites[channel % 3], 2 + channel % 2,
                                                  track_word(7, 1, 0), 0.05, 5.0 * channel - 12.0));
  plan.ring_size_log2 = 8;
  plan.min_records_per_channel = 20;

  // Measurement records field for field, and each latch completes on time
  auto state = std::make_shared<SideRings>();
  plan.setup = [state, meas, &plan](tb::Env& env) { state->setup(env, plan, meas); };
  for (uint64_t k = 0; k < 4; k++) {
    uint64_t sample = latch(k);
    uint64_t following = latch(k + 1);
    plan.actions.push_back({sample + msl::model::kLatchAdvanceSamples - 2048, [k, sample](tb::Env& env) {
                              uint64_t next = env.axil.read64_ok(MSL_MEAS_NEXT_LO);
                              env.tb.check(next == sample, "before latch " + std::to_string(k) + " advances: MEAS_NEXT " +
                                                               std::to_string(next));
                            }});
    plan.actions.push_back({sample + msl::model::kLatchAdvanceSamples + 4096, [k, following, state, &plan](tb::Env& env) {
                              std::string where = "after latch " + std::to_string(k) + " advances: ";
                              uint64_t next = env.axil.read64_ok(MSL_MEAS_NEXT_LO);
                              env.tb.check(next == following, where + "MEAS_NEXT " + std::to_string(next));
                              uint32_t status = env.axil.read_ok(MSL_MEAS_STATUS);
                              uint32_t expected = static_cast<uint32_t>(k) |
                                                  static_cast<uint32_t>(plan.channels.size()) << MSL_MEAS_STATUS_COUNT_SHIFT;
                              env.tb.check(status == expected, where + "MEAS_STATUS " + tb::hex(status) + ", expected " +
                                                                   tb::hex(expected));
                              state->meas_ring->poll();
                            }});
  }
  for (const msl::model::SleepInterval& interval : duty.intervals) add_interval_checks(plan, interval, false);
  tests::sort_actions(plan);

  tests::run_loops(env, plan, fll_profiles(), [&duty, meas](msl::model::Scenario& scenario) {
    scenario.sleeps = duty.intervals;
    scenario.meas = meas;
  });
  state->finish(env);
  size_t expected = 4 * plan.channels.size();
  tb.check(state->meas_expected == expected, "model gives " + std::to_string(state->meas_expected) +
                                                 " measurement records, expected one per channel and latch");
}

// Cell counts from make synth UNIT=msl_host, msl_host_chan, msl_fe_stats and msl_pwr. The host without its
// channel windows is the difference of the first two runs.
constexpr double kHostCells = 134598.0;
constexpr double kHostChanCells = 128492.0;
constexpr double kFeStatsCells = 2984.0;
constexpr double kPwrCells = 12009.0;

// Use case 4: twelve channels at 8 MHz complex with the core at 450 MHz, first tracking continuously and then
// duty-cycled. +full=1 runs the reset on, off and wake times instead of a tenth of them. The gate-level power run
// sets other times with +on_blocks, +off_blocks, +wake_blocks and +enable_block, and +saif_blocks=N writes the
// switching activity of four windows as SAIF: N blocks of continuous tracking, and the whole off, wake and on
// parts of one period from the first Boff. The stimulus then runs on to the next Boff, so the statistics read at the
// end of the duty-cycled part falls inside the on window and is made without draining.
MSL_TEST(uc4_power, 125000, 2222) {
  tb::Tb& tb = env.tb;
  const bool full = plus_value(env, "full", 0) != 0;
  DutyConfig config;
  if (!full) {
    config.on_blocks = 5;
    config.off_blocks = 44;
    config.wake_blocks = 1;
  }
  config.on_blocks = static_cast<uint32_t>(plus_value(env, "on_blocks", static_cast<int>(config.on_blocks)));
  config.off_blocks = static_cast<uint32_t>(plus_value(env, "off_blocks", static_cast<int>(config.off_blocks)));
  config.wake_blocks = static_cast<uint32_t>(plus_value(env, "wake_blocks", static_cast<int>(config.wake_blocks)));
  const uint64_t period = config.on_blocks + config.off_blocks + config.wake_blocks;
  const uint64_t continuous_from = 4;
  const uint64_t enable_block = static_cast<uint64_t>(plus_value(env, "enable_block", 16));
  const uint64_t saif_blocks = static_cast<uint64_t>(plus_value(env, "saif_blocks", 0));
  const uint64_t duty_from = enable_block + config.on_blocks / 2;
  const uint64_t duty_to = duty_from + period;

  msl::model::MeasConfig meas;
  const uint64_t stimulus_blocks = duty_to + (saif_blocks > 0 ? config.on_blocks : 0) + 3;
  DutyPlan duty = msl::model::plan_duty(config, {{enable_block, true}}, meas, stimulus_blocks);
  tests::print_plan(duty);
  tb.check(duty.off_blocks_between(duty_from, duty_to) == config.off_blocks, "model window holds no whole period");

  tests::TrackPlan plan = twelve_channels(env, stimulus_blocks);
  plan.min_records_per_channel = 2;

  plan.gap = 0.02;

  // Watchdog across an off interval
  // No record is posted from the last one before Boff to the first after W. Either end can be a whole prompt epoch
  // away from the interval, and the record leaves only after the block that holds its boundary, so we allow two
  // epochs and three blocks beyond W - Boff. A block takes longer than 1,024 sample periods because the driver
  // leaves gaps in the stream, so the core cycles per block are counted with the gap probability.
  const double epoch_blocks = std::ceil(plan.synth.sample_rate_hz * 1e-3 / kSamplesPerBlock);
  const double block_cycles = std::ceil(kSamplesPerBlock * static_cast<double>(tb.fe_clock().period_ps) /
                                        static_cast<double>(tb.core_clock().period_ps) / (1.0 - plan.gap));
  const double quiet_blocks = config.off_blocks + config.wake_blocks + 2.0 * epoch_blocks + 3.0;
  tb.set_watchdog(std::max<uint64_t>(tb.options().watchdog_cycles, static_cast<uint64_t>(quiet_blocks * block_cycles)));
  auto continuous = std::make_shared<tests::PwrCounters>();
  plan.actions.push_back({mid_block(continuous_from), [](tb::Env& env) {
                            env.axil.write_ok(tests::kPwrCtrl, tests::kStatsClear);
                          }});
  plan.actions.push_back({mid_block(enable_block), [continuous, config](tb::Env& env) {
                            *continuous = tests::read_pwr_counters(env);
                            tests::write_duty_config(env, config);
                            env.axil.write_ok(tests::kPwrCtrl, tests::kDutyEnable);
                          }});
  plan.actions.push_back({mid_block(duty_from), [](tb::Env& env) {
                            env.axil.write_ok(tests::kPwrCtrl, tests::kDutyEnable | tests::kStatsClear);
                          }});
  const bool drain_at_end = saif_blocks == 0;
  plan.actions.push_back({mid_block(duty_to), [continuous, config, &duty, duty_from, duty_to](tb::Env& env) {
                            tests::PwrCounters cycled = tests::read_pwr_counters(env);
                            tests::print_shares("uc4 continuous", *continuous);
                            tests::print_shares("uc4 duty", cycled);
                            tests::check_shares(env.tb, "uc4 continuous", *continuous);
                            tests::check_shares(env.tb, "uc4 duty", cycled);
                            double lane_continuous = 100.0 * continuous->share(1);
                            double lane_duty = 100.0 * cycled.share(1);
                            std::printf("uc4 continuous lane %.2f %%\n", lane_continuous);
                            std::printf("uc4 duty lane %.2f %%\n", lane_duty);
                            env.tb.check(continuous->cycles[1] > 0 && lane_continuous <= 3.0,
                                         "continuous tracking: lane enabled on more than 3 % of cycles");
                            env.tb.check(cycled.cycles[1] > 0 && lane_duty <= 3.0,
                                         "duty-cycled tracking: lane enabled on more than 3 % of cycles");
                            env.tb.check(cycled.off_blocks == duty.off_blocks_between(duty_from, duty_to) &&
                                             cycled.on_blocks + cycled.off_blocks == duty_to - duty_from,
                                         "PWR_ON_COUNT " + std::to_string(cycled.on_blocks) + " PWR_OFF_COUNT " +
                                             std::to_string(cycled.off_blocks));

                            // Power estimate: always-clocked parts weigh their synthesized cell count on every
                            // cycle, gated units their cell count times the share of cycles they were enabled. The
                            // front-end port's core side, FIFO read logic and synchronizers, stays always clocked.
                            // The host outside its channel windows and the power controller are gated but have no
                            // PWR_COUNT counter, so the estimate is given with them taken as always shut and as
                            // always open.
                            const double always = 9115.0;
                            const double uncounted = (kHostCells - kHostChanCells) + kPwrCells;
                            const double gated[tests::kPwrUnits] = {0.0,     51738.0, 341314.0, 282455.0,
                                                                    25614.0, 7363.0,  51426.0,  66436.0,
                                                                    1522.0,  kFeStatsCells, kHostChanCells};
                            double load = 0.0;
                            double cycled_load = 0.0;
                            for (int unit = 1; unit < tests::kPwrUnits; unit++) {
                              load += gated[unit] * continuous->share(unit);
                              cycled_load += gated[unit] * cycled.share(unit);
                            }
                            double on_share = static_cast<double>(cycled.on_blocks) /
                                              static_cast<double>(cycled.on_blocks + cycled.off_blocks);
                            const std::pair<const char*, double> bounds[] = {{"shut", always},
                                                                             {"open", always + uncounted}};
                            for (const auto& [state, fixed] : bounds) {
                              double share_fixed = fixed / (fixed + load);
                              double estimate = share_fixed + (1.0 - share_fixed) * on_share;
                              std::printf("uc4 estimate, host and power controller %s: F + (1 - F) x D = %.4f + %.4f x "
                                          "%.4f = %.1f %% of continuous dynamic power (cell-count weighting, an estimate "
                                          "and not a power analysis)\n",
                                          state, share_fixed, 1.0 - share_fixed, on_share, 100.0 * estimate);
                              std::printf("uc4 weighted enable load, host and power controller %s, duty over continuous: "
                                          "%.1f %%\n",
                                          state, 100.0 * (fixed + cycled_load) / (fixed + load));
                            }
                          },
                          drain_at_end});

  // Activity windows
  // Each one starts and ends on a block boundary without draining, so the stream runs on as in the rest of the
  // test. The drained pauses of the statistics reads lie outside every window.
  if (saif_blocks > 0) {
    tb.check(!duty.intervals.empty(), "model takes no off interval for the activity windows");
    if (duty.intervals.empty()) return;
    const msl::model::SleepInterval& interval = duty.intervals.front();
    const uint64_t on_end = interval.wake_block + config.on_blocks;
    tb.check(on_end + 3 <= stimulus_blocks, "on window does not hold the whole on interval");
    const std::pair<const char*, std::pair<uint64_t, uint64_t>> windows[] = {
        {"continuous", {continuous_from + 1, continuous_from + 1 + saif_blocks}},
        {"off", {interval.off_block, interval.on_block}},
        {"wake", {interval.on_block, interval.wake_block}},
        {"on", {interval.wake_block, on_end}},
    };
    for (const auto& [name, blocks] : windows) {
      tb.check(blocks.first < blocks.second, std::string("activity window ") + name + " is empty");
      std::string path = std::string("uc4_") + name + ".saif";
      std::printf("uc4 activity window %s: blocks %llu to %llu\n", name, static_cast<unsigned long long>(blocks.first),
                  static_cast<unsigned long long>(blocks.second));
      plan.actions.push_back({blocks.first * kSamplesPerBlock, [path](tb::Env& env) { env.tb.open_activity(path); }, false});
      plan.actions.push_back({blocks.second * kSamplesPerBlock, [](tb::Env& env) { env.tb.close_activity(); }, false});
    }
    tb.check(continuous_from + 1 + saif_blocks <= enable_block, "continuous window runs past the duty-cycle enable");
  }

  // Record timing around the off intervals (+dma_log=1)
  if (plus_value(env, "dma_log", 0)) {
    plan.check_model = [&duty](const msl::model::Scenario&, const msl::model::Result& result) {
      for (const msl::model::SleepInterval& interval : duty.intervals) {
        for (const msl::model::ChannelResult& channel : result.channels) {
          const msl::model::EpochRecord* before = nullptr;
          const msl::model::EpochRecord* after = nullptr;
          for (const msl::model::EpochRecord& record : channel.records) {
            if (record.post_sample <= interval.off_block * kSamplesPerBlock) before = &record;
            if (!after && record.post_sample >= interval.wake_block * kSamplesPerBlock) after = &record;
          }
          if (!before || !after) continue;
          std::printf("model channel %d, off interval from block %llu to W %llu: epoch %u ends at block %.2f, "
                      "then epoch %u at block %.2f\n",
                      channel.channel, static_cast<unsigned long long>(interval.off_block),
                      static_cast<unsigned long long>(interval.wake_block), before->epoch,
                      static_cast<double>(before->post_sample) / kSamplesPerBlock, after->epoch,
                      static_cast<double>(after->post_sample) / kSamplesPerBlock);
        }
      }
    };
    plan.setup = [](tb::Env& env) {
      env.memory.on_complete = [&env](const tb::AxiBurst& burst) {
        msl::model::RecordImage image = tb::image_from_beats(burst.data);
        std::printf("dma ring %u burst %llu: aw %llu b %llu core cycles, sample %llu (block %.2f), channel %llu epoch %llu\n",
                    burst.id, static_cast<unsigned long long>(burst.ring_number),
                    static_cast<unsigned long long>(burst.aw_cycle), static_cast<unsigned long long>(burst.b_cycle),
                    static_cast<unsigned long long>(env.fe.taken()),
                    static_cast<double>(env.fe.taken()) / kSamplesPerBlock,
                    static_cast<unsigned long long>(tb::record_bits(image, 0, 8, 6)),
                    static_cast<unsigned long long>(tb::record_bits(image, 0, 32, 16)));
      };
    };
  }

  tests::sort_actions(plan);
  tests::run_loops(env, plan, fll_profiles(), [&duty](msl::model::Scenario& scenario) { scenario.sleeps = duty.intervals; });
}

// Reset values, access types, holes, statistics clear, monotonic counters and forced clocks
MSL_TEST(pwr_regs, 125000, 15625) {
  tb::Tb& tb = env.tb;
  int passed = 0;
  int failed = 0;
  auto check = [&](bool condition, const std::string& what) {
    tb.check(condition, what);
    (condition ? passed : failed)++;
  };
  env.bring_up();
  env.clear_status();

  // Reset values
  struct Reset {
    uint32_t address;
    const char* name;
    uint32_t value;
  };
  const Reset resets[] = {{tests::kPwrCtrl, "PWR_CTRL", 0},        {tests::kPwrOnBlocks, "PWR_ON_BLOCKS", 100},
                          {tests::kPwrOffBlocks, "PWR_OFF_BLOCKS", 890}, {kPwrStatus, "PWR_STATUS", 0},
                          {tests::kPwrWakeBlocks, "PWR_WAKE_BLOCKS", 10}, {tests::kPwrLatchGuard, "PWR_LATCH_GUARD", 67584},
                          {tests::kPwrOffBlock, "PWR_OFF_BLOCK", 0},  {tests::kPwrWakeBlock, "PWR_WAKE_BLOCK", 0},
                          {tests::kPwrOnCount, "PWR_ON_COUNT", 0},    {tests::kPwrOffCount, "PWR_OFF_COUNT", 0}};
  for (const Reset& reset : resets) {
    uint32_t response = 0;
    uint32_t value = env.axil.read32(reset.address, &response);
    check(response == 0 && value == reset.value, std::string(reset.name) + " after reset: " + tb::hex(value) +
                                                     " response " + std::to_string(response));
  }

  // RW fields take values inside their limits
  const std::pair<uint32_t, uint32_t> writes[] = {{tests::kPwrOnBlocks, 1},        {tests::kPwrOnBlocks, 1u << 20},
                                                  {tests::kPwrOnBlocks, 0x5A5A5},  {tests::kPwrOffBlocks, 1u << 20},
                                                  {tests::kPwrOffBlocks, 0xA5A5A}, {tests::kPwrWakeBlocks, 255},
                                                  {tests::kPwrWakeBlocks, 1},      {tests::kPwrLatchGuard, 0x0001ABCD},
                                                  {tests::kPwrLatchGuard, 18432}};
  for (const auto& [address, value] : writes) {
    env.axil.write_ok(address, value);
    uint32_t seen = env.axil.read_ok(address);
    check(seen == value, "register " + tb::hex(address, 4) + " wrote " + tb::hex(value) + " read " + tb::hex(seen));
  }

  // PWR_CTRL: FORCE_CLOCKS and DUTY_ENABLE hold, STATS_CLEAR reads 0, reserved bits read 0
  env.axil.write_ok(tests::kPwrCtrl, 0xFFFFFFFF);
  uint32_t control = env.axil.read_ok(tests::kPwrCtrl);
  check(control == (tests::kDutyEnable | tests::kForceClocks), "PWR_CTRL after writing all ones: " + tb::hex(control));
  env.axil.write_ok(tests::kPwrCtrl, 0);
  check(env.axil.read_ok(tests::kPwrCtrl) == 0, "PWR_CTRL does not clear");

  // RO registers refuse writes and keep their value
  for (uint32_t address : {kPwrStatus, tests::kPwrOffBlock, tests::kPwrWakeBlock, tests::kPwrOnCount, tests::kPwrOffCount,
                           tests::pwr_count_lo(0), tests::pwr_count_hi(0), tests::pwr_count_lo(6), tests::pwr_count_hi(6),
                           tests::pwr_count_lo(7), tests::pwr_count_hi(10)}) {
    uint32_t before = env.axil.read_ok(address);
    uint32_t response = env.axil.write32(address, 0x5A5A5A5A);
    uint32_t after = env.axil.read_ok(address);
    bool counter = (address >= tests::pwr_count_lo(0) && address <= tests::pwr_count_hi(6)) ||
                   (address >= tests::pwr_count_lo(7) && address <= tests::pwr_count_hi(10));
    check(response == 2, "write to RO " + tb::hex(address, 4) + " answered " + std::to_string(response));
    check(after != 0x5A5A5A5A && (counter || after == before), "RO " + tb::hex(address, 4) + " changed to " + tb::hex(after));
  }

  // Holes answer SLVERR with zero data, and a partial strobe is refused
  int holes = 0;
  for (uint32_t address = 0x0580; address < 0x0600; address += 4) {
    uint32_t response = 0;
    uint32_t value = env.axil.read32(address, &response);
    uint32_t write_response = env.axil.write32(address, 0xFFFFFFFF);
    holes += response == 2 && value == 0 && write_response == 2;
  }
  check(holes == 32, "holes 0x0580 to 0x05FC answering SLVERR with zero data: " + std::to_string(holes) + " of 32");
  check(env.axil.write32(tests::kPwrOnBlocks, 77, 0x3) == 2, "partial-strobe write not refused");
  check(env.axil.read_ok(tests::kPwrOnBlocks) == 0x5A5A5, "partial-strobe write changed PWR_ON_BLOCKS");
  uint32_t alias_response = 0;
  uint32_t aliased = env.axil.read32(tests::kPwrWakeBlocks + 2, &alias_response);
  check(alias_response == 0 && aliased == 1, "read of PWR_WAKE_BLOCKS + 2 answered " + std::to_string(alias_response) +
                                                 " with " + tb::hex(aliased) + ", address bits 1:0 are not ignored");

  // Counter 0 follows the core clock, reads capture the high half, every counter is monotonic
  uint64_t first = env.axil.read64_ok(tests::pwr_count_lo(0));
  uint64_t first_cycle = tb.core_cycles();
  tb.run_core_cycles(5000);
  uint64_t second = env.axil.read64_ok(tests::pwr_count_lo(0));
  uint64_t elapsed = tb.core_cycles() - first_cycle;
  check(second > first && second - first + 64 >= elapsed && second - first <= elapsed + 64,
        "PWR_COUNT 0 moved " + std::to_string(second - first) + " over " + std::to_string(elapsed) + " cycles");
  std::array<uint64_t, tests::kPwrUnits> last{};
  bool monotonic = true;
  for (int round = 0; round < 4; round++) {
    for (int unit = 0; unit < tests::kPwrUnits; unit++) {
      uint64_t value = env.axil.read64_ok(tests::pwr_count_lo(unit));
      monotonic &= value >= last[unit];
      last[unit] = value;
    }
    tb.run_core_cycles(700);
  }
  check(monotonic, "a PWR_COUNT counter went backwards");

  // Idle units stay gated, FORCE_CLOCKS opens every gate
  env.axil.write_ok(tests::kPwrCtrl, tests::kStatsClear);
  tb.run_core_cycles(4000);
  tests::PwrCounters idle = tests::read_pwr_counters(env);
  tests::print_shares("idle", idle);
  tests::check_shares(tb, "idle", idle);
  for (int unit = 1; unit < tests::kPwrUnits; unit++)
    check(idle.cycles[unit] * 100 < idle.cycles[0], std::string(tests::unit_name(unit)) + " clocked on " +
                                                        std::to_string(idle.cycles[unit]) + " of " +
                                                        std::to_string(idle.cycles[0]) + " idle cycles");
  check(idle.cycles[0] >= 4000 && idle.cycles[0] < 6000, "PWR_COUNT 0 after STATS_CLEAR: " + std::to_string(idle.cycles[0]));
  env.axil.write_ok(tests::kPwrCtrl, tests::kForceClocks | tests::kStatsClear);
  tb.run_core_cycles(3000);
  uint64_t before = tb.core_cycles();
  tests::PwrCounters forced = tests::read_pwr_counters(env);
  uint64_t spread = tb.core_cycles() - before;
  tests::print_shares("forced", forced);
  tests::check_shares(tb, "forced", forced);
  for (int unit = 1; unit < tests::kPwrUnits; unit++)
    check(forced.cycles[unit] <= forced.cycles[0] && forced.cycles[unit] + spread >= forced.cycles[0],
          std::string(tests::unit_name(unit)) + " with FORCE_CLOCKS: " + std::to_string(forced.cycles[unit]) +
              " against " + std::to_string(forced.cycles[0]) + " core cycles");
  env.axil.write_ok(tests::kPwrCtrl, 0);

  // Blocks counted as on blocks while the front end runs, STATS_CLEAR clears them
  msl::synth::Config synth;
  synth.format = msl::synth::Format::kComplex2;
  synth.sample_rate_hz = 8e6;
  synth.seed = tb.options().seed + 420;
  env.axil.write_ok(MSL_FE_CFG, MSL_FE_FORMAT_COMPLEX2 | MSL_FE_CFG_FE_ENABLE_MASK);
  env.fe.load(tb::pins_from(msl::synth::synthesize(synth, 40 * kSamplesPerBlock)));
  env.fe.run_to(mid_block(6));
  while (env.fe.taken() < mid_block(6)) tb.run_core_cycles(500);
  tb.run_core_cycles(2000);
  uint32_t on = env.axil.read_ok(tests::kPwrOnCount);
  uint32_t off = env.axil.read_ok(tests::kPwrOffCount);
  check(on >= 6 && on <= 7 && off == 0, "blocks 0 to 6 gave PWR_ON_COUNT " + std::to_string(on) + " PWR_OFF_COUNT " +
                                            std::to_string(off));
  env.axil.write_ok(tests::kPwrCtrl, tests::kStatsClear);
  check(env.axil.read_ok(tests::kPwrOnCount) == 0, "PWR_ON_COUNT survives STATS_CLEAR");

  // A short off interval with no channel: IRQ_STATUS.WAKE is W1C and drives irq_o when enabled
  DutyConfig config;
  config.on_blocks = 2;
  config.off_blocks = 3;
  config.wake_blocks = 1;
  config.guard = 65536;
  tests::write_duty_config(env, config);
  env.axil.write_ok(MSL_IRQ_ENABLE, tests::kIrqWake);
  env.axil.write_ok(tests::kPwrCtrl, tests::kDutyEnable);
  DutyPlan duty = msl::model::plan_duty(config, {{6, true}}, msl::model::MeasConfig{}, 30);
  const msl::model::SleepInterval interval = duty.intervals.at(0);
  env.fe.run_to(mid_block(interval.off_block + 1));
  while (env.fe.taken() < mid_block(interval.off_block + 1)) tb.run_core_cycles(500);
  tb.run_core_cycles(2000);
  uint32_t state = env.axil.read_ok(kPwrStatus);
  check(state == msl::model::kPwrOff, "with no channel the sequencer is not OFF in the off interval: " + tb::hex(state));
  check(tb.top()->fe_enable_o == 0, "fe_enable_o high in the off interval");
  check(env.axil.read_ok(tests::kPwrOffBlock) == interval.off_block &&
            env.axil.read_ok(tests::kPwrWakeBlock) == interval.wake_block,
        "PWR_OFF_BLOCK or PWR_WAKE_BLOCK differ from the model");
  env.axil.write_ok(tests::kPwrCtrl, 0);
  env.fe.run_to(mid_block(interval.wake_block + 1));
  while (env.fe.taken() < mid_block(interval.wake_block + 1)) tb.run_core_cycles(500);
  tb.run_core_cycles(2000);
  uint32_t irq = env.axil.read_ok(MSL_IRQ_STATUS);
  check((irq & tests::kIrqWake) && tb.top()->irq_o == 1, "WAKE not raised after the interval: " + tb::hex(irq));
  check(tb.top()->fe_enable_o == 1, "fe_enable_o low after the wake");
  env.axil.write_ok(MSL_IRQ_STATUS, tests::kIrqWake);
  tb.run_core_cycles(4);
  irq = env.axil.read_ok(MSL_IRQ_STATUS);
  check(!(irq & tests::kIrqWake) && tb.top()->irq_o == 0, "WAKE survives W1C: " + tb::hex(irq));
  state = env.axil.read_ok(kPwrStatus);
  check(state == msl::model::kPwrOn, "the cleared sequencer does not stay in ON: " + tb::hex(state));
  std::printf("%d passed, %d failed\n", passed, failed);
}
