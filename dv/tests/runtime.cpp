// Run-time changes while the samples keep flowing: channels added and dropped, spacing and integration length
#include <algorithm>
#include <memory>

#include "loops.h"

namespace {

using msl::model::EpochRecord;
using msl::model::kSamplesPerBlock;
using msl::model::RecordImage;
using tests::LoopGains;

constexpr size_t kNone = SIZE_MAX;
constexpr uint64_t kPollCycles = 200;
constexpr uint64_t kIdleTimeout = 60000;

// CH_EPOCH is read this long after a stopped channel went idle, so that its last record has reached the ring
constexpr uint64_t kEpochSettleCycles = 4000;

enum class Kind { kStart, kStop, kTrack, kTrackNow, kOpenLoop };

// A host command issued without pausing the samples. It fires once the pins have taken `sample` and, with a
// trigger run, once a record of that run at or after epoch `after` has been read from the ring.
struct Command {
  Kind kind = Kind::kTrack;
  size_t run = 0;
  uint64_t sample = 0;
  size_t trigger = kNone;
  uint32_t after = 0;
  uint32_t value = 0;  // CH_TRACK bits 9:0
  uint32_t epoch = 0;  // APPLY_EPOCH or CH_OL_EPOCH
  uint32_t code_inc = 0;
  uint32_t carr_inc = 0;
};

struct Plan {
  msl::synth::Config synth;
  size_t samples = 0;
  uint32_t fe_cfg = MSL_FE_FORMAT_COMPLEX2;
  msl::model::LoopRegisters loops;
  std::vector<tb::ChannelSetup> runs;  // in the host order of their starts
  std::vector<Command> commands;
  unsigned ring_size_log2 = 8;
  double gap = 0.05;
  std::vector<msl::model::PinSample> pins;  // synthesized when empty
  std::function<void(const msl::model::Scenario&, const msl::model::Result&)> check_model;
};

uint32_t track_word(uint32_t spacing, uint32_t milliseconds, uint32_t profile) {
  return spacing << MSL_CH_TRACK_SPACING_SHIFT | (milliseconds - 1) << MSL_CH_TRACK_INT_LEN_SHIFT |
         profile << MSL_CH_TRACK_PROFILE_SHIFT;
}

uint32_t at_epoch(uint32_t value, uint32_t epoch) {
  return value | msl::model::kTrackAtEpoch | (epoch & 0xFFFF) << msl::model::kTrackApplyEpochShift;
}

// Nominal sample of prompt boundary m of a run, from its start phase and start increment
uint64_t nominal_boundary(const tb::ChannelSetup& setup, double sample_rate_hz, uint64_t epoch) {
  uint64_t increment =
      msl::model::code_inc_from_freq(setup.code_freq, msl::model::fe_rate_k_from_rate(sample_rate_hz));
  uint64_t start_phase = uint64_t{setup.code_chip} << 32 | setup.code_frac;
  uint64_t target = epoch * (uint64_t{1023} << 32);
  uint64_t offset = target <= start_phase ? 0 : (target - start_phase + increment - 1) / increment;
  return setup.start_block * kSamplesPerBlock + offset;
}

// Profiles 0 to 3 for windows of 1, 2, 5 and 20 ms
msl::model::LoopRegisters window_profiles(double if_hz) {
  LoopGains one;
  one.kf = 12.0;
  one.handoff_start_ms = 40;
  one.count = 10;

  LoopGains two = one;
  two.k2 = 0.256;
  two.kf = 6.0;
  two.count = 8;

  LoopGains five;
  five.k2 = 0.64;
  five.kf = 3.0;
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

  msl::model::LoopRegisters registers;
  registers.profiles = {one.profile(), two.profile(), five.profile(), twenty.profile()};
  registers.if_freq = msl::synth::carr_freq_word(if_hz, 0.0);
  return registers;
}

uint32_t profile_for(uint32_t milliseconds) {
  if (milliseconds >= 20) return 3;
  if (milliseconds >= 5) return 2;
  return milliseconds >= 2 ? 1 : 0;
}

class Bench {
 public:
  Bench(tb::Env& env, Plan& plan) : env_(env), tb_(env.tb), plan_(plan) {}

  void run();

 private:
  struct RunState {
    const msl::model::ChannelResult* model = nullptr;
    bool started_later = false;
    bool started = false;
    bool dropped = false;
    bool untimed = false;
    bool closed = false;
    bool diverged = false;
    size_t matched = 0;
    int64_t last_epoch = -1;

    // Host stop
    bool stop_sent = false;
    uint64_t stop_cycle = 0;
    uint64_t stop_block = UINT64_MAX;
    bool idle = false;
    uint64_t idle_cycle = 0;
    bool epoch_checked = false;

    // CH_TRACK written without AT_EPOCH
    int64_t seen_before_write = -1;
    uint64_t write_block = 0;
    uint32_t write_value = 0;
    bool written = false;
    int64_t changed_epoch = -1;
    std::vector<RecordImage> from_change;
  };

  struct Timing {
    size_t run;
    Kind kind;
    uint32_t epoch;
    uint64_t answered;  // SAMPLE_INDEX read after the write response
  };

