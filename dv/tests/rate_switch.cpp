// Sample-rate switch against the model: rescale, dead interval, latch conversion, completion, registers, resets
#include <algorithm>
#include <cmath>
#include <map>
#include <memory>

#include "gates.h"
#include "loop_truth.h"
#include "loops.h"
#include "power.h"

using tests::channel_on;
using tests::fixed24;
using tests::period_ps;
using tests::track_word;

namespace {

using msl::model::kSamplesPerBlock;
using tb::hex;

constexpr uint64_t kAdvanceSamples = 67584;
constexpr double kLatchSeconds = 0.01;
constexpr uint64_t kCoreResetPs = 150000;

// Latch period at a rate, 32 integer and 16 fraction bits of samples
void latch_period(double rate, uint32_t* period_int, uint32_t* period_frac) {
  double samples = kLatchSeconds * rate;
  *period_int = static_cast<uint32_t>(std::floor(samples));
  *period_frac = static_cast<uint32_t>(std::llround(std::ldexp(samples - std::floor(samples), 16))) & 0xFFFF;
}

struct SwitchStep {
  uint64_t arm_sample = 0;  // the stream pauses here, in the middle of a block, while the host arms
  double rate = 0;
  double dead_s = 0;
  uint64_t block = 0;
  uint32_t core_ratio = 0;
  msl::model::RateSwitch constants;  // dead is the truth until RS_DEAD is read
};

struct SwitchPlan {
  msl::synth::Config synth;
  size_t samples = 0;
  std::vector<tb::ChannelSetup> channels;
  std::vector<SwitchStep> steps;
  bool closed_loop = false;
  msl::model::LoopRegisters loops;
  msl::model::MeasConfig meas;
  std::function<void(const msl::model::Result&)> check_model;
  // Checks on the records the design wrote, against the model run on the reported dead intervals
  std::function<void(const msl::model::Result&, const std::vector<msl::model::RecordImage>& epochs,
                     const std::vector<msl::model::RecordImage>& meas)>
      check_design;
  // Runs with the stream paused at each arm point, before the constants are written
  // The latch settings carry the switches already done
  std::function<void(tb::Env&, const SwitchStep&, const msl::model::MeasConfig& meas)> before_arm;
};

// Switch blocks, register values and the synthesizer's time line from the arm points
void place_switches(tb::Env& env, SwitchPlan& plan) {
  double rate = plan.synth.sample_rate_hz;
  plan.synth.rate_changes.clear();
  for (SwitchStep& step : plan.steps) {
    uint64_t offset = step.arm_sample % kSamplesPerBlock;
    if (offset < 256 || offset > 768) env.tb.fail("arm sample " + std::to_string(step.arm_sample) + " not mid-block");
    step.block = step.arm_sample / kSamplesPerBlock + 4;
    step.constants.block = step.block;
    step.constants.inc_scale = fixed24(rate / step.rate);
    step.constants.ratio = fixed24(step.rate / rate);
    step.constants.rate_k = msl::model::fe_rate_k_from_rate(step.rate);
    step.constants.dead = static_cast<uint32_t>(std::llround(step.dead_s * step.rate * 256));
    latch_period(step.rate, &step.constants.period_int, &step.constants.period_frac);
    double core_samples = static_cast<double>(env.tb.core_clock().period_ps) / static_cast<double>(period_ps(step.rate));
    step.core_ratio = static_cast<uint32_t>(std::llround(std::ldexp(core_samples, 32)));
    plan.synth.rate_changes.push_back({step.block * kSamplesPerBlock, step.rate, step.dead_s});
    rate = step.rate;
  }
}

msl::model::Scenario scenario_for(tb::Env& env, const SwitchPlan& plan) {
  msl::model::Scenario scenario;
  scenario.global.fe_cfg = MSL_FE_FORMAT_COMPLEX2 | MSL_FE_CFG_FE_ENABLE_MASK;
  scenario.global.fe_rate_k = msl::model::fe_rate_k_from_rate(plan.synth.sample_rate_hz);
  scenario.meas = plan.meas;
  for (const tb::ChannelSetup& setup : plan.channels) scenario.runs.push_back(env.channel_run(setup));
  for (const SwitchStep& step : plan.steps) scenario.switches.push_back(step.constants);
  return scenario;
}

msl::model::Result run_model(tb::Env& env, const SwitchPlan& plan, const std::vector<msl::model::PinSample>& pins) {
  msl::model::Scenario scenario = scenario_for(env, plan);
  std::unique_ptr<msl::model::FixedLoops> loops;
  if (plan.closed_loop) {
    loops = std::make_unique<msl::model::FixedLoops>(plan.loops, scenario.global.fe_rate_k);
    loops->set_rate_switches(scenario.switches);
    scenario.loop = loops->hook();
  }
  return msl::model::run(scenario, pins);
}

// Satellite whose code crosses an epoch boundary at a position of the time line, in old sample periods
msl::synth::Satellite boundary_satellite(const msl::synth::Config& synth, int prn, double doppler_hz, double position) {
  msl::synth::Satellite satellite = tests::loop_satellite(prn, 0.0, doppler_hz, 50.0, 0.1 * prn);
  double chips_per_position = msl::synth::kChipRate * (1.0 + doppler_hz / msl::synth::kL1Hz) / synth.sample_rate_hz;
  double phase = -chips_per_position * position;
  satellite.code_phase_chips = phase - 1023.0 * std::floor(phase / 1023.0);
  return satellite;
}

// Boundary a quarter of an old sample period before a sample
double before_sample(const msl::synth::Config& synth, uint64_t sample) {
  return msl::synth::sample_position(synth, sample) - 0.25;
}

// Current latch while the writer is at `index`: the first that has not yet advanced
uint64_t current_latch(const msl::model::MeasConfig& meas, uint64_t index) {
  uint64_t k = 0;
  while (msl::model::latch_sample(meas, k) + kAdvanceSamples <= index) ++k;
  return msl::model::latch_sample(meas, k);
}

void write_constants(tb::Env& env, const SwitchStep& step) {
  env.axil.write_ok(MSL_RS_RATE_K, step.constants.rate_k);
  env.axil.write_ok(MSL_RS_RATIO, step.constants.ratio);
  env.axil.write_ok(MSL_RS_INC_SCALE, step.constants.inc_scale);
  env.axil.write_ok(MSL_RS_PERIOD_INT, step.constants.period_int);
  env.axil.write_ok(MSL_RS_PERIOD_FRAC, step.constants.period_frac);
  env.axil.write_ok(MSL_RS_CORE_RATIO, step.core_ratio);
}

void write_meas(tb::Env& env, const msl::model::MeasConfig& meas) {
  env.axil.write_ok(MSL_MEAS_PERIOD_INT, meas.period_int);
  env.axil.write_ok(MSL_MEAS_PERIOD_FRAC, meas.period_frac);
  env.axil.write_ok(MSL_MEAS_FIRST_LO, static_cast<uint32_t>(meas.first));
  env.axil.write_ok(MSL_MEAS_FIRST_HI, static_cast<uint32_t>(meas.first >> 32));
  env.axil.write_ok(MSL_MEAS_CTRL, MSL_MEAS_CTRL_ENABLE_MASK);
}

// Waits for DONE with the stream running, then checks the dead interval and the completion
void complete_switch(tb::Env& env, SwitchStep& step, const std::vector<tb::RingReader*>& readers) {
  tb::Tb& tb = env.tb;
  std::string where = "switch at block " + std::to_string(step.block) + ": ";
  uint64_t limit = (step.block + 12) * kSamplesPerBlock;
  uint32_t control = 0;
  while (!((control = env.axil.read_ok(MSL_RS_CTRL)) & MSL_RS_CTRL_DONE_MASK)) {
    if (env.fe.taken() > limit) {
      const tb::FeDriver::RateSwitch& seen = env.fe.switches().back();
      tb.fail(where + "no DONE 12 blocks after B, RS_CTRL " + hex(control) + ", RS_CYCLES " +
              std::to_string(env.axil.read_ok(MSL_RS_CYCLES)) + ", " + std::to_string(seen.strobes) +
              " strobes in the cycle after the last old sample and " + std::to_string(seen.stray_strobes) +
              " elsewhere, the last one ending " +
              std::to_string(static_cast<int64_t>(seen.strobe_edge - seen.last_old_edge)) +
              " sample-clock edges after the one that took sample 1,024 B - 1");
    }
    env.run_polling(500, readers);
  }
  const tb::FeDriver::RateSwitch& seen = env.fe.switches().back();
  tb.check(seen.done, where + "DONE before the first new sample");
  tb.check(!(control & (MSL_RS_CTRL_ARMED_MASK | MSL_RS_CTRL_CANCELLED_MASK)), where + "RS_CTRL " + hex(control));
  tb.check(seen.strobes == 1 && seen.stray_strobes == 0,
           where + std::to_string(seen.strobes) + " strobes in the cycle after the last old sample, " +
               std::to_string(seen.stray_strobes) + " elsewhere, the last one ending " +
               std::to_string(static_cast<int64_t>(seen.strobe_edge - seen.last_old_edge)) +
               " sample-clock edges after the one that took sample 1,024 B - 1");

  // M against the core edges counted between the two samples, D against the clock the testbench made
  uint32_t cycles = env.axil.read_ok(MSL_RS_CYCLES);
  uint32_t dead = env.axil.read_ok(MSL_RS_DEAD);
  int64_t counted = static_cast<int64_t>(seen.first_new_core - seen.last_old_core);
  tb.check(std::llabs(static_cast<int64_t>(cycles) - counted) <= 1,
           where + "RS_CYCLES " + std::to_string(cycles) + ", counted " + std::to_string(counted));
  double truth = static_cast<double>(seen.first_new_ps - seen.last_old_ps - seen.old_period_ps) /
                 static_cast<double>(seen.period_ps);
  double tolerance = 2.0 * std::ldexp(step.core_ratio, -32) + 2.0 / 256;
  tb.check(std::fabs(dead / 256.0 - truth) <= tolerance,
           where + "RS_DEAD " + hex(dead) + " is " + std::to_string(dead / 256.0) + " samples, the gap was " +
               std::to_string(truth));
  std::printf("switch at block %llu: RS_CYCLES %u (counted %lld), RS_DEAD %.3f samples (truth %.3f)\n",
              static_cast<unsigned long long>(step.block), cycles, static_cast<long long>(counted), dead / 256.0, truth);
  step.constants.dead = dead;

  // Host loads and the interrupt
  uint32_t rate_k = env.axil.read_ok(MSL_FE_RATE_K);
  tb.check(rate_k == step.constants.rate_k, where + "FE_RATE_K " + hex(rate_k));
  uint32_t period_int = env.axil.read_ok(MSL_MEAS_PERIOD_INT);
  uint32_t period_frac = env.axil.read_ok(MSL_MEAS_PERIOD_FRAC);
  tb.check(period_int == step.constants.period_int && period_frac == step.constants.period_frac,
           where + "MEAS_PERIOD " + std::to_string(period_int) + " + " + hex(period_frac, 4));
  uint32_t irq = env.axil.read_ok(MSL_IRQ_STATUS);
  tb.check(irq & MSL_IRQ_RATE_SWITCH_MASK, where + "IRQ_STATUS " + hex(irq));
  tb.check(tb.top()->irq_o == 1, where + "irq_o low with RATE_SWITCH enabled");
  env.axil.write_ok(MSL_RS_CTRL, MSL_RS_CTRL_DONE_MASK);
  env.axil.write_ok(MSL_IRQ_STATUS, MSL_IRQ_RATE_SWITCH_MASK);
  tb.run_core_cycles(4);
  control = env.axil.read_ok(MSL_RS_CTRL);
  tb.check(control == 0, where + "RS_CTRL after the DONE clear " + hex(control));
  tb.check(tb.top()->irq_o == 0, where + "irq_o high after the clear");
}

// Streams a plan through its switches and compares every record with the model run on the reported dead intervals
void run_switches(tb::Env& env, SwitchPlan& plan) {
  tb::Tb& tb = env.tb;
  place_switches(env, plan);
  std::vector<msl::model::PinSample> pins = tb::pins_from(msl::synth::synthesize(plan.synth, plan.samples));

  // The planned cases must appear on the true dead intervals
  msl::model::Result truth = run_model(env, plan, pins);
  if (plan.check_model) plan.check_model(truth);

  // Bring-up and starts
  env.bring_up();
  env.clear_status();
  env.memory.set_backpressure(0.7, 0.7, 0.6);
  env.axil.write_ok(MSL_FE_RATE_K, msl::model::fe_rate_k_from_rate(plan.synth.sample_rate_hz));
  env.axil.write_ok(MSL_FE_CFG, MSL_FE_FORMAT_COMPLEX2 | MSL_FE_CFG_FE_ENABLE_MASK);
  if (plan.closed_loop) tests::write_loop_registers(env, plan.loops);
  env.axil.write_ok(MSL_IRQ_ENABLE, MSL_IRQ_RATE_SWITCH_MASK);

  std::vector<msl::model::RecordImage> epoch_images;
  std::vector<msl::model::RecordImage> meas_images;
  tb::RingReader epoch_ring(tb, env.axil, env.memory, MSL_RING_EPOCH);
  epoch_ring.configure(0x12'3456'0000ull, 8);
  epoch_ring.on_record = [&](const msl::model::RecordImage& image) {
    epoch_images.push_back(image);
    tb.progress();
  };
  tb::RingReader meas_ring(tb, env.axil, env.memory, MSL_RING_MEAS);
  meas_ring.configure(0x55'6600'0000ull, 6);
  meas_ring.on_record = [&](const msl::model::RecordImage& image) { meas_images.push_back(image); };
  std::vector<tb::RingReader*> readers = {&epoch_ring, &meas_ring};
  if (plan.meas.enable) write_meas(env, plan.meas);

  for (const tb::ChannelSetup& setup : plan.channels) {
    uint32_t status = env.start_channel(setup);
    tb.check(!(status & MSL_CH_STATUS_REFUSED_MASK), "channel " + std::to_string(setup.channel) + " refused");
  }

  // Each switch: pause mid-block so that the writer's block, and with it B, is exact
  env.fe.load(pins);
  env.fe.set_gap_probability(0.0);
  std::vector<msl::model::RateSwitch> done_switches;
  for (SwitchStep& step : plan.steps) {
    env.fe.run_to(step.arm_sample);
    while (env.fe.taken() < step.arm_sample) env.run_polling(2000, readers);
    env.run_polling(2000, readers);

    if (plan.meas.enable) {
      msl::model::MeasConfig meas = msl::model::convert_latches(plan.meas, done_switches);
      uint64_t expected = current_latch(meas, env.sample_index());
      uint64_t next = env.axil.read64_ok(MSL_MEAS_NEXT_LO);
      tb.check(next == expected, "MEAS_NEXT " + std::to_string(next) + " before the switch at block " +
                                     std::to_string(step.block) + ", expected " + std::to_string(expected));
    }

    if (plan.before_arm) plan.before_arm(env, step, msl::model::convert_latches(plan.meas, done_switches));
    write_constants(env, step);
    env.axil.write_ok(MSL_RS_CTRL, MSL_RS_CTRL_ARM_MASK);
    uint32_t control = env.axil.read_ok(MSL_RS_CTRL);
    tb.check((control & (MSL_RS_CTRL_ARMED_MASK | MSL_RS_CTRL_DONE_MASK | MSL_RS_CTRL_CANCELLED_MASK)) == MSL_RS_CTRL_ARMED_MASK, "RS_CTRL after ARM " + hex(control));
    uint32_t block = env.axil.read_ok(MSL_RS_BLOCK);
    tb.check(block == static_cast<uint32_t>(step.block),
             "RS_BLOCK " + std::to_string(block) + ", expected " + std::to_string(step.block));
    env.fe.switch_at(step.block * kSamplesPerBlock, period_ps(step.rate), static_cast<uint64_t>(std::llround(step.dead_s * 1e12)));
    env.fe.run();
    complete_switch(env, step, readers);
    done_switches.push_back(step.constants);
  }
  env.stream_all(readers);
  env.run_polling(20000, readers);
  tb.check(env.fe.stray_strobes() == 0, "fe_rate_switch_o high before any switch");

  // Expected records on the reported dead intervals
  msl::model::Result result = run_model(env, plan, pins);
  tb::RecordChecker epochs(tb, "epoch", tb::kEpochFields, 8);
  tb::RecordChecker measurements(tb, "meas", tb::kMeasFields, 8);
  uint64_t complete = (pins.size() - 64) / kSamplesPerBlock * kSamplesPerBlock;
  for (const msl::model::ChannelResult& channel : result.channels) {
    for (const msl::model::EpochRecord& record : channel.records)
      epochs.expect(channel.channel, msl::model::encode_epoch_record(record),
                    record.post_sample + kSamplesPerBlock <= complete);
    for (const msl::model::MeasRecord& record : channel.meas_records)
      measurements.expect(channel.channel, msl::model::encode_meas_record(record),
                          record.sample + kAdvanceSamples + 2 * kSamplesPerBlock <= complete);
  }
  for (const msl::model::RecordImage& image : epoch_images) epochs.seen(image);
  for (const msl::model::RecordImage& image : meas_images) measurements.seen(image);
  epochs.finish();
  measurements.finish();

  // On a mismatch, tell whether the records after the switches fit a rescale without the dead-interval advance
  if (tb.error_count()) {
    SwitchPlan still = plan;
    for (SwitchStep& step : still.steps) step.constants.dead = 0;
    msl::model::Result alternative = run_model(env, still, pins);
    std::vector<msl::model::RecordImage> images;
    for (const msl::model::ChannelResult& channel : alternative.channels)
      for (const msl::model::EpochRecord& record : channel.records)
        if (record.post_sample >= plan.steps[0].block * kSamplesPerBlock)
          images.push_back(msl::model::encode_epoch_record(record));
    size_t fits = 0;
    for (const msl::model::RecordImage& image : epoch_images)
      fits += std::find(images.begin(), images.end(), image) != images.end();
    std::printf("%zu of %zu epoch records seen fit a rescale with D = 0\n", fits, epoch_images.size());
  }
  tb.check(epochs.matched() > 0, "no epoch record matched");
  if (plan.meas.enable) tb.check(measurements.matched() > 0, "no measurement record matched");
  if (plan.check_design) plan.check_design(result, epoch_images, meas_images);
  std::printf("%llu epoch and %llu measurement records matched over %zu channels and %zu switches\n",
              static_cast<unsigned long long>(epochs.matched()), static_cast<unsigned long long>(measurements.matched()),
              plan.channels.size(), plan.steps.size());

  // Nothing lost, nothing stopped, no loss of lock
  for (unsigned ring : {MSL_RING_EPOCH, MSL_RING_MEAS}) {
    uint32_t drops = env.axil.read_ok(MSL_RING_DROPS(ring));
    tb.check(drops == 0, "RING_DROPS(" + std::to_string(ring) + ") = " + std::to_string(drops));
  }
  uint32_t lost = env.axil.read_ok(MSL_FE_LOST);
  tb.check(lost == 0, "FE_LOST = " + std::to_string(lost));
  uint32_t irq = env.axil.read_ok(MSL_IRQ_STATUS);
  tb.check(!(irq & (MSL_IRQ_CHAN_STOP_MASK | MSL_IRQ_STREAM_BREAK_MASK | MSL_IRQ_LOSS_OF_LOCK_MASK |
                    MSL_IRQ_REFUSED_MASK)),
           "IRQ_STATUS " + hex(irq));
  uint64_t lol = env.axil.read_ok(MSL_LOOP_LOL_LO) | uint64_t{env.axil.read_ok(MSL_LOOP_LOL_HI)} << 32;
  tb.check(lol == 0, "LOOP_LOL " + hex(lol, 16));
  for (const tb::ChannelSetup& setup : plan.channels) {
    uint32_t status = env.channel_status(setup.channel);
    tb.check((status & MSL_CH_STATUS_STATE_MASK) == MSL_CH_STATE_ACTIVE,
             "channel " + std::to_string(setup.channel) + " CH_STATUS " + hex(status));
  }
}

// Block of a record's prompt boundary, close enough to sort boundaries into blocks B - 1 and B
uint64_t boundary_block(const msl::model::EpochRecord& record) {
  return (record.post_sample - 16) / kSamplesPerBlock;
}

msl::model::LoopRegisters switch_profiles() {
  tests::LoopGains one;
  one.handoff_start_ms = 30;
  one.count = 10;
  tests::LoopGains two = one;
  two.k1 = 8.48;
  two.k2 = 0.452;
  two.kf = 1.5;
  two.assist = true;
  msl::model::LoopRegisters registers;
  registers.profiles = {one.profile(), two.profile(), one.profile(), two.profile()};
  return registers;
}

constexpr double kSlipLimit = 0.25;  // cycles; a Costas slip is a step of half a cycle

// Carrier phase of a satellite at a sample, in cycles, on the switched time line
double true_carrier(const msl::synth::Config& synth, const msl::synth::Satellite& satellite, uint64_t sample) {
  double step = (synth.if_hz + satellite.doppler_hz) / synth.sample_rate_hz;
  return satellite.carrier_phase_cycles + step * msl::synth::sample_position(synth, sample);
}

// PLL lock through every switch, shown three ways: the lock flags in the records the design wrote, the model's
// carrier NCO against the synthesizer's true carrier over every epoch, and the carrier phase that the design
// latched in its measurement records against the same truth. The model's trace stands for the design's NCO only
// because every record already matched bit for bit.
void check_lock_held(tb::Env& env, const SwitchPlan& plan, const std::vector<size_t>& satellite_of,
                     const msl::model::Result& result, const std::vector<msl::model::RecordImage>& epoch_images,
                     const std::vector<msl::model::RecordImage>& meas_images) {
  tb::Tb& tb = env.tb;
  uint64_t from = plan.steps.front().block * kSamplesPerBlock - 2 * kSamplesPerBlock;
  uint64_t last_switch = plan.steps.back().block * kSamplesPerBlock;

  // Design flags on every record from two blocks before the first switch on
  std::map<std::pair<uint32_t, uint16_t>, bool> window;  // channel and epoch, true once the design's record is in
  for (const msl::model::ChannelResult& channel : result.channels)
    for (const msl::model::EpochRecord& record : channel.records)
      if (record.post_sample >= from) window[{static_cast<uint32_t>(channel.channel), record.epoch}] = false;
  size_t unlocked = 0;
  for (const msl::model::RecordImage& image : epoch_images) {
    msl::model::EpochRecord record;
    if (!msl::model::decode_epoch_record(image, &record)) continue;
    auto found = window.find({record.channel, record.epoch});
    if (found == window.end()) continue;
    found->second = true;
    bool locked = record.loop.mode == msl::model::kLoopModePll && record.loop.lock && !record.fields.loss_of_lock;
    if (!locked) {
      unlocked++;
      tb.error("channel " + std::to_string(record.channel) + " epoch " + std::to_string(record.epoch) +
               " out of PLL lock in the design's record: " + msl::model::describe(record));
    }
  }
  size_t seen = 0;
  for (const auto& entry : window) seen += entry.second;
  const msl::model::SampleStore store(result.words);
  uint64_t complete = (store.end_sample() - 64) / kSamplesPerBlock * kSamplesPerBlock;
  size_t missing = 0;
  size_t after_last = 0;
  for (const msl::model::ChannelResult& channel : result.channels) {
    for (const msl::model::EpochRecord& record : channel.records) {
      if (record.post_sample < from) continue;
      bool in = window[{static_cast<uint32_t>(channel.channel), record.epoch}];
      missing += record.post_sample + kSamplesPerBlock <= complete && !in;
      after_last += record.post_sample >= last_switch + kSamplesPerBlock && in;
    }
  }
  tb.check(missing == 0, std::to_string(missing) + " records of complete blocks in the lock window did not come");
  tb.check(after_last >= 12 * 3, "only " + std::to_string(after_last) + " design records after the last switch");

  // Model NCO against the true carrier, the model run again with its per-sample trace
  msl::model::Scenario scenario = scenario_for(env, plan);
  scenario.meas = msl::model::convert_latches(scenario.meas, scenario.switches);
  msl::model::FixedLoops loops(plan.loops, scenario.global.fe_rate_k);
  loops.set_rate_switches(scenario.switches);
  scenario.loop = loops.hook();
  double worst = 0;
  double worst_step = 0;
  for (size_t run = 0; run < result.channels.size(); run++) {
    const msl::model::ChannelResult& channel = result.channels[run];
    const msl::synth::Satellite& satellite = plan.synth.satellites[satellite_of[run]];
    tests::TruthRecorder truth(satellite, plan.synth);
    msl::model::ChannelResult traced = msl::model::run_channel(
        scenario, static_cast<int>(run), store, channel.generation, [&](const msl::model::SampleTrace& row) { truth(row); });
    std::string name = "channel " + std::to_string(channel.channel);
    tb.check(traced.records == channel.records, name + ": the traced model run differs from the compared one");
    std::vector<tests::EpochTruth> held;
    for (const tests::EpochTruth& epoch : truth.epochs())
      if (epoch.sample >= from) held.push_back(epoch);
    double excursion = tests::carrier_excursion(held, INT64_MIN, INT64_MAX);
    worst = std::max(worst, excursion);
    tb.check(held.size() > 20 && excursion < kSlipLimit,
             name + ": carrier excursion " + std::to_string(excursion) + " cycles against the truth over " +
                 std::to_string(held.size()) + " epochs from two blocks before the first switch");

    // Latched carrier phase, consecutive latches within the slip limit of each other
    std::vector<std::pair<uint64_t, double>> latched;
    for (const msl::model::RecordImage& image : meas_images) {
      msl::model::MeasRecord record;
      if (!msl::model::decode_meas_record(image, &record) || record.channel != static_cast<uint32_t>(channel.channel))
        continue;
      double carrier = true_carrier(plan.synth, satellite, record.sample);
      double nco = std::ldexp(static_cast<double>(record.carr_phase), -32);
      latched.push_back({record.sample, tests::wrap_to(carrier - std::floor(carrier) - nco, 1.0)});
    }
    std::sort(latched.begin(), latched.end());
    tb.check(latched.size() >= 3, name + ": " + std::to_string(latched.size()) + " measurement records");
    for (size_t index = 1; index < latched.size(); index++) {
      double step = tests::wrap_to(latched[index].second - latched[index - 1].second, 1.0);
      worst_step = std::max(worst_step, std::fabs(step));
      tb.check(std::fabs(step) < kSlipLimit, name + ": latched carrier error moved by " + std::to_string(step) +
                                                 " cycles between latches at samples " +
                                                 std::to_string(latched[index - 1].first) + " and " +
                                                 std::to_string(latched[index].first));
    }
  }
  std::printf("lock held: %zu of %zu design records in PLL lock from block %llu on, %zu after the last switch, "
              "largest carrier excursion against the truth %.3f cycles, largest step between latches %.3f cycles\n",
              seen - unlocked, window.size(), static_cast<unsigned long long>(from / kSamplesPerBlock), after_last, worst,
              worst_step);
}

struct Leg {
  bool up;
  double dead_s;
};

// Twelve closed-loop channels switched up, down and up again, by default with dead intervals of 0, 0.3 and 5 us.
// Positive Doppler stays below 1.3 kHz, because channels on profile 0 lost lock in the model at 1.9 kHz and above
// on these samples.
void switch_test(tb::Env& env, double low_rate, double high_rate, double lock_s, double hold_s,
                 const std::vector<Leg>& legs = {{true, 0.0}, {false, 0.3e-6}, {true, 5e-6}},
                 const decltype(SwitchPlan::before_arm)& before_arm = nullptr) {
  tb::Tb& tb = env.tb;
  SwitchPlan plan;
  plan.synth.format = msl::synth::Format::kComplex2;
  plan.synth.sample_rate_hz = low_rate;
  plan.synth.seed = tb.options().seed + 211;
  plan.closed_loop = true;
  plan.loops = switch_profiles();

  // Arm points: lock first, then one switch per hold time. A hold of whole milliseconds in whole blocks at both
  // rates brings the prompt boundaries back to the same places around every switch block.
  plan.before_arm = before_arm;
  uint64_t block = static_cast<uint64_t>(lock_s * low_rate) / kSamplesPerBlock + 4;
  for (const Leg& leg : legs) {
    SwitchStep step;
    step.arm_sample = (block - 4) * kSamplesPerBlock + 512;
    step.rate = leg.up ? high_rate : low_rate;
    step.dead_s = leg.dead_s;
    plan.steps.push_back(step);
    block += static_cast<uint64_t>(std::llround(hold_s * step.rate / kSamplesPerBlock));
  }
  uint64_t sample = (block - 4) * kSamplesPerBlock + 512;
  plan.samples = sample - 512 + 4 * kSamplesPerBlock;
  place_switches(env, plan);

  // Six satellites whose boundaries fall near the first switch block: in B - 2, B - 1, the last word of B - 1,
  // the first sample of B, and B
  uint64_t first = plan.steps[0].block * kSamplesPerBlock;
  const int64_t offsets[] = {-1100, -600, -8, 0, 40, 400};
  const int prns[] = {3, 8, 14, 19, 25, 31};
  const double dopplers[] = {-2300.0, 1250.0, 420.0, -1730.0, 880.0, -75.0};
  for (int index = 0; index < 6; index++)
    plan.synth.satellites.push_back(boundary_satellite(
        plan.synth, prns[index], dopplers[index], before_sample(plan.synth, first + static_cast<uint64_t>(offsets[index]))));
  for (int channel = 0; channel < 12; channel++) {
    const msl::synth::Satellite& satellite = plan.synth.satellites[channel % 6];
    uint32_t track = track_word(channel < 6 ? 7 : 3, 2 + 2 * (channel / 6), channel / 6 * 2 + channel % 2);
    plan.channels.push_back(
        tests::closed_channel(2 * channel + 1, plan.synth, satellite, 2 + channel % 3, track, 0.04, 4.0));
  }

  // Latches every 10 ms from 5 ms before the first switch
  plan.meas.enable = true;
  plan.meas.first = first - static_cast<uint64_t>(0.005 * low_rate);
  latch_period(low_rate, &plan.meas.period_int, &plan.meas.period_frac);

  std::vector<size_t> satellite_of;
  for (int channel = 0; channel < 12; channel++) satellite_of.push_back(static_cast<size_t>(channel % 6));
  plan.check_design = [&](const msl::model::Result& result, const std::vector<msl::model::RecordImage>& epochs,
                          const std::vector<msl::model::RecordImage>& meas) {
    check_lock_held(env, plan, satellite_of, result, epochs, meas);
  };

  plan.check_model = [&](const msl::model::Result& result) {
    int locked = 0;
    std::vector<int> before(plan.steps.size(), 0);
    std::vector<int> after(plan.steps.size(), 0);
    size_t meas = 0;
    for (const msl::model::ChannelResult& channel : result.channels) {
      tb.check(channel.rescales == plan.steps.size(), "channel " + std::to_string(channel.channel) + " rescaled " +
                                                          std::to_string(channel.rescales) + " times in the model");
      bool held = true;
      bool seen = false;
      for (const msl::model::EpochRecord& record : channel.records) {
        if (record.post_sample + 2 * kSamplesPerBlock < first) continue;
        seen = true;
        held &= record.loop.mode == msl::model::kLoopModePll && record.loop.lock && !record.fields.loss_of_lock;
        for (size_t index = 0; index < plan.steps.size(); index++) {
          before[index] += boundary_block(record) + 1 == plan.steps[index].block;
          after[index] += boundary_block(record) == plan.steps[index].block;
        }
      }
      locked += seen && held;
      meas += channel.meas_records.size();
    }
    std::printf("model: %d of 12 channels hold PLL lock from before the first switch on, %zu measurement records\n",
                locked, meas);
    for (size_t index = 0; index < plan.steps.size(); index++)
      std::printf("switch %zu at block %llu: %d boundaries in B - 1, %d in B\n", index,
                  static_cast<unsigned long long>(plan.steps[index].block), before[index], after[index]);
    if (locked != 12) tb.fail("the model loses PLL lock, so the plan does not test a switch under lock");
    if (before[0] < 3 || after[0] < 3) tb.fail("fewer than three boundaries in blocks B - 1 and B of the first switch");
    if (meas < 12 * 3) tb.fail("fewer than three latches with records");
  };
  run_switches(env, plan);
}

}  // namespace

