// Seeded random host load against the model
#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <string>
#include <vector>

#include "acq.h"
#include "loops.h"
#include "msl_power.h"
#include "power.h"

using tests::channel_on;
using tests::fixed24;
using tests::mid_block;
using tests::period_ps;
using tests::track_word;

namespace {

using msl::model::AcqOutcome;
using msl::model::AcqSettings;
using msl::model::ChannelResult;
using msl::model::ChannelRun;
using msl::model::EpochRecord;
using msl::model::kSamplesPerBlock;
using msl::model::MeasRecord;
using msl::model::RecordImage;

constexpr size_t kNone = SIZE_MAX;
constexpr int kPoolSize = 10;
constexpr int kSatellites = 6;
constexpr uint64_t kSearchTimeout = 6000000;
constexpr uint64_t kSettleCycles = 20000;
constexpr uint64_t kEpochRingBase = 0x3'1000'0000ull;
constexpr uint64_t kMeasRingBase = 0x3'2000'0000ull;

// Static window registers by offset, with the bits that read back
struct WindowField {
  uint32_t offset;
  const char* name;
  uint32_t mask;
};
const WindowField kStaticFields[] = {
    {MSL_CH_CFG_OFFSET, "CH_CFG", MSL_CH_CFG_MASK},
    {MSL_CH_SEEDS_OFFSET, "CH_SEEDS", MSL_CH_SEEDS_MASK},
    {MSL_CH_START_BLOCK_OFFSET, "CH_START_BLOCK", 0xFFFFFFFFu},
    {MSL_CH_CODE_CHIP_OFFSET, "CH_CODE_CHIP", MSL_CH_CODE_CHIP_MASK},
    {MSL_CH_CODE_FRAC_OFFSET, "CH_CODE_FRAC", 0xFFFFFFFFu},
    {MSL_CH_CARR_PHASE_OFFSET, "CH_CARR_PHASE", 0xFFFFFFFFu},
    {MSL_CH_CARR_FREQ_OFFSET, "CH_CARR_FREQ", 0xFFFFFFFFu},
    {MSL_CH_CODE_FREQ_OFFSET, "CH_CODE_FREQ", 0xFFFFFFFFu},
};

msl::synth::Satellite sky(int index) {
  static const int prns[kSatellites] = {3, 11, 17, 24, 29, 31};
  static const double chips[kSatellites] = {118.3, 402.9, 655.1, 871.6, 247.4, 990.2};
  static const double doppler[kSatellites] = {-2100.0, 1350.0, 420.0, -760.0, 2650.0, -1480.0};
  return tests::loop_satellite(prns[index], chips[index], doppler[index], 47.0 + index % 3, 0.17 * index);
}

// What a seed may do
struct Load {
  double milliseconds = 0;
  bool searches = false;     // acquisition searches with and without hand-off
  bool late_starts = false;  // starts whose first block the writer has already passed
  bool power = false;        // duty-cycle phases and rate switches
};

enum class SlotState { kIdle, kActive, kStopping };

// One channel of the pool as the host knows it
struct Slot {
  int channel = 0;
  SlotState state = SlotState::kIdle;
  size_t run = kNone;  // latest accepted run
  uint32_t generation = 0;
  uint32_t cause = msl::model::kCauseNone;
  bool refused = false;        // CH_STATUS.REFUSED since the last accepted start
  bool search_target = false;  // named by a running search with hand-off
  uint64_t stop_cycle = 0;
  uint64_t idle_cycle = 0;
  bool epoch_pending = false;
  std::array<uint32_t, 16> window{};
  std::array<bool, 16> known{};
  uint32_t track = 0;
  bool track_known = false;
};

// One accepted start; the model runs once every sleep and switch is known
struct Run {
  int channel = 0;
  uint32_t generation = 0;
  ChannelRun setup;
  size_t switches_before = 0;  // switches completed before the start
  bool handed_off = false;
  std::vector<RecordImage> epochs;  // as read from ring 0
  std::vector<RecordImage> meas;    // as read from ring 1
  bool closed = false;
  uint64_t start_index = 0;  // SAMPLE_INDEX after the start was answered
  uint32_t drops_before = 0;  // RING_DROPS(0) as last read before the start
  bool stop_sent = false;
  bool ended_in_stream = false;  // stopped while samples were still coming
  uint64_t stop_block = UINT64_MAX;
};

struct Search {
  bool busy = false;
  AcqSettings settings;
  int target = -1;  // pool slot of the hand-off channel
  bool target_idle = false;
  uint64_t index_before = 0;
  uint64_t index_after = 0;
  uint64_t start_cycle = 0;
  uint64_t abort_cycle = UINT64_MAX;
  bool abort_sent = false;
};

// A rate switch of the plan, armed with the stream held in the middle of a block
struct Switch {
  uint64_t arm_block = 0;
  double rate = 0;
  double dead_s = 0;
  uint32_t core_ratio = 0;
  msl::model::RateSwitch constants;
  bool armed = false;
  bool done = false;
  uint64_t done_cycle = 0;
};

class Stress {
 public:
  Stress(tb::Env& env, const Load& load)
      : env_(env), tb_(env.tb), load_(load), random_(env.tb.options().seed * 6151 + (load.power ? 71 : 29)) {}

  void run();

 private:
  void prepare();
  void plan_power();
  void bring_up();
  void step();
  void poll_rings();
  void service_stops();
  void service_search();
  void service_power();
  void shuffle_backpressure();

  void start_channel(Slot& slot);
  void stop_channel(Slot& slot);
  void refused_start(Slot& slot);
  void static_write(Slot& slot);
  void window_read(Slot& slot);
  void track_rewrite(Slot& slot);
  void read_active();
  void read_meas_status();
  void write_irq_enable();
  void acknowledge_irq();
  void start_search();
  void finish_search(uint32_t status);
  void arm_switch(Switch& change);
  void complete_switch(Switch& change);
  void duty_write(bool enable);

  size_t add_run(int channel, const ChannelRun& setup, bool handed_off);
  void seen(const RecordImage& image, bool epoch);
  Run* owner(int channel, uint32_t generation);
  uint32_t read_irq(const std::string& where);
  void expect_irq(uint32_t bit, uint64_t since, const std::string& where);
  uint64_t cycle_at_sample(uint64_t sample) const;
  void write_window(Slot& slot, uint32_t offset, uint32_t value);
  bool starts_allowed(uint64_t start_block) const;
  msl::model::DutyPlan duty_plan(const std::vector<msl::model::RateSwitch>& switches, uint64_t end_block) const;
  std::vector<msl::model::RateSwitch> switch_constants(bool done_only) const;
  uint64_t clear_of_wake(uint64_t writer_block, uint64_t start_block) const;
  double rate_now() const;
  uint32_t rate_k_after(size_t switches) const;
  ChannelResult model_run(const Run& run) const;
  void compare();
  void describe(const Run& run, const ChannelResult& model) const;
  void finish();
  Slot* pick(const std::function<bool(const Slot&)>& usable);
  std::string name(const Slot& slot) const { return "channel " + std::to_string(slot.channel); }

  tb::Env& env_;
  tb::Tb& tb_;
  Load load_;
  tb::Rng random_;

  msl::synth::Config synth_;
  std::vector<msl::model::PinSample> pins_;
  msl::model::GlobalConfig global_;
  msl::model::MeasConfig meas_;
  std::vector<msl::model::RingWord> words_;
  std::unique_ptr<msl::model::SampleStore> store_;
  msl::model::LoopRegisters loops_;
  uint64_t complete_samples_ = 0;
  uint32_t largest_spacing_ = 7;
  uint64_t idle_timeout_ = 200000;

  std::vector<Slot> slots_;
  std::vector<Run> runs_;
  std::vector<std::vector<size_t>> by_channel_ = std::vector<std::vector<size_t>>(msl::model::kChannels);
  std::unique_ptr<tb::RingReader> epoch_ring_;
  std::unique_ptr<tb::RingReader> meas_ring_;

  Search search_;
  AcqOutcome results_;  // result registers of the last search that set them
  bool results_known_ = true;
  int searches_ = 0;
  int aborts_ = 0;
  int handoffs_ = 0;
  int handoff_refusals_ = 0;

  // Duty cycle and rate switches
  msl::model::DutyConfig duty_;
  std::vector<msl::model::DutyWrite> duty_writes_;  // the plan, placed mid-block
  size_t next_duty_write_ = 0;
  std::vector<Switch> switches_;
  size_t next_switch_ = 0;
  uint64_t stats_block_ = 0;
  uint64_t power_blocks_ = 0;
  bool stats_cleared_ = false;

  uint32_t irq_enable_ = 0;
  std::array<uint64_t, 13> acked_{};                     // cycle of the last W1C of each IRQ_STATUS bit
  std::vector<std::pair<uint64_t, uint64_t>> timeline_;  // samples taken by the pins, and the cycle
  uint32_t meas_seq_ = 0;
  uint64_t meas_read_cycle_ = 0;
  bool meas_seen_ = false;

