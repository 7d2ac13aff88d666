// Front-end and core resets, staggered releases and a stopped sample clock in mid-traffic
#include <cstdlib>
#include <memory>

#include "track.h"

namespace {

using msl::model::kSamplesPerBlock;
using msl::model::RecordImage;

// Interface reset value of FE_RATE_K (32 MHz)
constexpr uint32_t kRateKReset = 0x08637BD0u;
constexpr uint32_t kStallLimit = 3000;
constexpr uint64_t kPhaseSamples = 20000;

struct Run {
  tb::ChannelSetup setup;
  uint64_t stop_block = UINT64_MAX;
  bool break_at_start = false;
  uint64_t required_end = UINT64_MAX;  // records whose block ends by this sample must arrive
  bool ended = false;
};

class ResetBench {
 public:
  explicit ResetBench(tb::Env& env) : env_(env), tb_(env.tb) {}

  void prepare(size_t samples);
  void bring_up();

  void fe_reset(uint64_t length_ps);
  void core_reset(uint64_t length_ps);
  void staggered(bool fe_first);
  void stall();
  void finish();

  uint64_t random_length() {
    return tb_.rng().range(tb_.core_clock().period_ps, 3 * tb_.fe_clock().period_ps);
  }
  uint64_t matched() const { return matched_; }

 private:
  // Host side
  void configure();
  void start_all(uint64_t first_block, bool expect_refused);
  void expect_stopped_by_break(const std::string& where);
  void clear_break(const std::string& where);
  void acknowledge_ring();
  void stream_until(uint64_t position);
  uint64_t mid_block_position(uint64_t ahead);
  void wait_until(const bool& flag, const std::string& what);
  void pause_and_drain();
  void check_index(const std::string& where);

  // Model side
  void begin_segment();
  void push_to(uint64_t position);
  void skip_to(uint64_t position) { pushed_ = position; }
  uint64_t writer() const { return front_end_->next_sample_index(); }
  uint64_t index_of(uint64_t position) const { return piece_index_ + (position - piece_start_); }
  void end_runs(uint64_t stop_block, uint64_t required_end);
  void evaluate(const std::string& name);

  tb::Env& env_;
  tb::Tb& tb_;
  msl::synth::Config synth_;
  std::vector<msl::model::PinSample> pins_;
  msl::model::GlobalConfig global_;
  std::vector<int> channels_ = {3, 17, 40, 63};
  uint32_t stopped_low_ = 0;
  uint32_t stopped_high_ = 0;

