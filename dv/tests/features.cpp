// Sample formats, spacing, overrun, DMA errors, restarts and lane duty through epoch records
#include <array>
#include <memory>

#include "track.h"

namespace {

msl::synth::Satellite satellite(int prn, double chips, double doppler_hz, double cn0_dbhz = 48.0) {
  msl::synth::Satellite result;
  result.prn = prn;
  result.code_phase_chips = chips;
  result.doppler_hz = doppler_hz;
  result.cn0_dbhz = cn0_dbhz;
  result.data_seed = static_cast<uint64_t>(prn);
  return result;
}

tests::TrackPlan plan_8mhz(tb::Env& env, size_t epochs) {
  tests::TrackPlan plan;
  plan.synth.format = msl::synth::Format::kComplex2;
  plan.synth.sample_rate_hz = 8e6;
  plan.synth.seed = env.tb.options().seed;
  plan.synth.satellites = {satellite(9, 511.5, -900.0), satellite(22, 3.75, 2500.0)};
  plan.samples = 8000 * epochs;
  return plan;
}

}  // namespace

// Every format with swap and inversion, epoch records and AGC counts against the model
MSL_TEST(formats, 125000, 31250) {
  struct Case {
    uint32_t format;
    bool swap;
    bool invert;
  };
  const Case cases[] = {{0, false, false}, {0, false, true}, {1, false, false}, {1, false, true}, {2, false, false},
                        {2, true, false},  {2, false, true}, {2, true, true},   {3, false, false}};
  uint64_t base = 0x40'0000'0000ull - 0x10'0000ull;
  for (const Case& test_case : cases) {
    std::printf("format %u swap %d invert %d\n", test_case.format, test_case.swap, test_case.invert);
    tests::TrackPlan plan = plan_8mhz(env, 5);
    bool real = test_case.format < 2;
    plan.synth.format = test_case.format == 0 ? msl::synth::Format::kReal1
                        : test_case.format == 1 ? msl::synth::Format::kReal2
                                                : msl::synth::Format::kComplex2;
    plan.synth.if_hz = real ? 2.0e6 : 0.5e6;
    plan.synth.invert_spectrum = test_case.invert;
    plan.fe_cfg = test_case.format << MSL_FE_CFG_FORMAT_SHIFT | (test_case.swap ? MSL_FE_CFG_IQ_SWAP_MASK : 0) |
                  (test_case.invert ? MSL_FE_CFG_SPECTRAL_INV_MASK : 0);
    plan.agc_window = 37;
    plan.ring_base = base;
    base += 0x10000;
    plan.channels = {tests::channel_for(1, plan.synth, plan.synth.satellites[0], 1, 3),
                     tests::channel_for(2, plan.synth, plan.synth.satellites[1], 2, 5)};
    plan.min_records_per_channel = 2;
    tests::run_track(env, plan);
    if (env.tb.error_count()) break;
  }
}

// Spacings 0 to 7 side by side at 8 MHz, and one channel changing spacing while the others run
MSL_TEST(spacing, 125000, 31250) {
  tests::TrackPlan plan = plan_8mhz(env, 6);
  for (int spacing = 0; spacing < 8; spacing++)
    plan.channels.push_back(tests::channel_for(10 + spacing, plan.synth, plan.synth.satellites[spacing % 2], 1 + spacing % 3,
                                               static_cast<uint32_t>(spacing)));
  uint64_t pause = 21 * 1024 + 500;
  plan.actions.push_back({pause, [](tb::Env& env) { env.axil.write_ok(MSL_CH_TRACK(12), 6); }});
  plan.min_records_per_channel = 4;
  tests::run_track(env, plan, [pause](msl::model::Scenario& scenario) {
    scenario.runs[2].track_writes.push_back({pause / msl::model::kSamplesPerBlock, 6});
  });
}