// 16 and 32 MHz with the core at 50 MHz, 1.56 times the fast sample clock
MSL_TEST(rs_switch, 62500, 20000) { switch_test(env, 16e6, 32e6, 0.055, 0.008); }

// The switches up with 0.3 and 5 us of dead time, each armed once every unit gate has been seen closed with the
// stream paused. The measurement unit is left out of the check while the writer is near its latch, where its
// own rule keeps its clock on.
MSL_TEST(gates_rs, 62500, 20000) {
  auto closed = [](tb::Env& env, const SwitchStep& step, const msl::model::MeasConfig& meas) {
    uint64_t index = env.sample_index();
    uint64_t latch = current_latch(meas, index);
    uint32_t units = tests::kEveryGate;
    if (meas.enable && index + kAdvanceSamples >= latch) units &= ~tests::gate_bit(MSL_PWR_COUNT_MEAS);
    std::printf("arm at sample %llu, latch %llu: %s\n", static_cast<unsigned long long>(index),
                static_cast<unsigned long long>(latch),
                units == tests::kEveryGate ? "every gate checked" : "measurement gate left out");
    tests::wait_gates_closed(env, units, "arm of the switch at block " + std::to_string(step.block));
  };
  switch_test(env, 16e6, 32e6, 0.055, 0.008, {{true, 0.3e-6}, {false, 0.0}, {true, 5e-6}}, closed);
}