  void build_model();
  void start_hardware();
  void stream();
  bool ready(size_t index) const;
  void fire(const Command& command);
  void service_stops();
  void seen(const RecordImage& image);
  void finish();
  void check_untimed(size_t run, RunState& state);
  void check_timing();
  const EpochRecord* model_record(size_t run, uint32_t epoch) const;

  tb::Env& env_;
  tb::Tb& tb_;
  Plan& plan_;
  msl::model::Scenario scenario_;
  msl::model::Result result_;
  std::unique_ptr<msl::model::FixedLoops> loops_;
  std::vector<RunState> states_;
  std::vector<std::vector<size_t>> by_channel_ = std::vector<std::vector<size_t>>(msl::model::kChannels);
  std::vector<bool> fired_;
  std::vector<size_t> previous_;  // the command before each one on the same run
  std::vector<Timing> timings_;
  std::unique_ptr<tb::RingReader> ring_;
  uint64_t complete_samples_ = 0;
};

void Bench::build_model() {
  uint32_t rate_k = msl::model::fe_rate_k_from_rate(plan_.synth.sample_rate_hz);
  scenario_.global.fe_cfg = plan_.fe_cfg | MSL_FE_CFG_FE_ENABLE_MASK;
  scenario_.global.fe_rate_k = rate_k;
  for (const tb::ChannelSetup& setup : plan_.runs) scenario_.runs.push_back(env_.channel_run(setup));
  states_.resize(plan_.runs.size());

  // Each command's effect as the model sees it
  for (const Command& command : plan_.commands) {
    msl::model::ChannelRun& run = scenario_.runs.at(command.run);
    RunState& state = states_[command.run];
    switch (command.kind) {
      case Kind::kStart:
        state.started_later = true;
        break;
      case Kind::kStop:
        run.stopped_anywhere = true;
        state.dropped = true;
        break;
      case Kind::kTrack: {
        // The block of an AT_EPOCH write only has to fall between the trigger record and boundary e, and the
        // timing checks make sure it did
        uint64_t sample = nominal_boundary(plan_.runs[command.run], plan_.synth.sample_rate_hz, command.after + 2);
        run.track_writes.push_back({sample / kSamplesPerBlock, at_epoch(command.value, command.epoch)});
        break;
      }
      case Kind::kTrackNow:
        state.untimed = true;
        break;
      case Kind::kOpenLoop:
        run.ol_updates.push_back({static_cast<uint16_t>(command.epoch), command.code_inc, command.carr_inc});
        break;
    }
  }

  loops_ = std::make_unique<msl::model::FixedLoops>(plan_.loops, rate_k);
  scenario_.loop = loops_->hook();
  result_ = msl::model::run(scenario_, plan_.pins);
  for (size_t run = 0; run < states_.size(); run++) {
    states_[run].model = &result_.channels[run];
    by_channel_.at(plan_.runs[run].channel).push_back(run);
    tb_.check(!result_.channels[run].refused, "model refuses run " + std::to_string(run));
  }
  if (plan_.check_model) plan_.check_model(scenario_, result_);
}

const EpochRecord* Bench::model_record(size_t run, uint32_t epoch) const {
  for (const EpochRecord& record : result_.channels[run].records)
    if (record.epoch == epoch) return &record;
  return nullptr;
}

void Bench::start_hardware() {
  env_.bring_up();
  env_.clear_status();
  env_.memory.set_backpressure(0.6, 0.7, 0.5);
  env_.axil.write_ok(MSL_FE_RATE_K, scenario_.global.fe_rate_k);
  env_.axil.write_ok(MSL_FE_BLANK, 0);
  env_.axil.write_ok(MSL_FE_CFG, scenario_.global.fe_cfg);
  tests::write_loop_registers(env_, plan_.loops);
  ring_ = std::make_unique<tb::RingReader>(tb_, env_.axil, env_.memory, MSL_RING_EPOCH);
  ring_->configure(0x7'4000'0000ull, plan_.ring_size_log2);
  ring_->on_record = [this](const RecordImage& image) { seen(image); };
  env_.epoch_ring = ring_.get();

  for (size_t run = 0; run < plan_.runs.size(); run++) {
    if (states_[run].started_later) continue;
    uint32_t status = env_.start_channel(plan_.runs[run]);
    tb_.check(!(status & MSL_CH_STATUS_REFUSED_MASK),
              "start of channel " + std::to_string(plan_.runs[run].channel) + " refused: " + tb::hex(status));
    states_[run].started = true;
  }
}

bool Bench::ready(size_t index) const {
  const Command& command = plan_.commands[index];
  if (env_.fe.taken() < command.sample) return false;
  if (command.trigger != kNone && states_[command.trigger].last_epoch < static_cast<int64_t>(command.after))
    return false;

  // Commands on one run keep their order
  if (previous_[index] != kNone && !fired_[previous_[index]]) return false;
  if (command.kind != Kind::kStart) return states_[command.run].started;

  // A channel is started again only once its earlier run is idle and checked
  for (size_t run : by_channel_[plan_.runs[command.run].channel]) {
    if (run == command.run) break;
    const RunState& earlier = states_[run];
    if (earlier.started && !earlier.epoch_checked) return false;
  }
  return true;
}

void Bench::fire(const Command& command) {
  RunState& state = states_[command.run];
  int channel = plan_.runs[command.run].channel;
  std::string where = "channel " + std::to_string(channel) + " run " + std::to_string(command.run);
  switch (command.kind) {
    case Kind::kStart: {
      uint32_t status = env_.start_channel(plan_.runs[command.run]);
      tb_.check(!(status & MSL_CH_STATUS_REFUSED_MASK), where + " start refused: " + tb::hex(status));
      state.started = true;
      uint64_t answered = env_.sample_index();
      tb_.check(answered < plan_.runs[command.run].start_block * kSamplesPerBlock,
                where + " start answered at sample " + std::to_string(answered) + ", after its start block began");
      break;
    }
    case Kind::kStop:
      env_.stop_channel(channel);
      state.stop_sent = true;
      state.stop_cycle = tb_.core_cycles();
      state.stop_block = env_.sample_index() / kSamplesPerBlock;
      break;
    case Kind::kTrack: {
      env_.axil.write_ok(MSL_CH_TRACK(channel), at_epoch(command.value, command.epoch));
      timings_.push_back({command.run, command.kind, command.epoch, env_.sample_index()});
      uint32_t seen = env_.axil.read_ok(MSL_CH_TRACK(channel));
      tb_.check(seen == command.value, where + " CH_TRACK reads " + tb::hex(seen) + " after writing " +
                                           tb::hex(at_epoch(command.value, command.epoch)));
      break;
    }
    case Kind::kTrackNow:
      state.seen_before_write = state.last_epoch;
      env_.axil.write_ok(MSL_CH_TRACK(channel), command.value);
      state.write_block = env_.sample_index() / kSamplesPerBlock;
      state.write_value = command.value;
      state.written = true;
      break;
    case Kind::kOpenLoop:
      env_.axil.write_ok(MSL_CH_OL_CODE_INC(channel), command.code_inc);
      env_.axil.write_ok(MSL_CH_OL_CARR_INC(channel), command.carr_inc);
      env_.axil.write_ok(MSL_CH_OL_EPOCH(channel), command.epoch);
      timings_.push_back({command.run, command.kind, command.epoch, env_.sample_index()});
      break;
  }
}

void Bench::service_stops() {
  for (size_t run = 0; run < states_.size(); run++) {
    RunState& state = states_[run];
    if (!state.stop_sent || state.epoch_checked) continue;
    int channel = plan_.runs[run].channel;
    std::string where = "channel " + std::to_string(channel) + " run " + std::to_string(run);
    if (!state.idle) {
      uint32_t status = env_.channel_status(channel);
      if ((status & MSL_CH_STATUS_STATE_MASK) != MSL_CH_STATE_IDLE) {
        if (tb_.core_cycles() - state.stop_cycle > kIdleTimeout) tb_.fail(where + " never became idle after its stop");
        continue;
      }
      uint32_t expected = MSL_CH_STATE_IDLE | state.model->generation << MSL_CH_STATUS_GEN_SHIFT |
                          msl::model::kCauseHost << MSL_CH_STATUS_CAUSE_SHIFT;
      uint32_t mask = MSL_CH_STATUS_STATE_MASK | MSL_CH_STATUS_GEN_MASK | MSL_CH_STATUS_CAUSE_MASK |
                      MSL_CH_STATUS_REFUSED_MASK;
      tb_.check((status & mask) == expected, where + " CH_STATUS after the stop " + tb::hex(status) +
                                                 ", expected " + tb::hex(expected));
      state.idle = true;
      state.idle_cycle = tb_.core_cycles();
      continue;
    }
    if (tb_.core_cycles() < state.idle_cycle + kEpochSettleCycles) continue;

    // The last acknowledged epoch is the last record that reached the ring
    if (state.last_epoch >= 0) {
      uint32_t epoch = env_.axil.read_ok(MSL_CH_EPOCH(channel)) & MSL_CH_EPOCH_MASK;
      tb_.check(epoch == static_cast<uint32_t>(state.last_epoch),
                where + " CH_EPOCH " + std::to_string(epoch) + " after the stop, last record on the ring " +
                    std::to_string(state.last_epoch));
    }
    state.epoch_checked = true;
  }
}

void Bench::seen(const RecordImage& image) {
  tb_.progress();
  int channel = static_cast<int>(tb::record_bits(image, 0, 8, 6));
  uint32_t generation = static_cast<uint32_t>(tb::record_bits(image, 0, 16, 2));
  uint32_t epoch = static_cast<uint32_t>(tb::record_bits(image, 0, 32, 16));
  std::string where = "record channel " + std::to_string(channel) + " generation " + std::to_string(generation) +
                      " epoch " + std::to_string(epoch);

  // The record belongs to the oldest open run of the channel with its generation
  size_t owner = kNone;
  for (size_t run : by_channel_[channel]) {
    const RunState& state = states_[run];
    if (state.started && !state.closed && state.model->generation == generation) {
      owner = run;
      break;
    }
  }
  if (owner == kNone) {
    tb_.error(where + ": no open run of the channel has this generation");
    return;
  }
  for (size_t run : by_channel_[channel]) {
    if (run == owner) break;
    states_[run].closed = true;
  }

  RunState& state = states_[owner];
  state.last_epoch = epoch;
  if (state.changed_epoch >= 0) {
    state.from_change.push_back(image);
    return;
  }
  const std::vector<EpochRecord>& expected = state.model->records;
  if (state.matched >= expected.size()) {
    tb_.error(where + ": the model has only " + std::to_string(expected.size()) + " records for run " +
              std::to_string(owner));
    return;
  }
  const EpochRecord& want = expected[state.matched];

  // A CH_TRACK write without AT_EPOCH lands at a boundary we only bound, so the rest of the run is compared later
  if (state.untimed && state.written && tb::record_bits(image, 0, 18, 1) && !want.cfg_changed &&
      want.epoch == epoch) {
    state.changed_epoch = epoch;
    state.from_change.push_back(image);
    return;
  }

  // After the first difference a run is only counted, so that each diverging run is reported once
  if (!state.diverged &&
      !tb::compare_record(tb_, tb::kEpochFields, msl::model::encode_epoch_record(want), image, where)) {
    state.diverged = true;
    tb_.error(where + ": run " + std::to_string(owner) + " differs from the model from here on");
  }
  state.matched++;
  if (state.stop_sent && want.post_sample >= (state.stop_block + 1) * kSamplesPerBlock)
    tb_.error(where + ": posted at sample " + std::to_string(want.post_sample) +
              ", beyond the block the writer was in when the stop was answered (" +
              std::to_string(state.stop_block) + ")");
}

void Bench::stream() {
  fired_.assign(plan_.commands.size(), false);
  previous_.assign(plan_.commands.size(), kNone);
  std::vector<size_t> last(plan_.runs.size(), kNone);
  for (size_t index = 0; index < plan_.commands.size(); index++) {
    previous_[index] = last[plan_.commands[index].run];
    last[plan_.commands[index].run] = index;
  }
  env_.fe.load(plan_.pins);
  env_.fe.set_gap_probability(plan_.gap);
  env_.fe.run();
  while (!env_.fe.exhausted()) {
    tb_.run_core_cycles(kPollCycles);
    ring_->poll();
    service_stops();
    for (size_t index = 0; index < plan_.commands.size(); index++) {
      if (fired_[index] || !ready(index)) continue;
      fire(plan_.commands[index]);
      fired_[index] = true;
    }
  }

  // Ring latency is at most 40 sample clocks and 10 core cycles
  uint64_t drain = 64 * tb_.fe_clock().period_ps / tb_.core_clock().period_ps + kEpochSettleCycles + 64;
  uint64_t end = tb_.core_cycles() + drain;
  while (tb_.core_cycles() < end) {
    tb_.run_core_cycles(kPollCycles);
    ring_->poll();
    service_stops();
  }
  for (size_t index = 0; index < plan_.commands.size(); index++)
    tb_.check(fired_[index], "command " + std::to_string(index) + " on run " +
                                 std::to_string(plan_.commands[index].run) + " never fired");
}

void Bench::check_untimed(size_t run, RunState& state) {
  std::string where = "channel " + std::to_string(plan_.runs[run].channel) + " run " + std::to_string(run);
  if (state.changed_epoch < 0) {
    tb_.error(where + ": no record carries CFG_CHANGED after the CH_TRACK write");
    return;
  }

  // The write cannot reach a block the lane started before it was issued, and the block holding boundary
  // n + 1 had started when record n was on the ring. Every block from the writer's block at the response on
  // was still incomplete, so the first boundary in those blocks takes the setting.
  const std::vector<EpochRecord>& reference = state.model->records;
  int64_t earliest = state.seen_before_write + 2;
  int64_t latest = -1;
  for (const EpochRecord& record : reference) {
    if (record.boundary_sample / kSamplesPerBlock >= state.write_block) {
      latest = record.epoch;
      break;
    }
  }
  std::printf("%s: CFG_CHANGED at epoch %lld, allowed %lld to %lld\n", where.c_str(),
              static_cast<long long>(state.changed_epoch), static_cast<long long>(earliest),
              static_cast<long long>(latest));
  tb_.check(state.changed_epoch >= earliest && latest >= 0 && state.changed_epoch <= latest,
            where + ": CFG_CHANGED at epoch " + std::to_string(state.changed_epoch) + ", outside " +
                std::to_string(earliest) + " to " + std::to_string(latest));

  // Rerun the model with the write in the block of that boundary and compare the rest of the run
  const EpochRecord* changed = model_record(run, static_cast<uint32_t>(state.changed_epoch));
  if (!changed) return;
  msl::model::Scenario scenario = scenario_;
  scenario.runs[run].track_writes.push_back({changed->boundary_sample / kSamplesPerBlock, state.write_value});
  msl::model::FixedLoops loops(plan_.loops, scenario.global.fe_rate_k);
  scenario.loop = loops.hook();
  msl::model::SampleStore store(result_.words);
  msl::model::ChannelResult rerun = msl::model::run_channel(scenario, static_cast<int>(run), store,
                                                           state.model->generation);
  size_t first = state.matched;
  tb_.check(first < rerun.records.size() && rerun.records[first].cfg_changed &&
                rerun.records[first].epoch == state.changed_epoch,
            where + ": the model rerun does not change at the same epoch");
  for (size_t index = 0; index < state.from_change.size() && first + index < rerun.records.size(); index++) {
    const EpochRecord& want = rerun.records[first + index];
    tb::compare_record(tb_, tb::kEpochFields, msl::model::encode_epoch_record(want), state.from_change[index],
                   where + " epoch " + std::to_string(want.epoch) + " after the change");
  }
  size_t required = 0;
  for (size_t index = first; index < rerun.records.size(); index++)
    required += rerun.records[index].post_sample + kSamplesPerBlock <= complete_samples_;
  tb_.check(state.from_change.size() >= required, where + ": " + std::to_string(state.from_change.size()) +
                                                      " records after the change, the model gives " +
                                                      std::to_string(required));
}

void Bench::check_timing() {
  for (const Timing& timing : timings_) {
    std::string where = "channel " + std::to_string(plan_.runs[timing.run].channel) + " run " +
                        std::to_string(timing.run);
    if (timing.kind == Kind::kTrack) {
      // In time when answered before the block holding boundary e was complete
      const EpochRecord* record = model_record(timing.run, timing.epoch);
      if (!record) continue;
      uint64_t block = record->boundary_sample / kSamplesPerBlock;
      tb_.check(timing.answered < (block + 1) * kSamplesPerBlock,
                where + ": CH_TRACK for epoch " + std::to_string(timing.epoch) + " answered at sample " +
                    std::to_string(timing.answered) + ", too late for block " + std::to_string(block));
    } else {
      // In time when answered before record e - 2 was posted
      const EpochRecord* record = model_record(timing.run, (timing.epoch - 2) & 0xFFFF);
      if (!record) continue;
      tb_.check(timing.answered < record->post_sample,
                where + ": CH_OL_EPOCH " + std::to_string(timing.epoch) + " answered at sample " +
                    std::to_string(timing.answered) + ", after record e - 2 was posted");
    }
  }
}

void Bench::finish() {
  check_timing();
  int64_t records = 0;
  for (size_t run = 0; run < states_.size(); run++) {
    RunState& state = states_[run];
    std::string where = "channel " + std::to_string(plan_.runs[run].channel) + " run " + std::to_string(run);
    records += static_cast<int64_t>(state.matched + state.from_change.size());
    if (!state.started) {
      tb_.error(where + " was never started");
      continue;
    }
    if (state.untimed) {
      check_untimed(run, state);
      continue;
    }
    if (state.dropped) {
      tb_.check(state.epoch_checked, where + " stop never completed");
      std::printf("%s stopped with the writer in block %llu, %zu of %zu model records arrived\n", where.c_str(),
                  static_cast<unsigned long long>(state.stop_block), state.matched, state.model->records.size());
      continue;
    }
    size_t required = 0;
    for (const EpochRecord& record : state.model->records)
      required += record.post_sample + kSamplesPerBlock <= complete_samples_;
    tb_.check(state.matched >= required, where + ": " + std::to_string(state.matched) + " records, the model gives " +
                                             std::to_string(required));
    uint32_t status = env_.channel_status(plan_.runs[run].channel);
    bool refused = (status & MSL_CH_STATUS_SPACING_REFUSED_MASK) != 0;
    tb_.check(refused == state.model->spacing_refused,
              where + " CH_STATUS " + tb::hex(status) + (state.model->spacing_refused ? " lacks" : " has") +
                  " SPACING_REFUSED");
  }

  // Nothing lost or stopped on the way
  uint32_t drops = env_.axil.read_ok(MSL_RING_DROPS(MSL_RING_EPOCH));
  tb_.check(drops == 0, "RING_DROPS(0) = " + std::to_string(drops));
  uint32_t lost = env_.axil.read_ok(MSL_FE_LOST);
  tb_.check(lost == 0, "FE_LOST = " + std::to_string(lost));
  uint64_t stopped = env_.axil.read64_ok(MSL_CH_STOPPED_LO);
  tb_.check(stopped == 0, "CH_STOPPED = " + tb::hex(stopped, 16));
  uint32_t irq = env_.axil.read_ok(MSL_IRQ_STATUS);
  tb_.check((irq & (MSL_IRQ_CHAN_STOP_MASK | MSL_IRQ_STREAM_BREAK_MASK | MSL_IRQ_RING_ERROR_MASK)) == 0,
            "IRQ_STATUS = " + tb::hex(irq));
  std::printf("%lld epoch records compared over %zu runs and %zu commands\n", static_cast<long long>(records),
              states_.size(), plan_.commands.size());

  for (size_t run = 0; run < states_.size(); run++)
    if (!states_[run].dropped) env_.stop_channel(plan_.runs[run].channel);
  env_.epoch_ring = nullptr;
}

void Bench::run() {
  if (plan_.pins.empty()) plan_.pins = tb::pins_from(msl::synth::synthesize(plan_.synth, plan_.samples));
  complete_samples_ = (plan_.pins.size() - 64) / kSamplesPerBlock * kSamplesPerBlock;
  build_model();
  if (tb_.error_count()) return;
  start_hardware();
  stream();
  finish();
}


// Flagged records of the model, for the coverage lines and checks of each test
int count_changes(const msl::model::Result& result, size_t run) {
  int count = 0;
  for (const EpochRecord& record : result.channels[run].records) count += record.cfg_changed;
  return count;
}

msl::synth::Satellite sky(int index) {
  static const double chips[] = {210.4, 777.9, 35.2, 512.5, 88.8, 640.6, 301.1, 950.3};
  static const double doppler[] = {-1650.0, 2420.0, 310.0, 1500.0, -2900.0, -800.0, 2200.0, -300.0};
  static const int prns[] = {6, 14, 23, 8, 27, 13, 2, 19};
  int slot = index % 8;
  return tests::loop_satellite(prns[slot], chips[slot], doppler[slot], 47.0 + slot % 3, 0.1 * slot);
}

Plan plan_at(double rate, uint64_t seed, double milliseconds) {
  Plan plan;
  plan.synth.format = msl::synth::Format::kComplex2;
  plan.synth.sample_rate_hz = rate;
  plan.synth.seed = seed;
  for (int index = 0; index < 8; index++) plan.synth.satellites.push_back(sky(index));
  plan.samples = static_cast<size_t>(rate * milliseconds / 1000.0);
  plan.loops = window_profiles(0.0);
  return plan;
}

tb::ChannelSetup closed(const Plan& plan, int channel, int satellite, uint64_t start_block, uint32_t track) {
  double code_error = 0.04 * ((channel * 7) % 9) - 0.16;
  double doppler_error = 6.0 * ((channel * 5) % 11) - 30.0;
  return tests::closed_channel(channel, plan.synth, plan.synth.satellites[satellite % 8], start_block, track,
                               code_error, doppler_error);
}

Command by_sample(Kind kind, size_t run, uint64_t sample) {
  Command command;
  command.kind = kind;
  command.run = run;
  command.sample = sample;
  return command;
}

// AT_EPOCH write right after record `after` of the run was read, for boundary `epoch`
Command timed_track(size_t run, uint32_t after, uint32_t epoch, uint32_t value) {
  Command command;
  command.kind = Kind::kTrack;
  command.run = run;
  command.trigger = run;
  command.after = after;
  command.epoch = epoch;
  command.value = value;
  return command;
}

}  // namespace

