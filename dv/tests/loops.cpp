// Closed-loop tracking against the fixed-point loop model
#include <algorithm>
#include <iterator>
#include <map>

#include "loops.h"

using tests::track_word;

namespace {

using msl::model::EpochRecord;
using msl::model::LoopRegisters;
using msl::synth::Format;
using tests::LoopGains;

uint32_t fe_format(Format format) {
  switch (format) {
    case Format::kReal1:
      return MSL_FE_FORMAT_REAL1;
    case Format::kReal2:
      return MSL_FE_FORMAT_REAL2;
    default:
      return MSL_FE_FORMAT_COMPLEX2;
  }
}

// Profiles for 1, 5 and 20 ms windows and an FLL-assisted 2 ms one, with short handoff times
LoopRegisters window_profiles(double if_hz) {
  LoopGains one;
  one.handoff_start_ms = 40;
  one.count = 10;

  LoopGains five;
  five.k2 = 0.64;
  five.handoff_start_ms = 40;
  five.count = 6;
  five.cn0_shift = 1;

  LoopGains twenty;
  twenty.kd = 1.0;
  twenty.k1 = 2.12;
  twenty.k2 = 0.28;
  twenty.kf = 2.0;
  twenty.handoff_start_ms = 40;
  twenty.count = 3;
  twenty.cn0_shift = 0;

  LoopGains assisted;
  assisted.k1 = 8.48;
  assisted.k2 = 0.452;
  assisted.kf = 1.5;
  assisted.assist = true;
  assisted.handoff_start_ms = 30;
  assisted.count = 8;
  assisted.pll_threshold = 80;
  assisted.fll_threshold = 120;

  LoopRegisters registers;
  registers.profiles = {one.profile(), five.profile(), twenty.profile(), assisted.profile()};
  registers.if_freq = msl::synth::carr_freq_word(if_hz, 0.0);
  return registers;
}

// Four channels on windows of 1, 5, 20 and 2 ms, each starting off in code phase and Doppler
void run_windows(tb::Env& env, Format format, double rate, double if_hz, uint32_t spacing) {
  tests::TrackPlan plan;
  plan.synth.format = format;
  plan.synth.sample_rate_hz = rate;
  plan.synth.if_hz = if_hz;
  plan.synth.seed = env.tb.options().seed + 90 + static_cast<uint64_t>(format);
  plan.synth.satellites = {tests::loop_satellite(6, 210.4, -1650.0, 48.0, 0.2),
                           tests::loop_satellite(14, 777.9, 2420.0, 47.0, 0.7),
                           tests::loop_satellite(23, 35.2, 310.0, 49.0, 0.45)};
  plan.samples = static_cast<size_t>(rate * 0.16);
  plan.fe_cfg = fe_format(format);
  plan.ring_size_log2 = 6;
  const std::vector<msl::synth::Satellite>& sats = plan.synth.satellites;
  plan.channels = {tests::closed_channel(2, plan.synth, sats[0], 2, track_word(spacing, 1, 0), 0.2, 60.0),
                   tests::closed_channel(9, plan.synth, sats[1], 3, track_word(spacing, 5, 1), -0.15, -25.0),
                   tests::closed_channel(30, plan.synth, sats[2], 2, track_word(spacing, 20, 2), 0.1, 4.0),
                   tests::closed_channel(45, plan.synth, sats[0], 4, track_word(spacing, 2, 3), -0.25, -70.0)};
  plan.min_records_per_channel = 100;
  // The run must reach the cases it is meant to cover
  plan.check_model = [&env](const msl::model::Scenario&, const msl::model::Result& result) {
    int pll = 0;
    int updates = 0;
    for (const msl::model::ChannelResult& channel : result.channels) {
      pll += tests::first_pll_record(channel) >= 0;
      for (const EpochRecord& record : channel.records) updates += record.fields.update;
    }
    env.tb.check(pll >= 2, "fewer than two channels reach PLL mode in the model: " + std::to_string(pll));
    std::printf("%d window updates, %d channels handed off to the PLL\n", updates, pll);
  };
  tests::run_loops(env, plan, window_profiles(if_hz));
}

}  // namespace