// The same at 450 MHz, where M is about 28 cycles for 16 MHz
MSL_TEST(rs_switch_450, 62500, 2222) { switch_test(env, 16e6, 32e6, 0.055, 0.016); }

// Prompt boundaries around B of one 16 -> 32 MHz switch with 5 us dead time, open loop. The core runs at 200 MHz,
// so the check of RS_DEAD is tighter than one new sample.
MSL_TEST(rs_carried, 62500, 5000) {
  tb::Tb& tb = env.tb;
  SwitchPlan plan;
  plan.synth.format = msl::synth::Format::kComplex2;
  plan.synth.sample_rate_hz = 16e6;
  plan.synth.seed = tb.options().seed + 212;
  SwitchStep step;
  step.arm_sample = 40 * kSamplesPerBlock + 300;
  step.rate = 32e6;
  step.dead_s = 5e-6;
  plan.steps.push_back(step);
  place_switches(env, plan);
  uint64_t block = plan.steps[0].block;
  uint64_t first = block * kSamplesPerBlock;
  plan.samples = first + static_cast<size_t>(0.008 * 32e6);

  // Boundaries in the word before the last of B - 1, at the first, middle and last sample of the last word, on the
  // first sample of B from the last old sample, at the fourth sample of B, and half way through the dead interval
  // (80 old sample periods long)
  const int prns[] = {2, 7, 12, 17, 23, 27, 30};
  const double positions[] = {before_sample(plan.synth, first - 17), before_sample(plan.synth, first - 16),
                              before_sample(plan.synth, first - 8),  before_sample(plan.synth, first - 1),
                              static_cast<double>(first) - 0.25,     before_sample(plan.synth, first + 3),
                              static_cast<double>(first) + 40.0};
  for (int index = 0; index < 7; index++) {
    msl::synth::Satellite satellite = boundary_satellite(plan.synth, prns[index], 500.0 * index - 1500.0, positions[index]);
    plan.synth.satellites.push_back(satellite);
    plan.channels.push_back(channel_on(4 * index, plan.synth, satellite, block - 3, index % 8));
  }

  // A start at B and one two blocks after it
  plan.channels.push_back(channel_on(40, plan.synth, plan.synth.satellites[2], block, 5));
  plan.channels.push_back(channel_on(41, plan.synth, plan.synth.satellites[4], block + 2, 6));
  for (tb::ChannelSetup& setup : plan.channels) setup.open_loop = true;

  plan.check_model = [&](const msl::model::Result& result) {
    int carried = 0;
    int dead = 0;
    for (const msl::model::ChannelResult& channel : result.channels) {
      carried += channel.carried_rescales;
      dead += channel.dead_boundaries;
      tb.check(channel.rescales == 1, "channel " + std::to_string(channel.channel) + " not rescaled in the model");
      tb.check(channel.records.size() >= 6, "channel " + std::to_string(channel.channel) + " has few records");
    }
    std::printf("model: %d rescales with a carried rate copy, %d boundaries inside the dead interval\n", carried, dead);
    if (carried < 3 || dead < 1) tb.fail("the placement misses the carried copy or the dead-interval boundary");
  };
  run_switches(env, plan);
}

