// Front-end and core resets alone while data extraction runs, with a data-extraction access right after each
#include <memory>

#include "data.h"

namespace {

using msl::model::kSamplesPerBlock;
using msl::model::RecordImage;

constexpr uint64_t kPhaseSamples = 1900000;  // a little under half a second, enough for bit sync
constexpr uint32_t kCount = 6;
constexpr uint32_t kMargin = 3;
constexpr uint32_t kLatchPeriod = 409200;  // 0.1 s

struct Run {
  tb::ChannelSetup setup;
  uint64_t required_end = UINT64_MAX;  // records posted in blocks that end by this sample must arrive
  bool ended = false;
};

class NavResetBench {
 public:
  explicit NavResetBench(tb::Env& env) : env_(env), tb_(env.tb) {}

  void prepare(size_t samples);
  void bring_up();
  void fe_reset();
  void core_reset();
  void finish();
  uint64_t matched() const { return matched_; }

 private:
  void configure();
  void start_all(uint64_t first_block);
  void stream_until(uint64_t position);
  uint64_t mid_block_position(uint64_t ahead);
  void pause_and_drain();
  void wait_until(const bool& flag, const std::string& what);
  void wait_idle(const std::string& where);
  void compare_ch_data(const std::string& where);

  void begin_segment();
  void push_to(uint64_t position);
  uint64_t writer() const { return front_end_->next_sample_index(); }
  msl::model::Scenario scenario() const;
  void end_runs(uint64_t required_end);
  void evaluate(const std::string& name);