MSL_TEST(loop_real1, 175000, 58333) { run_windows(env, Format::kReal1, 40e6 / 7, 1.25e6, 7); }

MSL_TEST(loop_real2, 125000, 50000) { run_windows(env, Format::kReal2, 8e6, 2.1e6, 7); }

MSL_TEST(loop_complex2, 125000, 50000) { run_windows(env, Format::kComplex2, 8e6, 0.0, 5); }

// Windows of 20, 7 and 6 ms with a bit edge 7 ms into every 20 ms window, before any bit sync
MSL_TEST(loop_bit_edge, 175000, 87500) {
  tests::TrackPlan plan;
  plan.synth.format = Format::kReal2;
  plan.synth.sample_rate_hz = 40e6 / 7;
  plan.synth.if_hz = 1.25e6;
  plan.synth.seed = env.tb.options().seed + 33;
  // Sample 0 lies 13 epochs into a bit, so channel epoch 0 (a block later) is 13 or 14 epochs in
  msl::synth::Satellite satellite = tests::loop_satellite(19, 13 * 1023.0 + 400.5, 900.0, 50.0, 0.1);
  plan.synth.satellites = {satellite};
  plan.samples = static_cast<size_t>(plan.synth.sample_rate_hz * 0.2);
  plan.fe_cfg = MSL_FE_FORMAT_REAL2;
  plan.channels = {tests::closed_channel(11, plan.synth, satellite, 1, track_word(7, 20, 2), 0.05, 3.0),
                   tests::closed_channel(12, plan.synth, satellite, 1, track_word(7, 7, 1), -0.1, 10.0),
                   tests::closed_channel(13, plan.synth, satellite, 1, track_word(7, 6, 1), 0.1, -10.0)};
  plan.min_records_per_channel = 150;

  // Where the bit edges fall in the channels' epochs, from the synthesizer's own phase
  double start_chips = satellite.code_phase_chips + plan.channels[0].start_block * msl::model::kSamplesPerBlock *
                                                        msl::synth::kChipRate *
                                                        (1 + satellite.doppler_hz / msl::synth::kL1Hz) /
                                                        plan.synth.sample_rate_hz;
  int64_t truth_epoch = static_cast<int64_t>(std::floor(start_chips / 1023.0));
  int64_t edge_offset = (20 - truth_epoch % 20) % 20;  // first channel epoch that begins a bit
  env.tb.check(edge_offset != 0, "the bit edges fall on window starts, so no window spans one");
  msl::synth::NavData nav(satellite.first_tow, satellite.data_seed);
  int flips = 0;
  for (int bit = 1; bit < 10; bit++) flips += nav.bit(truth_epoch / 20 + bit) != nav.bit(truth_epoch / 20 + bit - 1);
  env.tb.check(flips > 0, "no data bit changes sign inside the run");
  std::printf("bit edges at channel epochs %lld + 20k, %d sign changes in the first 200 ms\n",
              static_cast<long long>(edge_offset), flips);

  // Windows of 7 ms end at grid positions 6, 13 and 19, windows of 6 ms at 5, 11, 17 and 19
  plan.check_model = [&env](const msl::model::Scenario&, const msl::model::Result& result) {
    bool grid_ok = true;
    for (size_t run = 1; run < 3; run++) {
      uint32_t length = run == 1 ? 7 : 6;
      for (const EpochRecord& record : result.channels[run].records) {
        bool end = record.fields.grid % length == length - 1 || record.fields.grid == 19;
        grid_ok &= record.fields.update == end && !record.fields.bit_sync;
      }
    }
    env.tb.check(grid_ok, "model window ends do not follow the grid rule");
  };
  tests::run_loops(env, plan, window_profiles(plan.synth.if_hz));
}

// Bit sync reported by data extraction realigns the 20 ms windows to the bit edges. The reports
// come from the rule of the navigation document (histogram of prompt sign changes), kept here
// so that this test needs only the loop model.
namespace {

class BitSyncFinder {
 public:
  BitSyncFinder(uint32_t count, uint32_t margin) : count_(count), margin_(margin) {}