namespace {

struct LatchCase {
  const char* name;
  double from_rate;
  double to_rate;
  double dead_s;
  int64_t latch_offset;  // first latch against sample 1,024 B
};

// Latch sum of the old time line taken to the new one, in 2^-16 sample, written out from the conversion rule
unsigned __int128 moved_latch(unsigned __int128 sum, const msl::model::RateSwitch& change) {
  const unsigned __int128 start = static_cast<unsigned __int128>(change.block * kSamplesPerBlock) << 16;
  const unsigned __int128 scaled = start + (((sum - start) * change.ratio) >> 24);
  const unsigned __int128 dead = static_cast<unsigned __int128>(change.dead) << 8;
  return scaled < start + dead ? start : scaled - dead;
}

// One switch with the latch sequence placed against B. Every latch sample the design reports in its measurement
// records must be the old sequence before B and the moved one from B on.
void latch_case(tb::Env& env, const LatchCase& spec, uint64_t seed) {
  tb::Tb& tb = env.tb;
  std::printf("%s\n", spec.name);
  tb.fe_clock().period_ps = period_ps(spec.from_rate);

  SwitchPlan plan;
  plan.synth.format = msl::synth::Format::kComplex2;
  plan.synth.sample_rate_hz = spec.from_rate;
  plan.synth.seed = seed;
  SwitchStep step;
  step.arm_sample = 76 * kSamplesPerBlock + 400;
  step.rate = spec.to_rate;
  step.dead_s = spec.dead_s;
  plan.steps.push_back(step);
  place_switches(env, plan);
  const uint64_t first = plan.steps[0].block * kSamplesPerBlock;

  plan.meas.enable = true;
  plan.meas.first = static_cast<uint64_t>(static_cast<int64_t>(first) + spec.latch_offset);
  latch_period(spec.from_rate, &plan.meas.period_int, &plan.meas.period_frac);
  const double ratio = spec.to_rate / spec.from_rate;
  const double old_period = static_cast<double>(plan.meas.period_int);
  plan.samples = first + static_cast<size_t>(ratio * (old_period + 2000.0)) + 72 * kSamplesPerBlock;

  // Four open-loop channels running well before the first latch
  const int prns[] = {5, 11, 18, 29};
  const double dopplers[] = {-1800.0, -250.0, 900.0, 2100.0};
  for (int index = 0; index < 4; index++) {
    msl::synth::Satellite satellite = tests::loop_satellite(prns[index], 170.0 * index + 3.3, dopplers[index], 48.0);
    plan.synth.satellites.push_back(satellite);
    tb::ChannelSetup setup = channel_on(3 + 17 * index, plan.synth, satellite, 2, static_cast<uint32_t>(1 + 2 * index));
    setup.open_loop = true;
    plan.channels.push_back(setup);
  }

  // Old sequence until B, the rule's conversion from there on
  auto expected_latches = [&plan, first](const msl::model::RateSwitch& change) {
    const unsigned __int128 period = uint64_t{plan.meas.period_int} << 16 | plan.meas.period_frac;
    const unsigned __int128 start = static_cast<unsigned __int128>(first) << 16;
    std::vector<uint64_t> latches;
    unsigned __int128 sum = static_cast<unsigned __int128>(plan.meas.first) << 16;
    for (; sum < start; sum += period) latches.push_back(static_cast<uint64_t>(sum >> 16));
    latches.push_back(static_cast<uint64_t>(moved_latch(sum, change) >> 16));
    return latches;
  };

  plan.check_model = [&](const msl::model::Result& result) {
    std::vector<uint64_t> expected = expected_latches(plan.steps[0].constants);
    for (uint64_t latch : expected)
      if (std::find(result.latches.begin(), result.latches.end(), latch) == result.latches.end())
        tb.fail(std::string(spec.name) + ": the model has no latch at " + std::to_string(latch));
    for (const msl::model::ChannelResult& channel : result.channels)
      if (channel.rescales != 1 || channel.meas_records.size() < expected.size())
        tb.fail(std::string(spec.name) + ": channel " + std::to_string(channel.channel) + " has " +
                std::to_string(channel.meas_records.size()) + " measurement records and " +
                std::to_string(channel.rescales) + " rescales in the model");
  };

  plan.check_design = [&](const msl::model::Result&, const std::vector<msl::model::RecordImage>&,
                          const std::vector<msl::model::RecordImage>& meas) {
    std::vector<uint64_t> expected = expected_latches(plan.steps[0].constants);
    std::map<uint32_t, std::vector<uint64_t>> seen;
    for (const msl::model::RecordImage& image : meas) {
      msl::model::MeasRecord record;
      if (msl::model::decode_meas_record(image, &record)) seen[record.channel].push_back(record.sample);
    }
    for (const tb::ChannelSetup& setup : plan.channels) {
      std::vector<uint64_t>& samples = seen[static_cast<uint32_t>(setup.channel)];
      std::string text;
      for (uint64_t sample : samples) text += " " + std::to_string(sample);
      for (uint64_t latch : expected)
        tb.check(std::find(samples.begin(), samples.end(), latch) != samples.end(),
                 std::string(spec.name) + ": channel " + std::to_string(setup.channel) + " has no measurement at " +
                     std::to_string(latch) + ", latch samples seen:" + text);
    }
    std::printf("%s: B = %llu, latches", spec.name, static_cast<unsigned long long>(plan.steps[0].block));
    for (uint64_t latch : expected) std::printf(" %llu", static_cast<unsigned long long>(latch));
    std::printf("\n");
  };
  run_switches(env, plan);
}

}  // namespace

