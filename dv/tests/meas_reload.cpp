// Measurement latch loaded, cleared and set again while channels still hold records of the latch they took
#include <algorithm>
#include <cstdio>
#include <memory>

#include "meas_latch.h"
#include "track.h"

namespace {

using msl::model::kSamplesPerBlock;
using tb::hex;

constexpr uint64_t kAdvanceSamples = msl::model::kLatchAdvanceSamples;
constexpr uint32_t kPeriod = 140000;
constexpr int kChannels = 3;
constexpr int kSlowRun = 2;

// An action sees the writer at most one word and the delay line behind the pins, so it keeps at least this many
// samples from a block start, an advance or a completion
using tb::meas::kBlockGuard;
constexpr uint64_t kGuard = 256;

enum class Kind {
  kLoad,          // load while channels hold slots of the unadvanced latch
  kClearSet,      // clear and set in one action instead of the load
  kClearWaitSet,  // clear, stream past the old records and the advance point, then set
  kAdvanced,      // load after the latch advanced, with the slow channel's slot still open
};

enum class Then {
  kChain,    // the next trial works on the latch just loaded
  kAdvance,  // the loaded latch completes, the next trial works on the one after it
  kReload,   // the loaded latch completes, then a fresh load places the next trial's latch
};

struct Trial {
  Kind kind;
  uint64_t stop;  // samples from the latch, or from its advance for kAdvanced, to the write
  uint64_t lead;  // new MEAS_FIRST ahead of the write
  Then then;
};

struct Write {
  bool enable;
  uint64_t first;
};

struct Step {
  uint64_t sample;
  std::vector<Write> writes;
  std::string name;
  bool start_slow = false;
};

// A trial as planned, for the report and for the case checks
struct Planned {
  Kind kind;
  uint64_t latch;      // S
  uint16_t seq;        // its sequence number
  size_t span;         // its span in the model
  uint64_t write;      // the write that loads over it (the set for kClearWaitSet)
  uint64_t clear;      // the clear of kClearSet and kClearWaitSet
  uint64_t first;      // the latch loaded
  size_t loaded_span;  // the span it opens
  bool completes;      // the loaded latch is planned to complete
};

class ReloadBench {
 public:
  explicit ReloadBench(tb::Env& env) : env_(env), tb_(env.tb) {}
  void run();

 private:
  void setup();
  void start_slow(uint64_t block);
  void plan();
  void check_cases();
  void act(const Step& step);
  uint64_t place(uint64_t sample) const;
  uint64_t slow_boundary_after(uint64_t sample) const;
  const msl::model::LatchCompletion* completion_of(size_t span, uint16_t seq) const;
  uint64_t shown_latch(uint64_t sample) const;
  uint32_t status_at(uint64_t sample) const;
  msl::model::Result model(size_t samples) const;