// Eight channels in closed loop at 40/7 MHz; channels dropped and added several at once and back to back,
// one channel restarted twice, and one plain CH_TRACK write, all without pausing the samples
MSL_TEST(uc5_add_drop, 175000, 87500) {
  const double rate = 40e6 / 7;
  Plan plan = plan_at(rate, env.tb.options().seed + 500, 150.0);
  for (int channel = 0; channel < 8; channel++)
    plan.runs.push_back(closed(plan, channel, channel, 1 + channel % 4,
                               track_word(7 - channel % 4, channel % 3 ? 1 : 2, channel % 3 ? 0 : 1)));

  // Later runs in the order their starts are issued
  auto ms = [rate](double milliseconds) { return static_cast<uint64_t>(rate * milliseconds / 1000.0); };
  auto add = [&](int channel, int satellite, double milliseconds, uint32_t track) {
    uint64_t block = ms(milliseconds) / kSamplesPerBlock + 16;
    plan.runs.push_back(closed(plan, channel, satellite, block, track));
    plan.commands.push_back(by_sample(Kind::kStart, plan.runs.size() - 1, ms(milliseconds)));
    return plan.runs.size() - 1;
  };
  auto drop = [&](size_t run, double milliseconds) {
    plan.commands.push_back(by_sample(Kind::kStop, run, ms(milliseconds)));
  };

  // Three drops and two adds in one go, then a drop, an add and a restart back to back
  drop(1, 30.0);
  drop(2, 30.0);
  drop(3, 30.0);
  size_t eight = add(8, 1, 30.0, track_word(5, 1, 0));
  size_t nine = add(9, 2, 30.0, track_word(7, 5, 2));
  drop(4, 30.2);
  size_t ten = add(10, 3, 30.2, track_word(3, 2, 1));
  size_t one = add(1, 4, 30.2, track_word(6, 1, 0));

  // A second wave, a channel dropped shortly after its add, and a second restart of channel 1
  drop(eight, 60.0);
  drop(nine, 60.0);
  add(11, 5, 60.0, track_word(7, 20, 3));
  add(2, 6, 60.0, track_word(4, 1, 0));
  drop(one, 75.0);
  add(1, 7, 75.0, track_word(7, 1, 0));
  drop(5, 95.0);
  drop(ten, 95.0);
  add(12, 0, 95.0, track_word(2, 1, 0));

  // Channel 7 takes a plain CH_TRACK write, which lands at a boundary the spec only bounds
  plan.commands.push_back(by_sample(Kind::kTrackNow, 7, ms(45.0)));
  plan.commands.back().value = track_word(3, 1, 0);

  plan.check_model = [&env](const msl::model::Scenario&, const msl::model::Result& result) {
    int changes = 0;
    for (size_t run = 0; run < result.channels.size(); run++) changes += count_changes(result, run);
    env.tb.check(changes == 0, "the model flags " + std::to_string(changes) + " records without a timed write");
    int pll = 0;
    for (const msl::model::ChannelResult& channel : result.channels) pll += tests::first_pll_record(channel) >= 0;
    std::printf("%zu runs, %d of them reach PLL mode in the model\n", result.channels.size(), pll);
    env.tb.check(pll >= 6, "fewer than six runs reach PLL mode in the model");
  };
  Bench bench(env, plan);
  bench.run();
}