  bool push(const EpochRecord& record, msl::model::LoopBitSync* report) {
    bool sign = record.prompt_i < 0;

    // A loss of lock resets the channel's state, histogram included
    bool lock = record.loop.lock != 0;
    if (started_ && lock_ && !lock) {
      started_ = false;
      synced_ = false;
      std::fill(std::begin(bins_), std::end(bins_), 0u);
    }
    bool first = !started_;
    uint32_t distance = first ? 0 : static_cast<uint16_t>(record.epoch - epoch_);
    position_ = first ? record.epoch % 20 : (position_ + distance) % 20;
    bool found = false;
    if (!synced_ && !first && distance == 1 && record.loop.mode != msl::model::kLoopModeFll && sign != sign_) {
      uint32_t& bin = bins_[position_];
      bin = std::min(bin + 1, 255u);
      bool clear = bin >= count_;
      for (uint32_t other = 0; other < 20; other++)
        if (other != position_) clear &= bin >= bins_[other] + margin_;
      if (clear) {
        synced_ = true;
        found = true;
        report->generation = record.generation;
        report->epoch = record.epoch;
        report->edge = record.epoch % 20;
      }
    }
    started_ = true;
    epoch_ = record.epoch;
    sign_ = sign;
    lock_ = lock;
    return found;
  }

 private:
  uint32_t count_;
  uint32_t margin_;
  bool started_ = false;
  bool synced_ = false;
  bool sign_ = false;
  bool lock_ = false;
  uint16_t epoch_ = 0;
  uint32_t position_ = 0;
  uint32_t bins_[20] = {};
};

void check_bit_sync(tb::Env& env, const tests::TrackPlan& plan, const msl::synth::Satellite& satellite,
                    const msl::model::ChannelResult& channel, bool twenty) {
  size_t run = channel.run;
  {
    const std::vector<EpochRecord>& records = channel.records;
    size_t synced = records.size();
    for (size_t index = 0; index < records.size() && synced == records.size(); index++)
      if (records[index].fields.bit_sync) synced = index;
    env.tb.check(synced < records.size(), "channel " + std::to_string(plan.channels[run].channel) +
                                              " never reaches bit sync in the model");
    if (synced >= records.size() || synced == 0) return;
    std::printf("channel %d: bit sync in force from epoch %u, grid %u\n", plan.channels[run].channel,
                records[synced].epoch, records[synced].fields.grid);
    // Epoch e of the channel is epoch first + e of the signal, whose bits begin at multiples of 20
    double start_chips = satellite.code_phase_chips + plan.channels[run].start_block * msl::model::kSamplesPerBlock *
                                                          msl::synth::kChipRate *
                                                          (1 + satellite.doppler_hz / msl::synth::kL1Hz) /
                                                          plan.synth.sample_rate_hz;
    uint64_t first = static_cast<uint64_t>(std::floor(start_chips / 1023.0));
    bool aligned = true;
    for (size_t index = synced; index < records.size(); index++) {
      const EpochRecord& record = records[index];
      aligned &= record.fields.grid == (first + index) % 20;
      if (twenty) aligned &= record.fields.update == (record.fields.grid == 19);
    }
    env.tb.check(aligned, "after bit sync the model's grid does not follow the true bit edges");
  }
}

}  // namespace

