// Measurement latch around prompt boundaries, late crossings and a block boundary
#include <cstdlib>
#include <memory>
#include <set>

#include "track.h"

namespace {

constexpr uint64_t kAdvanceSamples = 67584;
constexpr uint64_t kCodeLength = 1023;
constexpr uint64_t kEpochUnits = kCodeLength << 32;
constexpr uint64_t kSpacingUnit = uint64_t{1} << 28;
constexpr int kLatches = 3;

int plus_value(tb::Env& env, const char* name, int fallback) {
  std::string prefix = std::string(name) + "=";
  const char* match = env.tb.top()->contextp()->commandArgsPlusMatch(prefix.c_str());
  if (!match || !*match) return fallback;
  return std::atoi(match + prefix.size() + 1);
}

// Where a latch sample falls against the taps of the channel, from the model's own record
struct LatchCase {
  bool at_start = false;
  bool early_ahead = false;
  bool before_late = false;
  uint64_t after_prompt = 0;
  uint64_t after_late = 0;
};

LatchCase classify(const msl::model::MeasRecord& record, uint32_t spacing, uint64_t start_sample) {
  LatchCase result;
  uint64_t phase = uint64_t{record.code_chip} << 32 | record.code_frac;
  uint64_t increment = record.rates.code_inc;
  uint64_t spread = (spacing + 1) * kSpacingUnit;
  result.at_start = record.sample == start_sample;
  result.early_ahead = phase + spread >= kEpochUnits;
  result.after_prompt = phase / increment;
  result.before_late = phase < spread;
  if (!result.before_late) result.after_late = (phase - spread) / increment;
  return result;
}

struct MeasState {
  std::unique_ptr<tb::RingReader> ring;
  std::unique_ptr<tb::RecordChecker> checker;
};

}  // namespace

