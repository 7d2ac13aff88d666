// Self-tests of the duty-cycle model: sequencer decisions, propagation and records across a wake
#include <cstdio>
#include <string>
#include <vector>

#include "msl_model.h"
#include "msl_power.h"
#include "msl_synth.h"

using namespace msl;

namespace {

int passed = 0;
int failed = 0;

void check(bool condition, const std::string& name) {
  if (condition) {
    ++passed;
  } else {
    ++failed;
    std::printf("FAIL %s\n", name.c_str());
  }
}

// Closed form against one advance per sample
void test_propagate() {
  uint64_t state = 0x9E3779B97F4A7C15ull;
  auto next = [&state]() {
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  };
  int mismatches = 0;
  for (int trial = 0; trial < 40; ++trial) {
    const uint32_t length = trial % 4 == 0 ? 1023 : 1 + static_cast<uint32_t>(next() % 1023);
    uint32_t chip = static_cast<uint32_t>(next() % length);
    uint32_t frac = static_cast<uint32_t>(next());
    const uint32_t code_inc = static_cast<uint32_t>(next() % (uint64_t{1} << 33) / 2);
    const uint32_t carr_inc = static_cast<uint32_t>(next());
    const uint64_t blocks = 1 + next() % 12;
    uint64_t epoch = next() % 70000;
    uint64_t carr = next();
    const model::PropagatedPhase fast = model::propagate(chip, frac, epoch, carr, code_inc, carr_inc, length, blocks);
    for (uint64_t sample = 0; sample < blocks * model::kSamplesPerBlock; ++sample) {
      carr += static_cast<uint64_t>(static_cast<int64_t>(static_cast<int32_t>(carr_inc)));
      const uint64_t sum = static_cast<uint64_t>(frac) + code_inc;
      frac = static_cast<uint32_t>(sum);
      if (sum >> 32 && ++chip >= length) {
        chip = 0;
        ++epoch;
      }
    }
    mismatches += fast.code_chip != chip || fast.code_frac != frac || fast.epoch != epoch || fast.carr != carr;
  }
  check(mismatches == 0, "propagation differs from the sample-by-sample advance in " + std::to_string(mismatches) +
                             " of 40 trials");
}

void test_sequencer() {
  model::DutyConfig config;
  config.on_blocks = 20;
  config.off_blocks = 30;
  config.wake_blocks = 5;
  config.guard = 4096;
  model::MeasConfig meas;

  // Plain periods from an enable at block 10
  model::DutyPlan plan = model::plan_duty(config, {{10, true}}, meas, 400);
  check(plan.intervals.size() >= 2, "periods repeat, got " + std::to_string(plan.intervals.size()));
  if (plan.intervals.size() >= 2) {
    check(plan.intervals[0].off_block == 30 && plan.intervals[0].on_block == 60 && plan.intervals[0].wake_block == 65,
          "first interval at 30, 60, 65");
    check(plan.intervals[1].off_block == 85 && plan.intervals[1].wake_block == 120, "second interval at 85 to 120");
  }
  check(plan.timing_dependent.empty(), "no latch, so nothing depends on timing");

  // A clear in ON takes no further interval, a clear in an interval lets it finish
  plan = model::plan_duty(config, {{10, true}, {70, false}}, meas, 400);
  check(plan.intervals.size() == 1, "clear at 70 leaves one interval");
  plan = model::plan_duty(config, {{10, true}, {100, false}}, meas, 400);
  check(plan.intervals.size() == 2 && plan.intervals.back().off_block == 85,
        "a clear during an interval lets it finish and takes no other");
  check(plan.off_blocks_between(20, 200) == 60, "off blocks counted per interval");

  // Postponement while held
  plan = model::plan_duty(config, {{10, true}}, meas, 60, [](uint64_t block) { return block < 33; });
  check(!plan.intervals.empty() && plan.intervals[0].off_block == 33 && plan.decisions[0].postponed == 3,
        "hold postpones the candidate by one block at a time");

  // A latch inside the guarded window cuts the interval
  meas.enable = true;
  meas.period_int = 1000000;
  meas.first = 55 * model::kSamplesPerBlock + 100;
  plan = model::plan_duty(config, {{10, true}}, meas, 120);
  check(!plan.decisions.empty() && plan.decisions[0].outcome == model::DutyOutcome::kCut &&
            plan.intervals[0].wake_block == 51 && plan.intervals[0].on_block == 46,
        "latch in the window cuts W to floor((S - G) / 1024)");

  // Too close to Boff: no interval, the next candidate starts after latch + G
  meas.first = 36 * model::kSamplesPerBlock;
  plan = model::plan_duty(config, {{10, true}}, meas, 120);
  check(!plan.decisions.empty() && plan.decisions[0].outcome == model::DutyOutcome::kSkipped,
        "latch just after Boff skips the interval");
  check(plan.decisions.size() > 1 && plan.decisions[1].candidate == 41, "next candidate is floor((S + G) / 1024) + 1");
}

// One open-loop channel on PRN 7 at 8 MHz from block 2, over 40 ms of its signal
model::Scenario open_loop_scenario(std::vector<model::PinSample>* pins) {
  synth::Config config;
  config.format = synth::Format::kComplex2;
  config.sample_rate_hz = 8e6;
  config.seed = 11;
  synth::Satellite satellite;
  satellite.prn = 7;
  satellite.code_phase_chips = 333.3;
  satellite.doppler_hz = 1700.0;
  satellite.cn0_dbhz = 45.0;
  config.satellites = {satellite};
  synth::Output output = synth::synthesize(config, 8000 * 40);
  for (size_t index = 0; index < output.data.size(); ++index) pins->push_back({output.data[index], output.blank[index] != 0});

  model::Scenario scenario;
  scenario.global.fe_cfg = model::kFormatComplex2 | 0x10;
  scenario.global.fe_rate_k = model::fe_rate_k_from_rate(8e6);
  model::ChannelRun run;
  run.cfg = 1u << 5;  // open loop
  run.track = 7;
  run.seeds = model::ca_seeds(7);
  run.start_block = 2;
  run.code_chip = 100;
  run.code_frac = 0x40000000;
  run.carr_freq = synth::carr_freq_word(0.0, 1700.0);
  run.code_freq = synth::code_freq_word(1700.0);
  scenario.runs = {run};
  return scenario;
}

// Open loop with constant rates: records after the first one past the wake equal the continuous run's
void test_wake_records() {
  std::vector<model::PinSample> pins;
  model::Scenario scenario = open_loop_scenario(&pins);
  const model::Result continuous = model::run(scenario, pins);
  scenario.sleeps = {{50, 70, 73}, {120, 160, 161}};
  const model::Result duty = model::run(scenario, pins);

  const auto& all = continuous.channels[0].records;
  const auto& some = duty.channels[0].records;
  size_t same = 0;
  size_t partial = 0;
  size_t unknown = 0;
  for (const model::EpochRecord& record : some) {
    const model::EpochRecord* match = nullptr;
    for (const model::EpochRecord& other : all)
      if (other.epoch == record.epoch) match = &other;
    if (!match) {
      ++unknown;
    } else if (*match == record) {
      ++same;
    } else {
      ++partial;
    }
  }
  check(duty.channels[0].sleep_blocks == std::vector<uint64_t>({50, 120}), "channel sleeps at each Boff");
  check(unknown == 0, "records after a wake keep the epoch numbering of the continuous run");
  check(partial == 2, "exactly the first record after each wake differs, got " + std::to_string(partial));
  check(some.size() + 4 < all.size() && same > 20, "the gap removes records");
  for (const model::EpochRecord& record : some) {
    const uint64_t sample = record.post_sample;
    const bool in_gap = (sample > 50 * model::kSamplesPerBlock && sample <= 73 * model::kSamplesPerBlock) ||
                        (sample > 120 * model::kSamplesPerBlock && sample <= 161 * model::kSamplesPerBlock);
    check(!in_gap, "record posted inside an off interval at sample " + std::to_string(sample));
  }
}

// Starts before Boff and inside an interval, with the writer placed for and against an overrun
void test_starts_near_interval() {
  std::vector<model::PinSample> pins;
  model::Scenario scenario = open_loop_scenario(&pins);
  scenario.sleeps = {{50, 130, 133}};
  check(model::first_read_block(scenario.sleeps, 49) == 49 && model::first_read_block(scenario.sleeps, 50) == 133 &&
            model::first_read_block(scenario.sleeps, 132) == 133 && model::first_read_block(scenario.sleeps, 133) == 133,
        "first block read is W only inside the interval");
  auto started = [&](uint64_t start_block, uint64_t writer_block) {
    scenario.runs[0].start_block = start_block;
    scenario.runs[0].start_index = writer_block * model::kSamplesPerBlock + 512;
    return model::run(scenario, pins).channels[0];
  };

  // Inside: propagated from the start block, overrun only once the writer is 63 blocks past W
  const model::ChannelResult inside = started(60, 131);
  const model::ChannelRun& run = scenario.runs[0];
  const model::PropagatedPhase phase =
      model::propagate(run.code_chip, run.code_frac, 0, run.carr_phase,
                       model::code_inc_from_freq(run.code_freq, scenario.global.fe_rate_k),
                       model::carr_inc_from_freq(run.carr_freq, scenario.global.fe_rate_k), 1023, 133 - 60);
  check(inside.cause == model::kCauseNone && inside.sleep_blocks == std::vector<uint64_t>({60}),
        "start inside the interval 71 blocks behind the writer sleeps at once and is not overrun");
  check(!inside.records.empty() && inside.records[0].epoch == static_cast<uint16_t>(phase.epoch) &&
            inside.records[0].post_sample > 133 * model::kSamplesPerBlock,
        "first record after a start inside the interval is epoch_count' from block W");
  const model::ChannelResult late = started(60, 196);
  check(late.cause == model::kCauseOverrun && late.records.empty(), "start inside the interval with W overrun");

  // Before Boff: blocks up to Boff - 1, then the sleep, as for an earlier start
  const model::ChannelResult before = started(30, 52);
  check(before.cause == model::kCauseNone && before.sleep_blocks == std::vector<uint64_t>({50}),
        "start before Boff taken in OFF sleeps at Boff");
  size_t early = 0;
  for (const model::EpochRecord& record : before.records) early += record.post_sample <= 50 * model::kSamplesPerBlock;
  check(early >= 2, "start before Boff gives the records of its blocks before Boff, got " + std::to_string(early));
  const model::ChannelResult overrun = started(30, 93);
  check(overrun.cause == model::kCauseOverrun && overrun.records.empty(), "start before Boff 63 blocks behind");
}

}  // namespace

int main() {
  test_propagate();
  test_sequencer();
  test_wake_records();
  test_starts_near_interval();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