  std::unique_ptr<msl::model::FrontEnd> front_end_;
  uint64_t pushed_ = 0;
  uint64_t piece_start_ = 0;
  uint64_t piece_index_ = 0;
  uint32_t lost_base_ = 0;
  std::vector<Run> runs_;
  std::vector<RecordImage> seen_;
  int segment_ = 0;
  uint64_t matched_ = 0;
  uint64_t ring_base_ = 0x31'0000'0000ull;
};

void ResetBench::prepare(size_t samples) {
  synth_.format = msl::synth::Format::kComplex2;
  synth_.sample_rate_hz = 8e6;
  synth_.seed = tb_.options().seed + 11;
  for (int prn : {6, 13, 24, 30}) {
    msl::synth::Satellite satellite;
    satellite.prn = prn;
    satellite.code_phase_chips = 31.25 * prn;
    satellite.doppler_hz = 210.0 * prn - 3000.0;
    satellite.cn0_dbhz = 48.0;
    satellite.data_seed = static_cast<uint64_t>(prn);
    synth_.satellites.push_back(satellite);
  }
  msl::synth::Output output = msl::synth::synthesize(synth_, samples);
  pins_ = tb::pins_from(output);
  global_.fe_cfg = MSL_FE_FORMAT_COMPLEX2 | MSL_FE_CFG_FE_ENABLE_MASK;
  global_.fe_rate_k = msl::model::fe_rate_k_from_rate(synth_.sample_rate_hz);
  for (int channel : channels_) (channel < 32 ? stopped_low_ : stopped_high_) |= 1u << (channel % 32);

  // Completed epoch bursts are taken straight from the bus, so nothing is missed across a core reset
  env_.memory.on_complete = [this](const tb::AxiBurst& burst) {
    if (burst.id == MSL_RING_EPOCH && burst.response == MSL_RESP_OKAY) seen_.push_back(tb::image_from_beats(burst.data));
  };
  env_.memory.set_backpressure(0.6, 0.7, 0.5);
  env_.fe.load(pins_);
  env_.fe.set_gap_probability(0.1);
  env_.fe.run_to(0);
}

void ResetBench::bring_up() {
  env_.bring_up();
  env_.clear_status();
  lost_base_ = env_.axil.read_ok(MSL_FE_LOST);
  begin_segment();
  configure();
  start_all(1, false);
}

// Host

void ResetBench::configure() {
  env_.axil.write_ok(MSL_FE_RATE_K, global_.fe_rate_k);
  env_.axil.write_ok(MSL_FE_CFG, global_.fe_cfg);
  env_.axil.write_ok(MSL_RING_CFG(MSL_RING_EPOCH), 0);
  env_.axil.write_ok(MSL_RING_BASE_LO(MSL_RING_EPOCH), static_cast<uint32_t>(ring_base_));
  env_.axil.write_ok(MSL_RING_BASE_HI(MSL_RING_EPOCH), static_cast<uint32_t>(ring_base_ >> 32));
  env_.axil.write_ok(MSL_RING_CFG(MSL_RING_EPOCH), MSL_RING_CFG_ENABLE_MASK | 8u << MSL_RING_CFG_SIZE_LOG2_SHIFT);
  ring_base_ += 0x10000;
}

void ResetBench::start_all(uint64_t first_block, bool expect_refused) {
  for (size_t index = 0; index < channels_.size(); index++) {
    Run run;
    run.setup = tests::channel_for(channels_[index], synth_, synth_.satellites[index], first_block + index,
                                   static_cast<uint32_t>((2 * index + segment_) % 8));
    run.break_at_start = expect_refused;
    uint32_t status = env_.start_channel(run.setup);
    bool refused = (status & MSL_CH_STATUS_REFUSED_MASK) != 0;
    tb_.check(refused == expect_refused, "segment " + std::to_string(segment_) + " channel " +
                                             std::to_string(run.setup.channel) + " start gave CH_STATUS " +
                                             tb::hex(status) + (expect_refused ? ", expected a refusal" : ""));
    if (expect_refused) run.ended = true;
    runs_.push_back(run);
  }
  if (expect_refused) {
    uint32_t irq = env_.axil.read_ok(MSL_IRQ_STATUS);
    tb_.check(irq & MSL_IRQ_REFUSED_MASK, "REFUSED not set after starts during a stream break: " + tb::hex(irq));
  }
}

// Every active channel stops with cause 3 and its CH_STOPPED bit, and the break is flagged
void ResetBench::expect_stopped_by_break(const std::string& where) {
  uint32_t fe_status = env_.axil.read_ok(MSL_FE_STATUS);
  tb_.check(fe_status == MSL_FE_STATUS_STREAM_BREAK_MASK, where + ": FE_STATUS " + tb::hex(fe_status));
  uint32_t irq = env_.axil.read_ok(MSL_IRQ_STATUS);
  uint32_t wanted = MSL_IRQ_STREAM_BREAK_MASK | MSL_IRQ_CHAN_STOP_MASK;
  tb_.check((irq & wanted) == wanted, where + ": IRQ_STATUS " + tb::hex(irq));
  for (int channel : channels_) {
    uint64_t end = tb_.core_cycles() + 40000;
    uint32_t status = env_.channel_status(channel);
    while ((status & MSL_CH_STATUS_STATE_MASK) != MSL_CH_STATE_IDLE && tb_.core_cycles() < end) {
      tb_.run_core_cycles(50);
      status = env_.channel_status(channel);
    }
    uint32_t cause = (status & MSL_CH_STATUS_CAUSE_MASK) >> MSL_CH_STATUS_CAUSE_SHIFT;
    tb_.check((status & MSL_CH_STATUS_STATE_MASK) == MSL_CH_STATE_IDLE && cause == MSL_CH_CAUSE_STREAM_BREAK,
              where + ": channel " + std::to_string(channel) + " CH_STATUS " + tb::hex(status));
  }
  uint32_t low = env_.axil.read_ok(MSL_CH_STOPPED_LO);
  uint32_t high = env_.axil.read_ok(MSL_CH_STOPPED_HI);
  tb_.check(low == stopped_low_ && high == stopped_high_,
            where + ": CH_STOPPED " + tb::hex(high) + "_" + tb::hex(low) + ", expected " + tb::hex(stopped_high_) + "_" +
                tb::hex(stopped_low_));
  uint32_t active_low = env_.axil.read_ok(MSL_CH_ACTIVE_LO);
  uint32_t active_high = env_.axil.read_ok(MSL_CH_ACTIVE_HI);
  tb_.check(active_low == 0 && active_high == 0, where + ": CH_ACTIVE not 0");
}

void ResetBench::clear_break(const std::string& where) {
  env_.axil.write_ok(MSL_FE_STATUS, MSL_FE_STATUS_STREAM_BREAK_MASK);
  env_.axil.write_ok(MSL_IRQ_STATUS, MSL_IRQ_MASK);
  env_.axil.write_ok(MSL_CH_STOPPED_LO, 0xFFFFFFFFu);
  env_.axil.write_ok(MSL_CH_STOPPED_HI, 0xFFFFFFFFu);
  uint32_t fe_status = env_.axil.read_ok(MSL_FE_STATUS);
  uint32_t irq = env_.axil.read_ok(MSL_IRQ_STATUS);
  uint32_t low = env_.axil.read_ok(MSL_CH_STOPPED_LO);
  uint32_t high = env_.axil.read_ok(MSL_CH_STOPPED_HI);
  tb_.check(fe_status == 0 && irq == 0 && low == 0 && high == 0,
            where + ": status after W1C FE_STATUS " + tb::hex(fe_status) + " IRQ_STATUS " + tb::hex(irq) +
                " CH_STOPPED " + tb::hex(high) + "_" + tb::hex(low));
}

void ResetBench::acknowledge_ring() {
  uint32_t written = env_.axil.read_ok(MSL_RING_WRITE_INDEX(MSL_RING_EPOCH));
  env_.axil.write_ok(MSL_RING_READ_INDEX(MSL_RING_EPOCH), written);
}

void ResetBench::stream_until(uint64_t position) {
  env_.fe.run();
  while (env_.fe.taken() + 400 < position) {
    tb_.run_core_cycles(4000);
    acknowledge_ring();
  }
  while (env_.fe.taken() < position) tb_.step();
}

// A pin position some way ahead whose sample lands mid-block, so the rounding after a clear is unambiguous
uint64_t ResetBench::mid_block_position(uint64_t ahead) {
  uint64_t position = env_.fe.taken() + ahead;
  uint64_t offset = index_of(position) % kSamplesPerBlock;
  return position + (kSamplesPerBlock + 512 - offset) % kSamplesPerBlock;
}

void ResetBench::wait_until(const bool& flag, const std::string& what) {
  uint64_t end = tb_.core_cycles() + 100000;
  while (!flag) {
    if (tb_.core_cycles() > end) tb_.fail("timeout waiting for " + what);
    tb_.step();
  }
}

void ResetBench::pause_and_drain() {
  env_.fe.pause();
  tb_.run_fe_cycles(2);
  tb_.run_core_cycles(20000);
  acknowledge_ring();
  push_to(env_.fe.taken());
}

// With the stimulus paused, the writer must stand exactly where the model's packing stands
void ResetBench::check_index(const std::string& where) {
  uint64_t index = env_.sample_index();
  tb_.check(index == writer(), where + ": SAMPLE_INDEX " + std::to_string(index) + ", model " + std::to_string(writer()));
}

// Model

void ResetBench::begin_segment() {
  segment_++;
  front_end_ = std::make_unique<msl::model::FrontEnd>(global_);
  runs_.clear();
  seen_.clear();
  piece_start_ = env_.fe.taken();
  piece_index_ = 0;
  pushed_ = piece_start_;
}

void ResetBench::push_to(uint64_t position) {
  if (position > pushed_) front_end_->push(&pins_[pushed_], position - pushed_);
  pushed_ = position;
}

void ResetBench::end_runs(uint64_t stop_block, uint64_t required_end) {
  for (Run& run : runs_) {
    if (run.ended) continue;
    run.stop_block = stop_block;
    run.required_end = required_end;
    run.ended = true;
  }
}

void ResetBench::evaluate(const std::string& name) {
  msl::model::Scenario scenario;
  scenario.global = global_;
  for (const Run& run : runs_) {
    msl::model::ChannelRun channel_run = env_.channel_run(run.setup);
    channel_run.stop_block = run.stop_block;
    channel_run.stream_break_at_start = run.break_at_start;
    scenario.runs.push_back(channel_run);
  }
  msl::model::Result result = msl::model::run(scenario, *front_end_);

  std::string label = "segment " + std::to_string(segment_) + " epoch";
  tb::RecordChecker checker(tb_, label.c_str(), tb::kEpochFields, 8);
  checker.allow_missing = true;
  size_t required = 0;
  for (size_t index = 0; index < runs_.size(); index++) {
    const msl::model::ChannelResult& channel = result.channels[index];
    tb_.check(channel.refused == runs_[index].break_at_start,
              name + ": model and plan disagree on the refusal of run " + std::to_string(index));
    for (const msl::model::EpochRecord& record : channel.records) {
      uint64_t block_end = (record.post_sample / kSamplesPerBlock + 1) * kSamplesPerBlock;
      bool needed = block_end <= runs_[index].required_end;
      required += needed;
      checker.expect(channel.channel, msl::model::encode_epoch_record(record), needed);
    }
  }
  for (const RecordImage& image : seen_) checker.seen(image);
  checker.finish();
  std::printf("%s: %llu of %zu epoch records seen, %zu required\n", name.c_str(),
              static_cast<unsigned long long>(checker.matched()), seen_.size(), required);
  tb_.check(required >= channels_.size(), name + ": too few required records to mean anything");
  matched_ += checker.matched();
  seen_.clear();
}

// Front-end reset alone

void ResetBench::fe_reset(uint64_t length_ps) {
  std::string where = "front-end reset of " + std::to_string(length_ps) + " ps";
  std::printf("%s at core cycle %llu\n", where.c_str(), static_cast<unsigned long long>(tb_.core_cycles()));
  stream_until(mid_block_position(kPhaseSamples));

  // Assert at a random phase, release with a register read in the first cycle after
  bool released = false;
  uint64_t position = 0;
  uint64_t at = tb_.now_ps() + 1 + tb_.rng().below(tb_.fe_clock().period_ps);
  tb_.at(at, [&] {
    position = env_.fe.taken();
    tb_.set_fe_reset(true);
    env_.fe.pause();
  });
  tb_.at(at + length_ps, [&] {
    tb_.set_fe_reset(false);
    env_.axil.issue_read(MSL_ID);
    released = true;
  });
  wait_until(released, "the front-end reset release");
  const tb::AxilAccess& access = env_.axil.wait();
  tb_.check(access.response == 0 && access.read_data == MSL_ID_RESET,
            where + ": ID read at the release gave " + tb::hex(access.read_data) + " resp " + std::to_string(access.response));
  env_.wait_fifo_ready();

  // The model drops what had not entered the FIFO and starts a block at the first sample after the clear
  push_to(position);
  uint64_t break_index = writer();
  front_end_->clear();
  uint64_t resume = env_.fe.taken();
  skip_to(resume);
  piece_start_ = resume;
  piece_index_ = writer();
  end_runs(UINT64_MAX, break_index / kSamplesPerBlock * kSamplesPerBlock - kSamplesPerBlock);

  expect_stopped_by_break(where);
  uint32_t lost = env_.axil.read_ok(MSL_FE_LOST);
  tb_.check(lost == 0, where + ": FE_LOST " + std::to_string(lost) + " after the front-end reset");
  lost_base_ = lost;

  // Starts are refused until the flag is cleared, then the channels restart at the first new block
  start_all(piece_index_ / kSamplesPerBlock, true);
  clear_break(where);
  start_all(piece_index_ / kSamplesPerBlock, false);
  stream_until(env_.fe.taken() + 4096);
  pause_and_drain();
  check_index(where);
}

// Core reset alone; the stream runs on through it and is paused at the release until the FIFO restarts

void ResetBench::core_reset(uint64_t length_ps) {
  std::string where = "core reset of " + std::to_string(length_ps) + " ps";
  std::printf("%s at core cycle %llu\n", where.c_str(), static_cast<unsigned long long>(tb_.core_cycles()));
  stream_until(mid_block_position(kPhaseSamples));
  env_.axil.write_ok(MSL_FE_STALL_LIMIT, 40000);
  env_.axil.write_ok(MSL_AGC_WINDOW, 100);
  env_.axil.write_ok(MSL_MEAS_PERIOD_INT, 200000);
  env_.axil.write_ok(MSL_IRQ_ENABLE, MSL_IRQ_AGC_MASK);
  uint64_t first_cycles = env_.reset_monitor.first_cycles_checked();

  bool released = false;
  uint64_t position = 0;
  uint64_t at = tb_.now_ps() + 1 + tb_.rng().below(tb_.fe_clock().period_ps);
  tb_.at(at, [&] {
    position = env_.fe.taken();
    tb_.set_core_reset(true);
  });
  tb_.at(at + length_ps, [&] {
    tb_.set_core_reset(false);
    env_.fe.pause();
    env_.axil.issue_write(MSL_IRQ_ENABLE, MSL_IRQ_REFUSED_MASK | MSL_IRQ_MEAS_DONE_MASK);
    released = true;
  });
  wait_until(released, "the core reset release");
  const tb::AxilAccess& access = env_.axil.wait();
  tb_.check(access.response == 0 && !access.aborted, where + ": IRQ_ENABLE write at the release answered " +
                                                          std::to_string(access.response));
  tb_.check(env_.reset_monitor.first_cycles_checked() == first_cycles + 1, where + ": first cycle after reset not seen");
  uint32_t enable = env_.axil.read_ok(MSL_IRQ_ENABLE);
  tb_.check(enable == (MSL_IRQ_REFUSED_MASK | MSL_IRQ_MEAS_DONE_MASK), where + ": IRQ_ENABLE reads " + tb::hex(enable));
  env_.wait_fifo_ready();

  // The old segment ends where the core went into reset
  push_to(position);
  uint64_t break_index = writer();
  uint64_t emitted_words = (break_index - piece_index_) / 16;
  end_runs(UINT64_MAX, break_index / kSamplesPerBlock * kSamplesPerBlock - 2 * kSamplesPerBlock);
  evaluate("segment " + std::to_string(segment_) + " up to the " + where);

  // Registers and channels back to reset values
  struct Expect {
    uint32_t address;
    uint32_t value;
    const char* name;
  };
  const Expect values[] = {
      {MSL_FE_CFG, 0, "FE_CFG"},
      {MSL_FE_RATE_K, kRateKReset, "FE_RATE_K"},
      {MSL_FE_STALL_LIMIT, 0, "FE_STALL_LIMIT"},
      {MSL_FE_STATUS, 0, "FE_STATUS"},
      {MSL_SAMPLE_INDEX_LO, 0, "SAMPLE_INDEX_LO"},
      {MSL_AGC_WINDOW, 0, "AGC_WINDOW"},
      {MSL_AGC_SEQ, 0, "AGC_SEQ"},
      {MSL_MEAS_CTRL, 0, "MEAS_CTRL"},
      {MSL_MEAS_PERIOD_INT, MSL_MEAS_PERIOD_INT_RESET, "MEAS_PERIOD_INT"},
      {MSL_MEAS_STATUS, 0, "MEAS_STATUS"},
      {MSL_IRQ_STATUS, 0, "IRQ_STATUS"},
      {MSL_CH_ACTIVE_LO, 0, "CH_ACTIVE_LO"},
      {MSL_CH_ACTIVE_HI, 0, "CH_ACTIVE_HI"},
      {MSL_CH_STOPPED_LO, 0, "CH_STOPPED_LO"},
      {MSL_CH_STOPPED_HI, 0, "CH_STOPPED_HI"},
      {MSL_RING_CFG(MSL_RING_EPOCH), 0, "RING_CFG(0)"},
      {MSL_RING_WRITE_INDEX(MSL_RING_EPOCH), 0, "RING_WRITE_INDEX(0)"},
      {MSL_RING_READ_INDEX(MSL_RING_EPOCH), 0, "RING_READ_INDEX(0)"},
  };
  for (const Expect& value : values) {
    uint32_t seen = env_.axil.read_ok(value.address);
    tb_.check(seen == value.value, where + ": " + value.name + " reads " + tb::hex(seen) + ", reset value " +
                                       tb::hex(value.value));
  }
  for (int channel : channels_) {
    uint32_t status = env_.channel_status(channel);
    tb_.check(status == 0, where + ": channel " + std::to_string(channel) + " CH_STATUS " + tb::hex(status));
  }

  // Every sample since the last clear either entered the FIFO in a word or was counted as lost
  uint64_t resume = env_.fe.taken();
  uint32_t lost = env_.axil.read_ok(MSL_FE_LOST) - lost_base_;
  uint64_t taken = resume - piece_start_;
  tb_.check(lost >= 32 && lost <= taken && (taken - lost) % 16 == 0 && (taken - lost) / 16 >= emitted_words,
            where + ": FE_LOST grew by " + std::to_string(lost) + " over " + std::to_string(taken) +
                " samples, of which the model had packed " + std::to_string(emitted_words) + " words");
  lost_base_ += lost;

  // A fresh segment starts at sample index 0 with the first sample after the clear
  begin_segment();
  configure();
  start_all(0, false);
  stream_until(env_.fe.taken() + 4096);
  pause_and_drain();
  check_index(where);
}

// Both resets, one released long before the other

void ResetBench::staggered(bool fe_first) {
  std::string where = fe_first ? "front end released first" : "core released first";
  std::printf("%s at core cycle %llu\n", where.c_str(), static_cast<unsigned long long>(tb_.core_cycles()));
  stream_until(mid_block_position(kPhaseSamples));
  pause_and_drain();
  end_runs(UINT64_MAX, writer() / kSamplesPerBlock * kSamplesPerBlock - kSamplesPerBlock);
  evaluate("segment " + std::to_string(segment_) + " up to the reset with the " + where);

  tb_.at(tb_.now_ps() + 1 + tb_.rng().below(tb_.fe_clock().period_ps), [&] { tb_.set_core_reset(true); });
  tb_.at(tb_.now_ps() + 1 + tb_.rng().below(tb_.fe_clock().period_ps), [&] { tb_.set_fe_reset(true); });
  tb_.run_fe_cycles(3);
  uint64_t early = tb_.rng().range(3, 8) * tb_.fe_clock().period_ps;
  uint64_t late = early + tb_.rng().range(100, 300) * tb_.fe_clock().period_ps;
  bool released = false;
  tb_.at(tb_.now_ps() + early, [&] { fe_first ? tb_.set_fe_reset(false) : tb_.set_core_reset(false); });
  tb_.at(tb_.now_ps() + late, [&] {
    fe_first ? tb_.set_core_reset(false) : tb_.set_fe_reset(false);
    env_.axil.issue_read(MSL_ID);
    released = true;
  });
  wait_until(released, "the second release");
  const tb::AxilAccess& access = env_.axil.wait();
  tb_.check(access.response == 0 && access.read_data == MSL_ID_RESET, where + ": ID read at the last release gave " +
                                                                           tb::hex(access.read_data));
  env_.wait_fifo_ready();

  // The clear began while the core was in reset, so neither order raises a stream break
  uint32_t fe_status = env_.axil.read_ok(MSL_FE_STATUS);
  uint32_t wanted = 0;
  tb_.check(fe_status == wanted, where + ": FE_STATUS " + tb::hex(fe_status) + ", expected " + tb::hex(wanted));
  env_.clear_status();
  lost_base_ = env_.axil.read_ok(MSL_FE_LOST);
  tb_.check(lost_base_ == 0, where + ": FE_LOST " + std::to_string(lost_base_) + " with no sample offered");

  begin_segment();
  configure();
  start_all(fe_first ? 2 : 0, false);
  stream_until(env_.fe.taken() + 4096);
  pause_and_drain();
  check_index(where);
}

// Sample clock stopped with the stall limit set: a stream break without a FIFO clear

void ResetBench::stall() {
  std::string where = "stopped sample clock";
  std::printf("%s at core cycle %llu\n", where.c_str(), static_cast<unsigned long long>(tb_.core_cycles()));
  env_.axil.write_ok(MSL_FE_STALL_LIMIT, kStallLimit);
  stream_until(env_.fe.taken() + 3 * kSamplesPerBlock);
  uint32_t fe_status = env_.axil.read_ok(MSL_FE_STATUS);
  tb_.check(fe_status == 0, where + ": stream break while samples flow, FE_STATUS " + tb::hex(fe_status));
  stream_until(mid_block_position(kPhaseSamples));

  bool stopped = false;
  tb_.at(tb_.now_ps() + 1 + tb_.rng().below(tb_.fe_clock().period_ps), [&] {
    tb_.stop_fe_clock();
    stopped = true;
  });
  wait_until(stopped, "the clock stop");
  tb_.run_core_cycles(kStallLimit / 3);
  fe_status = env_.axil.read_ok(MSL_FE_STATUS);
  tb_.check(fe_status == 0, where + ": stream break well before the stall limit");
  tb_.run_core_cycles(kStallLimit + 2000);
  uint64_t position = env_.fe.taken();
  push_to(position);
  uint64_t stop_block = writer() / kSamplesPerBlock;
  end_runs(stop_block, stop_block * kSamplesPerBlock - kSamplesPerBlock);
  expect_stopped_by_break(where);

  // The stream resumes without loss; channels restart two blocks ahead of the writer
  tb_.start_fe_clock();
  tb_.run_fe_cycles(64);
  env_.axil.write_ok(MSL_FE_STALL_LIMIT, 0);
  clear_break(where);
  uint32_t lost = env_.axil.read_ok(MSL_FE_LOST);
  tb_.check(lost == lost_base_, where + ": FE_LOST moved to " + std::to_string(lost));
  start_all(index_of(env_.fe.taken()) / kSamplesPerBlock + 2, false);
}

void ResetBench::finish() {
  stream_until(env_.fe.taken() + kPhaseSamples);
  pause_and_drain();
  check_index("end");
  for (int channel : channels_) env_.stop_channel(channel);
  tb_.run_core_cycles(20000);
  for (int channel : channels_) {
    uint32_t status = env_.channel_status(channel);
    tb_.check((status & MSL_CH_STATUS_STATE_MASK) == MSL_CH_STATE_IDLE,
              "channel " + std::to_string(channel) + " not idle after the final stop: " + tb::hex(status));
  }
  uint64_t stop_block = writer() / kSamplesPerBlock;
  end_runs(stop_block, stop_block * kSamplesPerBlock);
  evaluate("segment " + std::to_string(segment_) + " to the end");
  uint32_t lost = env_.axil.read_ok(MSL_FE_LOST);
  tb_.check(lost == lost_base_, "FE_LOST moved to " + std::to_string(lost) + " without a reset");
}

}  // namespace