MSL_TEST(loop_bit_sync, 175000, 87500) {
  tests::TrackPlan plan;
  plan.synth.format = Format::kReal1;
  plan.synth.sample_rate_hz = 40e6 / 7;
  plan.synth.if_hz = 1.25e6;
  plan.synth.seed = env.tb.options().seed + 34;
  msl::synth::Satellite satellite = tests::loop_satellite(21, 9 * 1023.0 + 100.25, -1300.0, 52.0, 0.8);
  plan.synth.satellites = {satellite};
  plan.samples = static_cast<size_t>(plan.synth.sample_rate_hz * 0.45);
  plan.fe_cfg = MSL_FE_FORMAT_REAL1;
  plan.channels = {tests::closed_channel(20, plan.synth, satellite, 1, track_word(7, 1, 0), 0.1, 20.0),
                   tests::closed_channel(21, plan.synth, satellite, 1, track_word(7, 20, 1), -0.05, 4.0)};
  plan.min_records_per_channel = 300;
  const uint32_t count = 4;
  const uint32_t margin = 2;
  plan.setup = [count, margin](tb::Env& env) {
    env.tb.check(env.axil.write32(MSL_DE_BIT_SYNC, margin << 8 | count) == 0, "DE_BIT_SYNC write refused");
    env.tb.check(env.axil.write32(MSL_DE_CTRL, 1) == 0, "DE_CTRL write refused, data extraction is not in the top");
  };

  LoopGains one;
  one.kf = 12.0;
  one.handoff_start_ms = 80;
  LoopGains twenty;
  twenty.k1 = 2.12;
  twenty.k2 = 0.28;
  twenty.kf = 2.0;
  twenty.handoff_start_ms = 60;
  twenty.count = 3;
  LoopRegisters registers;
  registers.profiles = {one.profile(), twenty.profile(), one.profile(), one.profile()};
  registers.if_freq = msl::synth::carr_freq_word(plan.synth.if_hz, 0.0);

  // Both channels must sync, and after that no window of the 20 ms channel may span a bit edge
  plan.check_model = [&](const msl::model::Scenario&, const msl::model::Result& result) {
    for (size_t run = 0; run < 2; run++) check_bit_sync(env, plan, satellite, result.channels[run], run == 1);
  };

  // Data extraction must have found the same edge. CH_DATA is read about 10 ms after the later of the two
  // syncs in the model, which comes near epoch 413 because losses of lock restart the histograms.
  std::map<int, uint32_t> edges;
  uint64_t look = static_cast<uint64_t>(plan.synth.sample_rate_hz * 0.425);
  plan.actions.push_back({look, [&edges](tb::Env& env) {
                            for (const auto& [channel, edge] : edges) {
                              uint32_t data = env.axil.read_ok(MSL_CH_DATA(channel));
                              uint32_t expected = MSL_CH_DATA_BIT_SYNC_MASK | edge << MSL_CH_DATA_EDGE_SHIFT;
                              env.tb.check((data & (MSL_CH_DATA_BIT_SYNC_MASK | MSL_CH_DATA_EDGE_MASK)) == expected,
                                           "CH_DATA(" + std::to_string(channel) + ") " + tb::hex(data) +
                                               ", expected bit sync with edge " + std::to_string(edge));
                            }
                          }});

  // One finder per run, fed each record as it leaves the loop engine
  std::map<const msl::model::ChannelRun*, BitSyncFinder> finders;
  tests::run_loops(env, plan, registers, nullptr, [&](msl::model::FixedLoops& model) {
    model.bit_sync = [&](const msl::model::ChannelRun& run, const EpochRecord& record,
                         msl::model::LoopBitSync* report) {
      auto found = finders.try_emplace(&run, count, margin).first;
      if (!found->second.push(record, report)) return false;
      edges[run.channel] = report->edge;
      return true;
    };
  });
}



