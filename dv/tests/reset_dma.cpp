// Core reset with DMA bursts still in flight, then the rings and channels programmed afresh
#include <memory>

#include "track.h"

namespace {

using msl::model::kSamplesPerBlock;
using msl::model::RecordImage;

constexpr unsigned kRingSizeLog2 = 8;
constexpr uint64_t kSegmentSamples = 8000 * 4;

// Counts the write channels on the pins and can stall W a few beats into a burst
class BusHold : public tb::Agent {
 public:
  explicit BusHold(tb::Tb& tb) { tb.add_core_agent(this); }

  bool hold_w = false;
  unsigned beats_before_hold = 3;
  uint64_t aw_accepted = 0;
  uint64_t w_bursts = 0;
  uint64_t b_accepted = 0;
  unsigned beat = 0;

  bool bursts_in_flight() const { return aw_accepted > w_bursts && w_bursts >= b_accepted + 2; }
  bool responses_waiting() const { return w_bursts >= b_accepted + 2; }

  void before_edge(tb::Tb& tb) override {
    Vmsl_top* top = tb.pins();
    if (tb.core_in_reset()) {
      aw_accepted = w_bursts = b_accepted = 0;
      beat = 0;
      return;
    }
    if (top->m_axi_awvalid_o && top->m_axi_awready_i) aw_accepted++;
    if (top->m_axi_wvalid_o && top->m_axi_wready_i) {
      beat++;
      if (top->m_axi_wlast_o) {
        w_bursts++;
        beat = 0;
      }
    }
    if (top->m_axi_bvalid_i && top->m_axi_bready_o) b_accepted++;
  }

  // Runs after the memory model has driven its ready, so it can only take ready away
  void after_edge(tb::Tb& tb) override {
    if (hold_w && beat >= beats_before_hold) tb.pins()->m_axi_wready_i = 0;
  }
};

class DmaResetBench {
 public:
  explicit DmaResetBench(tb::Env& env) : env_(env), tb_(env.tb), hold_(env.tb) {}

  void prepare();
  void bring_up();
  void reset_with_bursts(uint64_t length_ps);
  void finish();
  uint64_t matched() const { return matched_; }

 private:
  void configure_and_start();
  void decorate_registers();
  void check_reset_values(const std::string& where, uint64_t release_cycle);
  void check_ring_bursts(const std::string& where);
  void stream_until(uint64_t position);
  void pause_and_drain();
  void begin_segment();
  void push_to(uint64_t position);
  void evaluate(const std::string& name, uint64_t required_end);

  tb::Env& env_;
  tb::Tb& tb_;
  BusHold hold_;
  msl::synth::Config synth_;
  std::vector<msl::model::PinSample> pins_;
  msl::model::GlobalConfig global_;
  std::vector<int> channels_ = {0, 21, 38, 62};