// At 4.092 MHz only spacing 0 is legal: a start with spacing 1 is refused and a later change to 3 is ignored
MSL_TEST(spacing_refused, 244379, 31250) {
  tests::TrackPlan plan;
  plan.synth.format = msl::synth::Format::kComplex2;
  plan.synth.sample_rate_hz = 4.092e6;
  plan.synth.seed = env.tb.options().seed;
  plan.synth.satellites = {satellite(14, 200.5, 0.0)};
  plan.samples = 4092 * 5;
  plan.channels = {tests::channel_for(0, plan.synth, plan.synth.satellites[0], 1, 0),
                   tests::channel_for(1, plan.synth, plan.synth.satellites[0], 1, 1)};
  uint64_t pause = 8 * 1024 + 300;
  plan.actions.push_back({pause, [](tb::Env& env) {
                            env.axil.write_ok(MSL_CH_TRACK(0), 3);
                            env.tb.run_core_cycles(200);
                          }});
  plan.min_records_per_channel = 0;
  tests::TrackOutcome outcome = tests::run_track(env, plan, [pause](msl::model::Scenario& scenario) {
    scenario.runs[0].track_writes.push_back({pause / msl::model::kSamplesPerBlock, 3});
  });
  env.tb.check(outcome.result.channels[1].refused, "model does not refuse the spacing-1 start at 4.092 MHz");
  env.tb.check(outcome.result.channels[0].spacing_refused, "model does not flag the spacing change");
  uint32_t status = env.channel_status(1);
  env.tb.check(status & MSL_CH_STATUS_REFUSED_MASK, "illegal start not refused: CH_STATUS(1) " + tb::hex(status));
  status = env.channel_status(0);
  env.tb.check(status & MSL_CH_STATUS_SPACING_REFUSED_MASK, "illegal spacing change not flagged: CH_STATUS(0) " + tb::hex(status));
}

