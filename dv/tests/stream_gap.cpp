// Channel starts on either side of the gap that a front-end reset leaves in the stream
#include "track.h"

namespace {

using msl::model::kSamplesPerBlock;
using msl::model::RecordImage;

constexpr uint64_t kResetSample = 36 * kSamplesPerBlock + 512;

msl::synth::Satellite satellite(int prn, double chips, double doppler_hz) {
  msl::synth::Satellite result;
  result.prn = prn;
  result.code_phase_chips = chips;
  result.doppler_hz = doppler_hz;
  result.cn0_dbhz = 47.0;
  result.data_seed = static_cast<uint64_t>(prn);
  return result;
}

uint32_t generation_of(uint32_t status) { return (status & MSL_CH_STATUS_GEN_MASK) >> MSL_CH_STATUS_GEN_SHIFT; }

uint32_t wait_idle(tb::Env& env, int channel) {
  uint64_t end = env.tb.core_cycles() + 40000;
  uint32_t status = env.channel_status(channel);
  while ((status & MSL_CH_STATUS_STATE_MASK) != MSL_CH_STATE_IDLE && env.tb.core_cycles() < end) {
    env.tb.run_core_cycles(50);
    status = env.channel_status(channel);
  }
  return status;
}

void expect_stopped(tb::Env& env, int channel, uint32_t low, uint32_t high) {
  uint32_t seen_low = env.axil.read_ok(MSL_CH_STOPPED_LO);
  uint32_t seen_high = env.axil.read_ok(MSL_CH_STOPPED_HI);
  env.tb.check(seen_low == low && seen_high == high, "channel " + std::to_string(channel) + ": CH_STOPPED " +
                                                         tb::hex(seen_high) + "_" + tb::hex(seen_low) + ", expected " +
                                                         tb::hex(high) + "_" + tb::hex(low));
}

// The satellite moved so that sample index `index` sees what pin `pin` carries
msl::synth::Satellite shifted(const msl::synth::Satellite& source, double sample_rate_hz, uint64_t pin, uint64_t index) {
  msl::synth::Satellite result = source;
  double chips_per_sample = msl::synth::kChipRate * (1.0 + source.doppler_hz / msl::synth::kL1Hz) / sample_rate_hz;
  result.code_phase_chips += chips_per_sample * (static_cast<double>(pin) - static_cast<double>(index));
  while (result.code_phase_chips < 0) result.code_phase_chips += msl::synth::kCodeLength;
  return result;
}

}  // namespace

