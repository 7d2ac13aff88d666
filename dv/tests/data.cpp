// Data extraction at the top level: bit sync, bit sums, frame sync and navigation-bit records against the model
#include <array>
#include <cstdlib>

#include "data.h"
#include "track.h"

namespace {

using tests::DataPlan;
using tests::kDataCorePs;
using tests::kDataFePs;

DataPlan base_plan(tb::Env& env, double seconds, uint32_t count, uint32_t margin) {
  const double rate = tests::kDataRate;
  DataPlan plan;
  plan.synth.format = msl::synth::Format::kComplex2;
  plan.synth.sample_rate_hz = rate;
  plan.synth.seed = env.tb.options().seed + 31;
  plan.samples = static_cast<size_t>(seconds * rate) / tests::kSamplesPerBlock * tests::kSamplesPerBlock + 64;
  plan.data.enable = true;
  plan.data.count = count;
  plan.data.margin = margin;
  plan.irq_enable = MSL_IRQ_FRAME_SYNC_MASK | MSL_IRQ_FRAME_LOSS_MASK;
  return plan;
}

// Channel on satellite `source`, its carrier started `offset` cycles away from the signal's
void add_channel(DataPlan& plan, int channel, int source, uint64_t start_block, uint32_t track, double offset = 0.0) {
  tb::ChannelSetup setup =
      tests::data_channel(channel, plan.synth, plan.synth.satellites.at(source), start_block, track);
  setup.carr_phase += static_cast<uint32_t>(std::ldexp(offset, 32));
  plan.channels.push_back(setup);
  plan.sources.push_back(source);
}

// First sample of a satellite's data bit
uint64_t sample_of_bit(const DataPlan& plan, int source, uint64_t bit) {
  const msl::synth::Satellite& satellite = plan.synth.satellites.at(source);
  double chips = static_cast<double>(bit - satellite.first_bit) * 1023.0 * tests::kBitEpochs - satellite.code_phase_chips;
  double per_sample = msl::synth::kChipRate * (1.0 + satellite.doppler_hz / msl::synth::kL1Hz) / plan.synth.sample_rate_hz;
  return static_cast<uint64_t>(chips / per_sample);
}

// Record index (the channel's epoch) of the last epoch of a data bit
size_t record_of_bit(const tests::DataOutcome& outcome, size_t run, uint64_t bit) {
  return static_cast<size_t>(static_cast<int64_t>(bit + 1) * tests::kBitEpochs - 1 - outcome.truth[run].first_synth_epoch);
}

std::vector<uint64_t> pauses_every(double first, double step, double last) {
  std::vector<uint64_t> pauses;
  for (double at = first; at <= last + 1e-9; at += step) pauses.push_back(static_cast<uint64_t>(at * tests::kDataRate));
  return pauses;
}

}  // namespace

// Bit sync and bit sums on two channels whose bit edges fall at epochs 13 and 8 of their 20 ms coherent sums,
// one of them with the carrier half a cycle off
MSL_TEST(nav_bits, kDataFePs, kDataCorePs) {
  tb::Tb& tb = env.tb;
  DataPlan plan = base_plan(env, 1.58, 6, 3);
  plan.synth.satellites = {tests::nav_satellite(3, 7 * 1023.0 + 211.4 - 512.0, 1500.0, 4, 20, 1000),
                           tests::nav_satellite(19, 12 * 1023.0 + 40.8 - 512.0, -2200.0, 10, 140, 2000)};
  const uint32_t coherent_20ms = 19u << MSL_CH_TRACK_INT_LEN_SHIFT;
  add_channel(plan, 4, 0, 2, coherent_20ms);
  add_channel(plan, 37, 1, 2, coherent_20ms, 0.5);
  plan.data.mon_channel = 37;
  plan.meas.enable = true;
  plan.meas.first = 409200;
  plan.meas.period_int = 1023000;
  plan.pauses = pauses_every(0.15, 0.5, 1.6);
  plan.check_model = [&plan](tb::Tb& tb, const tests::DataOutcome& outcome) {
    const int edges[] = {13, 8};
    for (size_t run = 0; run < plan.channels.size(); run++) {
      const msl::model::DataRun& data = outcome.data[run];
      tests::require(tb, outcome.truth[run].edge == edges[run], "bit edge " + std::to_string(outcome.truth[run].edge));
      tests::require(tb, data.reports.size() == 1 && !data.nav.empty(), "bit sync and a navigation-bit record");
    }
  };
  tests::DataOutcome outcome = tests::run_data(env, plan);
  tb.check(outcome.nav_matched >= 2 && outcome.meas_matched >= 8, "too few records matched to mean anything");
}