// Starts 69, 63 and 62 blocks behind the writer with the samples paused, then 62 and 63 behind while they flow,
// and a restart of an overrun channel on the block being written. The writer block of every start is known, so
// which runs are overrun does not depend on scheduling.
MSL_TEST(overrun, 125000, 31250) {
  using msl::model::kSamplesPerBlock;
  tests::TrackPlan plan = plan_8mhz(env, 15);
  plan.pins = tb::pins_from(msl::synth::synthesize(plan.synth, plan.samples));
  msl::model::GlobalConfig global;
  global.fe_cfg = plan.fe_cfg | MSL_FE_CFG_FE_ENABLE_MASK;
  auto writer_after = [&](uint64_t samples) {
    msl::model::FrontEnd front_end(global);
    front_end.push(plan.pins.data(), samples);
    return front_end.next_sample_index();
  };
  const uint64_t paused = 70 * kSamplesPerBlock + 256;
  const uint64_t flowing = 76 * kSamplesPerBlock + 100;
  const uint64_t paused_index = writer_after(paused);
  const uint64_t paused_block = paused_index / kSamplesPerBlock;
  const uint64_t flowing_block = writer_after(flowing) / kSamplesPerBlock;

  const auto& satellites = plan.synth.satellites;
  tb::ChannelSetup starved;
  starved.channel = 33;
  starved.start_block = 1;
  starved.seeds = msl::model::ca_seeds(2);
  plan.channels = {tests::channel_for(4, plan.synth, satellites[0], 1, 2),
                   tests::channel_for(5, plan.synth, satellites[1], 2, 4),
                   starved,
                   tests::channel_for(34, plan.synth, satellites[0], paused_block - 63, 1),
                   tests::channel_for(35, plan.synth, satellites[1], paused_block - 62, 5),
                   tests::channel_for(36, plan.synth, satellites[0], flowing_block - 62, 3),
                   tests::channel_for(37, plan.synth, satellites[1], flowing_block - 63, 6),
                   tests::channel_for(34, plan.synth, satellites[1], flowing_block, 2)};
  plan.skip_start = {2, 3, 4, 5, 6, 7};
  plan.min_records_per_channel = 0;

  // Model against the design for starts taken just now
  auto compare_starts = [&plan](tb::Env& env, const std::vector<int>& runs, const std::string& where) {
    const msl::model::Result& result = *plan.result;
    uint32_t stopped[2] = {0, 0};
    for (int run : runs) {
      const msl::model::ChannelResult& expected = result.channels[run];
      uint32_t want = tests::model_status(result, run);
      uint32_t status = env.channel_status(expected.channel);
      env.tb.check(status == want, where + ": channel " + std::to_string(expected.channel) + " CH_STATUS " +
                                       tb::hex(status) + ", model " + tb::hex(want));
      if (expected.stopped()) stopped[expected.channel / 32] |= 1u << (expected.channel % 32);
    }
    uint32_t low = env.axil.read_ok(MSL_CH_STOPPED_LO);
    uint32_t high = env.axil.read_ok(MSL_CH_STOPPED_HI);
    env.tb.check(low == stopped[0] && high == stopped[1], where + ": CH_STOPPED " + tb::hex(high) + "_" +
                                                              tb::hex(low) + ", model " + tb::hex(stopped[1]) + "_" +
                                                              tb::hex(stopped[0]));
    bool any = stopped[0] || stopped[1];
    uint32_t irq = env.axil.read_ok(MSL_IRQ_STATUS);
    env.tb.check(irq == (any ? MSL_IRQ_CHAN_STOP_MASK : 0u) && env.tb.top()->irq_o == any,
                 where + ": IRQ_STATUS " + tb::hex(irq) + " irq_o " + std::to_string(env.tb.top()->irq_o));
    env.axil.write_ok(MSL_CH_STOPPED_LO, low);
    env.axil.write_ok(MSL_CH_STOPPED_HI, high);
    env.axil.write_ok(MSL_IRQ_STATUS, irq);
    env.tb.check(env.tb.top()->irq_o == 0, where + ": irq_o still high after W1C");
  };

  plan.actions.push_back({paused, [&plan, paused_index, compare_starts](tb::Env& env) {
                            const msl::model::Result& result = *plan.result;
                            const uint32_t overrun = msl::model::kCauseOverrun;
                            env.tb.check(result.channels[2].cause == overrun && result.channels[3].cause == overrun &&
                                             result.channels[6].cause == overrun,
                                         "model does not overrun the starts 63 or more blocks behind");
                            for (int run : {0, 1, 4, 5, 7})
                              env.tb.check(result.channels[run].records.size() >= 4,
                                           "model gives run " + std::to_string(run) + " too few records");
                            uint64_t index = env.sample_index();
                            env.tb.check(index == paused_index, "paused SAMPLE_INDEX " + std::to_string(index) +
                                                                    ", model " + std::to_string(paused_index));
                            env.axil.write_ok(MSL_IRQ_ENABLE, MSL_IRQ_CHAN_STOP_MASK);
                            for (int run : {2, 3, 4}) env.start_channel(plan.channels[run]);
                            env.tb.run_core_cycles(2000);
                            compare_starts(env, {2, 3, 4}, "starts with the samples paused");
                          }});

  // The writer must stay in one block across the starts, or their outcome would depend on timing
  plan.actions.push_back({flowing, [&plan, flowing, flowing_block, compare_starts](tb::Env& env) {
                            env.fe.run();
                            while (env.fe.taken() < flowing + 200) env.tb.run_core_cycles(20);
                            uint64_t before = env.sample_index();
                            for (int run : {5, 6, 7}) env.start_channel(plan.channels[run]);
                            uint64_t after = env.sample_index();
                            env.tb.check(before / kSamplesPerBlock == flowing_block &&
                                             after / kSamplesPerBlock == flowing_block && after > before,
                                         "starts with the samples flowing were taken between SAMPLE_INDEX " +
                                             std::to_string(before) + " and " + std::to_string(after) +
                                             ", not inside block " + std::to_string(flowing_block));
                            env.tb.run_core_cycles(2000);
                            compare_starts(env, {5, 6, 7}, "starts with the samples flowing");
                          }});

  const uint64_t flowing_index = flowing_block * kSamplesPerBlock;
  tests::run_track(env, plan, [paused_index, flowing_index](msl::model::Scenario& scenario) {
    for (int run : {2, 3, 4}) scenario.runs[run].start_index = paused_index;
    for (int run : {5, 6, 7}) scenario.runs[run].start_index = flowing_index;
  });
}

