// Measurement latch loaded while the lane job that took the old latch is in flight, and loaded close behind a
// latch whose record the channels still hold
#include <algorithm>
#include <cstdio>
#include <memory>
#include <set>
#include <tuple>

#include "meas_latch.h"
#include "track.h"

namespace {

using msl::model::kSamplesPerBlock;
using tb::hex;

constexpr uint64_t kAdvanceSamples = msl::model::kLatchAdvanceSamples;
constexpr uint32_t kPeriod = 140000;
constexpr uint32_t kRateK = 788129935;
constexpr size_t kChannels = 3;

// Pins run this far past a block end, so the writer completes the block with or without the blanking delay line
constexpr uint64_t kLookAhead = 32;

// A drained action keeps this far from a block start, an advance or a completion
using tb::meas::kBlockGuard;
constexpr uint64_t kGuard = 256;

// A channel meets no latch in the blocks just after one of its marked records posts, where the interface leaves
// the outcome to timing
constexpr uint64_t kSettleBlocks = 4;

// Latch A of the close loads sits this far after a prompt boundary of the first channel
constexpr uint64_t kAfterBoundary = 116;

enum class Close {
  kBoundary,  // B on the marked boundary of the first channel
  kPosted,    // B just after the last marked record of A, in its block
  kLegal,     // B 131,072 samples after A
};

const char* close_name(Close kind) {
  switch (kind) {
    case Close::kBoundary:
      return "on the marked boundary";
    case Close::kPosted:
      return "after the marked records";
    default:
      return "131,072 after A";
  }
}

enum class StepKind {
  kCheck,      // status only
  kLoad,       // status, then MEAS_FIRST and MEAS_CTRL
  kCalibrate,  // lane cycles of one block
  kInFlight,   // load timed against the lane jobs of the block that holds A
};

struct Step {
  StepKind kind;
  uint64_t sample;
  std::string name;
  uint64_t first = 0;      // latch loaded
  uint64_t block_end = 0;  // lane steps: end of the block the lane takes
  size_t lane = 0;         // lane steps: index into lane_
};

// Lane cycles of one lane step, counted from the cycle before the lane starts on the block
struct LaneRun {
  uint64_t extra = 0;  // planned load offset past the estimated start of the last job
  uint32_t start = 0;  // first count seen after the start
  uint32_t before = 0;  // read just before the MEAS_CTRL write
  uint32_t after = 0;   // read just after it
  uint32_t total = 0;
  bool done = false;
};

struct CloseTrial {
  Close kind;
  uint64_t a;
  uint64_t b;
  size_t a_span;
  size_t b_span;
  std::vector<uint64_t> posts;  // marked record of A per channel
};

struct FlightTrial {
  uint64_t load;  // A loaded here
  uint64_t a;
  size_t a_span;
  uint64_t write;  // writer at the load
  uint64_t first;
  size_t back_span;
  bool past;  // the stream passes the next latch and its records before the next trial
  size_t lane;
};

class LoadCloseBench {
 public:
  explicit LoadCloseBench(tb::Env& env) : env_(env), tb_(env.tb) {}
  void run();

 private:
  void setup();
  void plan();
  uint64_t plan_close(Close kind, uint64_t cursor);
  uint64_t plan_flight(size_t index, uint64_t extra, bool past, uint64_t cursor);
  void add_load(uint64_t sample, uint64_t first, const std::string& name);
  void check_cases();
  void check_markers();
  void report_trials();
  void act(const Step& step);
  void act_lane(const Step& step);
  uint32_t lane_count();
  uint64_t place(uint64_t sample) const;
  const msl::model::EpochRecord& marked(size_t run, uint64_t sample) const;
  uint64_t last_post(uint64_t latch) const;
  const msl::model::LatchCompletion* completion_of(size_t span, uint16_t seq) const;
  const msl::model::MeasRecord* record_of(size_t run, size_t span, uint16_t seq) const;
  uint64_t shown_latch(uint64_t sample) const;
  uint32_t status_at(uint64_t sample) const;
  msl::model::Result model(size_t samples) const;

