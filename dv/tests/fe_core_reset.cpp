// Core resets alone while samples flow, against the stream sample that FE_LOST puts at sample index 0
#include <cmath>
#include <memory>

#include "track.h"

namespace {

using msl::model::kSamplesPerBlock;
using msl::model::kSamplesPerWord;
using msl::model::RecordImage;

constexpr uint64_t kSegmentSamples = 28 * kSamplesPerBlock;
constexpr uint64_t kPauseCycles = 200;
constexpr double kSampleRate = 8e6;

// Core resets after each power-up, as the length in core cycles and the samples taken between the end of the pause
// and the reset. The first one of a group starts from the handshake number that the power-up leaves, the later ones
// from the number that the core reset before them left. Fewer than 16 samples after the pause no word can have left
// the blanking delay line, so every sample that reached the ring before the reset is counted in SAMPLE_INDEX during
// the pause.
struct CoreReset {
  uint64_t cycles;
  uint64_t after_pause;
};
const std::vector<std::vector<CoreReset>> kPlan = {
    {{43, 14}, {4, 0}, {24, 15}},  {{35, 11}, {10, 2}, {29, 15}}, {{26, 8}, {15, 15}, {40, 13}},
    {{18, 12}, {21, 6}, {7, 15}},  {{12, 15}, {37, 10}, {32, 3}},
};

class CoreResetBench {
 public:
  explicit CoreResetBench(tb::Env& env) : env_(env), tb_(env.tb) {}

  void prepare();
  void power_up();
  void core_reset(const CoreReset& reset);
  void finish();
  uint64_t matched() const { return matched_; }

 private:
  void start_segment();
  void pause_at(uint64_t position);
  void evaluate(uint64_t required_end);
  std::string segment_name() const { return "segment " + std::to_string(segment_); }

  tb::Env& env_;
  tb::Tb& tb_;
  msl::synth::Config synth_;
  std::vector<msl::model::PinSample> pins_;
  msl::model::GlobalConfig global_;