// Spacing widened and narrowed with AT_EPOCH at every rate of the spacing table, refusals included. Two
// channels change and two look on; each rate gets its own bring-up.
MSL_TEST(uc5_spacing, 175000, 87500) {
  struct Rate {
    double hz;
    uint32_t largest;
  };
  const Rate rates[] = {{4.092e6, 0}, {5.0e6, 6}, {40e6 / 7, 7}, {8e6, 7}, {16e6, 7}};
  for (const Rate& rate : rates) {
    uint64_t fe_ps = static_cast<uint64_t>(std::llround(1e12 / rate.hz));
    env.tb.set_periods(fe_ps / 2, fe_ps);
    Plan plan = plan_at(rate.hz, env.tb.options().seed + 600, 46.0);
    uint32_t largest = rate.largest;
    bool refusing = largest < 7;
    plan.runs = {closed(plan, 0, 0, 1, track_word(largest, 1, 0)), closed(plan, 1, 1, 2, track_word(0, 1, 0)),
                 closed(plan, 2, 2, 1, track_word(largest / 2, 1, 0)), closed(plan, 3, 3, 3, track_word(largest, 2, 1))};
    plan.commands = {timed_track(0, 6, 10, track_word(0, 1, 0)),
                     timed_track(1, 8, 12, track_word(largest, 1, 0)),
                     timed_track(0, 16, 20, track_word(largest, 1, 0)),
                     timed_track(1, 18, 22, track_word(refusing ? largest + 1 : 0, 1, 0)),
                     timed_track(0, 26, 30, track_word(largest / 2, 1, 0)),
                     timed_track(1, 28, 32, track_word(refusing ? 7 : 3, 1, 0))};

    // Every legal change is flagged at its own epoch, a refused one nowhere
    plan.check_model = [&env, largest](const msl::model::Scenario&, const msl::model::Result& result) {
      bool right = true;
      for (size_t run = 0; run < 2; run++) {
        uint32_t before = 0;
        for (const EpochRecord& record : result.channels[run].records) {
          uint32_t spacing = record.track & MSL_CH_TRACK_SPACING_MASK;
          right &= spacing <= largest;
          right &= record.cfg_changed == (record.epoch > 0 && spacing != before);
          right &= !record.cfg_changed || record.epoch % 10 == 0 || record.epoch % 10 == 2;
          before = spacing;
        }
      }
      right &= count_changes(result, 2) == 0 && count_changes(result, 3) == 0;
      right &= result.channels[1].spacing_refused == (largest < 7) && !result.channels[0].spacing_refused;
      std::printf("%d and %d spacing changes in the model\n", count_changes(result, 0), count_changes(result, 1));
      env.tb.check(right, "the model does not apply the spacing changes at their epochs");
    };
    std::printf("sample rate %.3f MHz, largest spacing %u\n", rate.hz / 1e6, largest);
    Bench bench(env, plan);
    bench.run();
    if (env.tb.error_count()) break;
  }
}