  tb::Env& env_;
  tb::Tb& tb_;
  tests::TrackPlan plan_;
  msl::model::Scenario scenario_;
  msl::model::Result baseline_;  // no latch, for prompt boundaries and posts
  msl::model::Result result_;
  std::vector<Step> steps_;
  std::vector<LaneRun> lane_;
  std::vector<CloseTrial> close_;
  std::vector<FlightTrial> flight_;
  uint64_t previous_action_ = 0;
  std::unique_ptr<tb::RingReader> ring_;
  std::unique_ptr<tb::RecordChecker> checker_;
  std::vector<tb::RecordImage> epochs_seen_;
  std::vector<tb::RecordImage> meas_seen_;
};

void LoadCloseBench::setup() {
  plan_.synth.format = msl::synth::Format::kComplex2;
  plan_.synth.sample_rate_hz = 40e6 / 7;
  plan_.synth.seed = tb_.options().seed + 61;

  // Nearby code phases keep the three channels' prompt boundaries within 40 samples, the first channel's last
  const int prns[kChannels] = {7, 19, 28};
  const double phases[kChannels] = {300.0, 303.5, 307.0};
  const double dopplers[kChannels] = {-900.0, 400.0, 1700.0};
  for (size_t index = 0; index < kChannels; index++) {
    msl::synth::Satellite satellite;
    satellite.prn = prns[index];
    satellite.code_phase_chips = phases[index];
    satellite.doppler_hz = dopplers[index];
    satellite.cn0_dbhz = 47.0;
    satellite.data_seed = static_cast<uint64_t>(prns[index]);
    plan_.synth.satellites.push_back(satellite);
  }

  // The first channel runs alone for the calibration of one job
  const int channels[kChannels] = {4, 29, 61};
  const uint64_t starts[kChannels] = {2, 6, 6};
  const uint32_t spacings[kChannels] = {4, 5, 6};
  for (size_t index = 0; index < kChannels; index++)
    plan_.channels.push_back(tests::channel_for(channels[index], plan_.synth, plan_.synth.satellites[index],
                                                starts[index], tests::track_word(spacings[index], 1, 0)));

  // Enough stream for the plan, cut to its end once the plan is made
  plan_.samples = 1200 * kSamplesPerBlock;
  plan_.pins = tb::pins_from(msl::synth::synthesize(plan_.synth, plan_.samples));

  scenario_.global.fe_cfg = plan_.fe_cfg | MSL_FE_CFG_FE_ENABLE_MASK;
  scenario_.global.fe_rate_k = msl::model::fe_rate_k_from_rate(plan_.synth.sample_rate_hz);
  if (scenario_.global.fe_rate_k != kRateK) tb_.fail("FE_RATE_K " + std::to_string(scenario_.global.fe_rate_k));
  for (const tb::ChannelSetup& channel : plan_.channels) scenario_.runs.push_back(env_.channel_run(channel));
  scenario_.meas.enable = false;
  scenario_.meas.period_int = kPeriod;
}

msl::model::Result LoadCloseBench::model(size_t samples) const {
  std::vector<msl::model::PinSample> pins(plan_.pins.begin(), plan_.pins.begin() + samples);
  return msl::model::run(scenario_, pins);
}

// Drained actions sit far enough into a block that SAMPLE_INDEX shows the same block as the pins
uint64_t LoadCloseBench::place(uint64_t sample) const { return tb::meas::place(sample); }

// Record of the epoch that begins at the first prompt boundary strictly after a sample
const msl::model::EpochRecord& LoadCloseBench::marked(size_t run, uint64_t sample) const {
  for (const msl::model::EpochRecord& record : baseline_.channels[run].records)
    if (record.epoch > 0 && record.boundary_sample > sample) return record;
  tb_.fail("channel " + std::to_string(plan_.channels[run].channel) + " has no prompt boundary after " +
           std::to_string(sample));
}

uint64_t LoadCloseBench::last_post(uint64_t latch) const {
  uint64_t post = 0;
  for (size_t run = 0; run < kChannels; run++) post = std::max(post, marked(run, latch).post_sample);
  return post;
}

const msl::model::LatchCompletion* LoadCloseBench::completion_of(size_t span, uint16_t seq) const {
  return tb::meas::completion_of(result_, span, seq);
}

const msl::model::MeasRecord* LoadCloseBench::record_of(size_t run, size_t span, uint16_t seq) const {
  for (const msl::model::MeasRecord& record : result_.channels[run].meas_records)
    if (record.meas_span == span && record.latch_seq == seq) return &record;
  return nullptr;
}

// MEAS_NEXT: the latch of the last load that has not advanced
uint64_t LoadCloseBench::shown_latch(uint64_t sample) const { return tb::meas::shown_latch(scenario_, sample); }

uint32_t LoadCloseBench::status_at(uint64_t sample) const { return tb::meas::status_at(result_, sample); }

void LoadCloseBench::add_load(uint64_t sample, uint64_t first, const std::string& name) {
  msl::model::MeasWrite write;
  write.index = sample;
  write.meas = scenario_.meas;
  write.meas.enable = true;
  write.meas.first = first;
  scenario_.meas_writes.push_back(write);
  Step step{StepKind::kLoad, sample, name};
  step.first = first;
  steps_.push_back(step);
}

// A at a prompt boundary of the first channel plus kAfterBoundary, taken by every channel. The pins stop once the
// lane has had A's block, then B is loaded and the stream runs to B + 70,000.
uint64_t LoadCloseBench::plan_close(Close kind, uint64_t cursor) {
  std::string name = std::string("close load ") + close_name(kind);
  for (const msl::model::EpochRecord& boundary : baseline_.channels[0].records) {
    if (boundary.epoch == 0 || boundary.boundary_sample < cursor + 4500) continue;
    uint64_t a = boundary.boundary_sample + kAfterBoundary;
    std::vector<uint64_t> posts;
    for (size_t run = 0; run < kChannels; run++) posts.push_back(marked(run, a).post_sample);
    uint64_t latest = *std::max_element(posts.begin(), posts.end());
    uint64_t b = a + MSL_MEAS_PERIOD_MIN;
    if (kind == Close::kBoundary) b = marked(0, a).boundary_sample;
    if (kind == Close::kPosted) {
      // Every marked record of A posts in B's block, before B
      b = latest + 8;
      bool same = true;
      for (uint64_t post : posts) same &= post / kSamplesPerBlock == b / kSamplesPerBlock;
      if (!same) continue;
    }

    CloseTrial trial{kind, a, b, 0, 0, posts};
    add_load(place(a - 4000), a, name + ", A");
    trial.a_span = scenario_.meas_writes.size();
    uint64_t stop = (a / kSamplesPerBlock + 1) * kSamplesPerBlock + kBlockGuard;
    add_load(stop, b, name + ", B");
    trial.b_span = scenario_.meas_writes.size();
    close_.push_back(trial);

    uint64_t end = place(b + 70000);
    steps_.push_back({StepKind::kCheck, end, name + ", B advanced"});
    return end + kGuard;
  }
  tb_.fail("stimulus misses the planned case: no latch for the " + name);
}

// A late in its block, 3,000 to 5,000 samples ahead of the writer at its load. The pins stop just past A's block,
// and MEAS_FIRST goes 100,000 to 120,000 samples behind the writer, so the loaded latch advances at once. The
// MEAS_CTRL write is timed against the lane's jobs on A's block.
uint64_t LoadCloseBench::plan_flight(size_t index, uint64_t extra, bool past, uint64_t cursor) {
  std::string name = "in-flight trial " + std::to_string(index);
  uint64_t lead = 3100 + index * 733 % 1901;
  uint64_t a_block = (cursor + lead) / kSamplesPerBlock + 1;
  uint64_t a = a_block * kSamplesPerBlock + 880 + index * 37 % 120;
  uint64_t load = place(a - lead);
  add_load(load, a, name + ", A");

  FlightTrial trial{load, a, scenario_.meas_writes.size(), 0, 0, 0, past, lane_.size()};
  uint64_t block_end = (a_block + 1) * kSamplesPerBlock;
  trial.write = block_end + kLookAhead;
  trial.first = trial.write - (past ? 120000 : 100000 + index * 4099 % 16001);
  msl::model::MeasWrite write;
  write.index = trial.write;
  write.meas = scenario_.meas;
  write.meas.enable = true;
  write.meas.first = trial.first;
  scenario_.meas_writes.push_back(write);
  trial.back_span = scenario_.meas_writes.size();

  Step step{StepKind::kInFlight, block_end - kBlockGuard, name};
  step.first = trial.first;
  step.block_end = block_end;
  step.lane = lane_.size();
  steps_.push_back(step);
  LaneRun lane;
  lane.extra = extra;
  lane_.push_back(lane);
  flight_.push_back(trial);

  uint64_t settled = last_post(a) + kSettleBlocks * kSamplesPerBlock;
  if (past) settled = last_post(trial.first + kPeriod) + kSettleBlocks * kSamplesPerBlock;
  return settled;
}

void LoadCloseBench::plan() {
  baseline_ = model(plan_.samples);

  // Lane cycles of a block of the first channel alone and of all three
  for (uint64_t block : {4, 9}) {
    Step step{StepKind::kCalibrate, (block + 1) * kSamplesPerBlock - kBlockGuard, "lane calibration"};
    step.block_end = (block + 1) * kSamplesPerBlock;
    step.lane = lane_.size();
    steps_.push_back(step);
    lane_.push_back(LaneRun());
  }

  uint64_t cursor = 11 * kSamplesPerBlock;
  for (Close kind : {Close::kBoundary, Close::kLegal, Close::kPosted}) cursor = plan_close(kind, cursor);

  // Load offsets past the estimated start of the last job: most while it runs, two once the lane has finished
  const uint64_t extras[] = {6, 10, 14, 18, 22, 26, 30, 34, 38, 42, 46, 50, 56, 62, 90, 160};
  const size_t count = sizeof(extras) / sizeof(extras[0]);
  for (size_t index = 0; index < count; index++)
    cursor = plan_flight(index, extras[index], index % 6 == 5 || index + 1 == count, cursor);

  // The stream ends a few blocks after the last records
  steps_.push_back({StepKind::kCheck, place(cursor), "end"});
  for (size_t index = 1; index < steps_.size(); index++)
    if (steps_[index].sample <= steps_[index - 1].sample) tb_.fail("steps out of order at " + steps_[index].name);
  plan_.samples = (cursor / kSamplesPerBlock + 8) * kSamplesPerBlock;
  if (plan_.samples > plan_.pins.size()) tb_.fail("plan needs " + std::to_string(plan_.samples) + " samples");
  plan_.pins.resize(plan_.samples);
  result_ = model(plan_.samples);
}

// The plan must give every case it is written for, or the test proves nothing
void LoadCloseBench::check_cases() {
  for (const CloseTrial& trial : close_) {
    std::string name = std::string("close load ") + close_name(trial.kind);
    bool taken_a = true, taken_b = true, none_b = true, before_post = true;
    for (size_t run = 0; run < kChannels; run++) {
      const msl::model::MeasRecord* a = record_of(run, trial.a_span, 0);
      taken_a &= a && a->sample == trial.a && a->post_sample == trial.posts[run];
      const msl::model::MeasRecord* b = record_of(run, trial.b_span, 0);
      taken_b &= b != nullptr;
      none_b &= b == nullptr;
      before_post &= trial.b / kSamplesPerBlock <= trial.posts[run] / kSamplesPerBlock;
    }
    const msl::model::LatchCompletion* done = completion_of(trial.b_span, 0);
    std::printf("%s: A %llu, B %llu (%+lld), marked records of A post at", name.c_str(),
                static_cast<unsigned long long>(trial.a), static_cast<unsigned long long>(trial.b),
                static_cast<long long>(trial.b - trial.a));
    for (uint64_t post : trial.posts) std::printf(" %llu", static_cast<unsigned long long>(post));
    std::printf(", B completes with %u records\n", done ? done->records : 0u);

    tests::require(tb_, taken_a && !completion_of(trial.a_span, 0),
                   name + ": every channel takes A, which never completes");
    tests::require(tb_, done != nullptr, name + ": B advances and completes");
    if (trial.kind == Close::kLegal) {
      tests::require(tb_, taken_b && done->records == kChannels && trial.b - trial.a == MSL_MEAS_PERIOD_MIN,
                     name + ": every channel takes B");
      continue;
    }
    tests::require(tb_, none_b && before_post && done->records == 0,
                   name + ": B lies in or before the block of every marked record of A, and no channel takes it");
    if (trial.kind == Close::kBoundary)
      tests::require(tb_, trial.b == marked(0, trial.a).boundary_sample, name + ": B on the marked boundary");
    if (trial.kind == Close::kPosted) {
      uint64_t latest = *std::max_element(trial.posts.begin(), trial.posts.end());
      tests::require(tb_, trial.b > latest && trial.b / kSamplesPerBlock == latest / kSamplesPerBlock,
                     name + ": B after the last marked record of A, in its block");
    }
  }

  for (size_t index = 0; index < flight_.size(); index++) {
    const FlightTrial& trial = flight_[index];
    std::string name = "in-flight trial " + std::to_string(index);
    bool taken_a = true, none_back = true, taken_next = true, none_next = true;
    for (size_t run = 0; run < kChannels; run++) {
      const msl::model::MeasRecord* a = record_of(run, trial.a_span, 0);
      taken_a &= a && a->sample == trial.a;
      none_back &= record_of(run, trial.back_span, 0) == nullptr;
      taken_next &= record_of(run, trial.back_span, 1) != nullptr;
      none_next &= record_of(run, trial.back_span, 1) == nullptr;
    }
    const msl::model::LatchCompletion* done = completion_of(trial.back_span, 0);
    uint64_t ahead = trial.a - trial.load;
    uint64_t behind = trial.write - trial.first;
    tests::require(tb_, taken_a && !completion_of(trial.a_span, 0),
                   name + ": every channel takes A, which never completes");
    tests::require(tb_, ahead >= 3000 && ahead <= 5000 && behind >= 100000 && behind <= 120000,
                   name + ": A 3,000 to 5,000 samples ahead of its load, MEAS_FIRST 100,000 to 120,000 behind");
    tests::require(tb_, none_back && done && done->records == 0 && done->index == trial.write,
                   name + ": the loaded latch advances and completes at the load, with no record");
    tests::require(tb_, trial.past ? taken_next : none_next,
                   name + (trial.past ? ": every channel takes the next latch" : ": no channel takes the next latch"));
  }

  // No channel meets a latch in the blocks just after one of its marked records
  for (size_t run = 0; run < kChannels; run++) {
    for (const msl::model::MeasRecord& record : result_.channels[run].meas_records) {
      uint64_t block = record.post_sample / kSamplesPerBlock;
      for (uint64_t latch : result_.latches) {
        uint64_t latch_block = latch / kSamplesPerBlock;
        tests::require(tb_, latch_block <= block || latch_block >= block + kSettleBlocks,
                       "latch " + std::to_string(latch) + " falls just after the marked record of latch " +
                           std::to_string(record.sample) + " in channel " + std::to_string(record.channel));
      }
    }
  }

  // Drained actions keep clear of an advance and a completion, so what they read does not depend on the cycle. A
  // latch advances only when no load comes first.
  std::vector<std::pair<uint64_t, uint64_t>> advances;
  for (size_t span = 0; span < scenario_.meas_writes.size(); span++) {
    const msl::model::MeasWrite& write = scenario_.meas_writes[span];
    uint64_t end = span + 1 < scenario_.meas_writes.size() ? scenario_.meas_writes[span + 1].index : plan_.samples;
    for (uint64_t k = 0;; k++) {
      uint64_t latch = msl::model::latch_sample(write.meas, k);
      uint64_t advance = std::max(latch + kAdvanceSamples, write.index);
      if (advance > end) break;
      advances.push_back({latch, advance});
    }
  }
  for (const Step& step : steps_) {
    if (step.kind == StepKind::kCalibrate || step.kind == StepKind::kInFlight) continue;
    for (const auto& [latch, advance] : advances)
      tests::require(tb_, advance + kGuard <= step.sample || advance >= step.sample + kGuard,
                     step.name + " is too close to the advance of latch " + std::to_string(latch));
    for (const msl::model::LatchCompletion& done : result_.completions)
      tests::require(tb_, done.index + kGuard <= step.sample || done.index >= step.sample + kGuard,
                     step.name + " is too close to the completion of latch " + std::to_string(done.sample));
  }
}

uint32_t LoadCloseBench::lane_count() { return env_.axil.read_ok(MSL_LANE_CYCLES_LO); }

// Drained action: status against the model, then the load
void LoadCloseBench::act(const Step& step) {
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
  if (!scenario_.meas_writes.empty() && scenario_.meas_writes.front().index < step.sample) {
    uint64_t next = env_.axil.read64_ok(MSL_MEAS_NEXT_LO);
    uint64_t shown = shown_latch(step.sample - 1);
    tb_.check(next == shown, where + "MEAS_NEXT " + std::to_string(next) + ", expected " + std::to_string(shown));
  }

  if (step.kind == StepKind::kLoad) {
    env_.axil.write_ok(MSL_MEAS_FIRST_LO, static_cast<uint32_t>(step.first));
    env_.axil.write_ok(MSL_MEAS_FIRST_HI, static_cast<uint32_t>(step.first >> 32));
    env_.axil.write_ok(MSL_MEAS_CTRL, MSL_MEAS_CTRL_ENABLE_MASK);
    uint64_t next = env_.axil.read64_ok(MSL_MEAS_NEXT_LO);
    tb_.check(next == step.first, where + "MEAS_NEXT " + std::to_string(next) + " after the load");
  }
  ring_->poll();
}

// Lane step: the pins stop short of a block end with the lane idle, then run past it while the lane count is
// polled. For a load, MEAS_CTRL is written once the count reaches the planned offset.
void LoadCloseBench::act_lane(const Step& step) {
  std::string where = step.name + " at " + std::to_string(step.block_end) + ": ";
  LaneRun& lane = lane_[step.lane];
  if (env_.sample_index() >= step.block_end) tb_.fail(where + "the writer has completed the block already");
  if (step.kind == StepKind::kInFlight) {
    env_.axil.write_ok(MSL_MEAS_FIRST_LO, static_cast<uint32_t>(step.first));
    env_.axil.write_ok(MSL_MEAS_FIRST_HI, static_cast<uint32_t>(step.first >> 32));
  }
  uint32_t idle = lane_count();
  tb_.run_core_cycles(50);
  if (lane_count() != idle) tb_.fail(where + "the lane is busy before the block ends");

  env_.fe.run_to(step.block_end + kLookAhead);
  uint64_t limit = tb_.core_cycles() + 2000 +
                   (kBlockGuard + 2 * kLookAhead) * tb_.fe_clock().period_ps / tb_.core_clock().period_ps;
  uint32_t count = idle;
  while ((count = lane_count()) == idle)
    if (tb_.core_cycles() > limit) tb_.fail(where + "the lane does not start on the block");
  lane.start = count - idle;

  if (step.kind == StepKind::kInFlight) {
    const LaneRun& alone = lane_[0];
    const LaneRun& three = lane_[1];
    uint64_t target = three.total - alone.total + lane.extra;
    if (target > lane.start) tb_.run_core_cycles(target - lane.start);
    lane.before = lane_count() - idle;
    env_.axil.write_ok(MSL_MEAS_CTRL, MSL_MEAS_CTRL_ENABLE_MASK);
    lane.after = lane_count() - idle;
  }

  // The lane is done once its count stands still
  tb_.run_core_cycles(1500);
  uint32_t total = lane_count();
  tb_.run_core_cycles(200);
  if (lane_count() != total) tb_.fail(where + "the lane is still busy 1,500 cycles after it started");
  lane.total = total - idle;
  lane.done = true;
}

// Every epoch record that carries LATCH_MARKER has a measurement record joined from it, and every measurement
// record has its marked epoch record
void LoadCloseBench::check_markers() {
  using Key = std::tuple<uint64_t, uint64_t, uint64_t>;  // channel, generation, epoch
  std::set<Key> marked_epochs, joined;
  for (const tb::RecordImage& image : epochs_seen_) {
    if (!tb::record_bits(image, 0, 19, 1)) continue;
    marked_epochs.insert({tb::record_bits(image, 0, 8, 6), tb::record_bits(image, 0, 16, 2),
                          tb::record_bits(image, 0, 32, 16)});
  }
  for (const tb::RecordImage& image : meas_seen_) {
    Key key{tb::record_bits(image, 0, 8, 6), tb::record_bits(image, 0, 16, 2), tb::record_bits(image, 3, 32, 16)};
    tb_.check(joined.insert(key).second, "two measurement records from channel " + std::to_string(std::get<0>(key)) +
                                              " epoch " + std::to_string(std::get<2>(key)));
  }
  for (const Key& key : marked_epochs)
    tb_.check(joined.count(key) == 1, "epoch record of channel " + std::to_string(std::get<0>(key)) + " epoch " +
                                          std::to_string(std::get<2>(key)) +
                                          " carries LATCH_MARKER without a measurement record");
  for (const Key& key : joined)
    tb_.check(marked_epochs.count(key) == 1, "measurement record of channel " + std::to_string(std::get<0>(key)) +
                                                 " marks epoch " + std::to_string(std::get<2>(key)) +
                                                 ", whose epoch record carries no LATCH_MARKER");
  tb_.check(!marked_epochs.empty(), "no epoch record carries LATCH_MARKER");
  size_t unjoined = 0, unmarked = 0;
  for (const Key& key : marked_epochs) unjoined += joined.count(key) == 0;
  for (const Key& key : joined) unmarked += marked_epochs.count(key) == 0;
  std::printf("%zu epoch records carry LATCH_MARKER, %zu measurement records; %zu markers without a record, %zu "
              "records without a marker\n",
              marked_epochs.size(), joined.size(), unjoined, unmarked);
}

// Which channels wrote the records each trial is about, from the design's ring
void LoadCloseBench::report_trials() {
  auto writers = [this](uint64_t sample, uint16_t seq) {
    std::string list;
    size_t count = 0;
    for (const tb::RecordImage& image : meas_seen_) {
      if (tb::record_bits(image, 1, 0, 64) != sample || tb::record_bits(image, 0, 32, 16) != seq) continue;
      list += " " + std::to_string(tb::record_bits(image, 0, 8, 6));
      count++;
    }
    return std::make_pair(count, count ? list : std::string(" none"));
  };

  for (const CloseTrial& trial : close_) {
    auto a = writers(trial.a, 0);
    auto b = writers(trial.b, 0);
    size_t expected = trial.kind == Close::kLegal ? kChannels : 0;
    std::printf("close load %s: records of A from channels%s, of B from channels%s\n", close_name(trial.kind),
                a.second.c_str(), b.second.c_str());
    tb_.check(a.first == kChannels && b.first == expected,
              std::string("close load ") + close_name(trial.kind) + ": " + std::to_string(a.first) +
                  " records of A and " + std::to_string(b.first) + " of B, expected " + std::to_string(kChannels) +
                  " and " + std::to_string(expected));
  }

  const LaneRun& alone = lane_[0];
  const LaneRun& three = lane_[1];
  uint32_t last_start = three.total - alone.total;
  std::printf("lane: %u cycles for one job, %u for three, the last starts at about %u\n", alone.total, three.total,
              last_start);
  int busy_after = 0;
  for (size_t index = 0; index < flight_.size(); index++) {
    const FlightTrial& trial = flight_[index];
    const LaneRun& lane = lane_[trial.lane];
    bool busy = lane.total > lane.after;
    busy_after += busy;
    auto a = writers(trial.a, 0);
    std::printf("in-flight trial %zu: A %llu, MEAS_FIRST %llu behind the writer, MEAS_CTRL between lane cycles %u and "
                "%u of %u%s, records of A from channels%s\n",
                index, static_cast<unsigned long long>(trial.a),
                static_cast<unsigned long long>(trial.write - trial.first), lane.before, lane.after, lane.total,
                busy ? " (lane busy after the load)" : "", a.second.c_str());
    tests::require(tb_, lane.done && lane.before >= last_start + 2,
                   "in-flight trial " + std::to_string(index) + ": the load lands after the last job has started");
    tb_.check(a.first == kChannels, "in-flight trial " + std::to_string(index) + ": " + std::to_string(a.first) +
                                        " records of A, expected " + std::to_string(kChannels));
  }
  tests::require(tb_, busy_after >= 8, "at least eight loads land while the lane still runs a job that took A");
}

void LoadCloseBench::run() {
  setup();
  plan();
  check_cases();

  // Every measurement record whose marked record posts well before the end
  checker_ = std::make_unique<tb::RecordChecker>(tb_, "meas", tb::kMeasFields, 8);
  size_t required = tb::meas::expect_meas_records(*checker_, result_, plan_.samples);
  std::printf("%zu steps, %zu samples, %zu measurement records expected, %zu latch completions\n", steps_.size(),
              plan_.samples, required, result_.completions.size());

  plan_.setup = [this](tb::Env& env) {
    auto compare = env.epoch_ring->on_record;
    env.epoch_ring->on_record = [this, compare](const tb::RecordImage& image) {
      compare(image);
      epochs_seen_.push_back(image);
    };
    ring_ = std::make_unique<tb::RingReader>(tb_, env.axil, env.memory, MSL_RING_MEAS);
    ring_->configure(0x51'2200'0000ull, 8);
    ring_->on_record = [this](const tb::RecordImage& image) {
      checker_->seen(image);
      meas_seen_.push_back(image);
    };
    env.axil.write_ok(MSL_MEAS_PERIOD_INT, scenario_.meas.period_int);
    env.axil.write_ok(MSL_MEAS_PERIOD_FRAC, scenario_.meas.period_frac);
  };
  for (const Step& step : steps_) {
    bool lane = step.kind == StepKind::kCalibrate || step.kind == StepKind::kInFlight;
    if (lane)
      plan_.actions.push_back({step.sample, [this, step](tb::Env&) { act_lane(step); }, false});
    else
      plan_.actions.push_back({step.sample, [this, step](tb::Env&) { act(step); }});
  }
  plan_.gap = 0.0;
  plan_.ring_size_log2 = 8;
  msl::model::Scenario scenario = scenario_;
  tests::run_track(env_, plan_, [&scenario](msl::model::Scenario& adjusted) {
    adjusted.meas = scenario.meas;
    adjusted.meas_writes = scenario.meas_writes;
  });

  // Records, markers and the last completion
  ring_->poll();
  report_trials();
  check_markers();
  tb::meas::check_meas_end(env_, *checker_, required, status_at(plan_.samples - kGuard));
}

}  // namespace

// Three open-loop channels on the 40/7 MHz time line, with the pins clocked at 32 MHz and the core at 450 MHz
MSL_TEST(meas_load_close, 31250, 2222) {
  LoadCloseBench bench(env);
  bench.run();
}
