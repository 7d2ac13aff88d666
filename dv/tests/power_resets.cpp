// Core and front-end resets in an off interval and in WAKE, then restarted channels against the model
#include <cmath>
#include <cstdio>
#include <memory>

#include "loops.h"
#include "power.h"

using tests::mid_block;

namespace {

using msl::model::DutyConfig;
using msl::model::DutyPlan;
using msl::model::kSamplesPerBlock;

constexpr int kChannelCount = 4;
constexpr uint64_t kEnableBlock = 4;
constexpr uint64_t kAfterBlocks = 44;  // blocks streamed after the reset

enum class Domain { kCore, kFrontEnd };
enum class Moment { kOff, kWake };

class ResetCase {
 public:
  ResetCase(tb::Env& env, Domain domain, Moment moment) : env_(env), tb_(env.tb), domain_(domain), moment_(moment) {
    name_ = std::string(domain == Domain::kCore ? "core" : "front-end") + " reset " +
            (moment == Moment::kOff ? "in OFF" : "in WAKE");
    config_.on_blocks = 10;
    config_.off_blocks = 6;
    config_.wake_blocks = 2;
    config_.guard = 65536;
    synth_.format = msl::synth::Format::kComplex2;
    synth_.sample_rate_hz = 8e6;
    synth_.seed = tb_.options().seed + 430 + static_cast<uint64_t>(domain) * 2 + static_cast<uint64_t>(moment);
    for (int prn : {3, 9, 16, 28})
      synth_.satellites.push_back(tests::loop_satellite(prn, 111.0 * prn + 0.3, 260.0 * prn - 3500.0, 46.0, 0.05 * prn));
    tests::LoopGains gains;
    gains.kf = 12.0;
    gains.handoff_start_ms = 40;
    gains.handoff_wake_ms = 20;
    registers_.profiles.fill(gains.profile());
  }

  void run();

 private:
  std::vector<tb::ChannelSetup> channels(uint64_t start_block) const {
    std::vector<tb::ChannelSetup> setups;
    for (int index = 0; index < kChannelCount; index++)
      setups.push_back(tests::closed_channel(7 + 13 * index, synth_, synth_.satellites[index], start_block,
                                             7, 0.03 * index, 4.0 * index - 6.0));
    return setups;
  }

  // Channel setups are made for the synthesized time line, so a later segment is aimed at its own first pin
  std::vector<tb::ChannelSetup> channels_at(uint64_t start_block, uint64_t pin_of_block) const {
    msl::synth::Config shifted = synth_;
    for (msl::synth::Satellite& satellite : shifted.satellites) {
      double samples = static_cast<double>(pin_of_block) - static_cast<double>(start_block * kSamplesPerBlock);
      satellite.code_phase_chips += samples * msl::synth::kChipRate * (1 + satellite.doppler_hz / msl::synth::kL1Hz) /
                                    synth_.sample_rate_hz;
      satellite.code_phase_chips = std::fmod(satellite.code_phase_chips, 1023.0);
      if (satellite.code_phase_chips < 0) satellite.code_phase_chips += 1023.0;
    }
    std::vector<tb::ChannelSetup> setups;
    for (int index = 0; index < kChannelCount; index++)
      setups.push_back(tests::closed_channel(7 + 13 * index, shifted, shifted.satellites[index], start_block, 7,
                                             0.03 * index, 4.0 * index - 6.0));
    return setups;
  }

  void configure() {
    env_.clear_status();
    env_.axil.write_ok(MSL_FE_RATE_K, msl::model::fe_rate_k_from_rate(synth_.sample_rate_hz));
    env_.axil.write_ok(MSL_FE_CFG, MSL_FE_FORMAT_COMPLEX2 | MSL_FE_CFG_FE_ENABLE_MASK);
    tests::write_loop_registers(env_, registers_);
    tests::write_duty_config(env_, config_);
    env_.axil.write_ok(MSL_IRQ_ENABLE, tests::kIrqWake);
  }

  void expect(const msl::model::Result& result, tb::RecordChecker& checker, uint64_t complete, size_t first_run) {
    for (size_t run = first_run; run < result.channels.size(); run++)
      for (const msl::model::EpochRecord& record : result.channels[run].records)
        checker.expect(result.channels[run].channel, msl::model::encode_epoch_record(record),
                       record.post_sample + kSamplesPerBlock <= complete);
  }