  tb::Env& env_;
  tb::Tb& tb_;
  tests::TrackPlan plan_;
  msl::model::Scenario scenario_;
  msl::model::Result result_;
  std::vector<Step> steps_;
  std::vector<Planned> planned_;
  uint64_t previous_action_ = 0;
  std::unique_ptr<tb::RingReader> ring_;
  std::unique_ptr<tb::RecordChecker> checker_;
};

void ReloadBench::setup() {
  plan_.synth.format = msl::synth::Format::kComplex2;
  plan_.synth.sample_rate_hz = 8e6;
  plan_.synth.seed = tb_.options().seed + 43;
  for (int prn : {3, 16, 29}) {
    msl::synth::Satellite satellite;
    satellite.prn = prn;
    satellite.code_phase_chips = 41.5 * prn;
    satellite.doppler_hz = 230.0 * prn - 3100.0;
    satellite.cn0_dbhz = 47.0;
    satellite.data_seed = static_cast<uint64_t>(prn);
    plan_.synth.satellites.push_back(satellite);
  }

  // The slow channel is started for the last trial only, see plan()
  const int channels[kChannels] = {6, 33, 51};
  for (int index = 0; index < kChannels; index++)
    plan_.channels.push_back(tests::channel_for(channels[index], plan_.synth, plan_.synth.satellites[index], 2 + index,
                                                tests::track_word(5 + index, 1, 0)));
  plan_.skip_start.push_back(kSlowRun);
  plan_.channels[kSlowRun].start_block = UINT32_MAX;

  // Enough stream for the plan, cut to its end once the plan is made
  plan_.samples = 1500 * kSamplesPerBlock;
  plan_.pins = tb::pins_from(msl::synth::synthesize(plan_.synth, plan_.samples));

  scenario_.global.fe_cfg = plan_.fe_cfg | MSL_FE_CFG_FE_ENABLE_MASK;
  scenario_.global.fe_rate_k = msl::model::fe_rate_k_from_rate(plan_.synth.sample_rate_hz);
  for (const tb::ChannelSetup& channel : plan_.channels) scenario_.runs.push_back(env_.channel_run(channel));
  scenario_.meas.enable = true;
  scenario_.meas.first = 12 * kSamplesPerBlock + 300;
  scenario_.meas.period_int = kPeriod;
}

// Open-loop channel at a fifth of the code rate, whose epochs of 40,000 samples hold a slot open past the advance
void ReloadBench::start_slow(uint64_t block) {
  tb::ChannelSetup& slow = plan_.channels[kSlowRun];
  slow = tests::channel_for(slow.channel, plan_.synth, plan_.synth.satellites[kSlowRun], block, slow.track);
  slow.code_freq /= 5;
  scenario_.runs[kSlowRun] = env_.channel_run(slow);
}

msl::model::Result ReloadBench::model(size_t samples) const {
  std::vector<msl::model::PinSample> pins(plan_.pins.begin(), plan_.pins.begin() + samples);
  return msl::model::run(scenario_, pins);
}

// Host actions sit far enough into a block that SAMPLE_INDEX shows the same block as the pins
uint64_t ReloadBench::place(uint64_t sample) const { return tb::meas::place(sample); }

// First prompt boundary of the slow channel at or after a sample
uint64_t ReloadBench::slow_boundary_after(uint64_t sample) const {
  for (const msl::model::EpochRecord& record : result_.channels[kSlowRun].records)
    if (record.boundary_sample >= sample) return record.boundary_sample;
  tb_.fail("slow channel has no prompt boundary after " + std::to_string(sample));
}

const msl::model::LatchCompletion* ReloadBench::completion_of(size_t span, uint16_t seq) const {
  return tb::meas::completion_of(result_, span, seq);
}

// MEAS_NEXT: the latch of the last load that has not advanced, where a clear stops it
uint64_t ReloadBench::shown_latch(uint64_t sample) const { return tb::meas::shown_latch(scenario_, sample); }

uint32_t ReloadBench::status_at(uint64_t sample) const { return tb::meas::status_at(result_, sample); }

// Trials in stream order. Each works on the latch that the trial before it left, so the stop points and leads sweep
// latches of sequence 0 and 1 at varied offsets against the channels' epochs.
void ReloadBench::plan() {
  const Trial trials[] = {
      {Kind::kLoad, 2100, 24000, Then::kChain},
      {Kind::kLoad, 450, 30000, Then::kAdvance},
      {Kind::kLoad, 5200, 20000, Then::kAdvance},
      {Kind::kLoad, 700, 27500, Then::kReload},
      {Kind::kLoad, 100, 21500, Then::kChain},
      {Kind::kLoad, 3300, 29000, Then::kAdvance},
      {Kind::kLoad, 6300, 25500, Then::kReload},
      {Kind::kClearSet, 1200, 22500, Then::kAdvance},
      {Kind::kClearWaitSet, 4400, 26000, Then::kReload},
      {Kind::kAdvanced, 3000, 23000, Then::kAdvance},
  };
  const size_t count = sizeof(trials) / sizeof(trials[0]);

  result_ = model(plan_.samples);
  msl::model::MeasConfig current = scenario_.meas;
  size_t span = 0;
  uint64_t latch = current.first;
  uint16_t seq = 0;
  uint64_t end = 0;
  auto add_write = [&](uint64_t sample, bool enable, uint64_t first) {
    msl::model::MeasWrite write;
    write.index = sample;
    write.meas = current;
    write.meas.enable = enable;
    if (enable) write.meas.first = first;
    scenario_.meas_writes.push_back(write);
    if (enable) current = write.meas;
  };

  for (size_t index = 0; index < count; index++) {
    const Trial& trial = trials[index];
    Planned planned{trial.kind, latch, seq, span, 0, 0, 0, 0, false};
    std::string name = "trial " + std::to_string(index);
    uint64_t at = place(trial.kind == Kind::kAdvanced ? latch + kAdvanceSamples + trial.stop : latch + trial.stop);

    if (trial.kind == Kind::kClearWaitSet) {
      planned.clear = at;
      add_write(at, false, 0);
      steps_.push_back({at, {{false, 0}}, name + " clear"});
      at = place(latch + 90000);
    }
    planned.write = at;
    planned.first = at + trial.lead;
    std::vector<Write> writes;
    if (trial.kind == Kind::kClearSet) {
      planned.clear = at;
      add_write(at, false, 0);
      writes.push_back({false, 0});
    }
    add_write(at, true, planned.first);
    writes.push_back({true, planned.first});
    steps_.push_back({at, writes, name + (trial.kind == Kind::kClearWaitSet ? " set" : " load")});
    span = scenario_.meas_writes.size();
    planned.loaded_span = span;
    latch = planned.first;
    seq = 0;

    if (trial.then != Then::kChain) {
      // The loaded latch completes, seen at a check after its last record
      result_ = model(plan_.samples);
      const msl::model::LatchCompletion* done = completion_of(span, 0);
      if (!done) tb_.fail("stimulus misses the planned case: " + name + " loads a latch that never completes");
      planned.completes = true;
      uint64_t check = place(done->index + 2048);
      end = check;
      if (trial.then == Then::kAdvance) {
        steps_.push_back({check, {}, name + " completion"});
        latch = msl::model::latch_sample(current, 1);
        seq = 1;
      } else {
        // The slow channel starts here when the next trial needs a slot open past the advance, and the next
        // latch falls early in one of its epochs
        bool slow = index + 1 < count && trials[index + 1].kind == Kind::kAdvanced;
        uint64_t next = ((check + 5000) / kSamplesPerBlock + 1) * kSamplesPerBlock + 600;
        if (slow) {
          start_slow(check / kSamplesPerBlock + 2);
          result_ = model(plan_.samples);
          next = slow_boundary_after(check + 3000) + 1500;
        }
        add_write(check, true, next);
        steps_.push_back({check, {{true, next}}, name + " completion and reload", slow});
        span = scenario_.meas_writes.size();
        latch = next;
        seq = 0;
      }
    }
    planned_.push_back(planned);
  }

  // The stream ends a few blocks after the last check
  plan_.samples = (end / kSamplesPerBlock + 12) * kSamplesPerBlock;
  plan_.pins.resize(plan_.samples);
  result_ = model(plan_.samples);
}

// The plan must give every case it is written for, or the test proves nothing
void ReloadBench::check_cases() {
  auto pending = [&](size_t span, uint16_t seq, uint64_t at, size_t* written) {
    int open = 0;
    *written = 0;
    for (const msl::model::ChannelResult& channel : result_.channels) {
      for (const msl::model::MeasRecord& record : channel.meas_records) {
        if (record.meas_span != span || record.latch_seq != seq) continue;
        if (record.post_sample / kSamplesPerBlock >= at / kSamplesPerBlock) {
          open++;
        } else {
          (*written)++;
        }
      }
    }
    return open;
  };

  int held = 0, none_taken = 0, held_seq1 = 0;
  for (size_t index = 0; index < planned_.size(); index++) {
    const Planned& trial = planned_[index];
    std::string name = "trial " + std::to_string(index);
    size_t active = 0;
    for (const tb::ChannelSetup& channel : plan_.channels) active += channel.start_block * kSamplesPerBlock < trial.latch;
    size_t written = 0;
    uint64_t at = trial.kind == Kind::kClearWaitSet ? trial.clear : trial.write;
    int open = pending(trial.span, trial.seq, at, &written);
    const msl::model::LatchCompletion* old = completion_of(trial.span, trial.seq);
    std::printf("%s: latch %llu seq %u, write at %llu (%+lld), %d slots open and %zu written, first %llu%s\n",
                name.c_str(), static_cast<unsigned long long>(trial.latch), trial.seq,
                static_cast<unsigned long long>(at),
                static_cast<long long>(at) - static_cast<long long>(trial.latch), open, written,
                static_cast<unsigned long long>(trial.first), old ? ", old latch completes" : "");
    tests::require(tb_, !old, name + ": the latch it loads over must never complete");

    switch (trial.kind) {
      case Kind::kAdvanced:
        tests::require(tb_, trial.latch + kAdvanceSamples + kGuard <= trial.write && open == 1 && written == active - 1,
                       name + ": the latch has advanced with only the slow slot open");
        break;
      case Kind::kClearWaitSet: {
        size_t later = 0;
        tests::require(tb_, open == static_cast<int>(active) && pending(trial.span, trial.seq, trial.write, &later) == 0 &&
                                later == active && trial.latch + kAdvanceSamples + kGuard <= trial.write,
                       name + ": every slot open at the clear and written before the set, which is past the advance "
                              "point");
        break;
      }
      default:
        tests::require(tb_, trial.latch + kAdvanceSamples > trial.write + kGuard &&
                                (open == 0 || open == static_cast<int>(active)),
                       name + ": the latch has not advanced, and either no channel or every channel took it");
        if (open == 0) none_taken++;
        held += open == static_cast<int>(active);
        held_seq1 += open == static_cast<int>(active) && trial.seq != 0;
    }

    if (trial.completes) {
      const msl::model::LatchCompletion* done = completion_of(trial.loaded_span, 0);
      size_t taking = 0;
      for (const tb::ChannelSetup& channel : plan_.channels) taking += channel.start_block * kSamplesPerBlock < trial.first;
      tests::require(tb_, done && done->records == taking, name + ": the loaded latch completes with every channel");
    }
  }
  tests::require(tb_, held >= 6 && none_taken >= 1 && held_seq1 >= 2,
                 "loads over slots of latches 0 and 1, and one before any channel took the latch");

  // A channel takes no latch while its slot of an earlier one is open, which the specification leaves open
  for (const msl::model::ChannelResult& channel : result_.channels) {
    const std::vector<msl::model::MeasRecord>& records = channel.meas_records;
    for (size_t index = 1; index < records.size(); index++)
      tests::require(tb_, records[index].sample >= records[index - 1].post_sample + 2 * kSamplesPerBlock,
                     "channel " + std::to_string(channel.channel) + " takes latch " +
                         std::to_string(records[index].sample) + " with its slot of latch " +
                         std::to_string(records[index - 1].sample) + " open");
    tests::require(tb_, channel.unwritten_latches.size() <= 1 &&
                            (channel.unwritten_latches.empty() || records.empty() ||
                             channel.unwritten_latches[0].sample >= records.back().post_sample + 2 * kSamplesPerBlock),
                   "channel " + std::to_string(channel.channel) + " ends with two slots open");
  }

  // Every action keeps clear of an advance and a completion, so what it reads does not depend on the cycle
  for (const Step& step : steps_) {
    for (uint64_t latch : result_.latches) {
      uint64_t advance = latch + kAdvanceSamples;
      tests::require(tb_, advance + kGuard <= step.sample || advance >= step.sample + kGuard,
                     step.name + " is too close to the advance of latch " + std::to_string(latch));
    }
    for (const msl::model::LatchCompletion& done : result_.completions)
      tests::require(tb_, done.index + kGuard <= step.sample || done.index >= step.sample + kGuard,
                     step.name + " is too close to the completion of latch " + std::to_string(done.sample));
  }
}

// Drained host action: status against the model, then the writes
void ReloadBench::act(const Step& step) {
  std::string where = step.name + " at " + std::to_string(step.sample) + ": ";
  uint64_t index = env_.sample_index();
  if (index > step.sample || index / kSamplesPerBlock != step.sample / kSamplesPerBlock)
    tb_.fail(where + "SAMPLE_INDEX " + std::to_string(index) + " is not in the block of the action");

  uint32_t status = env_.axil.read_ok(MSL_MEAS_STATUS);
  uint32_t expected = status_at(step.sample);
  tb_.check(status == expected, where + "MEAS_STATUS " + hex(status) + ", expected " + hex(expected));
  bool done = false;
  for (const msl::model::LatchCompletion& completion : result_.completions)
    done |= completion.index > previous_action_ && completion.index <= step.sample;
  uint32_t irq = env_.axil.read_ok(MSL_IRQ_STATUS);
  tb_.check(((irq & MSL_IRQ_MEAS_DONE_MASK) != 0) == done,
            where + "IRQ_STATUS " + hex(irq) + (done ? ", a latch has completed" : ", no latch has completed"));
  env_.axil.write_ok(MSL_IRQ_STATUS, MSL_IRQ_MEAS_DONE_MASK);
  previous_action_ = step.sample;
  uint64_t next = env_.axil.read64_ok(MSL_MEAS_NEXT_LO);
  uint64_t shown = shown_latch(step.sample - 1);
  tb_.check(next == shown, where + "MEAS_NEXT " + std::to_string(next) + ", expected " + std::to_string(shown));

  for (const Write& write : step.writes) {
    if (write.enable) {
      env_.axil.write_ok(MSL_MEAS_FIRST_LO, static_cast<uint32_t>(write.first));
      env_.axil.write_ok(MSL_MEAS_FIRST_HI, static_cast<uint32_t>(write.first >> 32));
    }
    env_.axil.write_ok(MSL_MEAS_CTRL, write.enable ? MSL_MEAS_CTRL_ENABLE_MASK : 0);
  }
  if (!step.writes.empty() && step.writes.back().enable) {
    next = env_.axil.read64_ok(MSL_MEAS_NEXT_LO);
    tb_.check(next == step.writes.back().first, where + "MEAS_NEXT " + std::to_string(next) + " after the load");
  }
  if (step.start_slow) {
    uint32_t channel_status = env_.start_channel(plan_.channels[kSlowRun]);
    tb_.check((channel_status & MSL_CH_STATUS_REFUSED_MASK) == 0, where + "slow channel start refused");
  }
  ring_->poll();
}

void ReloadBench::run() {
  setup();
  plan();
  check_cases();

  // Every measurement record whose marked record posts well before the end
  checker_ = std::make_unique<tb::RecordChecker>(tb_, "meas", tb::kMeasFields, 8);
  size_t required = tb::meas::expect_meas_records(*checker_, result_, plan_.samples);
  std::printf("%zu steps, %zu samples, %zu measurement records expected, %zu latch completions\n", steps_.size(),
              plan_.samples, required, result_.completions.size());

  plan_.setup = [this](tb::Env& env) {
    ring_ = std::make_unique<tb::RingReader>(tb_, env.axil, env.memory, MSL_RING_MEAS);
    ring_->configure(0x66'7700'0000ull, 8);
    ring_->on_record = [this](const msl::model::RecordImage& image) { checker_->seen(image); };
    env.axil.write_ok(MSL_MEAS_PERIOD_INT, scenario_.meas.period_int);
    env.axil.write_ok(MSL_MEAS_PERIOD_FRAC, scenario_.meas.period_frac);
    env.axil.write_ok(MSL_MEAS_FIRST_LO, static_cast<uint32_t>(scenario_.meas.first));
    env.axil.write_ok(MSL_MEAS_FIRST_HI, static_cast<uint32_t>(scenario_.meas.first >> 32));
    env.axil.write_ok(MSL_MEAS_CTRL, MSL_MEAS_CTRL_ENABLE_MASK);
  };
  for (const Step& step : steps_) plan_.actions.push_back({step.sample, [this, step](tb::Env&) { act(step); }});
  plan_.gap = 0.05;
  plan_.ring_size_log2 = 9;
  msl::model::Scenario scenario = scenario_;
  tests::run_track(env_, plan_, [&scenario](msl::model::Scenario& adjusted) {
    adjusted.meas = scenario.meas;
    adjusted.meas_writes = scenario.meas_writes;
  });

  // Records and the last completion
  ring_->poll();
  tb::meas::check_meas_end(env_, *checker_, required, status_at(plan_.samples - kGuard));
}

}  // namespace

// Core at 1.5 times the sample clock, three open-loop channels on the 8 MHz time line
MSL_TEST(meas_reload, 31250, 20833) {
  ReloadBench bench(env);
  bench.run();
}