// A satellite that disappears: PLL lock is lost, LOOP_LOL and the interrupt are set, the channel
// returns to FLL, while a channel on a satellite that stays keeps its lock
MSL_TEST(loop_loss, 175000, 87500) {
  tests::TrackPlan plan;
  plan.synth.format = Format::kComplex2;
  plan.synth.sample_rate_hz = 40e6 / 7;
  plan.synth.seed = env.tb.options().seed + 77;
  msl::synth::Satellite leaving = tests::loop_satellite(8, 512.5, 1500.0, 50.0, 0.3);
  msl::synth::Satellite staying = tests::loop_satellite(27, 88.8, -2900.0, 50.0, 0.6);
  plan.synth.satellites = {leaving, staying};
  size_t present = static_cast<size_t>(plan.synth.sample_rate_hz * 0.2);
  size_t absent = static_cast<size_t>(plan.synth.sample_rate_hz * 0.08);
  msl::synth::Output first = msl::synth::synthesize(plan.synth, present);
  msl::synth::Config later = plan.synth;
  later.seed += 1000;
  later.satellites = {staying};
  later.satellites[0].code_phase_chips += present * msl::synth::kChipRate *
                                          (1 + staying.doppler_hz / msl::synth::kL1Hz) / plan.synth.sample_rate_hz;
  later.satellites[0].carrier_phase_cycles += present * staying.doppler_hz / plan.synth.sample_rate_hz;
  msl::synth::Output second = msl::synth::synthesize(later, absent);
  first.data.insert(first.data.end(), second.data.begin(), second.data.end());
  first.blank.insert(first.blank.end(), second.blank.begin(), second.blank.end());
  plan.pins = tb::pins_from(first);
  plan.channels = {tests::closed_channel(3, plan.synth, leaving, 1, track_word(7, 1, 0), 0.1, 30.0),
                   tests::closed_channel(40, plan.synth, staying, 2, track_word(7, 1, 0), -0.1, -30.0)};
  plan.min_records_per_channel = 200;
  plan.setup = [](tb::Env& env) { env.axil.write_ok(MSL_IRQ_ENABLE, MSL_IRQ_LOSS_OF_LOCK_MASK); };

  // A fast FLL and a long FLL time, so that the PLL takes over within its lock-in range, and a
  // 20 Hz PLL that settles before its lock counter runs down
  LoopGains gains;
  gains.k1 = 8.48;
  gains.k2 = 0.226;
  gains.kf = 12.0;
  gains.handoff_start_ms = 70;
  gains.pll_threshold = 80;
  LoopRegisters registers;
  registers.profiles.fill(gains.profile());

  // The model must show the case: lock, then its loss after the satellite went, and only then
  plan.check_model = [&env, present](const msl::model::Scenario&, const msl::model::Result& result) {
    const std::vector<EpochRecord>& gone = result.channels[0].records;
    int64_t handoff = tests::first_pll_record(result.channels[0]);
    int64_t lost = -1;
    bool early = false;
    for (size_t index = 0; index < gone.size(); index++) {
      if (!gone[index].fields.loss_of_lock) continue;
      if (gone[index].post_sample < present) early = true;
      if (lost < 0 && gone[index].post_sample > present) lost = static_cast<int64_t>(index);
    }
    env.tb.check(handoff >= 0 && static_cast<size_t>(handoff) < gone.size() && gone[handoff].post_sample < present,
                 "channel 3 is not in PLL mode before the satellite leaves");
    env.tb.check(!early, "channel 3 loses lock while its satellite is still there");
    env.tb.check(lost >= 0, "the model shows no loss of lock after the satellite leaves");
    if (lost >= 0) env.tb.check(gone[lost].loop.mode == msl::model::kLoopModeFll, "mode after the loss is not FLL");
    for (const EpochRecord& record : result.channels[1].records)
      env.tb.check(!record.fields.loss_of_lock, "the staying satellite loses lock in the model");
    std::printf("handoff at record %lld, loss of lock at record %lld\n", static_cast<long long>(handoff),
                static_cast<long long>(lost));
  };
  tests::run_loops(env, plan, registers);
  env.tb.check(env.tb.top()->irq_o == 1, "irq_o is low with IRQ_STATUS.LOSS_OF_LOCK enabled");
}