// Latches around the switch block. A latch just before B advances only after the switch, and the next latch must
// still be the old latch plus the old period, converted.
MSL_TEST(rs_latch, 62500, 20000) {
  const LatchCase cases[] = {
      {"latch in the last word of B - 1", 16e6, 32e6, 0.0, -16},
      {"latch after ARM in block B - 4", 16e6, 32e6, 0.3e-6, -3000},
      {"latch advancing in block B + 1", 16e6, 32e6, 5e-6, -66000},
      {"latch advancing in block B - 1", 16e6, 32e6, 0.0, -(67584 + 300)},
      {"latch in the last word of B - 1, switch down", 32e6, 16e6, 0.3e-6, -16},
  };
  uint64_t seed = env.tb.options().seed + 217;
  for (const LatchCase& spec : cases) latch_case(env, spec, seed++);
}

// A latch two samples into B with 5 us of dead time converts to a sample before B, which is taken as B
MSL_TEST(rs_latch_floor, 62500, 20000) {
  latch_case(env, {"latch two samples into B, moved back to B", 16e6, 32e6, 5e-6, 2}, env.tb.options().seed + 223);
}

// Register reset values, access rules, ARM while armed, refused starts, and a cancel by stream break
MSL_TEST(rs_regs, 62500, 20000) {
  tb::Tb& tb = env.tb;
  env.bring_up();
  env.clear_status();

  const uint32_t registers[] = {MSL_RS_CTRL,       MSL_RS_RATE_K,  MSL_RS_RATIO, MSL_RS_PERIOD_INT,
                                MSL_RS_PERIOD_FRAC, MSL_RS_CORE_RATIO, MSL_RS_BLOCK, MSL_RS_DEAD,
                                MSL_RS_INC_SCALE,       MSL_RS_CYCLES};
  for (uint32_t address : registers) {
    uint32_t response = 0;
    uint32_t value = env.axil.read32(address, &response);
    tb.check(response == 0 && value == 0, "reset value of " + hex(address, 4) + ": " + hex(value) + " resp " +
                                              std::to_string(response));
  }

  // Holes answer SLVERR with zero data
  for (uint32_t address = 0x00C0; address <= 0x00FC; address += 4) {
    if (std::find(std::begin(registers), std::end(registers), address) != std::end(registers)) continue;
    uint32_t response = 0;
    uint32_t value = env.axil.read32(address, &response);
    tb.check(response == 2 && value == 0, "hole " + hex(address, 4) + " read " + hex(value) + " resp " +
                                              std::to_string(response));
    response = env.axil.write32(address, 0xFFFFFFFF);
    tb.check(response == 2, "hole " + hex(address, 4) + " write resp " + std::to_string(response));
  }

  // Read-write registers keep what is written, RO ones refuse writes
  struct Field {
    uint32_t address;
    uint32_t mask;
  };
  const Field writable[] = {{MSL_RS_RATE_K, 0xFFFFFFFF}, {MSL_RS_RATIO, 0xFFFFFFFF},      {MSL_RS_PERIOD_INT, 0xFFFFFFFF},
                            {MSL_RS_PERIOD_FRAC, 0xFFFF}, {MSL_RS_CORE_RATIO, 0xFFFFFFFF}, {MSL_RS_INC_SCALE, 0xFFFFFFFF}};
  for (const Field& field : writable) {
    for (uint32_t pattern : {0xA5A5A5A5u, 0x5A5A5A5Au}) {
      env.axil.write_ok(field.address, pattern);
      uint32_t value = env.axil.read_ok(field.address);
      tb.check(value == (pattern & field.mask), hex(field.address, 4) + " reads " + hex(value) + " after " + hex(pattern));
    }
  }
  for (uint32_t address : {MSL_RS_BLOCK, MSL_RS_DEAD, MSL_RS_CYCLES}) {
    uint32_t response = env.axil.write32(address, 0x1234);
    tb.check(response == 2, "RO " + hex(address, 4) + " write resp " + std::to_string(response));
    tb.check(env.axil.read_ok(address) == 0, "RO " + hex(address, 4) + " changed by a write");
  }
  env.axil.write_ok(MSL_RS_CTRL, MSL_RS_CTRL_DONE_MASK | MSL_RS_CTRL_CANCELLED_MASK | MSL_RS_CTRL_ARMED_MASK |
                                     MSL_RS_CTRL_STROBED_MASK);
  tb.check(env.axil.read_ok(MSL_RS_CTRL) == 0, "RS_CTRL W1C and RO bits set by a write");

  // Arm with the stream paused mid-block 5: B is 9, and a second ARM is refused
  msl::synth::Config synth;
  synth.sample_rate_hz = 16e6;
  synth.seed = tb.options().seed + 213;
  env.axil.write_ok(MSL_FE_CFG, MSL_FE_FORMAT_COMPLEX2 | MSL_FE_CFG_FE_ENABLE_MASK);
  env.axil.write_ok(MSL_IRQ_ENABLE, MSL_IRQ_RATE_SWITCH_MASK);
  env.fe.load(tb::pins_from(msl::synth::synthesize(synth, 40 * kSamplesPerBlock)));
  env.fe.run_to(5 * kSamplesPerBlock + 400);
  while (env.fe.taken() < 5 * kSamplesPerBlock + 400) tb.run_core_cycles(500);
  tb.run_core_cycles(2000);
  env.axil.write_ok(MSL_RS_CTRL, MSL_RS_CTRL_ARM_MASK);
  uint32_t control = env.axil.read_ok(MSL_RS_CTRL);
  tb.check(control == MSL_RS_CTRL_ARMED_MASK, "RS_CTRL after ARM " + hex(control));
  tb.check(env.axil.read_ok(MSL_RS_BLOCK) == 9, "RS_BLOCK after ARM at block 5");
  uint32_t response = env.axil.write32(MSL_RS_CTRL, MSL_RS_CTRL_ARM_MASK);
  tb.check(response == 2, "ARM while ARMED answered " + std::to_string(response));
  tb.check(env.axil.read_ok(MSL_RS_CTRL) == MSL_RS_CTRL_ARMED_MASK, "RS_CTRL changed by a refused ARM");

  // Starts are refused while armed
  tb::ChannelSetup setup;
  setup.channel = 6;
  setup.seeds = msl::model::ca_seeds(6);
  setup.start_block = 7;
  setup.code_freq = msl::synth::code_freq_word(0.0);
  uint32_t status = env.start_channel(setup);
  tb.check((status & MSL_CH_STATUS_REFUSED_MASK) && (status & MSL_CH_STATUS_STATE_MASK) == MSL_CH_STATE_IDLE,
           "start while ARMED gave CH_STATUS " + hex(status));
  uint32_t irq = env.axil.read_ok(MSL_IRQ_STATUS);
  tb.check(irq & MSL_IRQ_REFUSED_MASK, "IRQ_STATUS.REFUSED not set by the refused start: " + hex(irq));

  // A front-end reset cancels: no strobe, no DONE, no interrupt
  tb.set_fe_reset(true);
  tb.run_fe_cycles(3);
  tb.set_fe_reset(false);
  env.wait_fifo_ready();
  control = env.axil.read_ok(MSL_RS_CTRL);
  tb.check(control == MSL_RS_CTRL_CANCELLED_MASK, "RS_CTRL after a front-end reset while ARMED " + hex(control));
  env.fe.run();
  while (!env.fe.exhausted()) tb.run_core_cycles(2000);
  tb.check(env.fe.stray_strobes() == 0, "fe_rate_switch_o after a cancelled switch");
  irq = env.axil.read_ok(MSL_IRQ_STATUS);
  tb.check(!(irq & MSL_IRQ_RATE_SWITCH_MASK) && tb.top()->irq_o == 0, "RATE_SWITCH after a cancel: IRQ_STATUS " + hex(irq));
  env.axil.write_ok(MSL_RS_CTRL, MSL_RS_CTRL_CANCELLED_MASK);
  tb.check(env.axil.read_ok(MSL_RS_CTRL) == 0, "CANCELLED survives W1C");
}