// Integration length between 1 and 20 ms and in between with AT_EPOCH, each with its own profile, while
// four neighbours keep their windows
MSL_TEST(uc5_int_len, 175000, 87500) {
  const double rate = 40e6 / 7;
  Plan plan = plan_at(rate, env.tb.options().seed + 700, 190.0);
  const uint32_t first[] = {20, 1, 5, 20, 2, 10, 1};
  const uint32_t second[] = {1, 10, 20, 2, 5, 20, 1};
  auto window = [](uint32_t milliseconds) { return track_word(7, milliseconds, profile_for(milliseconds)); };
  plan.runs = {closed(plan, 0, 0, 1, window(1)), closed(plan, 1, 1, 2, window(20)), closed(plan, 2, 2, 1, window(1)),
               closed(plan, 3, 3, 2, window(5)), closed(plan, 4, 4, 3, window(20)), closed(plan, 5, 5, 4, window(2))};
  for (size_t step = 0; step < 7; step++) {
    uint32_t epoch = static_cast<uint32_t>(22 * step + 22);
    plan.commands.push_back(timed_track(0, epoch - 4, epoch, window(first[step])));
    plan.commands.push_back(timed_track(1, epoch + 6, epoch + 10, window(second[step])));
  }

  // A second write replaces the pending one before its epoch comes
  plan.commands.push_back(timed_track(0, 170, 176, window(5)));
  plan.commands.push_back(timed_track(0, 170, 178, window(2)));

  plan.check_model = [&env, window](const msl::model::Scenario&, const msl::model::Result& result) {
    int updates = 0;
    for (const EpochRecord& record : result.channels[0].records) updates += record.fields.update;
    std::printf("%d and %d length changes, %d window updates on channel 0 in the model\n",
                count_changes(result, 0), count_changes(result, 1), updates);
    env.tb.check(count_changes(result, 0) == 8 && count_changes(result, 1) == 7,
                 "the model does not change the two channels eight and seven times");
    bool replaced = false;
    for (const EpochRecord& record : result.channels[0].records) {
      if (record.epoch == 176) env.tb.check(!record.cfg_changed, "the replaced setting lands in the model");
      if (record.epoch == 178) replaced = record.cfg_changed && record.track == window(2);
    }
    env.tb.check(replaced, "the replacing setting does not land at epoch 178 in the model");
    for (size_t run = 2; run < result.channels.size(); run++)
      env.tb.check(count_changes(result, run) == 0, "an untouched channel changes in the model");
  };
  Bench bench(env, plan);
  bench.run();
}

