// Rate switch armed in an off interval, with the records of the woken channels against the model
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "loops.h"
#include "power.h"

namespace {

using msl::model::kSamplesPerBlock;
using tb::hex;

uint64_t sample_period_ps(double rate) { return static_cast<uint64_t>(std::llround(1e12 / rate)); }

uint32_t fixed24(double value) { return static_cast<uint32_t>(std::llround(std::ldexp(value, 24))); }

// Polls the ring until the power state is `state` (or leaves it, with `leave`), failing past `limit` samples
void wait_state(tb::Env& env, const std::vector<tb::RingReader*>& readers, uint32_t state, bool leave, uint64_t limit,
                const std::string& what) {
  while (((env.axil.read_ok(MSL_PWR_STATUS) & MSL_PWR_STATUS_STATE_MASK) == state) == leave) {
    if (env.fe.taken() > limit) env.tb.fail(what);
    env.run_polling(500, readers, 500);
  }
}

}  // namespace

// Two open-loop channels at 16 MHz through an off interval, a switch to 32 MHz armed in it and a second off interval
// after the switch. Every epoch record, before the first interval, between the two and after the second, must match
// the model run with both intervals and the switch as the design reports them.
MSL_TEST(rs_off_records, 62500, 20000) {
  tb::Tb& tb = env.tb;
  const double old_rate = 16e6;
  const double new_rate = 32e6;
  const double dead_s = 0.3e-6;
  msl::synth::Config synth;
  synth.format = msl::synth::Format::kComplex2;
  synth.sample_rate_hz = old_rate;
  synth.seed = tb.options().seed + 218;
  synth.satellites = {tests::loop_satellite(4, 300.0, -900.0, 48.0), tests::loop_satellite(21, 40.0, 1700.0, 48.0)};
  const size_t samples = 400 * kSamplesPerBlock;
  env.fe.load(tb::pins_from(msl::synth::synthesize(synth, samples)));
  // Samples driven during the bring-up clear are lost, and the driver's count would run ahead of the ring
  env.fe.run_to(0);

  env.bring_up();
  env.clear_status();
  env.axil.write_ok(MSL_FE_RATE_K, msl::model::fe_rate_k_from_rate(old_rate));
  env.axil.write_ok(MSL_FE_CFG, MSL_FE_FORMAT_COMPLEX2 | MSL_FE_CFG_FE_ENABLE_MASK);
  env.axil.write_ok(MSL_IRQ_ENABLE, MSL_IRQ_RATE_SWITCH_MASK);

  std::vector<msl::model::RecordImage> images;
  tb::RingReader ring(tb, env.axil, env.memory, MSL_RING_EPOCH);
  ring.configure(0x31'0000'0000ull, 8);
  ring.on_record = [&](const msl::model::RecordImage& image) {
    images.push_back(image);
    tb.progress();
  };
  const std::vector<tb::RingReader*> readers = {&ring};

  std::vector<tb::ChannelSetup> channels;
  for (int index = 0; index < 2; index++) {
    channels.push_back(tests::channel_for(10 + index, synth, synth.satellites[index], 2, 7));
    uint32_t status = env.start_channel(channels.back());
    tb.check(!(status & MSL_CH_STATUS_REFUSED_MASK), "channel " + std::to_string(10 + index) + " refused");
  }

  // First off interval: on 10 blocks from block 8, off 20, wake 2
  env.fe.set_gap_probability(0.0);
  env.fe.run_to(8 * kSamplesPerBlock + 500);
  while (env.fe.taken() < 8 * kSamplesPerBlock + 500) env.run_polling(500, readers, 500);
  env.run_polling(2000, readers);
  env.axil.write_ok(MSL_PWR_ON_BLOCKS, 10);
  env.axil.write_ok(MSL_PWR_OFF_BLOCKS, 20);
  env.axil.write_ok(MSL_PWR_WAKE_BLOCKS, 2);
  env.axil.write_ok(MSL_PWR_CTRL, MSL_PWR_CTRL_DUTY_ENABLE_MASK);
  env.fe.run();
  wait_state(env, readers, MSL_PWR_STATE_OFF, false, 40 * kSamplesPerBlock, "the sequencer never reached OFF");
  msl::model::SleepInterval first;
  first.off_block = env.axil.read_ok(MSL_PWR_OFF_BLOCK);
  first.wake_block = env.axil.read_ok(MSL_PWR_WAKE_BLOCK);
  first.on_block = first.wake_block - 2;
  env.axil.write_ok(MSL_PWR_ON_BLOCKS, 2);

  // Switch constants and ARM while the sequencer is in OFF
  msl::model::RateSwitch change;
  change.inc_scale = fixed24(old_rate / new_rate);
  change.ratio = fixed24(new_rate / old_rate);
  change.rate_k = msl::model::fe_rate_k_from_rate(new_rate);
  const double latch_samples = 0.01 * new_rate;
  change.period_int = static_cast<uint32_t>(std::floor(latch_samples));
  change.period_frac = 0;
  const double core_samples =
      static_cast<double>(tb.core_clock().period_ps) / static_cast<double>(sample_period_ps(new_rate));
  env.axil.write_ok(MSL_RS_RATE_K, change.rate_k);
  env.axil.write_ok(MSL_RS_RATIO, change.ratio);
  env.axil.write_ok(MSL_RS_INC_SCALE, change.inc_scale);
  env.axil.write_ok(MSL_RS_PERIOD_INT, change.period_int);
  env.axil.write_ok(MSL_RS_PERIOD_FRAC, change.period_frac);
  env.axil.write_ok(MSL_RS_CORE_RATIO, static_cast<uint32_t>(std::llround(std::ldexp(core_samples, 32))));
  env.axil.write_ok(MSL_RS_CTRL, MSL_RS_CTRL_ARM_MASK);

  // B once the sequencer is back in ON, then the stream regenerated on the switched time line
  uint32_t block = 0;
  while (!(block = env.axil.read_ok(MSL_RS_BLOCK))) {
    if (env.fe.taken() > (first.wake_block + 6) * kSamplesPerBlock) tb.fail("no switch block after the wake");
    env.run_polling(200, readers, 200);
  }
  if (env.fe.taken() >= uint64_t{block} * kSamplesPerBlock) tb.fail("the stream passed B before it was read");
  change.block = block;
  synth.rate_changes = {{uint64_t{block} * kSamplesPerBlock, new_rate, dead_s}};
  const std::vector<msl::model::PinSample> pins = tb::pins_from(msl::synth::synthesize(synth, samples));
  env.fe.replace(pins);
  env.fe.switch_at(uint64_t{block} * kSamplesPerBlock, sample_period_ps(new_rate),
                   static_cast<uint64_t>(std::llround(dead_s * 1e12)));

  uint32_t control = 0;
  while (!((control = env.axil.read_ok(MSL_RS_CTRL)) & MSL_RS_CTRL_DONE_MASK)) {
    if (env.fe.taken() > (uint64_t{block} + 12) * kSamplesPerBlock) tb.fail("no DONE 12 blocks after B");
    env.run_polling(500, readers, 500);
  }
  change.dead = env.axil.read_ok(MSL_RS_DEAD);
  std::printf("switch at block %u armed in the off interval from block %llu, RS_DEAD %.3f samples\n", block,
              static_cast<unsigned long long>(first.off_block), change.dead / 256.0);
  env.axil.write_ok(MSL_RS_CTRL, MSL_RS_CTRL_DONE_MASK);
  env.axil.write_ok(MSL_IRQ_STATUS, MSL_IRQ_RATE_SWITCH_MASK);

  // Second off interval, the last one: clearing DUTY_ENABLE lets it finish
  wait_state(env, readers, MSL_PWR_STATE_ON, true, (uint64_t{block} + 20) * kSamplesPerBlock, "no second off interval");
  msl::model::SleepInterval second;
  second.off_block = env.axil.read_ok(MSL_PWR_OFF_BLOCK);
  second.wake_block = env.axil.read_ok(MSL_PWR_WAKE_BLOCK);
  second.on_block = second.wake_block - 2;
  env.axil.write_ok(MSL_PWR_CTRL, 0);
  std::printf("off intervals %llu to %llu and %llu to %llu\n", static_cast<unsigned long long>(first.off_block),
              static_cast<unsigned long long>(first.wake_block), static_cast<unsigned long long>(second.off_block),
              static_cast<unsigned long long>(second.wake_block));
  tb.check(second.off_block > block && second.wake_block + 20 < samples / kSamplesPerBlock,
           "second off interval from block " + std::to_string(second.off_block) + " to " +
               std::to_string(second.wake_block) + " with B at " + std::to_string(block));
  env.stream_all(readers);
  env.run_polling(20000, readers);

  // Model with both intervals and the switch as the design reports them
  msl::model::Scenario scenario;
  scenario.global.fe_cfg = MSL_FE_FORMAT_COMPLEX2 | MSL_FE_CFG_FE_ENABLE_MASK;
  scenario.global.fe_rate_k = msl::model::fe_rate_k_from_rate(old_rate);
  for (const tb::ChannelSetup& setup : channels) scenario.runs.push_back(env.channel_run(setup));
  scenario.switches = {change};
  scenario.sleeps = {first, second};
  const msl::model::Result result = msl::model::run(scenario, pins);
  tb::RecordChecker checker(tb, "epoch", tb::kEpochFields, 8);
  const uint64_t complete = (pins.size() - 64) / kSamplesPerBlock * kSamplesPerBlock;
  size_t after_switch = 0;
  size_t after_wake = 0;
  for (const msl::model::ChannelResult& channel : result.channels) {
    tb.check(channel.rescales == 1 && channel.sleep_blocks.size() == 2,
             "channel " + std::to_string(channel.channel) + " rescaled " + std::to_string(channel.rescales) +
                 " times and slept " + std::to_string(channel.sleep_blocks.size()) + " times in the model");
    for (const msl::model::EpochRecord& record : channel.records) {
      bool needed = record.post_sample + kSamplesPerBlock <= complete;
      after_switch += needed && record.post_sample >= uint64_t{block} * kSamplesPerBlock;
      after_wake += needed && record.post_sample >= second.wake_block * kSamplesPerBlock;
      checker.expect(channel.channel, msl::model::encode_epoch_record(record), needed);
    }
  }
  for (const msl::model::RecordImage& image : images) checker.seen(image);
  checker.finish();
  tb.check(after_wake >= 2 * 8, "only " + std::to_string(after_wake) + " model records after the second wake");
  std::printf("%llu epoch records matched, %zu of the model's after B and %zu after the second wake\n",
              static_cast<unsigned long long>(checker.matched()), after_switch, after_wake);

  uint32_t drops = env.axil.read_ok(MSL_RING_DROPS(MSL_RING_EPOCH));
  tb.check(drops == 0, "RING_DROPS(0) = " + std::to_string(drops));
  uint32_t irq = env.axil.read_ok(MSL_IRQ_STATUS);
  tb.check(!(irq & (MSL_IRQ_CHAN_STOP_MASK | MSL_IRQ_STREAM_BREAK_MASK)), "IRQ_STATUS " + hex(irq));
  for (const tb::ChannelSetup& setup : channels) {
    uint32_t status = env.channel_status(setup.channel);
    tb.check((status & MSL_CH_STATUS_STATE_MASK) == MSL_CH_STATE_ACTIVE,
             "channel " + std::to_string(setup.channel) + " CH_STATUS " + hex(status));
  }
}