namespace {

enum class ResetKind { kCore, kFrontEnd };

// One reset during a switch, armed at block 20 so that B is 24, either before the last old sample or in the dead
// interval after the strobe
void reset_case(tb::Env& env, ResetKind kind, bool after_strobe) {
  tb::Tb& tb = env.tb;
  std::string where = std::string(kind == ResetKind::kCore ? "core" : "front-end") + " reset " +
                      (after_strobe ? "in the dead interval" : "after ARM");
  std::printf("%s\n", where.c_str());
  tb.fe_clock().period_ps = 62500;

  SwitchPlan plan;
  plan.synth.sample_rate_hz = 16e6;
  plan.synth.seed = tb.options().seed + 214;
  plan.synth.satellites = {tests::loop_satellite(9, 100.0, 800.0, 47.0)};
  SwitchStep step;
  step.arm_sample = 20 * kSamplesPerBlock + 500;
  step.rate = 32e6;
  step.dead_s = 5e-6;
  plan.steps.push_back(step);
  place_switches(env, plan);
  plan.samples = 48 * kSamplesPerBlock;
  std::vector<msl::model::PinSample> pins = tb::pins_from(msl::synth::synthesize(plan.synth, plan.samples));

  env.bring_up();
  env.clear_status();
  env.axil.write_ok(MSL_FE_RATE_K, msl::model::fe_rate_k_from_rate(16e6));
  env.axil.write_ok(MSL_FE_CFG, MSL_FE_FORMAT_COMPLEX2 | MSL_FE_CFG_FE_ENABLE_MASK);
  env.axil.write_ok(MSL_IRQ_ENABLE, MSL_IRQ_RATE_SWITCH_MASK);
  for (int channel : {12, 50}) {
    tb::ChannelSetup setup = tests::channel_for(channel, plan.synth, plan.synth.satellites[0], 2, 7);
    env.start_channel(setup);
  }
  env.fe.load(pins);
  env.fe.set_gap_probability(0.0);
  env.fe.run_to(step.arm_sample);
  while (env.fe.taken() < step.arm_sample) tb.run_core_cycles(500);
  tb.run_core_cycles(2000);
  write_constants(env, plan.steps[0]);
  env.axil.write_ok(MSL_RS_CTRL, MSL_RS_CTRL_ARM_MASK);
  tb.check(env.axil.read_ok(MSL_RS_BLOCK) == 24, where + ": RS_BLOCK");

  // Into the 5 us hold, one old period and a microsecond or so after the last old sample
  if (after_strobe) {
    env.fe.switch_at(plan.steps[0].block * kSamplesPerBlock, period_ps(32e6), 5000000);
    env.fe.run();
    while (!env.fe.switches().back().last_old_ps) {
      if (env.fe.taken() > 26 * kSamplesPerBlock) tb.fail(where + ": stream stuck before sample 1,024 B - 1");
      tb.run_core_cycles(8);
    }
    tb.run_core_cycles((62500 + 1000000) / tb.core_clock().period_ps + tb.rng().below(40));
    tb.check(env.fe.switches().back().strobes == 1, where + ": no strobe in the cycle after sample 1,024 B - 1");
  } else {
    tb.run_core_cycles(1 + tb.rng().below(6));
  }

  // Reset at a random phase, a read of RS_CTRL in the first cycle after the release
  bool released = false;
  uint64_t first_cycles = env.reset_monitor.first_cycles_checked();
  uint64_t at = tb.now_ps() + 1 + tb.rng().below(tb.core_clock().period_ps);
  uint64_t length = kind == ResetKind::kCore ? kCoreResetPs : 3 * 62500;
  tb.at(at, [&] {
    if (kind == ResetKind::kCore) tb.set_core_reset(true); else tb.set_fe_reset(true);
  });
  tb.at(at + length, [&] {
    if (kind == ResetKind::kCore) tb.set_core_reset(false); else tb.set_fe_reset(false);
    env.axil.issue_read(MSL_RS_CTRL);
    released = true;
  });
  tb.run_until([&] { return released; }, 100000, where + " release");
  const tb::AxilAccess& access = env.axil.wait();
  // A front-end reset keeps STROBED when the strobe went out, a core reset clears every bit
  uint32_t strobed = after_strobe ? MSL_RS_CTRL_STROBED_MASK : 0;
  uint32_t expected = kind == ResetKind::kCore ? 0 : MSL_RS_CTRL_CANCELLED_MASK | strobed;
  bool answer = kind == ResetKind::kCore ? access.read_data == 0
                                         : access.read_data == (MSL_RS_CTRL_ARMED_MASK | strobed) ||
                                               access.read_data == (MSL_RS_CTRL_CANCELLED_MASK | strobed);
  tb.check(access.response == 0 && answer,
           where + ": RS_CTRL at the release " + hex(access.read_data) + " resp " + std::to_string(access.response));
  if (kind == ResetKind::kCore)
    tb.check(env.reset_monitor.first_cycles_checked() == first_cycles + 1, where + ": first cycle after reset not seen");
  env.wait_fifo_ready();
  uint32_t settled = env.axil.read_ok(MSL_RS_CTRL);
  tb.check(settled == expected, where + ": RS_CTRL after the reset " + hex(settled));

  // Nothing completes afterwards
  env.fe.run();
  while (!env.fe.exhausted()) tb.run_core_cycles(2000);
  tb.run_core_cycles(4000);
  uint32_t control = env.axil.read_ok(MSL_RS_CTRL);
  tb.check(control == expected, where + ": RS_CTRL at the end " + hex(control));
  uint32_t irq = env.axil.read_ok(MSL_IRQ_STATUS);
  tb.check(!(irq & MSL_IRQ_RATE_SWITCH_MASK), where + ": IRQ_STATUS " + hex(irq));
  if (kind == ResetKind::kCore) {
    for (uint32_t address : {MSL_RS_RATE_K, MSL_RS_RATIO, MSL_RS_BLOCK, MSL_RS_DEAD, MSL_RS_CYCLES}) {
      uint32_t value = env.axil.read_ok(address);
      tb.check(value == 0, where + ": " + hex(address, 4) + " reads " + hex(value) + " after the core reset");
    }
    uint32_t rate_k = env.axil.read_ok(MSL_FE_RATE_K);
    tb.check(rate_k == msl::model::kFeRateKReset, where + ": FE_RATE_K " + hex(rate_k));
  } else {
    tb.check(irq & MSL_IRQ_STREAM_BREAK_MASK, where + ": no stream break");
    for (int channel : {12, 50}) {
      uint32_t status = env.channel_status(channel);
      uint32_t cause = (status & MSL_CH_STATUS_CAUSE_MASK) >> MSL_CH_STATUS_CAUSE_SHIFT;
      tb.check((status & MSL_CH_STATUS_STATE_MASK) == MSL_CH_STATE_IDLE && cause == msl::model::kCauseStreamBreak,
               where + ": channel " + std::to_string(channel) + " CH_STATUS " + hex(status));
    }
  }
  if (!after_strobe) tb.check(env.fe.stray_strobes() == 0, where + ": strobe after the switch was cancelled");
}

}  // namespace