// Host stop and restart of one channel mid-stream; nothing of the old generation may follow the restart
MSL_TEST(stop_restart, 125000, 31250) {
  tests::TrackPlan plan = plan_8mhz(env, 9);
  plan.channels = {tests::channel_for(6, plan.synth, plan.synth.satellites[0], 1, 3),
                   tests::channel_for(7, plan.synth, plan.synth.satellites[1], 1, 2)};
  uint64_t pause = 30 * 1024 + 700;
  uint64_t slot = pause / msl::model::kSamplesPerBlock;
  tb::ChannelSetup second = tests::channel_for(7, plan.synth, plan.synth.satellites[0], slot, 5);
  plan.channels.push_back(second);
  plan.skip_start = {2};
  plan.actions.push_back({pause, [second](tb::Env& env) {
                            env.stop_channel(7);
                            uint64_t end = env.tb.core_cycles() + 50000;
                            while ((env.channel_status(7) & MSL_CH_STATUS_STATE_MASK) != MSL_CH_STATE_IDLE) {
                              if (env.tb.core_cycles() > end) env.tb.fail("channel 7 never became idle after the stop");
                              env.tb.run_core_cycles(20);
                            }
                            uint32_t status = env.start_channel(second);
                            env.tb.check((status & MSL_CH_STATUS_GEN_MASK) >> MSL_CH_STATUS_GEN_SHIFT == 2,
                                         "restart gave CH_STATUS " + tb::hex(status));
                          }});
  // The first run ends where the restart takes over
  plan.min_records_per_channel = 0;
  tests::run_track(env, plan, [slot](msl::model::Scenario& scenario) { scenario.runs[1].stop_block = slot; });
}

// Ring full with drops, then error responses halting the ring, then a restart
MSL_TEST(dma, 125000, 31250) {
  tests::TrackPlan plan = plan_8mhz(env, 16);
  plan.channels = {tests::channel_for(12, plan.synth, plan.synth.satellites[0], 1, 4)};
  plan.ring_size_log2 = 2;
  plan.allow_missing = true;
  plan.aw_ready = 0.3;
  plan.w_ready = 0.4;
  plan.b_valid = 0.2;
  plan.min_records_per_channel = 0;
  env.memory.inject(MSL_RING_EPOCH, 7, MSL_RESP_SLVERR);
  env.memory.inject(MSL_RING_EPOCH, 9, MSL_RESP_DECERR);

  // The host stops reading until the ring fills
  plan.actions.push_back({1024, [](tb::Env& env) { env.epoch_ring->auto_acknowledge = false; }});
  plan.actions.push_back({44000, [](tb::Env& env) {
                            uint32_t written = env.axil.read_ok(MSL_RING_WRITE_INDEX(MSL_RING_EPOCH));
                            env.tb.check(written == env.epoch_ring->read_index() + 4,
                                         "full ring write index " + std::to_string(written));
                            uint32_t drops = env.axil.read_ok(MSL_RING_DROPS(MSL_RING_EPOCH));
                            env.tb.check(drops > 0, "no drops counted with the ring full");
                            uint32_t irq = env.axil.read_ok(MSL_IRQ_STATUS);
                            env.tb.check(irq & MSL_IRQ_RING_FULL_MASK, "RING_FULL not set: IRQ_STATUS " + tb::hex(irq));
                            env.axil.write_ok(MSL_RING_DROPS(MSL_RING_EPOCH), 0);
                            drops = env.axil.read_ok(MSL_RING_DROPS(MSL_RING_EPOCH));
                            env.tb.check(drops == 0, "RING_DROPS not cleared by a write: " + std::to_string(drops));
                            env.axil.write_ok(MSL_IRQ_STATUS, MSL_IRQ_RING_FULL_MASK);
                            env.epoch_ring->auto_acknowledge = true;
                            env.epoch_ring->poll();
                          }});

  // Each error halts the ring until the host restarts it
  auto check_halt = [](uint32_t response) {
    return [response](tb::Env& env) {
      uint32_t status = env.axil.read_ok(MSL_RING_STATUS(MSL_RING_EPOCH)) & ~MSL_RING_STATUS_BUSY_MASK;
      uint32_t wanted = MSL_RING_STATUS_HALTED_MASK | response << MSL_RING_STATUS_RESP_SHIFT;
      env.tb.check(status == wanted, "RING_STATUS " + tb::hex(status) + ", expected " + tb::hex(wanted));
      uint32_t irq = env.axil.read_ok(MSL_IRQ_STATUS);
      env.tb.check(irq & MSL_IRQ_RING_ERROR_MASK, "RING_ERROR not set: IRQ_STATUS " + tb::hex(irq));
      uint32_t before = env.axil.read_ok(MSL_RING_WRITE_INDEX(MSL_RING_EPOCH));
      env.tb.run_core_cycles(20000);
      uint32_t after = env.axil.read_ok(MSL_RING_WRITE_INDEX(MSL_RING_EPOCH));
      env.tb.check(before == after, "write index moved while halted");
      uint64_t end = env.tb.core_cycles() + 20000;
      while (env.axil.read_ok(MSL_RING_STATUS(MSL_RING_EPOCH)) & MSL_RING_STATUS_BUSY_MASK) {
        if (env.tb.core_cycles() > end) env.tb.fail("BUSY never cleared on the halted ring");
        env.tb.run_core_cycles(8);
      }
      env.axil.write_ok(MSL_RING_STATUS(MSL_RING_EPOCH), MSL_RING_STATUS_HALTED_MASK);
      env.axil.write_ok(MSL_IRQ_STATUS, MSL_IRQ_RING_ERROR_MASK | MSL_IRQ_RING_FULL_MASK);
      status = env.axil.read_ok(MSL_RING_STATUS(MSL_RING_EPOCH));
      env.tb.check((status & MSL_RING_STATUS_HALTED_MASK) == 0, "ring still halted after W1C: " + tb::hex(status));
    };
  };
  plan.actions.push_back({92000, check_halt(MSL_RESP_SLVERR)});
  plan.actions.push_back({116000, check_halt(MSL_RESP_DECERR)});
  tests::TrackOutcome outcome = tests::run_track(env, plan);
  (void)outcome;
}