// Every channel in closed loop at 32 MHz, core at 450 MHz, so that each update lands within a code period
MSL_TEST(loop_64ch, 31250, 2222) {
  tests::TrackPlan plan;
  plan.synth.format = Format::kComplex2;
  plan.synth.sample_rate_hz = 32e6;
  plan.synth.seed = env.tb.options().seed + 164;
  for (int prn = 1; prn <= 8; prn++)
    plan.synth.satellites.push_back(tests::loop_satellite(prn, 97.0 * prn + 0.3, 410.0 * prn - 1900.0, 47.0, 0.1 * prn));
  plan.samples = 32000 * 7;
  for (int channel = 0; channel < 64; channel++) {
    const msl::synth::Satellite& source = plan.synth.satellites[channel % 8];
    uint32_t window = 1 + (channel / 8) % 3;
    plan.channels.push_back(tests::closed_channel(channel, plan.synth, source, 1 + channel % 4,
                                                  track_word(channel % 8, window, (channel / 8) % 4),
                                                  0.03 * (channel / 8) - 0.1, 10.0 * (channel % 5) - 20.0));
  }
  plan.ring_size_log2 = 9;
  plan.min_records_per_channel = 4;
  plan.check_model = [&env](const msl::model::Scenario&, const msl::model::Result& result) {
    int updates = 0;
    for (const msl::model::ChannelResult& channel : result.channels)
      for (const EpochRecord& record : channel.records) updates += record.fields.update;
    env.tb.check(updates >= 64 * 3, "too few loop updates in the model: " + std::to_string(updates));
    std::printf("%d loop updates over 64 channels\n", updates);
  };
  tests::run_loops(env, plan, window_profiles(0.0));
}

// A channel stopped while its block may still be in the lane or its record in the loop engine, and
// restarted three times; each run starts from its own CH_CARR_FREQ, in FLL, with fresh windows
MSL_TEST(loop_restart, 125000, 41666) {
  tests::TrackPlan plan;
  plan.synth.format = Format::kComplex2;
  plan.synth.sample_rate_hz = 8e6;
  plan.synth.seed = env.tb.options().seed + 55;
  msl::synth::Satellite satellite = tests::loop_satellite(13, 640.6, -800.0, 50.0, 0.9);
  msl::synth::Satellite other = tests::loop_satellite(2, 301.1, 2200.0, 48.0, 0.1);
  plan.synth.satellites = {satellite, other};
  plan.samples = 8000 * 160;
  plan.channels = {tests::closed_channel(6, plan.synth, other, 1, track_word(7, 1, 0), 0.1, 20.0),
                   tests::closed_channel(7, plan.synth, satellite, 1, track_word(7, 1, 0), 0.15, 12.0)};

  // Stops about 40, 80 and 120 ms in, at offsets after a block boundary spread over the lane and
  // loop-engine latency
  const uint64_t boundaries[] = {313, 626, 939};
  const uint64_t offsets[] = {8, 24, 40};
  std::vector<uint64_t> stop_blocks;
  for (int index = 0; index < 3; index++) {
    uint64_t block = boundaries[index];
    uint64_t pause = block * msl::model::kSamplesPerBlock + offsets[index];
    stop_blocks.push_back(block);
    tb::ChannelSetup restart = tests::closed_channel(7, plan.synth, satellite, block + 1,
                                                     track_word(7, index == 1 ? 5 : 1, index == 1 ? 1 : 0),
                                                     -0.1 + 0.1 * index, -15.0 + 12.0 * index);
    plan.channels.push_back(restart);
    plan.skip_start.push_back(2 + index);
    plan.actions.push_back({pause,
                            [restart, index](tb::Env& env) {
                              env.stop_channel(7);
                              uint64_t end = env.tb.core_cycles() + 50000;
                              while ((env.channel_status(7) & MSL_CH_STATUS_STATE_MASK) != MSL_CH_STATE_IDLE) {
                                if (env.tb.core_cycles() > end) env.tb.fail("channel 7 never became idle after the stop");
                                env.tb.run_core_cycles(20);
                              }
                              uint32_t status = env.start_channel(restart);
                              env.tb.check((status & MSL_CH_STATUS_REFUSED_MASK) == 0,
                                           "restart " + std::to_string(index) + " refused: " + tb::hex(status));
                            },
                            false});
  }
  plan.min_records_per_channel = 0;

  // The block before each stop may or may not have been processed when the stop lands
  plan.optional = [stop_blocks](size_t run, const EpochRecord& record) {
    if (run == 0 || run > stop_blocks.size()) return false;
    return record.post_sample >= (stop_blocks[run - 1] - 1) * msl::model::kSamplesPerBlock;
  };

  LoopGains gains;
  gains.kf = 12.0;
  gains.handoff_start_ms = 25;
  LoopGains five = gains;
  five.k2 = 0.64;
  five.count = 4;
  LoopRegisters registers;
  registers.profiles = {gains.profile(), five.profile(), gains.profile(), gains.profile()};

  // Each run's first record is a fresh start: FLL, grid 0, Doppler from its own CH_CARR_FREQ
  plan.check_model = [&env, &plan](const msl::model::Scenario&, const msl::model::Result& result) {
    for (size_t run = 2; run < result.channels.size(); run++) {
      const msl::model::ChannelResult& channel = result.channels[run];
      env.tb.check(!channel.records.empty(), "restart " + std::to_string(run - 2) + " has no records in the model");
      if (channel.records.empty()) continue;
      const EpochRecord& record = channel.records.front();
      int32_t doppler = (plan.channels[run].carr_freq - msl::synth::carr_freq_word(plan.synth.if_hz, 0.0)) * 256;
      env.tb.check(record.loop.mode == msl::model::kLoopModeFll && record.fields.grid == 0 &&
                       record.fields.doppler == doppler,
                   "model record 0 of restart " + std::to_string(run - 2) + " is not a fresh start: " +
                       msl::model::describe(record));
    }
    int pll = 0;
    for (size_t run = 1; run < 4; run++) pll += tests::first_pll_record(result.channels[run]) >= 0;
    env.tb.check(pll >= 2, "fewer than two runs of channel 7 reach PLL mode before their stop");
  };
  tests::run_loops(env, plan, registers, [stop_blocks](msl::model::Scenario& scenario) {
    scenario.runs[1].stop_block = stop_blocks[0];
    scenario.runs[2].stop_block = stop_blocks[1];
    scenario.runs[3].stop_block = stop_blocks[2];
  });
}