// Ring 2 holds one record and the host never reads it: records are dropped and counted, tracking goes on
MSL_TEST(nav_ring_full, kDataFePs, kDataCorePs) {
  tb::Tb& tb = env.tb;
  DataPlan plan = base_plan(env, 1.47, 4, 2);
  plan.synth.satellites = {tests::nav_satellite(3, 300.0, 1500.0, 10, 20, 1000),
                           tests::nav_satellite(19, 5000.0, -2200.0, 3, 140, 2000),
                           tests::nav_satellite(26, 9000.5, 700.0, 12, 77, 3000),
                           tests::nav_satellite(8, 15000.25, -300.0, 10, 5, 4000)};
  const int channels[] = {0, 21, 42, 63};
  for (int index = 0; index < 4; index++) add_channel(plan, channels[index], index, 1 + index, 0, 0.5 * (index % 2));
  plan.nav_ring_log2 = 0;
  plan.read_nav = false;
  plan.pauses = {static_cast<uint64_t>(1.42 * tests::kDataRate)};
  plan.data.mon_channel = 42;
  size_t expected = 0;
  plan.check_model = [&expected](tb::Tb& tb, const tests::DataOutcome& outcome) {
    for (const msl::model::DataRun& data : outcome.data) expected += data.nav.size();
    tests::require(tb, expected >= 3, "three navigation-bit records for a ring of one");
  };
  tests::DataOutcome outcome = tests::run_data(env, plan);

  uint32_t count = env.axil.read_ok(MSL_DE_NAV_COUNT);
  uint32_t written = env.axil.read_ok(MSL_RING_WRITE_INDEX(MSL_RING_NAV));
  uint32_t drops = env.axil.read_ok(MSL_RING_DROPS(MSL_RING_NAV));
  uint32_t irq = env.axil.read_ok(MSL_IRQ_STATUS);
  tb.check(count >= expected - 1 && count <= expected, "DE_NAV_COUNT " + std::to_string(count) + ", model " +
                                                            std::to_string(expected));
  tb.check(written == 1, "RING_WRITE_INDEX(2) " + std::to_string(written) + " for a ring of one record");
  tb.check(drops == count - 1, "RING_DROPS(2) " + std::to_string(drops) + " with " + std::to_string(count) + " records");
  tb.check(irq & MSL_IRQ_RING_FULL_MASK, "RING_FULL not set: IRQ_STATUS " + tb::hex(irq));

  // The one record in memory is one of the model's
  std::array<uint64_t, 8> beats{};
  for (int beat = 0; beat < 8; beat++) beats[beat] = env.memory.read64(0x12'3600'0000ull + 8 * beat);
  msl::model::RecordImage image = tb::image_from_beats(beats);
  bool known = false;
  for (const msl::model::DataRun& data : outcome.data)
    for (const msl::model::NavRecord& record : data.nav) known |= msl::model::encode_nav_record(record) == image;
  tb.check(known, "ring 2 slot 0 holds no record of the model: beat 0 " + tb::hex(beats[0], 16));
}

// Use case 3 in both polarities: the first preamble, half a second in, is confirmed one subframe later on a
// channel in phase and on one half a cycle off. About 8 s of signal, so it runs outside CI.
MSL_TEST(nav_frame, kDataFePs, kDataCorePs) {
  tb::Tb& tb = env.tb;
  DataPlan plan = base_plan(env, 7.9, 8, 4);
  plan.synth.satellites = {tests::nav_satellite(5, 400.0, 900.0, 2, 272, 1000),
                           tests::nav_satellite(24, 2500.0, -1800.0, 3, 275, 50000)};
  add_channel(plan, 9, 0, 2, 0);
  add_channel(plan, 50, 1, 3, 19u << MSL_CH_TRACK_INT_LEN_SHIFT, 0.5);
  plan.data.mon_channel = 50;
  plan.meas.enable = true;
  plan.meas.first = 818400;
  plan.meas.period_int = 6138000;
  plan.pauses = pauses_every(1.0, 1.0, 7.0);
  plan.pauses.push_back(static_cast<uint64_t>(7.85 * tests::kDataRate));
  plan.check_model = [&plan](tb::Tb& tb, const tests::DataOutcome& outcome) {
    for (size_t run = 0; run < plan.channels.size(); run++) {
      const msl::model::DataRun& data = outcome.data[run];
      size_t synced = record_of_bit(outcome, run, 646);
      tests::require(tb, data.frame_sync_events == 1 && data.frame_loss_events == 0 && synced < data.steps.size() &&
                      data.steps[synced].frame_sync_event && data.steps[synced].status.inverted == (run == 1),
              tests::channel_name(plan.channels[run].channel) + " frame sync at bit 646");
      bool marked_after = false;
      for (size_t index = synced; index < data.steps.size(); index++)
        marked_after |= outcome.result.channels[run].records[index].latch_marker;
      tests::require(tb, marked_after, "a measurement after frame sync");
    }
  };
  tests::DataOutcome outcome = tests::run_data(env, plan);
  tb.check(outcome.meas_matched >= 12 && outcome.nav_matched >= 8, "too few records matched to mean anything");
}