// Twelve channels at 8 MHz with the core at 450 MHz: the lane clock must be enabled at most 3 % of the time
MSL_TEST(lane_duty, 125000, 2222) {
  tests::TrackPlan plan = plan_8mhz(env, 4);
  for (int channel = 0; channel < 12; channel++)
    plan.channels.push_back(tests::channel_for(channel * 5, plan.synth, plan.synth.satellites[channel % 2], 1, channel % 8));
  auto counters = std::make_shared<std::array<uint64_t, 2>>();
  plan.actions.push_back({8 * 1024 + 100, [counters](tb::Env& env) {
                            (*counters)[0] = env.axil.read64_ok(MSL_LANE_CYCLES_LO);
                            (*counters)[1] = env.axil.read64_ok(MSL_CYCLES_LO);
                          }});
  plan.actions.push_back({28 * 1024 + 100, [counters](tb::Env& env) {
                            uint64_t lane = env.axil.read64_ok(MSL_LANE_CYCLES_LO) - (*counters)[0];
                            uint64_t cycles = env.axil.read64_ok(MSL_CYCLES_LO) - (*counters)[1];
                            double percent = cycles ? 100.0 * static_cast<double>(lane) / static_cast<double>(cycles) : 100.0;
                            std::printf("lane enabled %llu of %llu cycles (%.2f %%)\n", static_cast<unsigned long long>(lane),
                                        static_cast<unsigned long long>(cycles), percent);
                            env.tb.check(cycles > 0 && lane > 0, "LANE_CYCLES or CYCLES did not move");
                            env.tb.check(percent <= 3.0, "lane duty above 3 %");
                          }});
  plan.min_records_per_channel = 2;
  tests::run_track(env, plan);
}

// Prompt boundaries at offsets 1008 to 1023 of a block, so every offset inside a word, with every spacing
MSL_TEST(epoch_offsets, 125000, 31250) {
  tests::TrackPlan plan = plan_8mhz(env, 5);
  uint32_t rate_k = msl::model::fe_rate_k_from_rate(plan.synth.sample_rate_hz);
  uint32_t code_freq = msl::synth::code_freq_word(0.0);
  uint64_t increment = msl::model::code_inc_from_freq(code_freq, rate_k);
  for (int offset = 0; offset < 16; offset++) {
    // Phase such that sample n of the channel is the first one at or past the end of the code
    uint64_t first = 1008 + static_cast<uint64_t>(offset);
    uint64_t phase = (uint64_t{1023} << 32) - first * increment + increment / 2;
    tb::ChannelSetup setup = tests::channel_for(offset, plan.synth, plan.synth.satellites[offset % 2], 1 + offset % 3,
                                                static_cast<uint32_t>(offset % 8));
    setup.code_freq = code_freq;
    setup.code_chip = static_cast<uint32_t>(phase >> 32);
    setup.code_frac = static_cast<uint32_t>(phase);
    plan.channels.push_back(setup);
  }
  plan.min_records_per_channel = 3;
  tests::run_track(env, plan);
}