  void stream_to(uint64_t position, tb::RingReader& ring) {
    env_.fe.run_to(position);
    while (env_.fe.taken() < position) env_.run_polling(2000, {&ring});
    env_.run_polling(8000, {&ring});
  }

  void drain(tb::RingReader& ring, tb::RecordChecker& checker) {
    uint64_t timeout = tb_.core_cycles() + 100000;
    while (!checker.all_required_seen() && tb_.core_cycles() < timeout) env_.run_polling(2000, {&ring});
  }

  void reset_and_access();

  tb::Env& env_;
  tb::Tb& tb_;
  Domain domain_;
  Moment moment_;
  std::string name_;
  DutyConfig config_;
  msl::synth::Config synth_;
  msl::model::LoopRegisters registers_;
};

// Asserts the reset, and on release issues an access that the block sees in its first cycle out of reset
void ResetCase::reset_and_access() {
  if (domain_ == Domain::kCore) {
    tb_.set_core_reset(true);
    tb_.run_core_cycles(3);
    tb_.set_core_reset(false);
    env_.axil.issue_read(tests::kPwrCtrl);
    const tb::AxilAccess& access = env_.axil.wait();
    tb_.check(access.response == 0 && access.read_data == 0,
              name_ + ": PWR_CTRL read in the first cycle after the reset answered " + std::to_string(access.response) +
                  " with " + tb::hex(access.read_data));
  } else {
    tb_.set_fe_reset(true);
    tb_.run_fe_cycles(3);
    tb_.set_fe_reset(false);
    env_.axil.issue_read(tests::kPwrCtrl);
    const tb::AxilAccess& access = env_.axil.wait();
    tb_.check(access.response == 0 && access.read_data == tests::kDutyEnable,
              name_ + ": PWR_CTRL read in the first cycle after the reset answered " + std::to_string(access.response) +
                  " with " + tb::hex(access.read_data));
  }
  env_.wait_fifo_ready();
}

void ResetCase::run() {
  std::printf("%s\n", name_.c_str());
  const uint64_t total_blocks = 110;
  std::vector<msl::model::PinSample> pins =
      tb::pins_from(msl::synth::synthesize(synth_, total_blocks * kSamplesPerBlock));
  DutyPlan before = msl::model::plan_duty(config_, {{kEnableBlock, true}}, msl::model::MeasConfig{}, 60);
  const msl::model::SleepInterval interval = before.intervals.at(0);

  // Where the stream stops for the reset: mid-OFF, or at the first words of block Bon so that the writer
  // reaches Bon and the testbench can watch fe_enable_o rise
  const uint64_t pause = moment_ == Moment::kOff ? mid_block(interval.off_block + 3)
                                                 : interval.on_block * kSamplesPerBlock + 64;

  msl::model::GlobalConfig global;
  global.fe_cfg = MSL_FE_FORMAT_COMPLEX2 | MSL_FE_CFG_FE_ENABLE_MASK;
  global.fe_rate_k = msl::model::fe_rate_k_from_rate(synth_.sample_rate_hz);

  // Segment one on the design
  env_.bring_up();
  configure();
  auto ring = std::make_unique<tb::RingReader>(tb_, env_.axil, env_.memory, MSL_RING_EPOCH);
  ring->configure(0x31'0000'0000ull, 8);
  auto checker = std::make_unique<tb::RecordChecker>(tb_, "epoch", tb::kEpochFields, 8);
  ring->on_record = [&checker](const msl::model::RecordImage& image) { checker->seen(image); };

  msl::model::Scenario first;
  first.global = global;
  first.sleeps = before.intervals;
  for (const tb::ChannelSetup& setup : channels(2)) first.runs.push_back(env_.channel_run(setup));
  {
    msl::model::FixedLoops loops(registers_, global.fe_rate_k);
    first.loop = loops.hook();
    msl::model::FrontEnd upto(global);
    upto.push(pins.data(), mid_block(interval.off_block + 2));
    upto.flush();
    msl::model::Result result = msl::model::run(first, upto);
    expect(result, *checker, interval.off_block * kSamplesPerBlock, 0);
  }
  for (const tb::ChannelSetup& setup : channels(2)) {
    uint32_t status = env_.start_channel(setup);
    tb_.check(!(status & MSL_CH_STATUS_REFUSED_MASK), name_ + ": start refused " + tb::hex(status));
  }
  env_.fe.load(pins);
  env_.fe.set_gap_probability(0.05);
  stream_to(mid_block(kEnableBlock), *ring);
  env_.axil.write_ok(tests::kPwrCtrl, tests::kDutyEnable);
  stream_to(mid_block(interval.off_block + 2), *ring);
  drain(*ring, *checker);
  checker->finish();
  uint32_t state = env_.axil.read_ok(tests::kPwrStatus);
  tb_.check(state == msl::model::kPwrOff, name_ + ": PWR_STATUS before the reset " + tb::hex(state));

  if (moment_ == Moment::kOff) {
    stream_to(pause, *ring);
  } else {
    // WAKE follows fe_enable_o by WakeCycles, and the propagation of every channel takes longer than that,
    // so a reset six cycles after the rise falls in WAKE
    env_.fe.run_to(pause);
    uint64_t limit = tb_.core_cycles() + 400000;
    while (!tb_.top()->fe_enable_o) {
      if (tb_.core_cycles() > limit) tb_.fail(name_ + ": fe_enable_o never rose at Bon");
      tb_.run_core_cycles(1);
    }
    tb_.run_core_cycles(6);
  }
  const uint64_t matched_before = checker->matched();
  env_.fe.pause();
  reset_and_access();

  // Segment two starts with the first pin that the driver had not given before the reset
  const uint64_t resume = env_.fe.taken();
  msl::model::FrontEnd front_end(global);
  front_end.push(pins.data(), resume);
  front_end.clear();
  std::vector<msl::model::PinSample> rest(pins.begin() + static_cast<long>(resume), pins.end());
  uint64_t start_block = 0;
  msl::model::Scenario second;
  second.global = global;
  size_t first_new_run = 0;
  uint64_t origin = 0;  // sample index of pin `resume`
  if (domain_ == Domain::kCore) {
    // Everything starts afresh on a new time line whose sample 0 is pin `resume`
    uint32_t control = env_.axil.read_ok(tests::kPwrCtrl);
    uint32_t status = env_.axil.read_ok(tests::kPwrStatus);
    uint32_t off_count = env_.axil.read_ok(tests::kPwrOffCount);
    tb_.check(control == 0 && status == msl::model::kPwrOn && off_count == 0,
              name_ + ": PWR_CTRL " + tb::hex(control) + " PWR_STATUS " + tb::hex(status) + " PWR_OFF_COUNT " +
                  std::to_string(off_count) + " after the core reset");
    tb_.check(tb_.top()->fe_enable_o == 0, name_ + ": fe_enable_o high with FE_CFG at its reset value");
    configure();
    ring = std::make_unique<tb::RingReader>(tb_, env_.axil, env_.memory, MSL_RING_EPOCH);
    ring->configure(0x32'0000'0000ull, 8);
    start_block = 2;
  } else {
    // The stream break stopped every channel, sleeping ones included, and the sequencer runs on
    uint32_t fe_status = env_.axil.read_ok(MSL_FE_STATUS);
    tb_.check(fe_status & MSL_FE_STATUS_STREAM_BREAK_MASK, name_ + ": no stream break, FE_STATUS " + tb::hex(fe_status));
    for (const tb::ChannelSetup& setup : channels(2)) {
      uint32_t status = env_.channel_status(setup.channel);
      uint32_t expected = MSL_CH_STATE_IDLE | msl::model::kCauseStreamBreak << MSL_CH_STATUS_CAUSE_SHIFT;
      tb_.check((status & (MSL_CH_STATUS_STATE_MASK | MSL_CH_STATUS_CAUSE_MASK)) == expected,
                name_ + ": channel " + std::to_string(setup.channel) + " CH_STATUS " + tb::hex(status));
    }
    uint64_t index = env_.sample_index();
    tb_.check(index == front_end.next_sample_index(), name_ + ": SAMPLE_INDEX " + std::to_string(index) +
                                                          " after the clear, model " +
                                                          std::to_string(front_end.next_sample_index()));
    env_.clear_status();
    origin = front_end.next_sample_index();
    start_block = origin / kSamplesPerBlock + 2;
    second = first;
    first_new_run = second.runs.size();
  }

  // Restarted channels with the writer at the new origin
  std::vector<tb::ChannelSetup> restarts = channels_at(start_block, resume + start_block * kSamplesPerBlock - origin);
  DutyPlan after = msl::model::plan_duty(config_, {{kEnableBlock, true}}, msl::model::MeasConfig{},
                                         start_block + kAfterBlocks + 8);
  tests::print_plan(after);
  second.sleeps = after.intervals;
  checker = std::make_unique<tb::RecordChecker>(tb_, "epoch", tb::kEpochFields, 8);
  ring->on_record = [&checker](const msl::model::RecordImage& image) { checker->seen(image); };
  for (const tb::ChannelSetup& setup : restarts) {
    msl::model::ChannelRun run = env_.channel_run(setup);
    if (domain_ == Domain::kFrontEnd) {
      run.start_index = origin;
      run.clears_before_start = 1;
    }
    second.runs.push_back(run);
  }
  const uint64_t end_sample = (start_block + kAfterBlocks) * kSamplesPerBlock;
  const uint64_t end_pin = resume + end_sample - origin;
  {
    msl::model::FixedLoops loops(registers_, global.fe_rate_k);
    second.loop = loops.hook();
    msl::model::FrontEnd upto(global);
    if (domain_ == Domain::kCore) {
      upto.push(rest.data(), end_pin - resume);
    } else {
      upto.push(pins.data(), resume);
      upto.clear();
      upto.push(rest.data(), end_pin - resume);
    }
    upto.flush();
    msl::model::Result result = msl::model::run(second, upto);
    expect(result, *checker, end_sample - kSamplesPerBlock, first_new_run);
    size_t records = 0;
    for (size_t run = first_new_run; run < result.channels.size(); run++) records += result.channels[run].records.size();
    tb_.check(records >= 2 * kChannelCount, name_ + ": model gives too few records after the restart");
    bool later = false;
    for (const msl::model::SleepInterval& sleep : after.intervals)
      later |= sleep.wake_block >= start_block && sleep.wake_block + 6 < start_block + kAfterBlocks;
    tb_.check(later, name_ + ": no off interval after the restart in the model");
  }
  for (const tb::ChannelSetup& setup : restarts) {
    uint32_t status = env_.start_channel(setup);
    tb_.check(!(status & MSL_CH_STATUS_REFUSED_MASK), name_ + ": restart refused " + tb::hex(status));
  }
  if (domain_ == Domain::kCore) {
    env_.fe.load(rest);
    stream_to(mid_block(kEnableBlock), *ring);
    env_.axil.write_ok(tests::kPwrCtrl, tests::kDutyEnable);
    env_.fe.run_to(end_pin - resume);
  } else {
    env_.fe.run_to(end_pin);
  }
  uint64_t target = domain_ == Domain::kCore ? end_pin - resume : end_pin;
  while (env_.fe.taken() < target) env_.run_polling(2000, {ring.get()});
  drain(*ring, *checker);
  checker->finish();
  uint32_t irq = env_.axil.read_ok(MSL_IRQ_STATUS);
  tb_.check(irq & tests::kIrqWake, name_ + ": no WAKE after the restart, IRQ_STATUS " + tb::hex(irq));
  tb_.check(!(irq & MSL_IRQ_CHAN_STOP_MASK) || domain_ == Domain::kFrontEnd, name_ + ": CHAN_STOP " + tb::hex(irq));
  std::printf("%s: %llu records before the reset and %llu after it matched\n", name_.c_str(),
              static_cast<unsigned long long>(matched_before), static_cast<unsigned long long>(checker->matched()));
  for (const tb::ChannelSetup& setup : restarts) env_.stop_channel(setup.channel);
  env_.run_polling(20000, {ring.get()});
  env_.fe.load({});
}

}  // namespace

// Each reset alone, in an off interval and in WAKE, with an access in the first cycle after it
MSL_TEST(duty_resets, 125000, 31250) {
  for (Domain domain : {Domain::kCore, Domain::kFrontEnd}) {
    for (Moment moment : {Moment::kOff, Moment::kWake}) {
      ResetCase(env, domain, moment).run();
      if (env.tb.error_count()) break;
    }
  }
}