  uint64_t phase_end_ = 0;
  uint32_t epoch_drops_ = 0;  // RING_DROPS(0) as last read
  struct Counts {
    int starts = 0;
    int stops = 0;
    int refused_starts = 0;
    int refused_writes = 0;
    int taken_writes = 0;
    int window_reads = 0;
    int track_rewrites = 0;
    int acknowledgements = 0;
    int duty_writes = 0;
    int arms = 0;
    int stalls = 0;
  } counts_;
};

void Stress::prepare() {
  synth_.format = msl::synth::Format::kComplex2;
  synth_.sample_rate_hz = 8e6;
  synth_.seed = tb_.options().seed + (load_.power ? 4700 : 4100);
  for (int index = 0; index < kSatellites; index++) synth_.satellites.push_back(sky(index));
  global_.fe_cfg = MSL_FE_FORMAT_COMPLEX2 | MSL_FE_CFG_FE_ENABLE_MASK;
  global_.fe_rate_k = msl::model::fe_rate_k_from_rate(synth_.sample_rate_hz);
  loops_.if_freq = msl::synth::carr_freq_word(synth_.if_hz, 0.0);

  // Latches from a random first sample, every 16 ms or so, or far apart when the sequencer has to fit between them
  meas_.enable = true;
  meas_.first = 40000 + random_.below(60000);
  meas_.period_int = MSL_MEAS_PERIOD_MIN + static_cast<uint32_t>(random_.below(40000));
  if (load_.power) meas_.period_int = 400000 + static_cast<uint32_t>(random_.below(300000));
  meas_.period_frac = static_cast<uint32_t>(random_.below(1u << 16));
  if (load_.power) plan_power();

  size_t samples = static_cast<size_t>(synth_.sample_rate_hz * load_.milliseconds / 1000.0);
  if (load_.power) samples = power_blocks_ * kSamplesPerBlock + kSamplesPerBlock / 2;
  pins_ = tb::pins_from(msl::synth::synthesize(synth_, samples));
  complete_samples_ = (pins_.size() - 64) / kSamplesPerBlock * kSamplesPerBlock;
  msl::model::FrontEnd front_end(global_);
  front_end.push(pins_.data(), pins_.size());
  words_ = front_end.words();
  store_ = std::make_unique<msl::model::SampleStore>(words_);

  // Ten channels spread over the 64
  std::vector<int> channels(msl::model::kChannels);
  for (int channel = 0; channel < msl::model::kChannels; channel++) channels[channel] = channel;
  for (int index = 0; index < kPoolSize; index++) {
    std::swap(channels[index], channels[index + random_.below(msl::model::kChannels - index)]);
    Slot slot;
    slot.channel = channels[index];
    slots_.push_back(slot);
  }
}

// Duty-cycle phases and rate switches in turn, so that an off interval never meets an armed switch
void Stress::plan_power() {
  duty_.on_blocks = static_cast<uint32_t>(random_.range(8, 24));
  duty_.off_blocks = static_cast<uint32_t>(random_.range(6, 30));
  duty_.wake_blocks = static_cast<uint32_t>(random_.range(1, 3));
  uint64_t total = static_cast<uint64_t>(synth_.sample_rate_hz * load_.milliseconds / 1000.0) / kSamplesPerBlock;
  const double rates[] = {5e6, 8e6, 10e6, 16e6};

  // A decision whose latch advances within a block or two of it cannot be modelled, so such a plan is drawn again
  for (int attempt = 0;; attempt++) {
    if (attempt == 50) tb_.fail("no duty-cycle plan clear of the latches in 50 attempts");
    duty_writes_.clear();
    switches_.clear();
    synth_.rate_changes.clear();
    meas_.first = 40000 + random_.below(60000);
    double rate = synth_.sample_rate_hz;
    uint64_t block = random_.range(30, 60);
    stats_block_ = block - 10;
    std::vector<msl::model::RateSwitch> planned;
    bool duty_next = random_.chance(0.5);
    while (block + 140 < total) {
      if (duty_next) {
        uint64_t span = random_.range(80, std::min<uint64_t>(240, total - block - 60));
        duty_writes_.push_back({block, true});
        duty_writes_.push_back({block + span, false});
        msl::model::MeasConfig meas = msl::model::convert_latches(meas_, planned);
        msl::model::DutyPlan plan = msl::model::plan_duty(duty_, duty_writes_, meas, block + span + 200);
        uint64_t end = block + span;
        for (const msl::model::SleepInterval& interval : plan.intervals) end = std::max(end, interval.wake_block);
        block = end + random_.range(6, 20);
      } else {
        Switch change;
        change.arm_block = block;
        do change.rate = rates[random_.below(std::size(rates))];
        while (change.rate == rate);
        // The clock mux of the testbench needs a dead time past the old clock's next falling edge
        change.dead_s = random_.chance(0.3) ? 0.0 : 0.3e-6 + 4.7e-6 * random_.uniform();
        change.constants.block = block + 4;
        change.constants.inc_scale = fixed24(rate / change.rate);
        change.constants.ratio = fixed24(change.rate / rate);
        change.constants.rate_k = msl::model::fe_rate_k_from_rate(change.rate);
        change.constants.dead = static_cast<uint32_t>(std::llround(change.dead_s * change.rate * 256));
        change.constants.period_int = static_cast<uint32_t>(random_.range(400000, 700000));
        change.constants.period_frac = static_cast<uint32_t>(random_.below(1u << 16));
        double core_samples =
            static_cast<double>(tb_.core_clock().period_ps) / static_cast<double>(period_ps(change.rate));
        change.core_ratio = static_cast<uint32_t>(std::llround(std::ldexp(core_samples, 32)));
        synth_.rate_changes.push_back({change.constants.block * kSamplesPerBlock, change.rate, change.dead_s});
        planned.push_back(change.constants);
        switches_.push_back(change);
        rate = change.rate;
        block = change.constants.block + random_.range(8, 30);
      }
      duty_next = !duty_next;
    }
    msl::model::DutyPlan plan = duty_plan(planned, total);
    if (plan.timing_dependent.empty() && !duty_writes_.empty()) break;
  }
  power_blocks_ = total;

  // Spacing legal at every rate of the plan, as the rescale does not check it
  std::vector<double> used = {synth_.sample_rate_hz};
  for (const Switch& change : switches_) used.push_back(change.rate);
  for (double each : used) {
    uint32_t increment =
        msl::model::code_inc_from_freq(msl::synth::code_freq_word(3000.0), msl::model::fe_rate_k_from_rate(each));
    while (largest_spacing_ > 0 && !msl::model::spacing_legal(increment, largest_spacing_)) largest_spacing_--;
  }
  idle_timeout_ = std::max<uint64_t>(idle_timeout_, (duty_.off_blocks + duty_.wake_blocks + 8) * kSamplesPerBlock * 16);
}

void Stress::bring_up() {
  env_.bring_up();
  env_.clear_status();
  env_.axil.set_timeout(200000);
  env_.axil.write_ok(MSL_FE_RATE_K, global_.fe_rate_k);
  env_.axil.write_ok(MSL_FE_CFG, global_.fe_cfg);
  tests::write_loop_registers(env_, loops_);
  if (load_.power) tests::write_duty_config(env_, duty_);

  epoch_ring_ = std::make_unique<tb::RingReader>(tb_, env_.axil, env_.memory, MSL_RING_EPOCH);
  epoch_ring_->configure(kEpochRingBase, 9);
  epoch_ring_->on_record = [this](const RecordImage& image) { seen(image, true); };
  meas_ring_ = std::make_unique<tb::RingReader>(tb_, env_.axil, env_.memory, MSL_RING_MEAS);
  meas_ring_->configure(kMeasRingBase, 6);
  meas_ring_->on_record = [this](const RecordImage& image) { seen(image, false); };
  env_.epoch_ring = epoch_ring_.get();

  env_.axil.write_ok(MSL_MEAS_PERIOD_INT, meas_.period_int);
  env_.axil.write_ok(MSL_MEAS_PERIOD_FRAC, meas_.period_frac);
  env_.axil.write_ok(MSL_MEAS_FIRST_LO, static_cast<uint32_t>(meas_.first));
  env_.axil.write_ok(MSL_MEAS_FIRST_HI, static_cast<uint32_t>(meas_.first >> 32));
  env_.axil.write_ok(MSL_MEAS_CTRL, MSL_MEAS_CTRL_ENABLE_MASK);
  write_irq_enable();
}

Slot* Stress::pick(const std::function<bool(const Slot&)>& usable) {
  std::vector<Slot*> candidates;
  for (Slot& slot : slots_)
    if (usable(slot)) candidates.push_back(&slot);
  return candidates.empty() ? nullptr : candidates[random_.below(candidates.size())];
}

// Probabilities of AW, W and B readiness, and now and then a stall of every channel
void Stress::shuffle_backpressure() {
  if (tb_.core_cycles() < phase_end_) return;
  double draw = random_.uniform();
  if (draw < 0.15) {
    env_.memory.set_backpressure(0.0, 0.0, 0.0);
    phase_end_ = tb_.core_cycles() + random_.range(2000, 12000);
    counts_.stalls++;
  } else if (draw < 0.3) {
    // One channel held, the others free
    double held[3] = {1.0, 1.0, 1.0};
    held[random_.below(3)] = 0.0;
    env_.memory.set_backpressure(held[0], held[1], held[2]);
    phase_end_ = tb_.core_cycles() + random_.range(1000, 8000);
  } else {
    env_.memory.set_backpressure(0.05 + 0.95 * random_.uniform(), 0.05 + 0.95 * random_.uniform(),
                                 0.05 + 0.95 * random_.uniform());
    phase_end_ = tb_.core_cycles() + random_.range(2000, 30000);
  }
  env_.memory.set_reorder_ids(random_.chance(0.5));
  env_.axil.set_ready_probability(random_.chance(0.2) ? 1.0 : 0.2 + 0.8 * random_.uniform());
}

double Stress::rate_now() const {
  double rate = synth_.sample_rate_hz;
  for (size_t index = 0; index < next_switch_; index++)
    if (switches_[index].done) rate = switches_[index].rate;
  return rate;
}

uint32_t Stress::rate_k_after(size_t switches) const {
  return switches ? switches_[switches - 1].constants.rate_k : global_.fe_rate_k;
}

// No start while a switch is armed or about to be, so that every run starts on one side of each switch
bool Stress::starts_allowed(uint64_t start_block) const {
  if (next_switch_ < switches_.size()) {
    const Switch& change = switches_[next_switch_];
    if (change.armed && !change.done) return false;
    if (start_block + 4 >= change.arm_block) return false;
  }
  return true;
}

// Each phase decides against the latches as the switches before it left them, so the phases are planned one by one
msl::model::DutyPlan Stress::duty_plan(const std::vector<msl::model::RateSwitch>& switches, uint64_t end_block) const {
  msl::model::DutyPlan plan;
  for (size_t write = 0; write + 1 < duty_writes_.size(); write += 2) {
    uint64_t first = duty_writes_[write].block;
    if (first >= end_block) break;
    std::vector<msl::model::RateSwitch> before;
    for (const msl::model::RateSwitch& change : switches)
      if (change.block < first) before.push_back(change);
    uint64_t last = write + 2 < duty_writes_.size() ? std::min(end_block, duty_writes_[write + 2].block) : end_block;
    msl::model::DutyPlan phase = msl::model::plan_duty(duty_, {duty_writes_[write], duty_writes_[write + 1]},
                                                       msl::model::convert_latches(meas_, before), last);
    plan.decisions.insert(plan.decisions.end(), phase.decisions.begin(), phase.decisions.end());
    plan.intervals.insert(plan.intervals.end(), phase.intervals.begin(), phase.intervals.end());
    plan.timing_dependent.insert(plan.timing_dependent.end(), phase.timing_dependent.begin(),
                                 phase.timing_dependent.end());
  }
  return plan;
}

std::vector<msl::model::RateSwitch> Stress::switch_constants(bool done_only) const {
  std::vector<msl::model::RateSwitch> constants;
  for (const Switch& change : switches_)
    if (change.done || !done_only) constants.push_back(change.constants);
  return constants;
}

// A start with its first block before W taken around the end of WAKE is left to duty_start_wake_end, so such a
// start is moved to W
uint64_t Stress::clear_of_wake(uint64_t writer_block, uint64_t start_block) const {
  msl::model::DutyPlan plan = duty_plan(switch_constants(true), writer_block + 16);
  for (const msl::model::SleepInterval& interval : plan.intervals)
    if (writer_block + 2 >= interval.on_block && writer_block < interval.wake_block + 2 &&
        start_block < interval.wake_block)
      start_block = interval.wake_block;
  return start_block;
}

size_t Stress::add_run(int channel, const ChannelRun& setup, bool handed_off) {
  Slot* slot = pick([channel](const Slot& candidate) { return candidate.channel == channel; });
  Run run;
  run.channel = channel;
  run.generation = (slot->generation + 1) & 3;
  run.setup = setup;
  run.setup.stopped_anywhere = true;
  run.handed_off = handed_off;
  run.drops_before = epoch_drops_;
  run.switches_before = 0;
  for (const Switch& change : switches_) run.switches_before += change.done;
  runs_.push_back(run);
  size_t index = runs_.size() - 1;
  by_channel_[channel].push_back(index);
  slot->run = index;
  slot->generation = run.generation;
  slot->state = SlotState::kActive;
  slot->refused = false;
  slot->epoch_pending = false;
  return index;
}

void Stress::write_window(Slot& slot, uint32_t offset, uint32_t value) {
  env_.axil.write_ok(MSL_CH_BASE(slot.channel) + offset, value);
  slot.window[offset / 4] = value;
  slot.known[offset / 4] = true;
}

void Stress::start_channel(Slot& slot) {
  uint64_t block = env_.sample_index() / kSamplesPerBlock;

  // Late starts catch up on blocks still in the ring
  int64_t first = static_cast<int64_t>(block) + static_cast<int64_t>(random_.range(2, 6));
  if (load_.late_starts && random_.chance(0.3))
    first = static_cast<int64_t>(block) - static_cast<int64_t>(random_.below(40));
  uint64_t start_block = static_cast<uint64_t>(std::max<int64_t>(first, 1));
  if (load_.power) start_block = clear_of_wake(block, start_block);
  if (!starts_allowed(start_block)) return;
  int satellite = static_cast<int>(random_.below(kSatellites));
  bool open_loop = random_.chance(0.5);
  uint32_t milliseconds = open_loop ? static_cast<uint32_t>(random_.range(1, 5)) : 1;
  uint32_t track = track_word(static_cast<uint32_t>(random_.below(largest_spacing_ + 1)), milliseconds, 0);
  double code_error = open_loop ? 0.0 : 0.3 * random_.uniform() - 0.15;
  double doppler_error = open_loop ? 0.0 : 60.0 * random_.uniform() - 30.0;
  tb::ChannelSetup setup =
      channel_on(slot.channel, synth_, synth_.satellites[satellite], start_block, track, code_error, doppler_error);
  setup.open_loop = open_loop;
  ChannelRun channel_run = env_.channel_run(setup);

  write_window(slot, MSL_CH_CFG_OFFSET, channel_run.cfg);
  env_.axil.write_ok(MSL_CH_TRACK(slot.channel), track);
  slot.track = track;
  slot.track_known = true;
  write_window(slot, MSL_CH_SEEDS_OFFSET, channel_run.seeds);
  write_window(slot, MSL_CH_START_BLOCK_OFFSET, static_cast<uint32_t>(start_block));
  write_window(slot, MSL_CH_CODE_CHIP_OFFSET, channel_run.code_chip);
  write_window(slot, MSL_CH_CODE_FRAC_OFFSET, channel_run.code_frac);
  write_window(slot, MSL_CH_CARR_PHASE_OFFSET, channel_run.carr_phase);
  write_window(slot, MSL_CH_CARR_FREQ_OFFSET, static_cast<uint32_t>(channel_run.carr_freq));
  write_window(slot, MSL_CH_CODE_FREQ_OFFSET, channel_run.code_freq);
  env_.axil.write_ok(MSL_CH_CMD(slot.channel), MSL_CH_CMD_START);
  uint64_t answered_index = env_.sample_index();
  uint64_t answered = answered_index / kSamplesPerBlock;
  tb_.check(start_block + msl::model::kOverrunAge > answered + 2,
            name(slot) + ": start answered in block " + std::to_string(answered) + ", too late for start block " +
                std::to_string(start_block));

  size_t index = add_run(slot.channel, channel_run, false);
  runs_[index].start_index = answered_index;
  tb_.note(name(slot) + " started, CH_CFG " + tb::hex(channel_run.cfg) + " CH_TRACK " + tb::hex(track) +
           " start block " + std::to_string(start_block) + " writer block " + std::to_string(answered));
  uint32_t status = env_.channel_status(slot.channel);
  uint32_t state = status & MSL_CH_STATUS_STATE_MASK;
  uint32_t expected = runs_[index].generation << MSL_CH_STATUS_GEN_SHIFT | slot.cause << MSL_CH_STATUS_CAUSE_SHIFT;
  bool state_right = state == MSL_CH_STATE_ACTIVE || (load_.power && state == MSL_CH_STATE_SLEEPING);
  tb_.check(
      state_right && (status & ~MSL_CH_STATUS_STATE_MASK) == expected,
      name(slot) + ": CH_STATUS " + tb::hex(status) + " after the start, expected active with " + tb::hex(expected));
  counts_.starts++;
}

void Stress::stop_channel(Slot& slot) {
  env_.stop_channel(slot.channel);
  Run& run = runs_[slot.run];
  run.stop_sent = true;
  run.ended_in_stream = !env_.fe.exhausted();
  run.stop_block = env_.sample_index() / kSamplesPerBlock;
  slot.state = SlotState::kStopping;
  slot.stop_cycle = tb_.core_cycles();
  slot.cause = msl::model::kCauseHost;
  tb_.note(name(slot) + " stopped in writer block " + std::to_string(run.stop_block));
  counts_.stops++;
}

// A start of a running channel is refused and leaves it running
void Stress::refused_start(Slot& slot) {
  uint64_t before = tb_.core_cycles();
  env_.axil.write_ok(MSL_CH_CMD(slot.channel), MSL_CH_CMD_START);
  uint32_t status = env_.channel_status(slot.channel);
  uint32_t state = status & MSL_CH_STATUS_STATE_MASK;
  uint32_t expected =
      slot.generation << MSL_CH_STATUS_GEN_SHIFT | slot.cause << MSL_CH_STATUS_CAUSE_SHIFT | MSL_CH_STATUS_REFUSED_MASK;
  bool state_right = state == MSL_CH_STATE_ACTIVE || (load_.power && state == MSL_CH_STATE_SLEEPING);
  tb_.check(
      state_right && (status & ~MSL_CH_STATUS_STATE_MASK) == expected,
      name(slot) + ": CH_STATUS " + tb::hex(status) + " after a start while active, expected " + tb::hex(expected));
  slot.refused = true;
  expect_irq(MSL_IRQ_REFUSED_SHIFT, before, name(slot) + " refused start");
  counts_.refused_starts++;
}

// Static fields: SLVERR and no change while the channel runs, OKAY while it is idle
void Stress::static_write(Slot& slot) {
  const WindowField& field = kStaticFields[random_.below(std::size(kStaticFields))];
  uint32_t address = MSL_CH_BASE(slot.channel) + field.offset;
  uint32_t value = static_cast<uint32_t>(random_.next()) & field.mask;
  uint32_t response = env_.axil.write32(address, value);
  if (slot.state == SlotState::kIdle) {
    tb_.check(response == 0, name(slot) + ": " + field.name + " write while idle answered " + std::to_string(response));
    slot.window[field.offset / 4] = value;
    slot.known[field.offset / 4] = true;
    counts_.taken_writes++;
  } else {
    tb_.check(response == MSL_RESP_SLVERR,
              name(slot) + ": " + field.name + " write while active answered " + std::to_string(response));
    counts_.refused_writes++;
  }
  if (slot.known[field.offset / 4]) {
    uint32_t seen = env_.axil.read_ok(address);
    tb_.check(seen == slot.window[field.offset / 4], name(slot) + ": " + field.name + " reads " + tb::hex(seen) +
                                                         " after the write, expected " +
                                                         tb::hex(slot.window[field.offset / 4]));
  }
}

void Stress::window_read(Slot& slot) {
  uint32_t choice = static_cast<uint32_t>(random_.below(std::size(kStaticFields) + 2));
  if (choice < std::size(kStaticFields)) {
    const WindowField& field = kStaticFields[choice];
    if (!slot.known[field.offset / 4]) return;
    uint32_t seen = env_.axil.read_ok(MSL_CH_BASE(slot.channel) + field.offset);
    tb_.check(seen == slot.window[field.offset / 4], name(slot) + ": " + field.name + " reads " + tb::hex(seen) +
                                                         ", last written " + tb::hex(slot.window[field.offset / 4]));
  } else if (choice == std::size(kStaticFields)) {
    if (!slot.track_known) return;
    uint32_t seen = env_.axil.read_ok(MSL_CH_TRACK(slot.channel));
    tb_.check(seen == (slot.track & MSL_CH_TRACK_MASK),
              name(slot) + ": CH_TRACK reads " + tb::hex(seen) + ", last written " + tb::hex(slot.track));
  } else {
    uint32_t status = env_.channel_status(slot.channel);
    uint32_t state = status & MSL_CH_STATUS_STATE_MASK;
    bool running = state == MSL_CH_STATE_ACTIVE || (load_.power && state == MSL_CH_STATE_SLEEPING);
    bool state_right = slot.state == SlotState::kActive ? running
                       : slot.state == SlotState::kIdle ? state == MSL_CH_STATE_IDLE
                                                        : state != MSL_CH_STATE_ACTIVE;
    uint32_t rest = slot.generation << MSL_CH_STATUS_GEN_SHIFT | slot.cause << MSL_CH_STATUS_CAUSE_SHIFT |
                    (slot.refused ? MSL_CH_STATUS_REFUSED_MASK : 0);
    tb_.check(state_right && (status & ~MSL_CH_STATUS_STATE_MASK) == rest,
              name(slot) + ": CH_STATUS " + tb::hex(status) + ", expected state " +
                  std::to_string(static_cast<int>(slot.state)) + " and " + tb::hex(rest));
  }
  counts_.window_reads++;
}

// The same setting again, without AT_EPOCH, changes nothing in the records
void Stress::track_rewrite(Slot& slot) {
  if (!slot.track_known) return;
  env_.axil.write_ok(MSL_CH_TRACK(slot.channel), slot.track & MSL_CH_TRACK_MASK);
  counts_.track_rewrites++;
}

void Stress::read_active() {
  uint64_t active = env_.axil.read64_ok(MSL_CH_ACTIVE_LO);
  for (const Slot& slot : slots_) {
    bool bit = (active >> slot.channel) & 1;
    if (slot.state == SlotState::kActive) tb_.check(bit, name(slot) + " is active but clear in CH_ACTIVE");
    if (slot.state == SlotState::kIdle && !slot.search_target)
      tb_.check(!bit, name(slot) + " is idle but set in CH_ACTIVE " + tb::hex(active, 16));
  }
  for (int channel = 0; channel < msl::model::kChannels; channel++) {
    bool pool =
        std::any_of(slots_.begin(), slots_.end(), [channel](const Slot& slot) { return slot.channel == channel; });
    if (!pool)
      tb_.check(!((active >> channel) & 1),
                "channel " + std::to_string(channel) + " was never started but is set in CH_ACTIVE");
  }
}

// Latch progress, and the interrupt of each completed latch
void Stress::read_meas_status() {
  uint32_t status = env_.axil.read_ok(MSL_MEAS_STATUS);
  uint32_t sequence = status & MSL_MEAS_STATUS_SEQ_MASK;
  if (meas_seen_ || status) {
    if (meas_seen_ && sequence != meas_seq_)
      expect_irq(MSL_IRQ_MEAS_DONE_SHIFT, meas_read_cycle_, "latch " + std::to_string(sequence));
    tb_.check(!meas_seen_ || ((sequence - meas_seq_) & 0xFFFF) < 2,
              "MEAS_STATUS went from latch " + std::to_string(meas_seq_) + " to " + std::to_string(sequence));
    meas_seen_ = true;
    meas_seq_ = sequence;
  }
  meas_read_cycle_ = tb_.core_cycles();
}

void Stress::write_irq_enable() {
  irq_enable_ = static_cast<uint32_t>(random_.next()) & MSL_IRQ_MASK;
  env_.axil.write_ok(MSL_IRQ_ENABLE, irq_enable_);
}

uint32_t Stress::read_irq(const std::string& where) {
  // No event of these tests may raise these
  uint32_t forbidden = MSL_IRQ_CHAN_STOP_MASK | MSL_IRQ_STREAM_BREAK_MASK | MSL_IRQ_RING_FULL_MASK |
                       MSL_IRQ_RING_ERROR_MASK | MSL_IRQ_AGC_MASK | MSL_IRQ_FRAME_SYNC_MASK | MSL_IRQ_FRAME_LOSS_MASK;
  if (!load_.power) forbidden |= MSL_IRQ_RATE_SWITCH_MASK | MSL_IRQ_WAKE_MASK;
  if (!load_.searches) forbidden |= MSL_IRQ_ACQ_DONE_MASK;
  uint32_t status = env_.axil.read_ok(MSL_IRQ_STATUS);
  tb_.check(!(status & forbidden), where + ": IRQ_STATUS " + tb::hex(status) + " has a bit no event may set");
  tb_.check(!(status & irq_enable_) || tb_.top()->irq_o,
            where + ": irq_o low with IRQ_STATUS " + tb::hex(status) + " and IRQ_ENABLE " + tb::hex(irq_enable_));
  return status;
}

// A bit whose event came after `since` must be set unless it was cleared since
void Stress::expect_irq(uint32_t bit, uint64_t since, const std::string& where) {
  uint32_t status = read_irq(where);
  if (acked_[bit] >= since) return;
  tb_.check((status >> bit) & 1, where + ": IRQ_STATUS " + tb::hex(status) + " lacks bit " + std::to_string(bit));
}

// The last cycle before the pins took a sample, so that anything caused by the sample came later
uint64_t Stress::cycle_at_sample(uint64_t sample) const {
  auto taken = std::lower_bound(timeline_.begin(), timeline_.end(), std::make_pair(sample, uint64_t{0}));
  return taken == timeline_.begin() ? 1 : std::prev(taken)->second;
}

void Stress::acknowledge_irq() {
  uint32_t status = read_irq("acknowledge");
  uint32_t clear = static_cast<uint32_t>(random_.next()) & status;
  if (random_.chance(0.3)) clear = MSL_IRQ_MASK;
  env_.axil.write_ok(MSL_IRQ_STATUS, clear);
  for (uint32_t bit = 0; bit < acked_.size(); bit++)
    if ((clear >> bit) & 1) acked_[bit] = tb_.core_cycles();
  counts_.acknowledgements++;
}

void Stress::start_search() {
  Search search;
  int satellite = static_cast<int>(random_.below(kSatellites));
  const msl::synth::Satellite& target = synth_.satellites[satellite];
  AcqSettings& settings = search.settings;
  settings.code = AcqSettings::code_word(msl::model::ca_seeds(target.prn), 0, 0);
  settings.bin_step = static_cast<uint32_t>(random_.range(64000, 192000));
  settings.center_freq =
      msl::synth::carr_freq_word(synth_.if_hz, target.doppler_hz + 600.0 * random_.uniform() - 300.0);
  settings.bins = static_cast<uint32_t>(random_.range(1, 6));
  settings.coherent_ms = static_cast<uint32_t>(random_.range(1, 2));
  settings.dwells = static_cast<uint32_t>(random_.range(1, 2));
  settings.requant = static_cast<uint32_t>(random_.range(6, 12));
  settings.code_freq = msl::synth::code_freq_word(target.doppler_hz);
  settings.handoff = random_.chance(0.6);

  // Hand-off to an idle channel that the host leaves alone until the search ends, or to a running one, which refuses it
  bool idle = random_.chance(0.7);
  Slot* slot =
      pick([idle](const Slot& candidate) { return candidate.state == (idle ? SlotState::kIdle : SlotState::kActive); });
  if (!slot) settings.handoff = false;
  if (settings.handoff) {
    search.target = static_cast<int>(slot - slots_.data());
    search.target_idle = slot->state == SlotState::kIdle;
    settings.handoff_chan = static_cast<uint32_t>(slot->channel);
    slot->search_target = true;
    if (search.target_idle) {
      bool open_loop = random_.chance(0.5);
      write_window(*slot, MSL_CH_CFG_OFFSET, open_loop ? MSL_CH_CFG_OPEN_LOOP_MASK : 0);
      uint32_t milliseconds = open_loop ? static_cast<uint32_t>(random_.range(1, 3)) : 1;
      slot->track = track_word(static_cast<uint32_t>(random_.below(largest_spacing_ + 1)), milliseconds, 0);
      env_.axil.write_ok(MSL_CH_TRACK(slot->channel), slot->track);
      slot->track_known = true;
    }
  } else {
    settings.handoff_chan = static_cast<uint32_t>(random_.below(msl::model::kChannels));
  }

  // An explicit snapshot a few blocks ahead, or the next block
  uint64_t index = env_.sample_index();
  if (random_.chance(0.4))
    settings.snapshot = (index / kSamplesPerBlock + random_.range(2, 5)) * kSamplesPerBlock + 16 * random_.below(64);
  tests::AcqHost host(env_);
  host.program(settings);
  search.index_before = env_.sample_index();
  tb_.check(host.start(settings) == 0, "ACQ_CTRL START answered with an error");
  search.start_cycle = tb_.core_cycles();
  search.index_after = env_.sample_index();
  if (random_.chance(0.35)) search.abort_cycle = tb_.core_cycles() + random_.below(300000);
  search.busy = true;
  tb_.note("search " + std::to_string(searches_ + 1) + " started, " + std::to_string(settings.bins) + " bins, " +
           std::to_string(settings.coherent_ms) + " ms x " + std::to_string(settings.dwells) + ", hand-off " +
           (settings.handoff ? std::to_string(settings.handoff_chan) : "off") +
           (search.abort_cycle != UINT64_MAX ? ", abort at cycle " + std::to_string(search.abort_cycle) : ""));
  search_ = search;
  searches_++;
}

void Stress::service_search() {
  if (!search_.busy) return;
  if (!search_.abort_sent && tb_.core_cycles() >= search_.abort_cycle) {
    env_.axil.write_ok(msl::model::kAcqCtrl, msl::model::kAcqCtrlAbort);
    search_.abort_sent = true;
  }
  uint32_t status = env_.axil.read_ok(msl::model::kAcqStatus);
  if (status & msl::model::kAcqStatusDone) {
    tb_.note("search done, ACQ_STATUS " + tb::hex(status));
    finish_search(status);
    return;
  }
  if (tb_.core_cycles() - search_.start_cycle > kSearchTimeout)
    tb_.fail("acquisition search not done " + std::to_string(kSearchTimeout) + " cycles after START");
}

void Stress::finish_search(uint32_t status) {
  Search search = search_;
  search_.busy = false;
  std::string where = "search " + std::to_string(searches_);
  uint64_t done_block = env_.sample_index() / kSamplesPerBlock;
  tests::AcqHost host(env_);
  tb_.check(!host.busy(), where + ": ACQ_CTRL.BUSY still set with ACQ_STATUS.DONE");
  expect_irq(MSL_IRQ_ACQ_DONE_SHIFT, search.start_cycle, where);

  // Start sample from the host's timing of START
  const AcqSettings& settings = search.settings;
  uint64_t start = env_.axil.read64_ok(msl::model::kAcqStartLo);
  uint64_t earliest = msl::model::acq_start_sample(settings, search.index_before);
  uint64_t latest = msl::model::acq_start_sample(settings, search.index_after);
  tb_.check(start >= earliest && start <= latest, where + ": ACQ_START " + std::to_string(start) + " outside " +
                                                      std::to_string(earliest) + " to " + std::to_string(latest));
  AcqOutcome outcome = msl::model::run_acquisition(global_, settings, *store_, start);
  uint32_t error = status >> msl::model::kAcqStatusErrorShift;
  bool handed_off = (status & msl::model::kAcqStatusHandedOff) != 0;
  bool handoff_refused = (status & msl::model::kAcqStatusHandoffRefused) != 0;
  Slot* slot = search.target >= 0 ? &slots_[search.target] : nullptr;
  if (slot) slot->search_target = false;

  if (error == msl::model::kAcqErrorAborted) {
    tb_.check(search.abort_sent, where + ": ABORTED without an abort");
    aborts_++;
    if (!handed_off && !handoff_refused) {
      if (results_known_) host.check_kept(results_, where + " aborted");
      uint32_t expected = msl::model::kAcqStatusDone | msl::model::kAcqErrorAborted << msl::model::kAcqStatusErrorShift;
      tb_.check(status == expected,
                where + ": ACQ_STATUS " + tb::hex(status) + " after the abort, expected " + tb::hex(expected));
      return;
    }

    // An abort that meets the offer of the hand-off may or may not have let the results through
    tb_.check(settings.handoff && outcome.found, where + ": hand-off status without a hand-off the model finds");
    results_known_ = false;
  } else {
    tb_.check(error == msl::model::kAcqErrorNone && outcome.error == msl::model::kAcqErrorNone,
              where + ": ACQ_STATUS " + tb::hex(status) + ", model " + msl::model::describe(outcome));
    uint32_t extra = status & (msl::model::kAcqStatusHandedOff | msl::model::kAcqStatusHandoffRefused);
    host.check_results(outcome, where, extra);
    results_ = outcome;
    results_known_ = true;
  }

  // Hand-off, as the model finds and the channel's state allows
  bool offered = settings.handoff && outcome.found;
  if (error == msl::model::kAcqErrorAborted) offered = handed_off || handoff_refused;
  tb_.check(handed_off == (offered && search.target_idle) && handoff_refused == (offered && !search.target_idle),
            where + ": ACQ_STATUS " + tb::hex(status) + " with the model " +
                (outcome.found ? "finding" : "not finding") + " the satellite, hand-off " +
                (settings.handoff ? "on" : "off") + " to a channel " + (search.target_idle ? "idle" : "running"));
  if (!slot || !offered) return;
  if (handoff_refused) {
    handoff_refusals_++;
    slot->refused = true;
    expect_irq(MSL_IRQ_REFUSED_SHIFT, search.start_cycle, where + " refused hand-off");
    return;
  }
  if (!handed_off) return;
  handoffs_++;
  uint64_t block = env_.axil.read_ok(msl::model::kAcqHandoffBlock);
  tb_.check(block >= search.index_before / kSamplesPerBlock + 1 && block <= done_block + 1,
            where + ": ACQ_HANDOFF_BLOCK " + std::to_string(block) + " outside the search, which ended in block " +
                std::to_string(done_block));
  msl::model::AcqHandoff handoff = msl::model::acq_handoff(settings, outcome, block);
  bool open_loop = (slot->window[MSL_CH_CFG_OFFSET / 4] & MSL_CH_CFG_OPEN_LOOP_MASK) != 0;
  ChannelRun channel_run = msl::model::acq_handoff_run(handoff, open_loop, slot->track);
  slot->window[MSL_CH_CFG_OFFSET / 4] = channel_run.cfg;
  slot->window[MSL_CH_SEEDS_OFFSET / 4] = channel_run.seeds;
  slot->window[MSL_CH_START_BLOCK_OFFSET / 4] = static_cast<uint32_t>(channel_run.start_block);
  slot->window[MSL_CH_CODE_CHIP_OFFSET / 4] = channel_run.code_chip;
  slot->window[MSL_CH_CODE_FRAC_OFFSET / 4] = channel_run.code_frac;
  slot->window[MSL_CH_CARR_PHASE_OFFSET / 4] = 0;
  slot->window[MSL_CH_CARR_FREQ_OFFSET / 4] = static_cast<uint32_t>(channel_run.carr_freq);
  slot->window[MSL_CH_CODE_FREQ_OFFSET / 4] = channel_run.code_freq;
  for (const WindowField& field : kStaticFields) slot->known[field.offset / 4] = true;
  add_run(slot->channel, channel_run, true);
  for (const WindowField& field : kStaticFields) {
    uint32_t seen = env_.axil.read_ok(MSL_CH_BASE(slot->channel) + field.offset);
    tb_.check(seen == slot->window[field.offset / 4], where + ": hand-off left " + field.name + " " + tb::hex(seen) +
                                                          ", model " + tb::hex(slot->window[field.offset / 4]));
  }
  uint32_t channel_status = env_.channel_status(slot->channel);
  uint32_t expected =
      MSL_CH_STATE_ACTIVE | slot->generation << MSL_CH_STATUS_GEN_SHIFT | slot->cause << MSL_CH_STATUS_CAUSE_SHIFT;
  tb_.check(channel_status == expected,
            where + ": CH_STATUS " + tb::hex(channel_status) + " after the hand-off, expected " + tb::hex(expected));
}

void Stress::duty_write(bool enable) {
  env_.axil.write_ok(tests::kPwrCtrl, enable ? tests::kDutyEnable : 0);
  counts_.duty_writes++;
}

void Stress::arm_switch(Switch& change) {
  std::string where = "switch " + std::to_string(next_switch_) + ": ";
  env_.axil.write_ok(MSL_RS_RATE_K, change.constants.rate_k);
  env_.axil.write_ok(MSL_RS_RATIO, change.constants.ratio);
  env_.axil.write_ok(MSL_RS_INC_SCALE, change.constants.inc_scale);
  env_.axil.write_ok(MSL_RS_PERIOD_INT, change.constants.period_int);
  env_.axil.write_ok(MSL_RS_PERIOD_FRAC, change.constants.period_frac);
  env_.axil.write_ok(MSL_RS_CORE_RATIO, change.core_ratio);
  env_.axil.write_ok(MSL_RS_CTRL, MSL_RS_CTRL_ARM_MASK);
  change.armed = true;
  uint32_t control = env_.axil.read_ok(MSL_RS_CTRL);
  tb_.check((control & (MSL_RS_CTRL_ARMED_MASK | MSL_RS_CTRL_CANCELLED_MASK)) == MSL_RS_CTRL_ARMED_MASK,
            where + "RS_CTRL after ARM " + tb::hex(control));
  uint32_t block = env_.axil.read_ok(MSL_RS_BLOCK);
  tb_.check(block == static_cast<uint32_t>(change.constants.block),
            where + "RS_BLOCK " + std::to_string(block) + ", expected " + std::to_string(change.constants.block));
  env_.fe.switch_at(change.constants.block * kSamplesPerBlock, period_ps(change.rate),
                    static_cast<uint64_t>(std::llround(change.dead_s * 1e12)));
  counts_.arms++;
}

void Stress::complete_switch(Switch& change) {
  std::string where = "switch " + std::to_string(next_switch_) + ": ";
  const tb::FeDriver::RateSwitch& seen = env_.fe.switches().back();
  tb_.check(seen.done && seen.strobes == 1 && seen.stray_strobes == 0,
            where + std::to_string(seen.strobes) + " strobes after the last old sample and " +
                std::to_string(seen.stray_strobes) + " elsewhere");
  uint32_t cycles = env_.axil.read_ok(MSL_RS_CYCLES);
  uint32_t dead = env_.axil.read_ok(MSL_RS_DEAD);
  int64_t counted = static_cast<int64_t>(seen.first_new_core - seen.last_old_core);
  tb_.check(std::llabs(static_cast<int64_t>(cycles) - counted) <= 1,
            where + "RS_CYCLES " + std::to_string(cycles) + ", counted " + std::to_string(counted));
  tb_.check(dead == msl::model::rs_dead(cycles, change.core_ratio, change.constants.ratio),
            where + "RS_DEAD " + tb::hex(dead) + " from RS_CYCLES " + std::to_string(cycles));
  change.constants.dead = dead;
  uint32_t rate_k = env_.axil.read_ok(MSL_FE_RATE_K);
  tb_.check(rate_k == change.constants.rate_k, where + "FE_RATE_K " + tb::hex(rate_k));
  uint32_t period_int = env_.axil.read_ok(MSL_MEAS_PERIOD_INT);
  tb_.check(period_int == change.constants.period_int, where + "MEAS_PERIOD_INT " + std::to_string(period_int));
  expect_irq(MSL_IRQ_RATE_SWITCH_SHIFT, change.done_cycle, where + "done");
  env_.axil.write_ok(MSL_RS_CTRL, MSL_RS_CTRL_DONE_MASK);
}

// Duty writes and arms at their blocks, with the stream held mid-block so that the writer's block is exact
void Stress::service_power() {
  if (!load_.power) return;
  uint64_t next = UINT64_MAX;
  if (next_duty_write_ < duty_writes_.size()) next = mid_block(duty_writes_[next_duty_write_].block);
  if (next_switch_ < switches_.size() && !switches_[next_switch_].armed)
    next = std::min(next, mid_block(switches_[next_switch_].arm_block));
  if (!stats_cleared_) next = std::min(next, mid_block(stats_block_));
  if (next != UINT64_MAX && env_.fe.taken() + 4096 >= next) {
    env_.fe.run_to(next);
    while (env_.fe.taken() < next) {
      tb_.run_core_cycles(200);
      poll_rings();
    }
    tb_.run_core_cycles(100);
    if (!stats_cleared_ && next == mid_block(stats_block_)) {
      env_.axil.write_ok(tests::kPwrCtrl, tests::kStatsClear);
      stats_cleared_ = true;
    }
    if (next_duty_write_ < duty_writes_.size() && next == mid_block(duty_writes_[next_duty_write_].block))
      duty_write(duty_writes_[next_duty_write_++].enable);
    if (next_switch_ < switches_.size() && next == mid_block(switches_[next_switch_].arm_block))
      arm_switch(switches_[next_switch_]);
    env_.fe.run();
  }

  // Completion of the armed switch
  if (next_switch_ < switches_.size() && switches_[next_switch_].armed) {
    Switch& change = switches_[next_switch_];
    uint32_t control = env_.axil.read_ok(MSL_RS_CTRL);
    if (control & MSL_RS_CTRL_DONE_MASK) {
      change.done = true;
      complete_switch(change);
      next_switch_++;
    } else if (env_.fe.taken() > (change.constants.block + 12) * kSamplesPerBlock) {
      tb_.fail("switch " + std::to_string(next_switch_) + " not done 12 blocks after its switch block, RS_CTRL " +
               tb::hex(control));
    } else {
      change.done_cycle = tb_.core_cycles();
    }
  }
}

Run* Stress::owner(int channel, uint32_t generation) {
  for (size_t index : by_channel_[channel]) {
    Run& run = runs_[index];
    if (run.closed || run.generation != generation) continue;
    for (size_t earlier : by_channel_[channel]) {
      if (earlier == index) break;
      runs_[earlier].closed = true;
    }
    return &run;
  }
  return nullptr;
}

void Stress::seen(const RecordImage& image, bool epoch) {
  tb_.progress();
  int channel = static_cast<int>(tb::record_bits(image, 0, 8, 6));
  uint32_t generation = static_cast<uint32_t>(tb::record_bits(image, 0, 16, 2));
  Run* run = owner(channel, generation);
  if (!run) {
    tb_.error(std::string(epoch ? "epoch" : "measurement") + " record of channel " + std::to_string(channel) +
              " generation " + std::to_string(generation) + ": no run of the channel has this generation");
    return;
  }
  (epoch ? run->epochs : run->meas).push_back(image);
}

void Stress::poll_rings() {
  epoch_ring_->poll();
  meas_ring_->poll();
}

void Stress::service_stops() {
  for (Slot& slot : slots_) {
    if (slot.state == SlotState::kStopping) {
      uint32_t status = env_.channel_status(slot.channel);
      if ((status & MSL_CH_STATUS_STATE_MASK) != MSL_CH_STATE_IDLE) {
        if (tb_.core_cycles() - slot.stop_cycle > idle_timeout_)
          tb_.fail(name(slot) + " still not idle " + std::to_string(idle_timeout_) +
                   " cycles after its stop, CH_STATUS " + tb::hex(status));
        continue;
      }
      uint32_t expected = MSL_CH_STATE_IDLE | slot.generation << MSL_CH_STATUS_GEN_SHIFT |
                          msl::model::kCauseHost << MSL_CH_STATUS_CAUSE_SHIFT |
                          (slot.refused ? MSL_CH_STATUS_REFUSED_MASK : 0);
      tb_.check(status == expected,
                name(slot) + ": CH_STATUS " + tb::hex(status) + " once idle, expected " + tb::hex(expected));
      slot.state = SlotState::kIdle;
      slot.idle_cycle = tb_.core_cycles();
      slot.epoch_pending = true;
      continue;
    }

    // The last acknowledged epoch is the last record on the ring, once that record has had time to arrive
    if (slot.epoch_pending && slot.state == SlotState::kIdle && !slot.search_target &&
        tb_.core_cycles() - slot.idle_cycle > kSettleCycles) {
      slot.epoch_pending = false;
      const Run& run = runs_[slot.run];
      if (run.epochs.empty()) continue;
      uint32_t epoch = env_.axil.read_ok(MSL_CH_EPOCH(slot.channel)) & MSL_CH_EPOCH_MASK;
      uint32_t last = static_cast<uint32_t>(tb::record_bits(run.epochs.back(), 0, 32, 16));

      // The run's last records may have been dropped in front of the writer, after the loop engine took them
      uint32_t drops = env_.axil.read_ok(MSL_RING_DROPS(MSL_RING_EPOCH));
      bool dropped = drops != run.drops_before;
      epoch_drops_ = drops;
      bool right = dropped ? ((epoch - last) & 0xFFFF) < 64 : epoch == last;
      tb_.check(right, name(slot) + ": CH_EPOCH " + std::to_string(epoch) + " once idle, last record on the ring " +
                           std::to_string(last) + (dropped ? ", with records dropped" : ""));
    }
  }
}

void Stress::step() {
  shuffle_backpressure();
  uint64_t writer = env_.fe.taken();
  timeline_.emplace_back(writer, tb_.core_cycles());
  bool late = writer + static_cast<uint64_t>(0.03 * rate_now()) > pins_.size();
  // Per mille of steps; the rest only poll the rings
  uint64_t draw = random_.below(1000);
  Slot* slot = nullptr;
  auto free = [](const Slot& candidate) { return !candidate.search_target; };
  if (draw < 6) {
    slot = pick([&](const Slot& candidate) { return free(candidate) && candidate.state == SlotState::kIdle; });
    if (slot && !late) start_channel(*slot);
  } else if (draw < 9) {
    slot = pick([&](const Slot& candidate) { return free(candidate) && candidate.state == SlotState::kActive; });
    if (slot) stop_channel(*slot);
  } else if (draw < 20) {
    slot = pick([](const Slot& candidate) { return candidate.state == SlotState::kActive; });
    if (slot) refused_start(*slot);
  } else if (draw < 80) {
    slot = pick([&](const Slot& candidate) { return free(candidate) && candidate.state != SlotState::kStopping; });
    if (slot) static_write(*slot);
  } else if (draw < 230) {
    slot = pick([&](const Slot& candidate) { return free(candidate); });
    if (slot) window_read(*slot);
  } else if (draw < 270) {
    slot = pick([](const Slot& candidate) { return candidate.state == SlotState::kActive; });
    if (slot) track_rewrite(*slot);
  } else if (draw < 300) {
    read_active();
  } else if (draw < 310) {
    write_irq_enable();
  } else if (draw < 350) {
    acknowledge_irq();
  } else if (draw < 362) {
    if (load_.searches && !search_.busy && !late) start_search();
  } else if (draw < 390) {
    read_meas_status();
  } else if (draw < 410) {
    uint32_t id = env_.axil.read_ok(MSL_ID);
    tb_.check(id == MSL_ID_RESET, "ID reads " + tb::hex(id));
  }

  // Host spacing: back to back, short or long gaps
  uint64_t gap = random_.chance(0.3) ? 0 : random_.chance(0.8) ? random_.below(400) : random_.below(6000);
  tb_.run_core_cycles(gap);

  // The end of a search goes first, so that a handed-off channel's run is known before its first record is read
  service_search();
  poll_rings();
  service_stops();
  service_power();
}

// Each run on its own, with the rate in force at its start and the sleeps and switches after it
ChannelResult Stress::model_run(const Run& run) const {
  msl::model::Scenario scenario;
  scenario.global = global_;
  scenario.global.fe_rate_k = rate_k_after(run.switches_before);
  std::vector<msl::model::RateSwitch> all;
  for (const Switch& change : switches_) all.push_back(change.constants);
  scenario.meas = msl::model::convert_latches(meas_, all);
  scenario.switches.assign(all.begin() + static_cast<long>(run.switches_before), all.end());
  if (load_.power) {
    scenario.sleeps = duty_plan(all, complete_samples_ / kSamplesPerBlock + 1).intervals;
  }
  scenario.runs.push_back(run.setup);
  std::unique_ptr<msl::model::FixedLoops> loops;
  if (!msl::model::ChCfg::decode(run.setup.cfg).open_loop) {
    loops = std::make_unique<msl::model::FixedLoops>(loops_, scenario.global.fe_rate_k);
    loops->set_rate_switches(scenario.switches);
    scenario.loop = loops->hook();
  }
  return msl::model::run_channel(scenario, 0, *store_, run.generation);
}

// The run's place among the off intervals and switches, for the report of a mismatch
void Stress::describe(const Run& run, const ChannelResult& model) const {
  std::printf(
      "run of channel %d: CH_CFG %s CH_TRACK %s, start block %llu answered at sample %llu, "
      "%zu switches before it, stop block %s, %zu model records, %zu read, sleeps at",
      run.channel, tb::hex(run.setup.cfg).c_str(), tb::hex(run.setup.track).c_str(),
      static_cast<unsigned long long>(run.setup.start_block), static_cast<unsigned long long>(run.start_index),
      run.switches_before, run.stop_sent ? std::to_string(run.stop_block).c_str() : "none", model.records.size(),
      run.epochs.size());
  for (uint64_t block : model.sleep_blocks) std::printf(" %llu", static_cast<unsigned long long>(block));
  std::printf("\n");
  if (load_.power) {
    msl::model::DutyPlan plan = duty_plan(switch_constants(false), complete_samples_ / kSamplesPerBlock + 1);
    for (const msl::model::SleepInterval& interval : plan.intervals)
      if (interval.wake_block + 40 > run.setup.start_block && interval.off_block < run.setup.start_block + 200)
        std::printf("  off interval Boff %llu Bon %llu W %llu\n", static_cast<unsigned long long>(interval.off_block),
                    static_cast<unsigned long long>(interval.on_block),
                    static_cast<unsigned long long>(interval.wake_block));
    for (const Switch& change : switches_)
      std::printf("  switch at block %llu to %.3f MHz, RS_DEAD %u\n",
                  static_cast<unsigned long long>(change.constants.block), change.rate / 1e6, change.constants.dead);
  }
}

// Every record against the model: stopped runs give a prefix of it, the others all of it
void Stress::compare() {
  uint64_t epochs = 0;
  uint64_t meas = 0;
  uint64_t skipped_epochs = 0;
  uint64_t skipped_meas = 0;
  uint32_t epoch_drops = env_.axil.read_ok(MSL_RING_DROPS(MSL_RING_EPOCH));
  uint32_t meas_drops = env_.axil.read_ok(MSL_RING_DROPS(MSL_RING_MEAS));
  uint64_t lol_cycle = 0;
  std::vector<bool> lol_arrived(runs_.size(), false);
  std::vector<std::vector<int>> latch_records(1);

  for (const Run& run : runs_) {
    std::string where = "channel " + std::to_string(run.channel) + " generation " + std::to_string(run.generation);
    ChannelResult model = model_run(run);
    if (model.refused) {
      tb_.error(where + ": the model refuses a start the design took");
      continue;
    }
    std::vector<RecordImage> expected;
    for (const EpochRecord& record : model.records) expected.push_back(msl::model::encode_epoch_record(record));

    // A record dropped in front of the writer leaves a gap, which the drop count must cover
    size_t next = 0;
    for (const RecordImage& image : run.epochs) {
      std::string at = where + " epoch " + std::to_string(tb::record_bits(image, 0, 32, 16));
      auto found =
          std::find(expected.begin() + static_cast<long>(std::min(next, expected.size())), expected.end(), image);
      if (found == expected.end()) {
        if (next < expected.size()) {
          tb::compare_record(tb_, tb::kEpochFields, expected[next], image, at);
          std::printf("model record %zu of the run: prompt boundary at sample %llu, posted at sample %llu\n", next,
                      static_cast<unsigned long long>(model.records[next].boundary_sample),
                      static_cast<unsigned long long>(model.records[next].post_sample));
        }
        tb_.error(at + ": not among the model's next records of the run, later records are not compared");
        describe(run, model);
        break;
      }
      size_t index = static_cast<size_t>(found - expected.begin());
      skipped_epochs += index - next;
      next = index + 1;
      epochs++;
      const EpochRecord& record = model.records[index];
      if (record.fields.loss_of_lock) {
        lol_arrived[&run - runs_.data()] = true;
        lol_cycle = std::max(lol_cycle, cycle_at_sample(record.post_sample));
      }
      if (run.stop_sent && record.post_sample >= (run.stop_block + 1) * kSamplesPerBlock)
        tb_.error(at + ": posted at sample " + std::to_string(record.post_sample) +
                  ", after the block the writer was in when the stop was answered (" + std::to_string(run.stop_block) +
                  ")");
    }
    size_t required = 0;
    if (!run.ended_in_stream)
      for (const EpochRecord& record : model.records)
        required += record.post_sample + kSamplesPerBlock <= complete_samples_;
    tb_.check(next + skipped_epochs >= required,
              where + ": " + std::to_string(next) + " records arrived, the model gives " + std::to_string(required));

    std::vector<RecordImage> expected_meas;
    for (const MeasRecord& record : model.meas_records) expected_meas.push_back(msl::model::encode_meas_record(record));
    next = 0;
    for (const RecordImage& image : run.meas) {
      std::string at = where + " latch " + std::to_string(tb::record_bits(image, 0, 32, 16));
      auto found = std::find(expected_meas.begin() + static_cast<long>(std::min(next, expected_meas.size())),
                             expected_meas.end(), image);
      if (found == expected_meas.end()) {
        if (next < expected_meas.size()) tb::compare_record(tb_, tb::kMeasFields, expected_meas[next], image, at);
        tb_.error(at + ": not among the model's next measurement records of the run");
        break;
      }
      size_t index = static_cast<size_t>(found - expected_meas.begin());
      skipped_meas += index - next;
      next = index + 1;
      meas++;
      uint32_t sequence = model.meas_records[index].latch_seq;
      if (latch_records.size() <= sequence) latch_records.resize(sequence + 1);
      latch_records[sequence].push_back(run.channel);
    }
  }
  tb_.check(skipped_epochs <= epoch_drops,
            std::to_string(skipped_epochs) + " epoch records missing, RING_DROPS(0) " + std::to_string(epoch_drops));
  tb_.check(skipped_meas <= meas_drops,
            std::to_string(skipped_meas) + " measurement records missing, RING_DROPS(1) " + std::to_string(meas_drops));

  // Loss of lock of each channel's last run, the only one a start leaves in LOOP_LOL
  uint64_t expected_lol = 0;
  for (const Slot& slot : slots_)
    if (slot.run != kNone && lol_arrived[slot.run]) expected_lol |= uint64_t{1} << slot.channel;
  uint64_t seen_lol = env_.axil.read_ok(MSL_LOOP_LOL_LO) | uint64_t{env_.axil.read_ok(MSL_LOOP_LOL_HI)} << 32;
  if (!skipped_epochs)
    tb_.check(seen_lol == expected_lol,
              "LOOP_LOL " + tb::hex(seen_lol, 16) + ", expected " + tb::hex(expected_lol, 16));
  if (lol_cycle) expect_irq(MSL_IRQ_LOSS_OF_LOCK_SHIFT, lol_cycle, "loss of lock");

  // Last completed latch: advanced once the writer was 67,584 samples past it, with every record it started
  std::vector<msl::model::RateSwitch> all;
  for (const Switch& change : switches_) all.push_back(change.constants);
  msl::model::MeasConfig latches = msl::model::convert_latches(meas_, all);
  uint64_t index = env_.sample_index();
  uint32_t status = env_.axil.read_ok(MSL_MEAS_STATUS);
  uint32_t sequence = status & MSL_MEAS_STATUS_SEQ_MASK;
  uint64_t last = 0;
  while (msl::model::latch_sample(latches, last + 1) + msl::model::kLatchAdvanceSamples <= index) last++;
  tb_.check(msl::model::latch_sample(latches, 0) + msl::model::kLatchAdvanceSamples <= index,
            "no latch completed in the stream");
  tb_.check(sequence == (last & 0xFFFF), "MEAS_STATUS " + tb::hex(status) + ", expected latch " + std::to_string(last));
  size_t written = last < latch_records.size() ? latch_records[last].size() : 0;
  if (!meas_drops && !skipped_meas)
    tb_.check((status & MSL_MEAS_STATUS_COUNT_MASK) >> MSL_MEAS_STATUS_COUNT_SHIFT == written,
              "MEAS_STATUS " + tb::hex(status) + ", " + std::to_string(written) + " records of latch " +
                  std::to_string(last) + " on ring 1");
  std::printf(
      "%zu runs (%d handed off), %llu epoch and %llu measurement records compared, %llu and %llu missing, "
      "drops %u and %u\n",
      runs_.size(), handoffs_, static_cast<unsigned long long>(epochs), static_cast<unsigned long long>(meas),
      static_cast<unsigned long long>(skipped_epochs), static_cast<unsigned long long>(skipped_meas), epoch_drops,
      meas_drops);
}

void Stress::finish() {
  // Drain the stream, then stop every channel and let the rings settle
  uint64_t drain = 64 * tb_.fe_clock().period_ps / tb_.core_clock().period_ps + 64;
  env_.memory.set_backpressure(0.7, 0.7, 0.7);
  env_.axil.set_ready_probability(0.8);
  tb_.run_core_cycles(drain);
  uint64_t end = tb_.core_cycles() + kSearchTimeout;
  while (search_.busy) {
    if (tb_.core_cycles() > end) tb_.fail("acquisition search never ended");
    tb_.run_core_cycles(2000);
    service_search();
    poll_rings();
  }
  for (int pass = 0; pass < 20; pass++) {
    tb_.run_core_cycles(2000);
    poll_rings();
  }
  for (Slot& slot : slots_)
    if (slot.state == SlotState::kActive) stop_channel(slot);
  end = tb_.core_cycles() + idle_timeout_ + kSettleCycles + 4000;
  while (tb_.core_cycles() < end) {
    tb_.run_core_cycles(2000);
    poll_rings();
    service_stops();
    if (std::all_of(slots_.begin(), slots_.end(),
                    [](const Slot& slot) { return slot.state == SlotState::kIdle && !slot.epoch_pending; }))
      break;
  }
  for (const Slot& slot : slots_)
    tb_.check(slot.state == SlotState::kIdle && !slot.epoch_pending, name(slot) + " did not settle at the end");
  for (unsigned ring = 0; ring < 2; ring++) {
    uint32_t status = env_.axil.read_ok(MSL_RING_STATUS(ring)) & ~MSL_RING_STATUS_BUSY_MASK;
    tb_.check(status == 0, "RING_STATUS(" + std::to_string(ring) + ") " + tb::hex(status));
  }
  uint32_t lost = env_.axil.read_ok(MSL_FE_LOST);
  tb_.check(lost == 0, "FE_LOST " + std::to_string(lost));
  uint64_t stopped = env_.axil.read64_ok(MSL_CH_STOPPED_LO);
  tb_.check(stopped == 0, "CH_STOPPED " + tb::hex(stopped, 16));
  uint64_t active = env_.axil.read64_ok(MSL_CH_ACTIVE_LO);
  tb_.check(active == 0, "CH_ACTIVE " + tb::hex(active, 16) + " after every channel stopped");
  compare();

  // Duty cycle: the intervals the model decides, and the blocks spent with the front end off
  if (load_.power) {
    msl::model::DutyPlan plan = duty_plan(switch_constants(false), complete_samples_ / kSamplesPerBlock + 1);
    for (const std::string& text : plan.timing_dependent) tb_.error("duty-cycle decision depends on timing: " + text);
    uint64_t final_block = env_.sample_index() / kSamplesPerBlock;
    uint32_t off_count = env_.axil.read_ok(tests::kPwrOffCount);
    uint32_t on_count = env_.axil.read_ok(tests::kPwrOnCount);
    uint64_t off_expected = plan.off_blocks_between(stats_block_, final_block);
    tb_.check(off_count == off_expected && on_count + off_count == final_block - stats_block_,
              "PWR_ON_COUNT " + std::to_string(on_count) + " PWR_OFF_COUNT " + std::to_string(off_count) +
                  ", expected " + std::to_string(final_block - stats_block_ - off_expected) + " and " +
                  std::to_string(off_expected));
    if (!plan.intervals.empty() && plan.decisions.back().outcome != msl::model::DutyOutcome::kSkipped) {
      const msl::model::SleepInterval& interval = plan.intervals.back();
      uint32_t off_block = env_.axil.read_ok(tests::kPwrOffBlock);
      uint32_t wake_block = env_.axil.read_ok(tests::kPwrWakeBlock);
      tb_.check(off_block == interval.off_block && wake_block == interval.wake_block,
                "PWR_OFF_BLOCK " + std::to_string(off_block) + " PWR_WAKE_BLOCK " + std::to_string(wake_block) +
                    ", the model's last interval " + std::to_string(interval.off_block) + " to " +
                    std::to_string(interval.wake_block));
      expect_irq(MSL_IRQ_WAKE_SHIFT, cycle_at_sample(interval.on_block * kSamplesPerBlock), "last wake");
    }
    uint32_t state = env_.axil.read_ok(tests::kPwrStatus) & 3;
    tb_.check(state == msl::model::kPwrOn, "PWR_STATUS " + std::to_string(state) + " at the end, expected ON");
    std::printf("duty cycle: %u on, %u off and %u wake blocks, %zu off intervals, %u off blocks; %zu rate switches\n",
                duty_.on_blocks, duty_.off_blocks, duty_.wake_blocks, plan.intervals.size(), off_count,
                switches_.size());
    tb_.check(next_switch_ == switches_.size() && next_duty_write_ == duty_writes_.size(),
              "the stream ended before every planned switch and duty-cycle write");
  }
  read_irq("end");

  std::printf(
      "host: %d starts, %d stops, %d refused starts, %d refused and %d taken static writes, %d window reads, "
      "%d CH_TRACK rewrites, %d interrupt acknowledgements, %d DMA stalls\n",
      counts_.starts, counts_.stops, counts_.refused_starts, counts_.refused_writes, counts_.taken_writes,
      counts_.window_reads, counts_.track_rewrites, counts_.acknowledgements, counts_.stalls);
  if (load_.searches)
    std::printf("acquisition: %d searches, %d aborted, %d hand-offs taken, %d refused\n", searches_, aborts_, handoffs_,
                handoff_refusals_);
  tb_.check(counts_.starts >= 8 && counts_.stops >= 4 && (!load_.searches || searches_ >= 2),
            "the seed gives too little load");
  env_.epoch_ring = nullptr;
}

void Stress::run() {
  const char* length = tb_.top()->contextp()->commandArgsPlusMatch("ms=");
  if (length && *length) load_.milliseconds = std::atof(length + 4);
  prepare();
  bring_up();
  for (int count = 0; count < 6; count++) start_channel(slots_[count]);
  env_.fe.load(pins_);
  env_.fe.set_gap_probability(0.05);
  env_.fe.run();
  uint64_t report = 0;
  while (!env_.fe.exhausted()) {
    step();
    if (env_.fe.taken() >= report) {
      tb_.note("sample " + std::to_string(env_.fe.taken()) + ", " + std::to_string(runs_.size()) + " runs");
      std::fflush(stdout);
      report += 1u << 17;
    }
  }
  finish();
}

}  // namespace

// Channel commands, window traffic, searches, DMA backpressure and interrupts at random, every record and readback
// against the model
MSL_TEST(stress_host, 125000, 62500) {
  Load load;
  load.milliseconds = 150.0;
  load.searches = true;
  load.late_starts = true;
  Stress stress(env, load);
  stress.run();
}

// The same host load without searches, across duty-cycle phases and rate switches
MSL_TEST(stress_power, 125000, 31250) {
  Load load;
  load.milliseconds = 160.0;
  load.power = true;
  Stress stress(env, load);
  stress.run();
}