MSL_TEST(rs_resets, 62500, 20000) {
  reset_case(env, ResetKind::kCore, false);
  reset_case(env, ResetKind::kFrontEnd, false);
  reset_case(env, ResetKind::kCore, true);
  reset_case(env, ResetKind::kFrontEnd, true);
}

// A switch armed in an off interval waits for the wake, and the next off interval waits for the rescale
MSL_TEST(rs_off, 62500, 20000) {
  tb::Tb& tb = env.tb;
  msl::synth::Config synth;
  synth.sample_rate_hz = 16e6;
  synth.seed = tb.options().seed + 215;
  synth.satellites = {tests::loop_satellite(4, 300.0, -900.0, 48.0), tests::loop_satellite(21, 40.0, 1700.0, 48.0)};
  size_t samples = 160 * kSamplesPerBlock;
  env.fe.load(tb::pins_from(msl::synth::synthesize(synth, samples)));
  // Samples driven during the bring-up clear are lost, and the driver's count would run ahead of the ring
  env.fe.run_to(0);

  env.bring_up();
  env.clear_status();
  env.axil.write_ok(MSL_FE_RATE_K, msl::model::fe_rate_k_from_rate(16e6));
  env.axil.write_ok(MSL_FE_CFG, MSL_FE_FORMAT_COMPLEX2 | MSL_FE_CFG_FE_ENABLE_MASK);
  env.axil.write_ok(MSL_IRQ_ENABLE, MSL_IRQ_RATE_SWITCH_MASK);
  for (int index = 0; index < 2; index++)
    env.start_channel(tests::channel_for(10 + index, synth, synth.satellites[index], 2, 7));

  // On 10 blocks from block 8, off 20, wake 2; on again for 2 blocks after the wake
  env.fe.set_gap_probability(0.0);
  env.fe.run_to(8 * kSamplesPerBlock + 500);
  while (env.fe.taken() < 8 * kSamplesPerBlock + 500) tb.run_core_cycles(500);
  tb.run_core_cycles(2000);
  uint64_t whole = env.fe.taken() / 16 * 16;
  uint64_t index = env.sample_index();
  tb.check(index == whole || index + 2 * 16 == whole,
           "SAMPLE_INDEX " + std::to_string(index) + " after " + std::to_string(env.fe.taken()) + " samples");
  env.axil.write_ok(MSL_PWR_ON_BLOCKS, 10);
  env.axil.write_ok(MSL_PWR_OFF_BLOCKS, 20);
  env.axil.write_ok(MSL_PWR_WAKE_BLOCKS, 2);
  env.axil.write_ok(MSL_PWR_CTRL, MSL_PWR_CTRL_DUTY_ENABLE_MASK);
  env.fe.run();
  while (env.axil.read_ok(MSL_PWR_STATUS) != MSL_PWR_STATE_OFF) {
    if (env.fe.taken() > 40 * kSamplesPerBlock) tb.fail("the sequencer never reached OFF");
    tb.run_core_cycles(500);
  }
  uint32_t wake_block = env.axil.read_ok(MSL_PWR_WAKE_BLOCK);
  uint64_t on_block = wake_block - 2;
  tb.check(wake_block == 18 + 20 + 2, "PWR_WAKE_BLOCK " + std::to_string(wake_block));
  env.axil.write_ok(MSL_PWR_ON_BLOCKS, 2);

  // Arm in OFF: nothing moves until the sequencer is back in ON
  SwitchPlan plan;
  plan.synth = synth;
  SwitchStep step;
  step.arm_sample = on_block * kSamplesPerBlock + 512;
  step.rate = 32e6;
  step.dead_s = 0.3e-6;
  plan.steps.push_back(step);
  place_switches(env, plan);
  write_constants(env, plan.steps[0]);
  env.axil.write_ok(MSL_RS_CTRL, MSL_RS_CTRL_ARM_MASK);
  uint64_t last_off = 0;
  uint64_t first_on = UINT64_MAX;
  while (true) {
    uint64_t writer = env.sample_index() / kSamplesPerBlock;
    uint32_t state = env.axil.read_ok(MSL_PWR_STATUS);
    uint32_t block = env.axil.read_ok(MSL_RS_BLOCK);
    if (state == MSL_PWR_STATE_ON) {
      first_on = std::min(first_on, writer);
      if (block) break;
    } else {
      last_off = writer;
      tb.check(block == 0, "RS_BLOCK " + std::to_string(block) + " decided in power state " + std::to_string(state));
    }
    if (env.fe.taken() > (on_block + 6) * kSamplesPerBlock) tb.fail("no switch block after the wake");
    tb.run_core_cycles(200);
  }

  // B follows from the writer block at the return to ON; the stream is regenerated on that time line
  uint32_t block = env.axil.read_ok(MSL_RS_BLOCK);
  tb.check(block >= wake_block && block >= last_off + 4 && block <= first_on + 4,
           "RS_BLOCK " + std::to_string(block) + " with the sequencer back in ON between blocks " +
               std::to_string(last_off) + " and " + std::to_string(first_on));
  for (int channel : {10, 11}) {
    uint32_t status = env.channel_status(channel);
    tb.check((status & MSL_CH_STATUS_STATE_MASK) == MSL_CH_STATE_ACTIVE,
             "channel " + std::to_string(channel) + " not awake when B is decided: " + hex(status));
  }
  synth.rate_changes = {{uint64_t{block} * kSamplesPerBlock, 32e6, 0.3e-6}};
  if (env.fe.taken() >= uint64_t{block} * kSamplesPerBlock) tb.fail("the stream passed B before it was read");
  env.fe.replace(tb::pins_from(msl::synth::synthesize(synth, samples)));
  env.fe.switch_at(uint64_t{block} * kSamplesPerBlock, period_ps(32e6), 300000);
  plan.steps[0].block = block;
  plan.steps[0].constants.block = block;

  // The candidate block (W + 2) comes while ARMED, so the off interval is postponed past the completion
  complete_switch(env, plan.steps[0], {});
  uint64_t done_block = env.sample_index() / kSamplesPerBlock;
  while (env.axil.read_ok(MSL_PWR_STATUS) == MSL_PWR_STATE_ON) {
    if (env.fe.exhausted()) tb.fail("no second off interval");
    tb.run_core_cycles(500);
  }
  uint32_t off_block = env.axil.read_ok(MSL_PWR_OFF_BLOCK);
  tb.check(off_block > wake_block + 2 && off_block + 1 >= done_block && off_block <= done_block + 1,
           "second off interval at block " + std::to_string(off_block) + ", switch done at block " +
               std::to_string(done_block) + ", candidate " + std::to_string(wake_block + 2));
  env.axil.write_ok(MSL_PWR_CTRL, 0);
  uint32_t irq = env.axil.read_ok(MSL_IRQ_STATUS);
  tb.check(!(irq & (MSL_IRQ_CHAN_STOP_MASK | MSL_IRQ_STREAM_BREAK_MASK)), "IRQ_STATUS " + hex(irq));
}

// The driver's clock switch alone, with no switch armed: edges at the planned times, no sample lost, no strobe
MSL_TEST(rs_clock, 62500, 20000) {
  tb::Tb& tb = env.tb;
  msl::synth::Config synth;
  synth.sample_rate_hz = 16e6;
  synth.seed = tb.options().seed + 216;
  env.bring_up();
  env.clear_status();
  env.axil.write_ok(MSL_FE_CFG, MSL_FE_FORMAT_COMPLEX2 | MSL_FE_CFG_FE_ENABLE_MASK);
  env.fe.load(tb::pins_from(msl::synth::synthesize(synth, 40 * kSamplesPerBlock)));
  env.fe.set_gap_probability(0.1);

  struct Change {
    uint64_t block;
    uint64_t period_ps;
    uint64_t dead_ps;
  };
  const Change changes[] = {{10, 31250, 0}, {20, 62500, 5000000}, {30, 31250, 300000}};
  env.fe.run();
  for (const Change& change : changes) {
    uint64_t old_period = tb.fe_clock().period_ps;
    env.fe.switch_at(change.block * kSamplesPerBlock, change.period_ps, change.dead_ps);
    while (!env.fe.switches().back().done) tb.run_core_cycles(100);
    const tb::FeDriver::RateSwitch& seen = env.fe.switches().back();
    tb.check(seen.first_new_ps - seen.last_old_ps == old_period + change.dead_ps,
             "block " + std::to_string(change.block) + ": first new sample " +
                 std::to_string(seen.first_new_ps - seen.last_old_ps) + " ps after the last old one");
    uint64_t rises = tb.fe_cycles();
    uint64_t start = tb.now_ps();
    tb.run_fe_cycles(4);
    tb.check(tb.now_ps() - start <= 4 * change.period_ps && tb.now_ps() - start > 3 * change.period_ps &&
                 tb.fe_cycles() == rises + 4,
             "block " + std::to_string(change.block) + ": period after the switch");
    tb.check(seen.strobes == 0 && seen.stray_strobes == 0, "fe_rate_switch_o with no switch armed");
  }
  env.stream_all({});
  uint32_t lost = env.axil.read_ok(MSL_FE_LOST);
  tb.check(lost == 0, "FE_LOST = " + std::to_string(lost));
  uint32_t status = env.axil.read_ok(MSL_FE_STATUS);
  tb.check(!(status & MSL_FE_STATUS_STREAM_BREAK_MASK), "FE_STATUS " + hex(status));
}