// 2-bit complex at 8 MHz, core at four times the sample clock. +plan=<letters> reorders the phases:
// f F r front-end reset of one core cycle, three sample periods or random length, s stopped clock,
// c C x the same lengths for the core reset, a b staggered releases with the front end or the core first
MSL_TEST(resets, 125000, 31250) {
  const char* match = env.tb.top()->contextp()->commandArgsPlusMatch("plan=");
  std::string plan = match && *match ? std::string(match + 6) : "fFrscCxab";
  uint64_t core_ps = env.tb.core_clock().period_ps;
  uint64_t fe_ps = env.tb.fe_clock().period_ps;
  ResetBench bench(env);
  bench.prepare(40000 + 30000 * plan.size());
  bench.bring_up();
  for (char phase : plan) {
    switch (phase) {
      case 'f': bench.fe_reset(core_ps); break;
      case 'F': bench.fe_reset(3 * fe_ps); break;
      case 'r': bench.fe_reset(bench.random_length()); break;
      case 's': bench.stall(); break;
      case 'c': bench.core_reset(core_ps); break;
      case 'C': bench.core_reset(3 * fe_ps); break;
      case 'x': bench.core_reset(bench.random_length()); break;
      case 'a': bench.staggered(true); break;
      case 'b': bench.staggered(false); break;
      default: env.tb.fail(std::string("unknown phase letter ") + phase);
    }
  }
  bench.finish();
  std::printf("%llu epoch records matched across all segments\n", static_cast<unsigned long long>(bench.matched()));
}