// 32 MHz samples with the core at five times the sample clock. Use +channels=64 +core_ps=2222 for every channel
MSL_TEST(latch, 31250, 6250) {
  tb::Tb& tb = env.tb;
  int channels = std::max(4, std::min(64, plus_value(env, "channels", 16)));

  tests::TrackPlan plan;
  plan.synth.format = msl::synth::Format::kComplex2;
  plan.synth.sample_rate_hz = 32e6;
  plan.synth.seed = tb.options().seed + 7;
  for (int prn : {4, 11, 19, 27}) {
    msl::synth::Satellite satellite;
    satellite.prn = prn;
    satellite.code_phase_chips = 37.5 * prn;
    satellite.doppler_hz = 150.0 * prn - 2000.0;
    satellite.cn0_dbhz = 47.0;
    satellite.data_seed = static_cast<uint64_t>(prn);
    plan.synth.satellites.push_back(satellite);
  }

  // Latches: the first on a block boundary, the later ones drift against the epochs by about 13.5 samples
  msl::model::MeasConfig meas;
  meas.enable = true;
  meas.first = 24 * msl::model::kSamplesPerBlock;
  meas.period_int = 160013;
  meas.period_frac = 0x8000;
  std::vector<uint64_t> latches;
  for (int k = 0; k < kLatches; k++) latches.push_back(msl::model::latch_sample(meas, k));
  uint64_t needed = latches.back() + kAdvanceSamples + 8192;
  plan.samples = (needed / msl::model::kSamplesPerBlock + 2) * msl::model::kSamplesPerBlock;

  // Channel 0 starts at the first latch, channel 1 just after it, the rest place a prompt boundary near it
  uint32_t rate_k = msl::model::fe_rate_k_from_rate(plan.synth.sample_rate_hz);
  uint64_t latch_block = meas.first / msl::model::kSamplesPerBlock;
  int regular = channels - 2;
  for (int channel = 0; channel < channels; channel++) {
    tb::ChannelSetup setup;
    setup.channel = channel;
    setup.seeds = msl::model::ca_seeds(1 + channel % 32);
    double doppler = 700.0 * (channel % 5) - 1400.0;
    setup.code_freq = msl::synth::code_freq_word(doppler);
    setup.carr_freq = msl::synth::carr_freq_word(0.0, doppler);
    setup.carr_phase = static_cast<uint32_t>(tb.rng().next());
    if (channel < 2) {
      setup.start_block = latch_block + channel;
      setup.track = 7;
      uint64_t phase = tb.rng().below(kEpochUnits);
      setup.code_chip = static_cast<uint32_t>(phase >> 32);
      setup.code_frac = static_cast<uint32_t>(phase);
    } else {
      int index = channel - 2;
      int offset = -18 + 66 * index / regular;
      setup.start_block = 2 + index % 4;
      setup.track = (index % 2 ? 7u : static_cast<uint32_t>(index / 2 % 8)) | (index % 3) << MSL_CH_TRACK_INT_LEN_SHIFT;
      uint64_t increment = msl::model::code_inc_from_freq(setup.code_freq, rate_k);
      uint64_t boundary = meas.first - offset;
      uint64_t lead = boundary - setup.start_block * msl::model::kSamplesPerBlock;
      uint64_t fraction = index % 7 == 0 ? 0 : tb.rng().below(increment);
      uint64_t phase = kEpochUnits - increment * lead + fraction;
      setup.code_chip = static_cast<uint32_t>(phase >> 32);
      setup.code_frac = static_cast<uint32_t>(phase);
    }
    plan.channels.push_back(setup);
  }

  // Expected records, computed here as well so the actions can check each latch
  msl::synth::Output output = msl::synth::synthesize(plan.synth, plan.samples);
  plan.pins = tb::pins_from(output);
  msl::model::Scenario scenario;
  scenario.global.fe_cfg = plan.fe_cfg | MSL_FE_CFG_FE_ENABLE_MASK;
  scenario.global.fe_rate_k = rate_k;
  scenario.meas = meas;
  for (const tb::ChannelSetup& setup : plan.channels) scenario.runs.push_back(env.channel_run(setup));
  msl::model::Result result = msl::model::run(scenario, plan.pins);

  std::vector<uint32_t> per_latch(kLatches, 0);
  size_t total = 0;
  std::set<uint64_t> after_prompt, after_late;
  int between = 0, early_ahead = 0, at_start = 0, markers = 0;
  for (size_t run = 0; run < plan.channels.size(); run++) {
    const msl::model::ChannelResult& channel = result.channels[run];
    for (const msl::model::EpochRecord& record : channel.records) markers += record.latch_marker;
    for (const msl::model::MeasRecord& record : channel.meas_records) {
      if (record.latch_seq < kLatches) per_latch[record.latch_seq]++;
      total++;
      LatchCase where = classify(record, plan.channels[run].track & MSL_CH_TRACK_SPACING_MASK,
                                 plan.channels[run].start_block * msl::model::kSamplesPerBlock);
      at_start += where.at_start;
      if (run < 2) continue;
      if (where.before_late) {
        between++;
      } else if (where.after_late <= 40) {
        after_late.insert(where.after_late);
      }
      if (where.after_prompt <= 40) after_prompt.insert(where.after_prompt);
      early_ahead += where.early_ahead;
    }
  }
  std::printf("latches at %llu %llu %llu, model records per latch %u %u %u, %d markers\n",
              static_cast<unsigned long long>(latches[0]), static_cast<unsigned long long>(latches[1]),
              static_cast<unsigned long long>(latches[2]), per_latch[0], per_latch[1], per_latch[2], markers);
  std::printf("cases: %zu offsets 0..40 after a prompt boundary (%llu..%llu), %d between prompt and late, %zu offsets 0..40 after a late crossing "
              "(%llu..%llu), %d with the early tap ahead, %d at a channel start\n",
              after_prompt.size(), static_cast<unsigned long long>(after_prompt.empty() ? 0 : *after_prompt.begin()),
              static_cast<unsigned long long>(after_prompt.empty() ? 0 : *after_prompt.rbegin()), between,
              after_late.size(), static_cast<unsigned long long>(after_late.empty() ? 0 : *after_late.begin()),
              static_cast<unsigned long long>(after_late.empty() ? 0 : *after_late.rbegin()), early_ahead, at_start);

  // The placement itself must give the cases we want, or the test proves nothing
  if (per_latch[0] != static_cast<uint32_t>(channels - 1) || per_latch[1] != static_cast<uint32_t>(channels))
    tb.fail("model does not latch the planned channels");
  size_t spread = static_cast<size_t>(channels) / 2;
  if (!after_prompt.count(0) || after_prompt.size() < spread || between < 2 || after_late.size() < spread ||
      *after_late.begin() > 3 || early_ahead < 1 || at_start != 1 ||
      markers != static_cast<int>(total))
    tb.fail("latch placement misses a planned case");

  auto state = std::make_shared<MeasState>();
  state->checker = std::make_unique<tb::RecordChecker>(tb, "meas", tb::kMeasFields, 8);
  for (size_t run = 0; run < plan.channels.size(); run++)
    for (const msl::model::MeasRecord& record : result.channels[run].meas_records)
      state->checker->expect(result.channels[run].channel, msl::model::encode_meas_record(record), true);

  // Ring 1 and the latch registers before any sample arrives
  plan.actions.push_back({0, [state, meas](tb::Env& env) {
                            state->ring = std::make_unique<tb::RingReader>(env.tb, env.axil, env.memory, MSL_RING_MEAS);
                            state->ring->configure(0x55'6600'0000ull, 8);
                            tb::RecordChecker* checker = state->checker.get();
                            state->ring->on_record = [checker](const msl::model::RecordImage& image) { checker->seen(image); };
                            env.axil.write_ok(MSL_IRQ_ENABLE, MSL_IRQ_MEAS_DONE_MASK);
                            env.axil.write_ok(MSL_MEAS_PERIOD_INT, meas.period_int);
                            env.axil.write_ok(MSL_MEAS_PERIOD_FRAC, meas.period_frac);
                            env.axil.write_ok(MSL_MEAS_FIRST_LO, static_cast<uint32_t>(meas.first));
                            env.axil.write_ok(MSL_MEAS_FIRST_HI, static_cast<uint32_t>(meas.first >> 32));
                            env.axil.write_ok(MSL_MEAS_CTRL, MSL_MEAS_CTRL_ENABLE_MASK);
                            uint64_t next = env.axil.read64_ok(MSL_MEAS_NEXT_LO);
                            env.tb.check(next == meas.first, "MEAS_NEXT after enable " + std::to_string(next));
                          }});

  // Each latch stays put until the writer is far enough past it, then completes with its record count
  uint32_t previous_status = 0;
  for (int k = 0; k < kLatches; k++) {
    uint64_t latch = latches[k];
    uint64_t following = msl::model::latch_sample(meas, k + 1);
    uint32_t status = static_cast<uint32_t>(k) | per_latch[k] << MSL_MEAS_STATUS_COUNT_SHIFT;
    plan.actions.push_back({latch + kAdvanceSamples - 2048, [k, latch, previous_status](tb::Env& env) {
                              std::string where = "before latch " + std::to_string(k) + " advances: ";
                              uint64_t next = env.axil.read64_ok(MSL_MEAS_NEXT_LO);
                              env.tb.check(next == latch, where + "MEAS_NEXT " + std::to_string(next));
                              uint32_t seen = env.axil.read_ok(MSL_MEAS_STATUS);
                              env.tb.check(seen == previous_status, where + "MEAS_STATUS " + tb::hex(seen));
                              uint32_t irq = env.axil.read_ok(MSL_IRQ_STATUS);
                              env.tb.check(!(irq & MSL_IRQ_MEAS_DONE_MASK), where + "IRQ_STATUS " + tb::hex(irq));
                              env.tb.check(env.tb.top()->irq_o == 0, where + "irq_o high");
                            }});
    plan.actions.push_back({latch + kAdvanceSamples + 4096, [k, following, status, state](tb::Env& env) {
                              std::string where = "after latch " + std::to_string(k) + " advances: ";
                              uint64_t next = env.axil.read64_ok(MSL_MEAS_NEXT_LO);
                              env.tb.check(next == following, where + "MEAS_NEXT " + std::to_string(next) +
                                                                  ", expected " + std::to_string(following));
                              uint32_t seen = env.axil.read_ok(MSL_MEAS_STATUS);
                              env.tb.check(seen == status, where + "MEAS_STATUS " + tb::hex(seen) + ", expected " +
                                                               tb::hex(status));
                              uint32_t irq = env.axil.read_ok(MSL_IRQ_STATUS);
                              env.tb.check(irq & MSL_IRQ_MEAS_DONE_MASK, where + "MEAS_DONE not set: " + tb::hex(irq));
                              env.tb.check(env.tb.top()->irq_o == 1, where + "irq_o low with MEAS_DONE enabled");
                              state->ring->poll();
                              env.axil.write_ok(MSL_IRQ_STATUS, MSL_IRQ_MEAS_DONE_MASK);
                              env.tb.run_core_cycles(4);
                              irq = env.axil.read_ok(MSL_IRQ_STATUS);
                              env.tb.check(!(irq & MSL_IRQ_MEAS_DONE_MASK), where + "MEAS_DONE survives W1C");
                              env.tb.check(env.tb.top()->irq_o == 0, where + "irq_o high after W1C");
                            }});
    previous_status = status;
  }

  plan.ring_size_log2 = 8;
  plan.gap = 0.05;
  plan.min_records_per_channel = 4;
  tests::run_track(env, plan, [meas](msl::model::Scenario& scenario) { scenario.meas = meas; });

  // Every measurement record, field for field
  if (!state->ring) tb.fail("measurement ring was never configured");
  state->ring->poll();
  state->checker->finish();
  tb.check(state->checker->matched() == total, "measurement records matched " +
                                                   std::to_string(state->checker->matched()) + " of " +
                                                   std::to_string(total));
  uint32_t drops = env.axil.read_ok(MSL_RING_DROPS(MSL_RING_MEAS));
  tb.check(drops == 0, "RING_DROPS(1) = " + std::to_string(drops));
  std::printf("%llu measurement records matched\n", static_cast<unsigned long long>(state->checker->matched()));
}