namespace {

// Eight satellites with the same code phase, so that every channel's prompt boundary falls in the same block
std::vector<msl::synth::Satellite> aligned_sky() {
  const double dopplers[] = {-1900.0, -1350.0, -800.0, -250.0, 300.0, 850.0, 1200.0, 600.0};
  std::vector<msl::synth::Satellite> sky;
  for (int index = 0; index < 8; index++)
    sky.push_back(tests::loop_satellite(index + 1, 364.19, dopplers[index], 48.0, 0.11 * index));
  return sky;
}

// Fails unless, for every epoch posted before `end`, the boundaries of all channels lie in one block
void expect_one_block(tb::Tb& tb, const msl::model::Result& result, uint64_t end, const std::string& where) {
  std::map<uint16_t, std::pair<uint64_t, uint64_t>> blocks;  // epoch to lowest and highest block
  std::map<uint16_t, size_t> counts;
  for (const msl::model::ChannelResult& channel : result.channels) {
    for (const msl::model::EpochRecord& record : channel.records) {
      if (record.post_sample >= end || record.epoch == 0) continue;
      uint64_t block = record.boundary_sample / kSamplesPerBlock;
      auto found = blocks.find(record.epoch);
      if (found == blocks.end()) blocks[record.epoch] = {block, block};
      else found->second = {std::min(found->second.first, block), std::max(found->second.second, block)};
      counts[record.epoch]++;
    }
  }
  size_t full = 0;
  for (const auto& [epoch, range] : blocks) {
    if (counts[epoch] != result.channels.size()) continue;
    full++;
    if (range.first != range.second)
      tb.fail(where + ": boundaries of epoch " + std::to_string(epoch) + " spread over blocks " +
              std::to_string(range.first) + " to " + std::to_string(range.second));
  }
  std::printf("%s: %zu epochs with all %zu boundaries in one block\n", where.c_str(), full, result.channels.size());
  if (full < 2) tb.fail(where + ": fewer than two epochs with every channel's record in one block");
}

// Last prompt boundary of a channel before a sample, from its start phase and start increment
uint64_t nominal_boundary(const tb::ChannelSetup& setup, double rate, uint64_t epoch) {
  uint64_t increment = msl::model::code_inc_from_freq(setup.code_freq, msl::model::fe_rate_k_from_rate(rate));
  uint64_t start_phase = uint64_t{setup.code_chip} << 32 | setup.code_frac;
  uint64_t target = epoch * (uint64_t{1023} << 32);
  uint64_t offset = target <= start_phase ? 0 : (target - start_phase + increment - 1) / increment;
  return setup.start_block * kSamplesPerBlock + offset;
}

}  // namespace

// Loop-engine worst cases with 64 closed-loop channels whose prompt boundaries share a block, so that all 64
// records reach the loop engine together: first a switch from 16 to 32 MHz that rescales every channel at block
// B, then at 32 MHz a duty-cycle off interval whose wake propagates all 64 channels. CH_EPOCH of every channel is
// read 200 samples before a boundary and must show the record before it. The top's own assertion checks that
// every update lands within one code period.
MSL_TEST(loop_worst, 62500, 2222) {
  tb::Tb& tb = env.tb;

  // Rescale of every channel at one block boundary
  {
    SwitchPlan plan;
    plan.synth.format = msl::synth::Format::kComplex2;
    plan.synth.sample_rate_hz = 16e6;
    plan.synth.seed = tb.options().seed + 640;
    plan.synth.satellites = aligned_sky();
    plan.closed_loop = true;
    plan.loops = switch_profiles();
    for (int channel = 0; channel < 64; channel++)
      plan.channels.push_back(tests::closed_channel(channel, plan.synth, plan.synth.satellites[channel % 8], 2,
                                                    track_word(3, 1, channel % 2), 0.015 * (channel / 8 % 3), 4.0));
    SwitchStep step;
    step.arm_sample = 40 * kSamplesPerBlock + 512;
    step.rate = 32e6;
    step.dead_s = 0.3e-6;
    plan.steps = {step};
    plan.samples = (44 + 48) * kSamplesPerBlock;
    plan.check_model = [&](const msl::model::Result& result) {
      int updates = 0;
      for (const msl::model::ChannelResult& channel : result.channels) {
        if (channel.rescales != 1) tb.fail("channel " + std::to_string(channel.channel) + " rescaled " +
                                           std::to_string(channel.rescales) + " times in the model");
        for (const msl::model::EpochRecord& record : channel.records) updates += record.fields.update;
      }
      std::printf("rescale phase: %d loop updates in the model\n", updates);
      if (updates < 64 * 2) tb.fail("fewer than two loop updates per channel in the model");
      expect_one_block(tb, result, plan.samples, "rescale phase");
    };
    run_switches(env, plan);
  }

  // Off interval and a wake with 64 propagations, at 32 MHz
  tb.set_periods(tb.core_clock().period_ps, 31250);
  msl::model::DutyConfig config;
  config.on_blocks = 70;
  config.off_blocks = 62;
  config.wake_blocks = 4;
  const uint64_t enable_block = 4;
  msl::model::DutyPlan duty = msl::model::plan_duty(config, {{enable_block, true}}, msl::model::MeasConfig{}, 200);
  if (duty.intervals.empty()) tb.fail("the model takes no off interval");
  const msl::model::SleepInterval interval = duty.intervals[0];
  const uint64_t blocks = interval.wake_block + 40;
  duty = msl::model::plan_duty(config, {{enable_block, true}, {interval.wake_block + 2, false}}, msl::model::MeasConfig{},
                               blocks);

  tests::TrackPlan plan;
  plan.synth.format = msl::synth::Format::kComplex2;
  plan.synth.sample_rate_hz = 32e6;
  plan.synth.seed = tb.options().seed + 641;
  plan.synth.satellites = aligned_sky();
  plan.samples = blocks * kSamplesPerBlock;
  for (int channel = 0; channel < 64; channel++)
    plan.channels.push_back(tests::closed_channel(channel, plan.synth, plan.synth.satellites[channel % 8], 2,
                                                  track_word(3, 1, channel % 2), 0.015 * (channel / 8 % 3), 4.0));
  plan.ring_size_log2 = 9;
  plan.min_records_per_channel = 3;
  plan.actions.push_back({enable_block * kSamplesPerBlock + 512, [config](tb::Env& env) {
                            tests::write_duty_config(env, config);
                            env.axil.write_ok(tests::kPwrCtrl, tests::kDutyEnable);
                          }});
  plan.actions.push_back({(interval.wake_block + 2) * kSamplesPerBlock + 512, [](tb::Env& env) {
                            env.axil.write_ok(tests::kPwrCtrl, 0);
                          }});

  // CH_EPOCH of all 64 channels 200 samples before each boundary
  const tb::ChannelSetup reference = plan.channels[0];
  for (uint64_t epoch = 1;; epoch++) {
    uint64_t sample = nominal_boundary(reference, plan.synth.sample_rate_hz, epoch) - 200;
    if (sample + 2 * kSamplesPerBlock > plan.samples) break;
    plan.actions.push_back({sample, [&plan, sample](tb::Env& env) {
                              int late = 0;
                              for (size_t run = 0; run < plan.channels.size(); run++) {
                                int64_t expected = -1;
                                for (const msl::model::EpochRecord& record : plan.result->channels[run].records)
                                  if (record.post_sample < sample) expected = record.epoch;
                                if (expected < 0) continue;
                                uint32_t seen = env.axil.read_ok(MSL_CH_EPOCH(plan.channels[run].channel)) & 0xFFFF;
                                if (seen != static_cast<uint32_t>(expected)) {
                                  late++;
                                  env.tb.error("channel " + std::to_string(plan.channels[run].channel) +
                                               " CH_EPOCH " + std::to_string(seen) + " at sample " +
                                               std::to_string(sample) + ", the record of epoch " +
                                               std::to_string(expected) + " was posted before it");
                                }
                              }
                              std::printf("CH_EPOCH read 200 samples before the boundary at sample %llu: %d late\n",
                                          static_cast<unsigned long long>(sample + 200), late);
                            }, false});
  }
  std::sort(plan.actions.begin(), plan.actions.end(),
            [](const tests::TrackPlan::Action& a, const tests::TrackPlan::Action& b) { return a.sample < b.sample; });
  plan.check_model = [&](const msl::model::Scenario&, const msl::model::Result& result) {
    for (const msl::model::ChannelResult& channel : result.channels)
      if (channel.sleep_blocks.size() != 1)
        tb.fail("channel " + std::to_string(channel.channel) + " sleeps " + std::to_string(channel.sleep_blocks.size()) +
                " times in the model");
    std::printf("duty phase: off interval from block %llu, wake at block %llu, 64 propagations\n",
                static_cast<unsigned long long>(interval.off_block), static_cast<unsigned long long>(interval.wake_block));
    expect_one_block(tb, result, plan.samples, "duty phase");
  };
  tests::run_loops(env, plan, switch_profiles(), [&duty](msl::model::Scenario& scenario) { scenario.sleeps = duty.intervals; });
  uint32_t irq = env.axil.read_ok(MSL_IRQ_STATUS);
  tb.check(!(irq & (MSL_IRQ_CHAN_STOP_MASK | MSL_IRQ_STREAM_BREAK_MASK)) && (irq & MSL_IRQ_WAKE_MASK),
           "IRQ_STATUS " + hex(irq) + " after the wake");
}