  tb::Env& env_;
  tb::Tb& tb_;
  tests::DataPlan plan_;
  std::vector<msl::model::PinSample> pins_;
  msl::model::GlobalConfig global_;
  msl::model::MeasConfig meas_;
  std::unique_ptr<msl::model::FrontEnd> front_end_;
  uint64_t pushed_ = 0;
  uint64_t offset_ = 0;  // stimulus position minus sample index in this segment
  std::vector<Run> runs_;
  std::vector<RecordImage> meas_seen_;
  std::vector<RecordImage> nav_seen_;
  int segment_ = 0;
  uint64_t matched_ = 0;
  uint64_t ring_base_ = 0x44'0000'0000ull;
};

void NavResetBench::prepare(size_t samples) {
  plan_.synth.format = msl::synth::Format::kComplex2;
  plan_.synth.sample_rate_hz = tests::kDataRate;
  plan_.synth.seed = tb_.options().seed + 17;
  for (int prn : {14, 22}) {
    msl::synth::Satellite satellite;
    satellite.prn = prn;
    satellite.code_phase_chips = 97.0 * prn;
    satellite.doppler_hz = 160.0 * prn - 2500.0;
    satellite.cn0_dbhz = 45.0;
    satellite.data_seed = static_cast<uint64_t>(prn);
    plan_.synth.satellites.push_back(satellite);
  }
  plan_.samples = samples;
  plan_.data.enable = true;
  plan_.data.count = kCount;
  plan_.data.margin = kMargin;
  plan_.data.mon_channel = 2;
  pins_ = tests::data_pins(plan_);
  global_.fe_cfg = MSL_FE_FORMAT_COMPLEX2 | MSL_FE_CFG_FE_ENABLE_MASK;
  global_.fe_rate_k = msl::model::fe_rate_k_from_rate(tests::kDataRate);

  // Completed measurement and navigation bursts are taken from the bus, so a core reset loses none
  env_.memory.on_complete = [this](const tb::AxiBurst& burst) {
    if (burst.response != MSL_RESP_OKAY) return;
    if (burst.id == MSL_RING_MEAS) meas_seen_.push_back(tb::image_from_beats(burst.data));
    if (burst.id == MSL_RING_NAV) nav_seen_.push_back(tb::image_from_beats(burst.data));
  };
  env_.memory.set_backpressure(0.6, 0.7, 0.5);
  env_.fe.load(pins_);
  env_.fe.set_gap_probability(0.02);
  env_.fe.run_to(0);
}

void NavResetBench::bring_up() {
  env_.bring_up();
  env_.clear_status();
  env_.axil.write_ok(MSL_IRQ_STATUS, MSL_IRQ_MASK);
  begin_segment();
  configure();
  start_all(1);
}

// Host

void NavResetBench::configure() {
  env_.axil.write_ok(MSL_FE_RATE_K, global_.fe_rate_k);
  env_.axil.write_ok(MSL_FE_CFG, global_.fe_cfg);
  env_.axil.write_ok(MSL_DE_CTRL, 0);
  env_.axil.write_ok(MSL_DE_BIT_SYNC, plan_.data.bit_sync());
  env_.axil.write_ok(MSL_DE_CTRL, plan_.data.ctrl());
  for (unsigned ring : {MSL_RING_MEAS, MSL_RING_NAV}) {
    env_.axil.write_ok(MSL_RING_CFG(ring), 0);
    env_.axil.write_ok(MSL_RING_BASE_LO(ring), static_cast<uint32_t>(ring_base_));
    env_.axil.write_ok(MSL_RING_BASE_HI(ring), static_cast<uint32_t>(ring_base_ >> 32));
    env_.axil.write_ok(MSL_RING_CFG(ring), MSL_RING_CFG_ENABLE_MASK | 8u << MSL_RING_CFG_SIZE_LOG2_SHIFT);
    ring_base_ += 0x10000;
  }

  // Latches every 0.1 s from the next whole block on
  meas_.enable = true;
  meas_.first = (writer() / kSamplesPerBlock + 1) * kSamplesPerBlock + 1000;
  meas_.period_int = kLatchPeriod;
  env_.axil.write_ok(MSL_MEAS_PERIOD_INT, meas_.period_int);
  env_.axil.write_ok(MSL_MEAS_PERIOD_FRAC, 0);
  env_.axil.write_ok(MSL_MEAS_FIRST_LO, static_cast<uint32_t>(meas_.first));
  env_.axil.write_ok(MSL_MEAS_FIRST_HI, static_cast<uint32_t>(meas_.first >> 32));
  env_.axil.write_ok(MSL_MEAS_CTRL, MSL_MEAS_CTRL_ENABLE_MASK);
}

void NavResetBench::start_all(uint64_t first_block) {
  for (size_t index = 0; index < plan_.synth.satellites.size(); index++) {
    Run run;
    run.setup = tests::data_channel(2 + 31 * static_cast<int>(index), plan_.synth, plan_.synth.satellites[index],
                                    first_block + index, 0, offset_);
    uint32_t status = env_.start_channel(run.setup);
    tb_.check((status & MSL_CH_STATUS_REFUSED_MASK) == 0, "segment " + std::to_string(segment_) + " " +
                                                               tests::channel_name(run.setup.channel) +
                                                               " start refused: " + tb::hex(status));
    runs_.push_back(run);
  }
}

void NavResetBench::stream_until(uint64_t position) {
  env_.fe.run();
  while (env_.fe.taken() + 400 < position) {
    tb_.run_core_cycles(4000);
    for (unsigned ring : {MSL_RING_MEAS, MSL_RING_NAV})
      env_.axil.write_ok(MSL_RING_READ_INDEX(ring), env_.axil.read_ok(MSL_RING_WRITE_INDEX(ring)));
  }
  while (env_.fe.taken() < position) tb_.step();
}

uint64_t NavResetBench::mid_block_position(uint64_t ahead) {
  uint64_t position = env_.fe.taken() + ahead;
  uint64_t index = writer() + (position - pushed_);
  uint64_t offset = index % kSamplesPerBlock;
  return position + (kSamplesPerBlock + 512 - offset) % kSamplesPerBlock;
}

void NavResetBench::pause_and_drain() {
  env_.fe.pause();
  tb_.run_fe_cycles(2);
  tb_.run_core_cycles(30000);
  push_to(env_.fe.taken());
}

void NavResetBench::wait_until(const bool& flag, const std::string& what) {
  uint64_t end = tb_.core_cycles() + 100000;
  while (!flag) {
    if (tb_.core_cycles() > end) tb_.fail("timeout waiting for " + what);
    tb_.step();
  }
}

void NavResetBench::wait_idle(const std::string& where) {
  for (const Run& run : runs_) {
    if (run.ended) continue;
    uint64_t end = tb_.core_cycles() + 40000;
    uint32_t status = env_.channel_status(run.setup.channel);
    while ((status & MSL_CH_STATUS_STATE_MASK) != MSL_CH_STATE_IDLE && tb_.core_cycles() < end) {
      tb_.run_core_cycles(50);
      status = env_.channel_status(run.setup.channel);
    }
    tb_.check((status & MSL_CH_STATUS_STATE_MASK) == MSL_CH_STATE_IDLE,
              where + ": " + tests::channel_name(run.setup.channel) + " not idle: " + tb::hex(status));
    uint32_t data = env_.axil.read_ok(MSL_CH_DATA(run.setup.channel));
    tb_.check(data == 0, where + ": " + tests::channel_name(run.setup.channel) + " CH_DATA " + tb::hex(data) + " while idle");
  }
}

// With the stimulus paused, CH_DATA follows the last record of each live channel
void NavResetBench::compare_ch_data(const std::string& where) {
  msl::model::Scenario model = scenario();
  msl::model::Result result = msl::model::run(model, *front_end_);
  uint64_t limit = writer() / kSamplesPerBlock * kSamplesPerBlock;
  bool synced = false;
  for (size_t index = 0; index < runs_.size(); index++) {
    if (runs_[index].ended) continue;
    const msl::model::ChannelResult& channel = result.channels[index];
    msl::model::DataRun data = msl::model::run_data(plan_.data, channel);
    uint32_t want = 0;
    for (size_t record = 0; record < channel.records.size() && channel.records[record].post_sample < limit; record++)
      want = data.steps[record].ch_data;
    synced |= want & 1;
    uint32_t seen = env_.axil.read_ok(MSL_CH_DATA(runs_[index].setup.channel));
    tb_.check(seen == want, where + ": " + tests::channel_name(runs_[index].setup.channel) + " CH_DATA expected " +
                                tb::hex(want) + " seen " + tb::hex(seen));
  }
  if (!synced) tb_.fail(where + ": stimulus misses the planned case: no channel bit synced before the reset");
}

// Model

void NavResetBench::begin_segment() {
  segment_++;
  front_end_ = std::make_unique<msl::model::FrontEnd>(global_);
  runs_.clear();
  meas_seen_.clear();
  nav_seen_.clear();
  pushed_ = env_.fe.taken();
  offset_ = pushed_;
}

void NavResetBench::push_to(uint64_t position) {
  if (position > pushed_) front_end_->push(&pins_[pushed_], position - pushed_);
  pushed_ = position;
}

msl::model::Scenario NavResetBench::scenario() const {
  msl::model::Scenario model;
  model.global = global_;
  model.meas = meas_;
  for (const Run& run : runs_) model.runs.push_back(env_.channel_run(run.setup));
  return model;
}

void NavResetBench::end_runs(uint64_t required_end) {
  for (Run& run : runs_) {
    if (run.ended) continue;
    run.required_end = required_end;
    run.ended = true;
  }
}

// Measurement records with their data-extraction beats, and navigation-bit records, of the segment so far
void NavResetBench::evaluate(const std::string& name) {
  msl::model::Result result = msl::model::run(scenario(), *front_end_);
  tb::RecordChecker meas(tb_, "meas", tests::data_meas_fields(), 8);
  tb::RecordChecker nav(tb_, "nav", tests::kNavFields, 8);
  meas.allow_missing = true;
  nav.allow_missing = true;
  size_t required = 0;
  size_t bit_synced = 0;
  for (size_t index = 0; index < runs_.size(); index++) {
    const msl::model::ChannelResult& channel = result.channels[index];
    msl::model::DataRun data = msl::model::run_data(plan_.data, channel);
    size_t marker = 0;
    for (size_t record = 0; record < channel.records.size(); record++) {
      if (!channel.records[record].latch_marker || marker >= channel.meas_records.size()) continue;
      bool needed = channel.records[record].post_sample + kSamplesPerBlock <= runs_[index].required_end;
      required += needed;
      bit_synced += needed && data.steps[record].status.bit_sync;
      meas.expect(channel.channel, msl::model::encode_meas_record(channel.meas_records[marker], data.steps[record].status),
                  needed);
      marker++;
    }
    for (const msl::model::NavRecord& record : data.nav) {
      bool needed = record.post_sample + kSamplesPerBlock <= runs_[index].required_end;
      nav.expect(channel.channel, msl::model::encode_nav_record(record), needed);
    }
  }
  for (const RecordImage& image : meas_seen_) meas.seen(image);
  for (const RecordImage& image : nav_seen_) nav.seen(image);
  meas.finish();
  nav.finish();
  std::printf("%s: %llu measurement records matched, %zu required, %zu of them bit synced; %llu navigation records\n",
              name.c_str(), static_cast<unsigned long long>(meas.matched()), required, bit_synced,
              static_cast<unsigned long long>(nav.matched()));
  if (bit_synced < 2) tb_.fail(name + ": stimulus misses the planned case: too few bit-synced measurement records");
  matched_ += meas.matched() + nav.matched();
  meas_seen_.clear();
  nav_seen_.clear();
}

// Front-end reset alone, released with a data-extraction read in the first core cycle after it

void NavResetBench::fe_reset() {
  const std::string where = "front-end reset";
  stream_until(mid_block_position(kPhaseSamples));
  pause_and_drain();
  compare_ch_data("before the " + where);
  env_.fe.run();

  bool released = false;
  uint64_t position = 0;
  uint64_t at = tb_.now_ps() + 1 + tb_.rng().below(tb_.fe_clock().period_ps);
  tb_.at(at, [&] {
    position = env_.fe.taken();
    tb_.set_fe_reset(true);
    env_.fe.pause();
  });
  tb_.at(at + 3 * tb_.fe_clock().period_ps, [&] {
    tb_.set_fe_reset(false);
    env_.axil.issue_read(MSL_DE_BIT_SYNC);
    released = true;
  });
  wait_until(released, "the front-end reset release");
  const tb::AxilAccess& access = env_.axil.wait();
  tb_.check(access.response == MSL_RESP_OKAY && access.read_data == plan_.data.bit_sync(),
            where + ": DE_BIT_SYNC read at the release gave " + tb::hex(access.read_data) + " resp " +
                std::to_string(access.response));
  env_.wait_fifo_ready();

  // The stream break stops both channels, which clears their extraction state
  push_to(position);
  uint64_t break_index = writer();
  front_end_->clear();
  pushed_ = env_.fe.taken();
  offset_ = pushed_ - writer();
  end_runs(break_index / kSamplesPerBlock * kSamplesPerBlock - kSamplesPerBlock);
  wait_idle(where);
  uint32_t irq = env_.axil.read_ok(MSL_IRQ_STATUS);
  tb_.check((irq & MSL_IRQ_FRAME_LOSS_MASK) == 0, where + ": FRAME_LOSS raised by a stop: " + tb::hex(irq));

  // Restart on the first block after the clear; the new generation starts from a fresh state
  env_.axil.write_ok(MSL_FE_STATUS, MSL_FE_STATUS_STREAM_BREAK_MASK);
  env_.axil.write_ok(MSL_IRQ_STATUS, MSL_IRQ_MASK);
  env_.axil.write_ok(MSL_CH_STOPPED_LO, 0xFFFFFFFFu);
  env_.axil.write_ok(MSL_CH_STOPPED_HI, 0xFFFFFFFFu);
  start_all(writer() / kSamplesPerBlock + 1);
}

// Core reset alone, released with a DE_CTRL write in the first cycle after it

void NavResetBench::core_reset() {
  const std::string where = "core reset";
  stream_until(mid_block_position(kPhaseSamples));
  pause_and_drain();
  compare_ch_data("before the " + where);
  env_.fe.run();
  uint64_t first_cycles = env_.reset_monitor.first_cycles_checked();

  bool released = false;
  uint64_t position = 0;
  uint64_t at = tb_.now_ps() + 1 + tb_.rng().below(tb_.fe_clock().period_ps);
  tb_.at(at, [&] {
    position = env_.fe.taken();
    tb_.set_core_reset(true);
  });
  tb_.at(at + 3 * tb_.fe_clock().period_ps, [&] {
    tb_.set_core_reset(false);
    env_.fe.pause();
    env_.axil.issue_write(MSL_DE_CTRL, plan_.data.ctrl());
    released = true;
  });
  wait_until(released, "the core reset release");
  const tb::AxilAccess& access = env_.axil.wait();
  tb_.check(access.response == MSL_RESP_OKAY && !access.aborted,
            where + ": DE_CTRL write at the release answered " + std::to_string(access.response));
  tb_.check(env_.reset_monitor.first_cycles_checked() == first_cycles + 1, where + ": first cycle after reset not seen");
  env_.wait_fifo_ready();

  // The segment ends where the core went into reset
  push_to(position);
  end_runs(writer() / kSamplesPerBlock * kSamplesPerBlock - 2 * kSamplesPerBlock);
  evaluate("segment " + std::to_string(segment_) + " up to the " + where);

  // Data extraction back to its reset values, except the DE_CTRL just written
  struct Expect {
    uint32_t address;
    uint32_t value;
    const char* name;
  };
  const Expect values[] = {
      {MSL_DE_CTRL, plan_.data.ctrl(), "DE_CTRL"},
      {MSL_DE_BIT_SYNC, msl::model::kDeBitSyncReset, "DE_BIT_SYNC"},
      {MSL_DE_MON, 0, "DE_MON"},
      {MSL_DE_NAV_COUNT, 0, "DE_NAV_COUNT"},
      {MSL_IRQ_STATUS, 0, "IRQ_STATUS"},
      {MSL_CH_DATA(2), 0, "CH_DATA(2)"},
      {MSL_CH_DATA(33), 0, "CH_DATA(33)"},
      {MSL_RING_WRITE_INDEX(MSL_RING_NAV), 0, "RING_WRITE_INDEX(2)"},
  };
  for (const Expect& value : values) {
    uint32_t seen = env_.axil.read_ok(value.address);
    tb_.check(seen == value.value, where + ": " + value.name + " reads " + tb::hex(seen) + ", expected " + tb::hex(value.value));
  }

  // A fresh segment from sample index 0
  env_.axil.write_ok(MSL_IRQ_STATUS, MSL_IRQ_MASK);
  begin_segment();
  configure();
  start_all(1);
}

void NavResetBench::finish() {
  stream_until(mid_block_position(kPhaseSamples));
  pause_and_drain();
  compare_ch_data("at the end");
  for (const Run& run : runs_) env_.stop_channel(run.setup.channel);
  tb_.run_core_cycles(30000);
  push_to(env_.fe.taken());
  end_runs(writer() / kSamplesPerBlock * kSamplesPerBlock);
  wait_idle("after the final stop");
  evaluate("segment " + std::to_string(segment_) + " to the end");
}

}  // namespace

// 4.092 MHz complex, core at 1.5 times the sample clock: bit sync, a front-end reset, bit sync again on restarted
// channels, a core reset, and bit sync once more
MSL_TEST(nav_resets, tests::kDataFePs, tests::kDataCorePs) {
  NavResetBench bench(env);
  bench.prepare(3 * kPhaseSamples + 200000);
  bench.bring_up();
  bench.fe_reset();
  bench.core_reset();
  bench.finish();
  std::printf("%llu records matched across all segments\n", static_cast<unsigned long long>(bench.matched()));
}