// FLL pull-in from a start 240 Hz off, just inside the 250 Hz that 1 ms windows allow, and the
// handoff once the programmed FLL time has passed
MSL_TEST(loop_pull_in, 175000, 87500) {
  tests::TrackPlan plan;
  plan.synth.format = Format::kComplex2;
  plan.synth.sample_rate_hz = 40e6 / 7;
  plan.synth.seed = env.tb.options().seed + 240;
  msl::synth::Satellite satellite = tests::loop_satellite(31, 870.2, 3100.0, 46.0, 0.55);
  plan.synth.satellites = {satellite};
  plan.samples = static_cast<size_t>(plan.synth.sample_rate_hz * 0.2);
  plan.channels = {tests::closed_channel(17, plan.synth, satellite, 2, track_word(7, 1, 0), 0.2, -240.0)};
  plan.min_records_per_channel = 190;

  LoopGains gains;
  gains.kf = 12.0;
  gains.handoff_start_ms = 120;
  LoopRegisters registers;
  registers.profiles.fill(gains.profile());

  plan.check_model = [&env, gains, satellite](const msl::model::Scenario&, const msl::model::Result& result) {
    const std::vector<EpochRecord>& records = result.channels[0].records;
    int64_t handoff = tests::first_pll_record(result.channels[0]);
    env.tb.check(handoff >= static_cast<int64_t>(gains.handoff_start_ms),
                 "handoff at record " + std::to_string(handoff) + ", before the programmed FLL time or never");
    if (handoff < 0 || static_cast<size_t>(handoff) >= records.size()) return;
    double error = records[handoff].fields.doppler / 65536.0 - satellite.doppler_hz;
    std::printf("handoff at record %lld with a Doppler error of %.2f Hz\n", static_cast<long long>(handoff), error);
    env.tb.check(std::fabs(error) < 3.0, "the FLL has not pulled in by the handoff: " + std::to_string(error) + " Hz");
    bool held = true;
    for (size_t index = handoff; index < records.size(); index++)
      held &= records[index].loop.mode == msl::model::kLoopModePll;
    env.tb.check(held, "PLL mode lost after the handoff");
  };
  tests::run_loops(env, plan, registers);
}