  std::unique_ptr<msl::model::FrontEnd> front_end_;
  uint64_t piece_start_ = 0;
  uint64_t pushed_ = 0;
  uint32_t lost_base_ = 0;
  std::vector<tb::ChannelSetup> setups_;
  std::vector<tb::AxiBurst> bursts_;  // epoch-ring bursts answered in this segment
  bool collecting_ = true;
  int segment_ = 0;
  uint64_t ring_base_ = 0x44'0000'0000ull;
  uint64_t matched_ = 0;
};

void DmaResetBench::prepare() {
  synth_.format = msl::synth::Format::kComplex2;
  synth_.sample_rate_hz = 8e6;
  synth_.seed = tb_.options().seed + 5;
  for (int prn : {4, 12, 23, 32}) {
    msl::synth::Satellite satellite;
    satellite.prn = prn;
    satellite.code_phase_chips = 29.5 * prn + 3.25;
    satellite.doppler_hz = 170.0 * prn - 2500.0;
    satellite.cn0_dbhz = 49.0;
    satellite.data_seed = static_cast<uint64_t>(prn);
    synth_.satellites.push_back(satellite);
  }
  msl::synth::Output output = msl::synth::synthesize(synth_, 4 * kSegmentSamples + 40000);
  pins_ = tb::pins_from(output);
  global_.fe_cfg = MSL_FE_FORMAT_COMPLEX2 | MSL_FE_CFG_FE_ENABLE_MASK;
  global_.fe_rate_k = msl::model::fe_rate_k_from_rate(synth_.sample_rate_hz);

  // Bursts are taken from the bus as they complete, because the host never sees the abandoned ones
  env_.memory.on_complete = [this](const tb::AxiBurst& burst) {
    if (collecting_ && burst.id == MSL_RING_EPOCH) bursts_.push_back(burst);
  };
  env_.memory.set_backpressure(0.6, 0.7, 0.5);
  env_.fe.load(pins_);
  env_.fe.set_gap_probability(0.1);
  env_.fe.run_to(0);
}

void DmaResetBench::bring_up() {
  env_.bring_up();
  env_.clear_status();
  lost_base_ = env_.axil.read_ok(MSL_FE_LOST);
  begin_segment();
  configure_and_start();
}

// Host

void DmaResetBench::configure_and_start() {
  uint32_t written = env_.axil.read_ok(MSL_RING_WRITE_INDEX(MSL_RING_EPOCH));
  uint32_t read = env_.axil.read_ok(MSL_RING_READ_INDEX(MSL_RING_EPOCH));
  tb_.check(written == 0 && read == 0, "segment " + std::to_string(segment_) + ": ring 0 indices " +
                                           std::to_string(written) + "/" + std::to_string(read) + " before programming");
  env_.axil.write_ok(MSL_FE_RATE_K, global_.fe_rate_k);
  env_.axil.write_ok(MSL_FE_CFG, global_.fe_cfg);
  env_.axil.write_ok(MSL_RING_BASE_LO(MSL_RING_EPOCH), static_cast<uint32_t>(ring_base_));
  env_.axil.write_ok(MSL_RING_BASE_HI(MSL_RING_EPOCH), static_cast<uint32_t>(ring_base_ >> 32));
  env_.axil.write_ok(MSL_RING_CFG(MSL_RING_EPOCH), MSL_RING_CFG_ENABLE_MASK | kRingSizeLog2 << MSL_RING_CFG_SIZE_LOG2_SHIFT);

  // Satellites moved so that sample index 0 of this segment sees pin piece_start_
  double offset = static_cast<double>(piece_start_);
  for (size_t index = 0; index < channels_.size(); index++) {
    msl::synth::Satellite aimed = synth_.satellites[index];
    double chips_per_sample = msl::synth::kChipRate * (1.0 + aimed.doppler_hz / msl::synth::kL1Hz) / synth_.sample_rate_hz;
    aimed.code_phase_chips = std::fmod(aimed.code_phase_chips + chips_per_sample * offset, 1023.0);
    tb::ChannelSetup setup = tests::channel_for(channels_[index], synth_, aimed, 1 + index,
                                                static_cast<uint32_t>(3 * index + segment_) % 8);
    uint32_t status = env_.start_channel(setup);
    tb_.check((status & MSL_CH_STATUS_REFUSED_MASK) == 0 &&
                  (status & MSL_CH_STATUS_GEN_MASK) >> MSL_CH_STATUS_GEN_SHIFT == 1,
              "segment " + std::to_string(segment_) + " channel " + std::to_string(setup.channel) +
                  " start gave CH_STATUS " + tb::hex(status) + ", expected generation 1");
    setups_.push_back(setup);
  }
}

// Every register the reset must restore is given a value that differs from its reset value
void DmaResetBench::decorate_registers() {
  env_.axil.write_ok(MSL_FE_BLANK, 0x2A07);
  env_.axil.write_ok(MSL_FE_STALL_LIMIT, 60000);
  env_.axil.write_ok(MSL_AGC_WINDOW, 100);
  env_.axil.write_ok(MSL_MEAS_PERIOD_INT, 200000);
  env_.axil.write_ok(MSL_MEAS_PERIOD_FRAC, 0x1234);
  env_.axil.write_ok(MSL_MEAS_FIRST_LO, 0x00123400);
  env_.axil.write_ok(MSL_MEAS_FIRST_HI, 7);
  env_.axil.write_ok(MSL_RING_BASE_LO(MSL_RING_MEAS), 0x5500'0040u);
  env_.axil.write_ok(MSL_RING_BASE_HI(MSL_RING_MEAS), 0x55);
  env_.axil.write_ok(MSL_RING_CFG(MSL_RING_MEAS), MSL_RING_CFG_ENABLE_MASK | 4u << MSL_RING_CFG_SIZE_LOG2_SHIFT);
  env_.axil.write_ok(MSL_RING_BASE_LO(MSL_RING_NAV), 0x6600'0080u);
  env_.axil.write_ok(MSL_RING_BASE_HI(MSL_RING_NAV), 0x66);
  env_.axil.write_ok(MSL_RING_CFG(MSL_RING_NAV), 3u << MSL_RING_CFG_SIZE_LOG2_SHIFT);
  env_.axil.write_ok(MSL_RING_READ_INDEX(MSL_RING_NAV), 5);
  env_.axil.write_ok(MSL_IRQ_ENABLE, MSL_IRQ_MASK);
}

void DmaResetBench::stream_until(uint64_t position) {
  env_.fe.run();
  while (env_.fe.taken() + 400 < position) tb_.run_core_cycles(4000);
  while (env_.fe.taken() < position) tb_.step();
}

void DmaResetBench::pause_and_drain() {
  env_.fe.pause();
  tb_.run_fe_cycles(2);
  tb_.run_core_cycles(20000);
  push_to(env_.fe.taken());
}

// Each answered burst of the segment went to the next ring slot from slot 0
void DmaResetBench::check_ring_bursts(const std::string& where) {
  for (size_t index = 0; index < bursts_.size(); index++) {
    uint64_t wanted = ring_base_ + 64 * (index % (1u << kRingSizeLog2));
    if (bursts_[index].address != wanted) {
      tb_.error(where + ": epoch burst " + std::to_string(index) + " went to " + tb::hex(bursts_[index].address, 10) +
                ", expected " + tb::hex(wanted, 10));
      break;
    }
    tb_.check(bursts_[index].response == MSL_RESP_OKAY, where + ": burst answered " + std::to_string(bursts_[index].response));
  }
}

void DmaResetBench::check_reset_values(const std::string& where, uint64_t release_cycle) {
  struct Expect {
    uint32_t address;
    uint32_t value;
    const char* name;
  };
  std::vector<Expect> values = {
      {MSL_ID, MSL_ID_RESET, "ID"},
      {MSL_VERSION, MSL_VERSION_RESET, "VERSION"},
      {MSL_FE_CFG, 0, "FE_CFG"},
      {MSL_FE_BLANK, 0, "FE_BLANK"},
      {MSL_FE_RATE_K, MSL_FE_RATE_K_RESET, "FE_RATE_K"},
      {MSL_FE_STALL_LIMIT, 0, "FE_STALL_LIMIT"},
      {MSL_FE_STATUS, 0, "FE_STATUS"},
      {MSL_SAMPLE_INDEX_LO, 0, "SAMPLE_INDEX_LO"},
      {MSL_SAMPLE_INDEX_HI, 0, "SAMPLE_INDEX_HI"},
      {MSL_AGC_WINDOW, 0, "AGC_WINDOW"},
      {MSL_AGC_SEQ, 0, "AGC_SEQ"},
      {MSL_AGC_I_MAG, 0, "AGC_I_MAG"},
      {MSL_AGC_Q_MAG, 0, "AGC_Q_MAG"},
      {MSL_AGC_I_NEG, 0, "AGC_I_NEG"},
      {MSL_AGC_Q_NEG, 0, "AGC_Q_NEG"},
      {MSL_AGC_BLANKED, 0, "AGC_BLANKED"},
      {MSL_CODE_LFSR, MSL_CODE_LFSR_RESET, "CODE_LFSR"},
      {MSL_CODE_LENGTH, MSL_CODE_LENGTH_RESET, "CODE_LENGTH"},
      {MSL_MEAS_CTRL, 0, "MEAS_CTRL"},
      {MSL_MEAS_PERIOD_INT, MSL_MEAS_PERIOD_INT_RESET, "MEAS_PERIOD_INT"},
      {MSL_MEAS_PERIOD_FRAC, 0, "MEAS_PERIOD_FRAC"},
      {MSL_MEAS_FIRST_LO, 0, "MEAS_FIRST_LO"},
      {MSL_MEAS_FIRST_HI, 0, "MEAS_FIRST_HI"},
      {MSL_MEAS_STATUS, 0, "MEAS_STATUS"},
      {MSL_MEAS_NEXT_LO, 0, "MEAS_NEXT_LO"},
      {MSL_MEAS_NEXT_HI, 0, "MEAS_NEXT_HI"},
      {MSL_IRQ_STATUS, 0, "IRQ_STATUS"},
      {MSL_CH_ACTIVE_LO, 0, "CH_ACTIVE_LO"},
      {MSL_CH_ACTIVE_HI, 0, "CH_ACTIVE_HI"},
      {MSL_CH_STOPPED_LO, 0, "CH_STOPPED_LO"},
      {MSL_CH_STOPPED_HI, 0, "CH_STOPPED_HI"},
  };
  for (unsigned ring = 0; ring < MSL_NUM_RINGS; ring++) {
    values.push_back({MSL_RING_BASE_LO(ring), 0, "RING_BASE_LO"});
    values.push_back({MSL_RING_BASE_HI(ring), 0, "RING_BASE_HI"});
    values.push_back({MSL_RING_CFG(ring), 0, "RING_CFG"});
    values.push_back({MSL_RING_WRITE_INDEX(ring), 0, "RING_WRITE_INDEX"});
    values.push_back({MSL_RING_READ_INDEX(ring), 0, "RING_READ_INDEX"});
    values.push_back({MSL_RING_DROPS(ring), 0, "RING_DROPS"});
    values.push_back({MSL_RING_STATUS(ring), 0, "RING_STATUS"});
  }
  for (const Expect& value : values) {
    uint32_t seen = env_.axil.read_ok(value.address);
    tb_.check(seen == value.value, where + ": " + value.name + " at " + tb::hex(value.address, 4) + " reads " +
                                       tb::hex(seen) + ", reset value " + tb::hex(value.value));
  }
  for (int channel : channels_) {
    uint32_t status = env_.channel_status(channel);
    tb_.check(status == 0, where + ": channel " + std::to_string(channel) + " CH_STATUS " + tb::hex(status));
  }

  // The cycle counter restarted with the reset
  uint64_t cycles = env_.axil.read64_ok(MSL_CYCLES_LO);
  uint64_t since = tb_.core_cycles() - release_cycle;
  tb_.check(cycles > 0 && cycles <= since, where + ": CYCLES " + std::to_string(cycles) + " with " +
                                               std::to_string(since) + " core cycles since the release");
}

// Model

void DmaResetBench::begin_segment() {
  segment_++;
  front_end_ = std::make_unique<msl::model::FrontEnd>(global_);
  piece_start_ = env_.fe.taken();
  pushed_ = piece_start_;
  setups_.clear();
  bursts_.clear();
  collecting_ = true;
}

void DmaResetBench::push_to(uint64_t position) {
  if (position > pushed_) front_end_->push(&pins_[pushed_], position - pushed_);
  pushed_ = position;
}

// Records answered OKAY in this segment against the model; records ending by required_end must be there
void DmaResetBench::evaluate(const std::string& name, uint64_t required_end) {
  msl::model::Scenario scenario;
  scenario.global = global_;
  for (const tb::ChannelSetup& setup : setups_) scenario.runs.push_back(env_.channel_run(setup));
  msl::model::Result result = msl::model::run(scenario, *front_end_);

  std::string label = "segment " + std::to_string(segment_) + " epoch";
  tb::RecordChecker checker(tb_, label.c_str(), tb::kEpochFields, 8);
  checker.allow_missing = true;
  size_t required = 0;
  for (const msl::model::ChannelResult& channel : result.channels) {
    tb_.check(!channel.refused, name + ": model refuses channel " + std::to_string(channel.channel));
    for (const msl::model::EpochRecord& record : channel.records) {
      uint64_t block_end = (record.post_sample / kSamplesPerBlock + 1) * kSamplesPerBlock;
      bool needed = block_end <= required_end;
      required += needed;
      checker.expect(channel.channel, msl::model::encode_epoch_record(record), needed);
    }
  }
  size_t okay = 0;
  for (const tb::AxiBurst& burst : bursts_) {
    if (burst.response != MSL_RESP_OKAY) continue;
    checker.seen(tb::image_from_beats(burst.data));
    okay++;
  }
  checker.finish();
  std::printf("%s: %llu of %zu epoch records matched, %zu required\n", name.c_str(),
              static_cast<unsigned long long>(checker.matched()), okay, required);
  tb_.check(checker.matched() >= channels_.size(), name + ": too few records matched to mean anything");
  matched_ += checker.matched();
}

// Reset with bursts in flight

void DmaResetBench::reset_with_bursts(uint64_t length_ps) {
  std::string where = "core reset of " + std::to_string(length_ps) + " ps";
  std::printf("%s at core cycle %llu\n", where.c_str(), static_cast<unsigned long long>(tb_.core_cycles()));
  decorate_registers();
  stream_until(env_.fe.taken() + kSegmentSamples);

  // Hold B until two bursts wait for their response, then stall W three beats into the next burst
  env_.memory.set_backpressure(1.0, 1.0, 0.0);
  uint64_t end = tb_.core_cycles() + 400000;
  while (!hold_.responses_waiting() || hold_.beat > 0) {
    if (tb_.core_cycles() > end) tb_.fail(where + ": no burst waits for its response");
    tb_.step();
  }
  hold_.hold_w = true;
  while (!(hold_.bursts_in_flight() && hold_.beat >= hold_.beats_before_hold && tb_.top()->m_axi_wvalid_o)) {
    if (tb_.core_cycles() > end)
      tb_.fail(where + ": bursts never piled up behind the held B and W channels (AW " +
               std::to_string(hold_.aw_accepted) + ", W bursts " + std::to_string(hold_.w_bursts) + ", B " +
               std::to_string(hold_.b_accepted) + ", beat " + std::to_string(hold_.beat) + ", wvalid " +
               std::to_string(tb_.top()->m_axi_wvalid_o) + ")");
    tb_.step();
  }
  tb_.run_core_cycles(tb_.rng().range(1, 40));
  uint32_t written = env_.axil.read_ok(MSL_RING_WRITE_INDEX(MSL_RING_EPOCH));
  tb_.check(written == bursts_.size(), where + ": RING_WRITE_INDEX " + std::to_string(written) + " with " +
                                           std::to_string(bursts_.size()) + " OKAY responses");
  check_ring_bursts(where);
  std::printf("%s: %llu AW, %llu W bursts, %llu B, %u beats of the stalled burst at core cycle %llu\n", where.c_str(),
              static_cast<unsigned long long>(hold_.aw_accepted), static_cast<unsigned long long>(hold_.w_bursts),
              static_cast<unsigned long long>(hold_.b_accepted), hold_.beat,
              static_cast<unsigned long long>(tb_.core_cycles()));
  tb_.check(env_.memory.outstanding() >= 3, where + ": only " + std::to_string(env_.memory.outstanding()) +
                                                " bursts outstanding at the reset");

  // The interface abandons outstanding DMA bursts and requires the interconnect to be reset with the core.
  // The memory model clears its queues while core_rst_ni is low, so no B of the old master arrives later.
  uint64_t first_cycles = env_.reset_monitor.first_cycles_checked();
  bool released = false;
  uint64_t position = 0;
  uint64_t release_cycle = 0;
  uint64_t at = tb_.now_ps() + 1 + tb_.rng().below(tb_.core_clock().period_ps);
  tb_.at(at, [&] {
    position = env_.fe.taken();
    tb_.set_core_reset(true);
  });
  tb_.at(at + length_ps, [&] {
    tb_.set_core_reset(false);
    env_.fe.pause();
    hold_.hold_w = false;
    env_.memory.set_backpressure(0.6, 0.7, 0.5);
    env_.axil.issue_write(MSL_IRQ_ENABLE, MSL_IRQ_AGC_MASK | MSL_IRQ_REFUSED_MASK);
    release_cycle = tb_.core_cycles();
    released = true;
  });
  while (!released) tb_.step();
  const tb::AxilAccess& access = env_.axil.wait();
  tb_.check(access.response == MSL_RESP_OKAY && !access.aborted,
            where + ": IRQ_ENABLE write issued at the release answered " + std::to_string(access.response));
  tb_.check(env_.reset_monitor.first_cycles_checked() == first_cycles + 1, where + ": first cycle after reset not checked");
  uint32_t enable = env_.axil.read_ok(MSL_IRQ_ENABLE);
  tb_.check(enable == (MSL_IRQ_AGC_MASK | MSL_IRQ_REFUSED_MASK), where + ": IRQ_ENABLE reads " + tb::hex(enable));
  env_.axil.write_ok(MSL_IRQ_ENABLE, 0);
  env_.wait_fifo_ready();

  // Records of the old segment up to the reset
  collecting_ = false;
  push_to(position);
  uint64_t emitted_words = front_end_->next_sample_index() / msl::model::kSamplesPerWord;
  evaluate("segment " + std::to_string(segment_) + " up to the " + where, 0);

  // Every ring is disabled by the reset, so nothing may be issued before the host programs one again
  tb_.check(hold_.aw_accepted == 0 && hold_.w_bursts == 0 && hold_.beat == 0,
            where + ": write channel active after the release with no ring enabled");
  for (const tb::AxiBurst& burst : env_.memory.log())
    tb_.check(burst.b_cycle < release_cycle, where + ": burst to " + tb::hex(burst.address, 10) +
                                                 " completed after the release");
  check_reset_values(where, release_cycle);

  // Every sample since the last clear entered the FIFO in a word or was counted as lost
  uint64_t resume = env_.fe.taken();
  uint32_t lost = env_.axil.read_ok(MSL_FE_LOST) - lost_base_;
  uint64_t taken = resume - piece_start_;
  tb_.check(lost >= 2 * msl::model::kBlankDelayPairs && lost <= taken && (taken - lost) % 16 == 0 &&
                (taken - lost) / 16 >= emitted_words,
            where + ": FE_LOST grew by " + std::to_string(lost) + " over " + std::to_string(taken) +
                " samples, of which the model had packed " + std::to_string(emitted_words) + " words");
  lost_base_ += lost;

  // A new segment from sample index 0, on a new ring base
  ring_base_ += 0x100000;
  begin_segment();
  env_.clear_status();
  configure_and_start();
  stream_until(env_.fe.taken() + 4096);
}

void DmaResetBench::finish() {
  stream_until(env_.fe.taken() + kSegmentSamples);
  pause_and_drain();
  uint64_t index = env_.sample_index();
  tb_.check(index == front_end_->next_sample_index(), "end: SAMPLE_INDEX " + std::to_string(index) + ", model " +
                                                          std::to_string(front_end_->next_sample_index()));
  for (int channel : channels_) env_.stop_channel(channel);
  tb_.run_core_cycles(20000);
  for (int channel : channels_) {
    uint32_t status = env_.channel_status(channel);
    tb_.check((status & MSL_CH_STATUS_STATE_MASK) == MSL_CH_STATE_IDLE,
              "channel " + std::to_string(channel) + " not idle after the final stop: " + tb::hex(status));
  }
  uint32_t written = env_.axil.read_ok(MSL_RING_WRITE_INDEX(MSL_RING_EPOCH));
  tb_.check(written == bursts_.size(), "end: RING_WRITE_INDEX " + std::to_string(written) + " with " +
                                           std::to_string(bursts_.size()) + " OKAY responses since the reset");
  check_ring_bursts("end");

  // The host reads the ring as software would; it must hold exactly the records seen on the bus
  for (size_t index = 0; index < bursts_.size() && index < (1u << kRingSizeLog2); index++) {
    std::array<uint64_t, 8> beats{};
    for (int beat = 0; beat < 8; beat++) beats[beat] = env_.memory.read64(ring_base_ + 64 * index + 8 * beat);
    tb_.check(beats == bursts_[index].data, "end: ring slot " + std::to_string(index) + " differs from its burst");
  }
  uint32_t drops = env_.axil.read_ok(MSL_RING_DROPS(MSL_RING_EPOCH));
  tb_.check(drops == 0, "end: RING_DROPS " + std::to_string(drops));
  uint32_t lost = env_.axil.read_ok(MSL_FE_LOST);
  tb_.check(lost == lost_base_, "end: FE_LOST moved to " + std::to_string(lost) + " without a reset");
  uint64_t stop_block = index / kSamplesPerBlock;
  evaluate("segment " + std::to_string(segment_) + " to the end", stop_block * kSamplesPerBlock - kSamplesPerBlock);
}

}  // namespace

// 2-bit complex at 8 MHz, core at four times the sample clock: resets of one and of six core cycles
MSL_TEST(reset_dma, 125000, 31250) {
  DmaResetBench bench(env);
  bench.prepare();
  bench.bring_up();
  uint64_t core_ps = env.tb.core_clock().period_ps;
  bench.reset_with_bursts(core_ps);
  bench.reset_with_bursts(6 * core_ps);
  bench.finish();
  std::printf("%llu epoch records matched across all segments\n", static_cast<unsigned long long>(bench.matched()));
}
