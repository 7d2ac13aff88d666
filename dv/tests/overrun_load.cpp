// Sixty-four channels at 32 MHz with the core at 1.5 times the sample clock, more than the lane can serve
#include <array>

#include "track.h"

namespace {

using msl::model::kSamplesPerBlock;

constexpr int kLaneCyclesPerBlock = 64;
constexpr uint64_t kStreamBlocks = 150;

}  // namespace

// Which channels fall behind and when depends on scheduling, so the model, which takes the lane to keep up, only
// gives each channel's records in order. A channel that stopped must have stopped with OVERRUN, and its records
// must be a prefix of the model's. A channel still active must have every record of the complete blocks.
MSL_TEST(overrun_load, 31250, 20833) {
  tb::Tb& tb = env.tb;

  // Stimulus
  msl::synth::Config synth;
  synth.format = msl::synth::Format::kComplex2;
  synth.sample_rate_hz = 32e6;
  synth.seed = tb.options().seed + 164;
  for (int prn = 1; prn <= 8; prn++) {
    msl::synth::Satellite satellite;
    satellite.prn = prn;
    satellite.code_phase_chips = 90.0 * prn + 0.7;
    satellite.doppler_hz = 350.0 * prn - 1500.0;
    satellite.cn0_dbhz = 46.0;
    satellite.data_seed = static_cast<uint64_t>(prn);
    synth.satellites.push_back(satellite);
  }
  std::vector<msl::model::PinSample> pins =
      tb::pins_from(msl::synth::synthesize(synth, kStreamBlocks * kSamplesPerBlock));
  std::vector<tb::ChannelSetup> setups;
  for (int channel = 0; channel < 64; channel++)
    setups.push_back(tests::channel_for(channel, synth, synth.satellites[channel % 8], 1 + channel % 4, channel % 8));

  // The lane needs at least 64 cycles a block, so it cannot serve every channel once per block
  uint64_t ratio_cycles = kSamplesPerBlock * tb.fe_clock().period_ps / tb.core_clock().period_ps;
  if (ratio_cycles >= static_cast<uint64_t>(kLaneCyclesPerBlock) * setups.size())
    tb.fail("the lane is not overloaded at this clock ratio");

  // Model
  msl::model::Scenario scenario;
  scenario.global.fe_cfg = MSL_FE_FORMAT_COMPLEX2 | MSL_FE_CFG_FE_ENABLE_MASK;
  scenario.global.fe_rate_k = msl::model::fe_rate_k_from_rate(synth.sample_rate_hz);
  for (const tb::ChannelSetup& setup : setups) scenario.runs.push_back(env.channel_run(setup));
  msl::model::Result result = msl::model::run(scenario, pins);

  // Host setup
  env.fe.load(pins);
  env.fe.run_to(0);
  env.bring_up();
  env.clear_status();
  env.memory.set_backpressure(0.6, 0.7, 0.5);
  env.axil.write_ok(MSL_FE_RATE_K, scenario.global.fe_rate_k);
  env.axil.write_ok(MSL_FE_CFG, scenario.global.fe_cfg);
  env.axil.write_ok(MSL_IRQ_ENABLE, MSL_IRQ_CHAN_STOP_MASK);
  tb::RecordChecker checker(tb, "epoch", tb::kEpochFields, 8);
  std::array<size_t, 64> seen{};
  tb::RingReader ring(tb, env.axil, env.memory, MSL_RING_EPOCH);
  ring.configure(0x05'5000'0000ull, 9);
  ring.on_record = [&](const msl::model::RecordImage& image) {
    seen[tb::record_bits(image, 0, 8, 6)]++;
    checker.seen(image);
  };
  env.epoch_ring = &ring;
  for (size_t run = 0; run < setups.size(); run++) {
    for (const msl::model::EpochRecord& record : result.channels[run].records)
      checker.expect(setups[run].channel, msl::model::encode_epoch_record(record), false);
    uint32_t status = env.start_channel(setups[run]);
    tb.check(!(status & MSL_CH_STATUS_REFUSED_MASK), "channel " + std::to_string(run) + " refused: " + tb::hex(status));
  }

  // Stream with a sample on every clock, then let the survivors catch up from up to 62 blocks behind
  env.fe.set_gap_probability(0.0);
  env.stream_all({&ring});
  env.run_polling(200000, {&ring});

  // Every stop is an overrun, every survivor is complete
  uint64_t complete_samples = (pins.size() - 64) / kSamplesPerBlock * kSamplesPerBlock;
  uint32_t stopped[2] = {env.axil.read_ok(MSL_CH_STOPPED_LO), env.axil.read_ok(MSL_CH_STOPPED_HI)};
  int overruns = 0;
  size_t survivor_records = 0;
  for (size_t run = 0; run < setups.size(); run++) {
    int channel = setups[run].channel;
    uint32_t status = env.channel_status(channel);
    uint32_t state = status & MSL_CH_STATUS_STATE_MASK;
    uint32_t cause = (status & MSL_CH_STATUS_CAUSE_MASK) >> MSL_CH_STATUS_CAUSE_SHIFT;
    bool flagged = (stopped[channel / 32] >> (channel % 32)) & 1;
    std::string where = "channel " + std::to_string(channel) + " CH_STATUS " + tb::hex(status) + " CH_STOPPED bit " +
                        std::to_string(flagged);
    if (state == MSL_CH_STATE_IDLE) {
      overruns++;
      tb.check(cause == MSL_CH_CAUSE_OVERRUN && flagged, where + ": stopped without an overrun");
      continue;
    }
    tb.check(state == MSL_CH_STATE_ACTIVE && cause == MSL_CH_CAUSE_NONE && !flagged,
             where + ": neither running nor overrun");
    size_t needed = 0;
    for (const msl::model::EpochRecord& record : result.channels[run].records)
      needed += record.post_sample + kSamplesPerBlock <= complete_samples;
    survivor_records += needed;
    tb.check(seen[channel] >= needed, where + ": " + std::to_string(seen[channel]) + " records, model " +
                                          std::to_string(needed) + " for the complete blocks");
  }
  tb.check(overruns > 0, "no channel overrun with the lane overloaded");
  uint32_t irq = env.axil.read_ok(MSL_IRQ_STATUS);
  uint32_t irq_wanted = overruns ? MSL_IRQ_CHAN_STOP_MASK : 0u;
  tb.check(irq == irq_wanted && tb.top()->irq_o == (overruns > 0),
           "IRQ_STATUS " + tb::hex(irq) + " irq_o " + std::to_string(tb.top()->irq_o));
  uint32_t drops = env.axil.read_ok(MSL_RING_DROPS(MSL_RING_EPOCH));
  tb.check(drops == 0, "RING_DROPS(0) = " + std::to_string(drops));
  uint32_t lost = env.axil.read_ok(MSL_FE_LOST);
  tb.check(lost == 0, "FE_LOST = " + std::to_string(lost));
  std::printf("%d of 64 channels overrun, %llu records matched, %zu required of the survivors\n", overruns,
              static_cast<unsigned long long>(checker.matched()), survivor_records);

  // Host stops, every channel returns to idle
  for (const tb::ChannelSetup& setup : setups) env.stop_channel(setup.channel);
  env.run_polling(20000, {&ring});
  for (const tb::ChannelSetup& setup : setups) {
    uint32_t status = env.channel_status(setup.channel);
    tb.check((status & MSL_CH_STATUS_STATE_MASK) == MSL_CH_STATE_IDLE,
             "channel " + std::to_string(setup.channel) + " not idle after the stop: " + tb::hex(status));
  }
  env.epoch_ring = nullptr;
}