  // Running segment: pin of sample index 0, the model's packing from there, and the channel started on it
  int segment_ = 0;
  uint64_t first_ = 0;
  std::unique_ptr<msl::model::FrontEnd> front_end_;
  uint64_t pushed_ = 0;
  tb::ChannelSetup setup_;
  std::vector<RecordImage> seen_;
  uint32_t lost_ = 0;
  uint64_t resets_ = 0;
  uint64_t matched_ = 0;
  uint64_t ring_base_ = 0x2A'0000'0000ull;
};

void CoreResetBench::prepare() {
  synth_.format = msl::synth::Format::kReal1;
  synth_.sample_rate_hz = kSampleRate;
  synth_.if_hz = 2.0e6;
  synth_.seed = tb_.options().seed + 41;
  for (int prn : {9, 22}) {
    msl::synth::Satellite satellite;
    satellite.prn = prn;
    satellite.code_phase_chips = 47.5 * prn;
    satellite.doppler_hz = 150.0 * prn - 2000.0;
    satellite.cn0_dbhz = 50.0;
    satellite.data_seed = static_cast<uint64_t>(prn);
    synth_.satellites.push_back(satellite);
  }
  size_t segments = 1;
  for (const std::vector<CoreReset>& group : kPlan) segments += group.size() + 1;
  pins_ = tb::pins_from(msl::synth::synthesize(synth_, segments * (kSegmentSamples + 4096)));

  // FE_CFG keeps the reset format, because samples reach the ring before the host can write it after a core reset
  global_.fe_cfg = MSL_FE_FORMAT_REAL1 | MSL_FE_CFG_FE_ENABLE_MASK;
  global_.fe_rate_k = msl::model::fe_rate_k_from_rate(kSampleRate);

  env_.memory.on_complete = [this](const tb::AxiBurst& burst) {
    if (burst.id == MSL_RING_EPOCH && burst.response == MSL_RESP_OKAY)
      seen_.push_back(tb::image_from_beats(burst.data));
  };
  env_.memory.set_backpressure(0.6, 0.7, 0.5);
  env_.fe.load(pins_);
  env_.fe.set_gap_probability(0.0);
  env_.fe.run_to(0);
}

// Both resets together, no sample offered. The front end is released just after a sample clock edge and the core
// just after the third edge from there.
void CoreResetBench::power_up() {
  if (segment_ > 0) pause_at(first_ + kSegmentSamples);
  tb_.set_core_reset(true);
  tb_.set_fe_reset(true);
  tb_.run_fe_cycles(3);
  tb_.run_core_cycles(5);
  tb_.run_fe_cycles(1);
  tb_.set_fe_reset(false);
  tb_.run_fe_cycles(3);
  tb_.set_core_reset(false);
  tb_.run_core_cycles(2);
  env_.wait_fifo_ready();
  env_.clear_status();

  if (segment_ > 0) {
    uint64_t written = front_end_->next_sample_index();
    evaluate(written / kSamplesPerBlock * kSamplesPerBlock - 2 * kSamplesPerBlock);
  }
  lost_ = env_.axil.read_ok(MSL_FE_LOST);
  tb_.check(lost_ == 0, "power-up: FE_LOST " + std::to_string(lost_) + " with no sample offered");
  lost_ = 0;
  first_ = env_.fe.taken();
  std::printf("power-up at core cycle %llu, sample index 0 at pin %llu\n",
              static_cast<unsigned long long>(tb_.core_cycles()), static_cast<unsigned long long>(first_));
  start_segment();
  env_.fe.run();
}

// Host setup and one channel from block 0, aligned to a satellite on the assumption that pin first_ is index 0
void CoreResetBench::start_segment() {
  segment_++;
  front_end_ = std::make_unique<msl::model::FrontEnd>(global_);
  pushed_ = first_;
  seen_.clear();

  env_.axil.write_ok(MSL_FE_RATE_K, global_.fe_rate_k);
  env_.axil.write_ok(MSL_FE_CFG, global_.fe_cfg);
  env_.axil.write_ok(MSL_RING_CFG(MSL_RING_EPOCH), 0);
  env_.axil.write_ok(MSL_RING_BASE_LO(MSL_RING_EPOCH), static_cast<uint32_t>(ring_base_));
  env_.axil.write_ok(MSL_RING_BASE_HI(MSL_RING_EPOCH), static_cast<uint32_t>(ring_base_ >> 32));
  env_.axil.write_ok(MSL_RING_CFG(MSL_RING_EPOCH), MSL_RING_CFG_ENABLE_MASK | 8u << MSL_RING_CFG_SIZE_LOG2_SHIFT);
  ring_base_ += 0x10000;

  const msl::synth::Satellite& satellite = synth_.satellites[segment_ % synth_.satellites.size()];
  setup_ = tests::channel_for((7 + 11 * segment_) % msl::model::kChannels, synth_, satellite, 0);
  double chips = tests::code_chips_at(satellite, kSampleRate, first_);
  setup_.code_chip = static_cast<uint32_t>(std::floor(chips));
  setup_.code_frac = static_cast<uint32_t>(std::ldexp(chips - std::floor(chips), 32));
  uint32_t status = env_.start_channel(setup_);
  tb_.check(!(status & MSL_CH_STATUS_REFUSED_MASK),
            segment_name() + ": start at block 0 refused, CH_STATUS " + tb::hex(status));
}

// Samples up to `position`, then none for kPauseCycles. With the FIFO empty and the ring writer idle, SAMPLE_INDEX
// must stand where the model's packing from pin first_ stands.
void CoreResetBench::pause_at(uint64_t position) {
  env_.fe.run_to(position);
  while (env_.fe.taken() + 400 < position) tb_.run_core_cycles(2000);
  while (env_.fe.taken() < position) tb_.step();
  tb_.run_core_cycles(kPauseCycles);

  front_end_->push(&pins_[pushed_], position - pushed_);
  pushed_ = position;
  uint64_t index = env_.sample_index();
  uint64_t model = front_end_->next_sample_index();
  std::printf("%s: SAMPLE_INDEX %llu at the pause, model %llu\n", segment_name().c_str(),
              static_cast<unsigned long long>(index), static_cast<unsigned long long>(model));
  tb_.check(index == model, segment_name() + ": SAMPLE_INDEX " + std::to_string(index) + " after pins " +
                                std::to_string(first_) + " to " + std::to_string(position) + ", model " +
                                std::to_string(model) + " with pin " + std::to_string(first_) + " at index 0");
  uint32_t lost = env_.axil.read_ok(MSL_FE_LOST);
  tb_.check(lost == lost_, segment_name() + ": FE_LOST moved from " + std::to_string(lost_) + " to " +
                               std::to_string(lost) + " with a sample on every sample clock");
}

// Records of the segment's channel against the model of the segment, for blocks ending by required_end
void CoreResetBench::evaluate(uint64_t required_end) {
  msl::model::Scenario scenario;
  scenario.global = global_;
  scenario.runs.push_back(env_.channel_run(setup_));
  msl::model::Result result = msl::model::run(scenario, *front_end_);

  tb::RecordChecker checker(tb_, (segment_name() + " epoch").c_str(), tb::kEpochFields, 8);
  checker.allow_missing = true;
  size_t required = 0;
  const msl::model::ChannelResult& channel = result.channels.front();
  for (const msl::model::EpochRecord& record : channel.records) {
    bool needed = (record.post_sample / kSamplesPerBlock + 1) * kSamplesPerBlock <= required_end;
    required += needed;
    checker.expect(channel.channel, msl::model::encode_epoch_record(record), needed);
  }
  tests::require(tb_, required >= 2, segment_name() + " has " + std::to_string(required) + " required records");
  for (const RecordImage& image : seen_) checker.seen(image);
  checker.finish();
  std::printf("%s: %llu of %zu epoch records matched, %zu required\n", segment_name().c_str(),
              static_cast<unsigned long long>(checker.matched()), seen_.size(), required);
  matched_ += checker.matched();
  seen_.clear();
}

// Core reset alone with samples on every sample clock. FE_LOST then says which pin is the new sample index 0: the
// samples written before the reset, then the lost ones.
void CoreResetBench::core_reset(const CoreReset& reset) {
  resets_++;
  std::string where = "core reset " + std::to_string(resets_) + " of " + std::to_string(reset.cycles) + " cycles";
  uint64_t pause = first_ + kSegmentSamples;
  pause_at(pause);
  uint64_t written = front_end_->next_sample_index();

  // Resume, then assert the reset at a random phase within the sample period after sample pause + after_pause
  env_.fe.run();
  while (env_.fe.taken() < pause + reset.after_pause) tb_.step();
  bool released = false;
  uint64_t position = 0;
  uint64_t at = tb_.now_ps() + 1 + tb_.rng().below(tb_.fe_clock().period_ps - 1);
  tb_.at(at, [&] {
    position = env_.fe.taken();
    tb_.set_core_reset(true);
  });
  tb_.at(at + reset.cycles * tb_.core_clock().period_ps, [&] {
    tb_.set_core_reset(false);
    released = true;
  });
  uint64_t deadline = tb_.core_cycles() + 1000;
  while (!released) {
    if (tb_.core_cycles() > deadline) tb_.fail(where + ": release never came");
    tb_.step();
  }
  tests::require(tb_, position - pause < kSamplesPerWord,
                 where + " asserted " + std::to_string(position - pause) + " samples after the pause");
  front_end_->push(&pins_[pushed_], position - pushed_);
  pushed_ = position;
  tests::require(tb_, front_end_->next_sample_index() == written, where + " came after a word left the delay line");
  env_.wait_fifo_ready();

  // The old segment's records, all posted before the reset
  evaluate(written / kSamplesPerBlock * kSamplesPerBlock - 2 * kSamplesPerBlock);

  // Every sample from the reset on is lost until packing restarts, and packing has restarted by now
  uint32_t lost = env_.axil.read_ok(MSL_FE_LOST);
  uint64_t grown = lost - lost_;
  uint64_t next = first_ + written + grown;
  uint64_t taken = env_.fe.taken();
  std::printf("%s, %llu samples after the pause: FE_LOST grew by %llu, sample index 0 at pin %llu\n", where.c_str(),
              static_cast<unsigned long long>(position - pause), static_cast<unsigned long long>(grown),
              static_cast<unsigned long long>(next));
  tb_.check(lost >= lost_ && next >= position && next <= taken,
            where + ": FE_LOST grew by " + std::to_string(grown) + " after " + std::to_string(written) +
                " samples written from pin " + std::to_string(first_) + ", which puts index 0 at pin " +
                std::to_string(next) + " outside the reset at pin " + std::to_string(position) + " and pin " +
                std::to_string(taken) + " taken now");
  lost_ = lost;
  first_ = next;
  env_.clear_status();
  start_segment();
}

void CoreResetBench::finish() {
  pause_at(first_ + kSegmentSamples);
  tb_.run_core_cycles(20000);
  env_.stop_channel(setup_.channel);
  evaluate(front_end_->next_sample_index() / kSamplesPerBlock * kSamplesPerBlock - kSamplesPerBlock);
}

}  // namespace

// 1-bit real at a nominal 8 MHz, sample clock 300 MHz and core 450 MHz
MSL_TEST(fe_core_reset, 3333, 2222) {
  CoreResetBench bench(env);
  bench.prepare();
  for (const std::vector<CoreReset>& group : kPlan) {
    bench.power_up();
    for (const CoreReset& reset : group) bench.core_reset(reset);
  }
  bench.finish();
  std::printf("%llu epoch records matched\n", static_cast<unsigned long long>(bench.matched()));
}