namespace {

// Sixteen channels, two of them open loop, under a seeded mix of drops, adds, spacing and length changes
// and open-loop updates. Each command on a running channel goes out right after one of its records is read,
// so that its next record is in flight when the command lands.
void run_mixed(tb::Env& env, double milliseconds, uint64_t seed) {
  const double rate = 40e6 / 7;
  Plan plan = plan_at(rate, seed + 800, milliseconds);
  tb::Rng random(seed * 7919 + 16);
  uint32_t rate_k = msl::model::fe_rate_k_from_rate(rate);

  struct Slot {
    size_t run = kNone;
    uint32_t busy_until = 0;  // the run takes no new command before this epoch
    bool open_loop = false;
    uint32_t spacing = 7;
    uint32_t length = 1;
  };
  std::vector<Slot> slots(16);
  auto setup = [&](int channel, uint64_t block, uint32_t spacing, uint32_t length, bool open_loop) {
    tb::ChannelSetup run = closed(plan, channel, channel % 8, block, track_word(spacing, length, profile_for(length)));
    if (open_loop) {
      run = tests::channel_for(channel, plan.synth, plan.synth.satellites[channel % 8], block, track_word(spacing, 1, 0));
      run.open_loop = true;
    }
    plan.runs.push_back(run);
    Slot& slot = slots[channel];
    slot.run = plan.runs.size() - 1;
    slot.busy_until = 0;
    slot.open_loop = open_loop;
    slot.spacing = spacing;
    slot.length = open_loop ? 1 : length;
  };
  for (int channel = 0; channel < 14; channel++)
    setup(channel, 1 + channel % 4, static_cast<uint32_t>(channel % 8), channel % 5 ? 1 : 5, channel >= 12);

  // Epoch of a run at a sample, from its start phase
  auto epoch_at = [&](size_t run, uint64_t sample) {
    uint32_t epoch = 0;
    while (nominal_boundary(plan.runs[run], rate, epoch + 1) <= sample) epoch++;
    return epoch;
  };

  const uint32_t lengths[] = {1, 2, 4, 5, 10, 20};
  std::vector<int> counts(5, 0);
  for (double time = 20.0; time < milliseconds - 25.0; time += 2.5) {
    uint64_t sample = static_cast<uint64_t>(rate * time / 1000.0);
    int channel = static_cast<int>(random.below(16));
    Slot& slot = slots[channel];

    // An idle channel is started four milliseconds ahead
    if (slot.run == kNone) {
      uint64_t block = sample / kSamplesPerBlock + 24;
      uint32_t length = lengths[random.below(6)];
      setup(channel, block, static_cast<uint32_t>(random.below(8)), length, false);
      plan.commands.push_back(by_sample(Kind::kStart, slots[channel].run, sample));
      counts[0]++;
      continue;
    }
    if (nominal_boundary(plan.runs[slot.run], rate, 3) > sample) continue;
    uint32_t now = epoch_at(slot.run, sample);
    if (now < slot.busy_until) continue;

    Command command;
    command.run = slot.run;
    command.trigger = slot.run;
    command.after = now;
    uint64_t choice = random.below(10);
    if (choice < 2 && !slot.open_loop) {
      command.kind = Kind::kStop;
      slot.run = kNone;
      counts[1]++;
    } else if (slot.open_loop) {
      command.kind = Kind::kOpenLoop;
      command.epoch = now + 4 + static_cast<uint32_t>(random.below(3));
      tb::ChannelSetup& run = plan.runs[command.run];
      command.code_inc = msl::model::code_inc_from_freq(run.code_freq, rate_k) + static_cast<uint32_t>(random.below(4001)) - 2000;
      command.carr_inc = msl::model::carr_inc_from_freq(run.carr_freq + static_cast<int32_t>(random.below(2561)) - 1280, rate_k);
      slot.busy_until = command.epoch + 1;
      counts[4]++;
    } else {
      command.kind = Kind::kTrack;
      command.epoch = now + 4 + static_cast<uint32_t>(random.below(3));
      if (choice < 6) {
        slot.spacing = static_cast<uint32_t>(random.below(8));
        counts[2]++;
      } else {
        slot.length = lengths[random.below(6)];
        counts[3]++;
      }
      command.value = track_word(slot.spacing, slot.length, profile_for(slot.length));
      slot.busy_until = command.epoch + 1;
    }
    plan.commands.push_back(command);
  }
  std::printf("%d adds, %d drops, %d spacing changes, %d length changes, %d open-loop updates\n", counts[0],
              counts[1], counts[2], counts[3], counts[4]);
  env.tb.check(counts[0] >= 2 && counts[1] >= 4 && counts[2] >= 10 && counts[3] >= 5 && counts[4] >= 2,
               "the seed gives too few commands of some kind");
  Bench bench(env, plan);
  bench.run();
}

}  // namespace

MSL_TEST(uc5_mixed, 175000, 87500) { run_mixed(env, 350.0, env.tb.options().seed); }

MSL_TEST(uc5_mixed_long, 175000, 87500) { run_mixed(env, 1500.0, env.tb.options().seed + 1); }