// A 180-degree carrier jump on each channel: on channel 12 while the first candidate is open, so its partner
// 300 bits later arrives inverted and starts the inverted candidate; on channel 44 after frame sync, so the
// next preamble loses it and the polarity is found afresh one subframe later. About 20 s of signal.
MSL_TEST(nav_slip, kDataFePs, kDataCorePs) {
  tb::Tb& tb = env.tb;
  DataPlan plan = base_plan(env, 19.75, 8, 4);
  plan.synth.satellites = {tests::nav_satellite(11, 800.0, 1200.0, 10, 272, 7000),
                           tests::nav_satellite(30, 3100.0, -600.0, 11, 270, 100790)};
  add_channel(plan, 12, 0, 2, 0);
  add_channel(plan, 44, 1, 2, 0);
  plan.jumps = {{sample_of_bit(plan, 0, 420) + 4092 * 7, 0, 0.5}, {sample_of_bit(plan, 1, 700) + 4092 * 3, 1, 0.5}};
  plan.data.mon_channel = 44;
  plan.pauses = pauses_every(2.0, 2.0, 18.0);
  plan.pauses.push_back(static_cast<uint64_t>(19.7 * tests::kDataRate));
  plan.check_model = [](tb::Tb& tb, const tests::DataOutcome& outcome) {
    // Channel 12: the candidate of bit 307 fails at bit 607, the inverted one from there syncs at bit 946
    const msl::model::DataRun& early = outcome.data[0];
    size_t failed = record_of_bit(outcome, 0, 607);
    size_t synced = record_of_bit(outcome, 0, 946);
    tests::require(tb, synced < early.steps.size() && early.steps[failed - 20].frame == 1 && early.steps[failed].frame == 1 &&
                    early.steps[synced].frame_sync_event && early.steps[synced].status.inverted &&
                    early.frame_sync_events == 1 && early.frame_loss_events == 0,
            "channel 12 inverted frame sync at bit 946 after the candidate of bit 307 fails");

    // Channel 44: synced at bit 646, lost at bit 907, inverted from bit 1246
    const msl::model::DataRun& late = outcome.data[1];
    size_t first = record_of_bit(outcome, 1, 646);
    size_t lost = record_of_bit(outcome, 1, 907);
    size_t again = record_of_bit(outcome, 1, 1246);
    tests::require(tb, again < late.steps.size() && late.steps[first].frame_sync_event && !late.steps[first].status.inverted &&
                    late.steps[lost].frame_loss_event && late.steps[lost].frame == 1 &&
                    late.steps[again].frame_sync_event && late.steps[again].status.inverted &&
                    late.frame_sync_events == 2 && late.frame_loss_events == 1,
            "channel 44 frame sync at bit 646, lost at bit 907, inverted at bit 1246");
  };
  tests::DataOutcome outcome = tests::run_data(env, plan);
  tb.check(outcome.nav_matched >= 20, "too few navigation-bit records matched to mean anything");
}

// A false inverted preamble at the start of word 10, eight bits before the true one. It passes the TLM and HOW
// parity, so its candidate holds the search until bits 570 to 577 fail the 300-bit confirmation, and the true
// preamble of bit 600 is the one confirmed, at bit 946. About 14.5 s of signal.
MSL_TEST(nav_false_preamble, kDataFePs, kDataCorePs) {
  tb::Tb& tb = env.tb;
  DataPlan plan = base_plan(env, 14.55, 6, 3);
  plan.synth.satellites = {tests::nav_satellite(17, 650.0, 2100.0, 333, 225, 30000)};
  add_channel(plan, 30, 0, 2, 0);
  plan.data.mon_channel = 30;
  plan.pauses = pauses_every(2.0, 2.0, 14.0);
  plan.pauses.push_back(static_cast<uint64_t>(14.5 * tests::kDataRate));

  // The data itself: the false preamble, no partner 300 bits later, and no other pattern before it
  msl::synth::NavData nav(30000, 333);
  auto pattern = [&nav](uint64_t bit) {
    uint32_t value = 0;
    for (uint64_t n = bit; n < bit + 8; n++) value = value << 1 | static_cast<uint32_t>(nav.bit(n));
    return value;
  };
  tests::require(tb, pattern(270) == 0x74 && pattern(570) != 0x74 && pattern(570) != 0x8B, "false preamble at bit 270");
  for (uint64_t bit = 225; bit < 270; bit++)
    tests::require(tb, pattern(bit) != 0x74 && pattern(bit) != 0x8B, "no other pattern before bit 270");

  plan.check_model = [](tb::Tb& tb, const tests::DataOutcome& outcome) {
    const msl::model::DataRun& data = outcome.data[0];
    size_t opened = record_of_bit(outcome, 0, 277);
    size_t failed = record_of_bit(outcome, 0, 577);
    size_t synced = record_of_bit(outcome, 0, 946);
    tests::require(tb, synced < data.steps.size() && data.steps[opened - 20].frame == 0 && data.steps[opened].frame == 1 &&
                    data.steps[failed - 20].frame == 1 && data.steps[failed].frame == 0 &&
                    data.steps[synced].frame_sync_event && data.frame_sync_events == 1 && data.frame_loss_events == 0,
            "candidate of the false preamble from bit 277 to 577, frame sync at bit 946");
  };
  tests::DataOutcome outcome = tests::run_data(env, plan);
  tb.check(outcome.nav_matched >= 10, "too few navigation-bit records matched to mean anything");
}