// 2-bit complex at 8 MHz, core at four times the sample clock
MSL_TEST(stream_gap, 125000, 31250) {
  tb::Tb& tb = env.tb;

  // Stimulus
  msl::synth::Config synth;
  synth.format = msl::synth::Format::kComplex2;
  synth.sample_rate_hz = 8e6;
  synth.seed = tb.options().seed + 21;
  synth.satellites = {satellite(8, 140.5, -1200.0), satellite(15, 901.25, 2200.0), satellite(27, 333.0, 600.0)};
  msl::synth::Output output = msl::synth::synthesize(synth, 8000 * 11);
  std::vector<msl::model::PinSample> pins = tb::pins_from(output);
  msl::model::GlobalConfig global;
  global.fe_cfg = MSL_FE_FORMAT_COMPLEX2 | MSL_FE_CFG_FE_ENABLE_MASK;
  global.fe_rate_k = msl::model::fe_rate_k_from_rate(synth.sample_rate_hz);

  // Bring-up and the epoch ring
  env.memory.set_backpressure(0.5, 0.6, 0.4);
  env.fe.load(pins);
  env.fe.set_gap_probability(0.1);
  env.fe.run_to(0);
  env.bring_up();
  env.clear_status();
  env.axil.write_ok(MSL_FE_RATE_K, global.fe_rate_k);
  env.axil.write_ok(MSL_FE_CFG, global.fe_cfg);
  env.axil.write_ok(MSL_IRQ_ENABLE, MSL_IRQ_CHAN_STOP_MASK);
  std::vector<RecordImage> early_records;
  tb::RingReader ring(tb, env.axil, env.memory, MSL_RING_EPOCH);
  ring.configure(0x07'4400'0000ull, 8);
  ring.on_record = [&](const RecordImage& image) { early_records.push_back(image); };
  env.epoch_ring = &ring;

  // Two channels on the old stream
  std::vector<tb::ChannelSetup> setups = {tests::channel_for(12, synth, synth.satellites[0], 1, 2),
                                          tests::channel_for(44, synth, synth.satellites[1], 2, 5)};
  for (const tb::ChannelSetup& setup : setups) {
    uint32_t status = env.start_channel(setup);
    tb.check(!(status & MSL_CH_STATUS_REFUSED_MASK),
             "channel " + std::to_string(setup.channel) + " start gave CH_STATUS " + tb::hex(status));
  }

  // Front-end reset at a random phase while samples flow, half way into a block
  env.fe.run();
  while (env.fe.taken() + 400 < kResetSample) {
    tb.run_core_cycles(2000);
    ring.poll();
  }
  while (env.fe.taken() < kResetSample) tb.step();
  bool released = false;
  uint64_t position = 0;
  uint64_t at = tb.now_ps() + 1 + tb.rng().below(tb.fe_clock().period_ps);
  tb.at(at, [&] {
    position = env.fe.taken();
    tb.set_fe_reset(true);
    env.fe.pause();
  });
  tb.at(at + 3 * tb.fe_clock().period_ps, [&] {
    tb.set_fe_reset(false);
    released = true;
  });
  uint64_t deadline = tb.core_cycles() + 100000;
  while (!released) {
    if (tb.core_cycles() > deadline) tb.fail("front-end reset never released");
    tb.step();
  }
  env.wait_fifo_ready();
  uint64_t resume = env.fe.taken();

  // Model front end: the old stream, the clear, then everything after the pause
  msl::model::FrontEnd front_end(global);
  front_end.push(pins.data(), position);
  uint64_t break_index = front_end.next_sample_index();
  front_end.clear();
  uint64_t new_index = front_end.next_sample_index();
  uint64_t new_block = new_index / kSamplesPerBlock;
  front_end.push(pins.data() + resume, pins.size() - resume);
  if (break_index % kSamplesPerBlock == 0 || new_block != break_index / kSamplesPerBlock + 1)
    tb.fail("reset at index " + std::to_string(break_index) + " is not inside a block");

  // The core rounded the index up to the next block
  uint64_t index = env.sample_index();
  tb.check(index == new_index, "SAMPLE_INDEX after the clear " + std::to_string(index) + ", expected " +
                                   std::to_string(new_index));
  std::printf("reset at pin %llu, index %llu; new stream from pin %llu at block %llu\n",
              static_cast<unsigned long long>(position), static_cast<unsigned long long>(break_index),
              static_cast<unsigned long long>(resume), static_cast<unsigned long long>(new_block));

  // Every run: the two old channels, two starts on old blocks (the one the reset cut and one written whole before
  // it), a restart on the first new block, a fresh channel one block later, and the cut block again once the new
  // stream has run for a while
  struct Starved {
    int channel;
    uint64_t block;
  };
  const Starved starved[] = {{20, new_block - 1}, {50, new_block - 5}};
  for (const Starved& entry : starved)
    setups.push_back(tests::channel_for(entry.channel, synth, synth.satellites[2], entry.block, 3));
  setups.push_back(tests::channel_for(12, synth, shifted(synth.satellites[0], synth.sample_rate_hz, resume, new_index),
                                      new_block, 4));
  setups.push_back(tests::channel_for(33, synth, shifted(synth.satellites[1], synth.sample_rate_hz, resume, new_index),
                                      new_block + 1, 6));
  setups.push_back(tests::channel_for(21, synth, synth.satellites[2], new_block - 1, 1));
  const uint64_t late_pin = resume + 20 * kSamplesPerBlock;
  const uint64_t late_index = new_index + 20 * kSamplesPerBlock;

  // Expected stops and records
  msl::model::Scenario scenario;
  scenario.global = global;
  for (size_t run = 0; run < setups.size(); run++) {
    msl::model::ChannelRun channel_run = env.channel_run(setups[run]);
    if (run >= 2) {
      channel_run.start_index = run == 6 ? late_index : new_index;
      channel_run.clears_before_start = 1;
    }
    scenario.runs.push_back(channel_run);
  }
  msl::model::Result result = msl::model::run(scenario, front_end);
  for (size_t run : {0, 1})
    tb.check(result.channels[run].cause == msl::model::kCauseStreamBreak, "model does not break run " + std::to_string(run));
  for (size_t run : {2, 3, 6})
    tb.check(result.channels[run].cause == msl::model::kCauseOverrun, "model does not overrun run " + std::to_string(run));

  // Status of the runs started just now against the model, then W1C of what they raised
  auto compare_stops = [&](const std::vector<size_t>& runs, const std::string& where) {
    uint32_t stopped[2] = {0, 0};
    for (size_t run : runs) {
      const msl::model::ChannelResult& expected = result.channels[run];
      uint32_t status = expected.cause == msl::model::kCauseNone ? env.channel_status(expected.channel)
                                                                  : wait_idle(env, expected.channel);
      uint32_t want = tests::model_status(result, run);
      tb.check(status == want, where + ": channel " + std::to_string(expected.channel) + " CH_STATUS " +
                                   tb::hex(status) + ", model " + tb::hex(want));
      if (expected.stopped()) stopped[expected.channel / 32] |= 1u << (expected.channel % 32);
    }
    expect_stopped(env, static_cast<int>(result.channels[runs.front()].channel), stopped[0], stopped[1]);
    bool any = stopped[0] || stopped[1];
    uint32_t irq = env.axil.read_ok(MSL_IRQ_STATUS) & MSL_IRQ_CHAN_STOP_MASK;
    tb.check(irq == (any ? MSL_IRQ_CHAN_STOP_MASK : 0u) && tb.top()->irq_o == any,
             where + ": IRQ_STATUS.CHAN_STOP " + tb::hex(irq) + " irq_o " + std::to_string(tb.top()->irq_o));
    env.axil.write_ok(MSL_CH_STOPPED_LO, stopped[0]);
    env.axil.write_ok(MSL_CH_STOPPED_HI, stopped[1]);
    env.axil.write_ok(MSL_IRQ_STATUS, MSL_IRQ_CHAN_STOP_MASK);
  };

  // The break stopped both channels, then the host clears it
  uint32_t fe_status = env.axil.read_ok(MSL_FE_STATUS);
  tb.check(fe_status == MSL_FE_STATUS_STREAM_BREAK_MASK, "FE_STATUS after the reset " + tb::hex(fe_status));
  compare_stops({0, 1}, "after the reset");
  env.axil.write_ok(MSL_FE_STATUS, MSL_FE_STATUS_STREAM_BREAK_MASK);
  env.axil.write_ok(MSL_IRQ_STATUS, MSL_IRQ_MASK);
  fe_status = env.axil.read_ok(MSL_FE_STATUS);
  tb.check(fe_status == 0 && tb.top()->irq_o == 0, "FE_STATUS " + tb::hex(fe_status) + " or irq_o set after W1C");

  // Starts on blocks of the old stream
  for (size_t run : {2, 3}) {
    std::string where = "channel " + std::to_string(setups[run].channel) + " started at old block " +
                        std::to_string(setups[run].start_block);
    uint32_t status = env.start_channel(setups[run]);
    tb.check(!(status & MSL_CH_STATUS_REFUSED_MASK), where + ": refused, CH_STATUS " + tb::hex(status));
    compare_stops({run}, where);
    tb.check(tb.top()->irq_o == 0, where + ": irq_o still high after W1C");
  }

  // Expected records
  uint64_t old_end = break_index / kSamplesPerBlock * kSamplesPerBlock - kSamplesPerBlock;
  uint64_t new_end = (result.words.back().index + 1) * msl::model::kSamplesPerWord - 64;
  tb::RecordChecker checker(tb, "epoch", tb::kEpochFields, 8);
  checker.allow_missing = true;
  std::vector<size_t> required(setups.size(), 0);
  for (size_t run = 0; run < setups.size(); run++) {
    const msl::model::ChannelResult& channel = result.channels[run];
    tb.check(!channel.refused, "model refuses run " + std::to_string(run));
    for (const msl::model::EpochRecord& record : channel.records) {
      uint64_t block_end = (record.post_sample / kSamplesPerBlock + 1) * kSamplesPerBlock;
      bool needed = run < 2 ? block_end <= old_end : block_end + kSamplesPerBlock <= new_end;
      required[run] += needed;
      checker.expect(channel.channel, msl::model::encode_epoch_record(record), needed);
    }
  }
  if (required[0] < 2 || required[1] < 2 || required[4] < 4 || required[5] < 4)
    tb.fail("model gives too few required records to mean anything");
  for (const RecordImage& image : early_records) checker.seen(image);
  ring.on_record = [&](const RecordImage& image) { checker.seen(image); };

  for (size_t run : {4, 5}) {
    uint32_t status = env.start_channel(setups[run]);
    tb.check(!(status & MSL_CH_STATUS_REFUSED_MASK) && generation_of(status) == result.channels[run].generation,
             "channel " + std::to_string(setups[run].channel) + " start on the new stream gave CH_STATUS " +
                 tb::hex(status) + ", model generation " + std::to_string(result.channels[run].generation));
  }
  env.tb.run_core_cycles(200);
  compare_stops({4, 5}, "starts on the new stream");

  // New stream to the end, with the cut block started again while samples flow
  env.fe.run();
  bool late_started = false;
  while (!env.fe.exhausted()) {
    tb.run_core_cycles(2000);
    ring.poll();
    if (late_started || env.fe.taken() < late_pin) continue;
    uint64_t before = env.sample_index();
    env.start_channel(setups[6]);
    uint64_t after = env.sample_index();
    tb.check(after > before && before / kSamplesPerBlock >= new_block && after / kSamplesPerBlock < new_block + 60,
             "late start taken between SAMPLE_INDEX " + std::to_string(before) + " and " + std::to_string(after));
    compare_stops({6}, "channel 21 started at the cut block with the new stream flowing");
    late_started = true;
  }
  tb.check(late_started, "the late start never happened");
  uint64_t timeout = tb.core_cycles() + 200000;
  while (!checker.all_required_seen() && tb.core_cycles() < timeout) env.run_polling(2000, {&ring});

  // No stop after the overruns
  uint32_t irq = env.axil.read_ok(MSL_IRQ_STATUS);
  tb.check(irq == 0, "IRQ_STATUS at the end " + tb::hex(irq));
  expect_stopped(env, 33, 0, 0);
  for (size_t run : {4, 5}) env.stop_channel(setups[run].channel);
  env.run_polling(20000, {&ring});
  for (size_t run : {4, 5}) {
    uint32_t status = env.channel_status(setups[run].channel);
    tb.check(status == (MSL_CH_STATE_IDLE | result.channels[run].generation << MSL_CH_STATUS_GEN_SHIFT |
                        MSL_CH_CAUSE_HOST << MSL_CH_STATUS_CAUSE_SHIFT),
             "channel " + std::to_string(setups[run].channel) + " after the host stop: CH_STATUS " + tb::hex(status));
  }
  checker.finish();
  uint32_t drops = env.axil.read_ok(MSL_RING_DROPS(MSL_RING_EPOCH));
  tb.check(drops == 0, "RING_DROPS(0) = " + std::to_string(drops));
  env.epoch_ring = nullptr;
  std::printf("%llu epoch records matched, %zu and %zu required on the new stream\n",
              static_cast<unsigned long long>(checker.matched()), required[4], required[5]);
}
