// Epoch ring disabled with bursts in flight and enabled again, records and indices against the model
#include <algorithm>
#include <map>

#include "track.h"

#ifndef MSL_RING_STATUS_BUSY_MASK
#define MSL_RING_STATUS_BUSY_MASK 0x00000008u
#endif

namespace {

using msl::model::kSamplesPerBlock;
using tb::hex;

constexpr unsigned kSizeLog2 = 4;
constexpr uint64_t kBase = 0x31'0000'0000ull;

class ReenableBench {
 public:
  explicit ReenableBench(tb::Env& env)
      : env_(env), tb_(env.tb), axil_(env.axil), memory_(env.memory), ring_(env.tb, env.axil, env.memory, MSL_RING_EPOCH) {}

  void run();

 private:
  void setup();
  void run_polling(uint64_t cycles);
  uint64_t issued() const { return memory_.log().size() + memory_.outstanding(); }
  uint32_t expected_write_index() const;
  void check_write_index(const std::string& where);
  void check_slots(const std::string& where);
  uint32_t read_status(const std::string& where, bool settled = false);
  void start_generation(uint64_t first_burst);
  void hold_until(unsigned bursts, const std::string& where);
  void release(uint64_t responses, const std::string& where);
  void wait_idle(const std::string& where);
  void disable(const std::string& where);
  void enable(const std::string& where);
  void drain_after_wait();
  void enable_while_busy(bool disable_first);
  void old_burst_error();
  void restart(const std::string& where);
  void enable_meets_response(int offset);
  void resize(unsigned size_log2, const std::string& where);
  void full_with_old_bursts();
  void finish();

  tb::Env& env_;
  tb::Tb& tb_;
  tb::AxilDriver& axil_;
  tb::AxiMemory& memory_;
  tb::RingReader ring_;
  tests::TrackPlan plan_;
  msl::model::Result result_;
  std::unique_ptr<tb::RecordChecker> host_;

  // The ring as the specification describes it: the index set by the last enable or restart, the first burst number
  // whose OKAY counts from there, and the log position from which an error response halts the ring
  uint32_t copied_ = 0;
  uint64_t generation_start_ = 0;
  uint64_t count_from_ = 0;
  size_t log_start_ = 0;
  uint64_t uncovered_ = 0;  // bursts of the current generation in flight at an error, counted as drops
  unsigned size_log2_ = kSizeLog2;
  struct Generation {
    uint64_t first_burst;
    uint32_t copied;
    unsigned size_log2;
  };
  std::vector<Generation> generations_ = {{0, 0, kSizeLog2}};
  uint64_t checked_slots_ = 0;  // bursts whose address has been checked
  uint64_t allowed_responses_ = UINT64_MAX;
  double b_ready_ = 0.5;
};

void ReenableBench::setup() {
  plan_.synth.format = msl::synth::Format::kComplex2;
  plan_.synth.sample_rate_hz = 8e6;
  plan_.synth.seed = tb_.options().seed + 17;
  const int prns[] = {2, 9, 15, 24, 28, 31};
  const int channels[] = {1, 12, 25, 36, 49, 63};
  for (int index = 0; index < 6; index++) {
    msl::synth::Satellite satellite;
    satellite.prn = prns[index];
    satellite.code_phase_chips = 150.5 * index + 7.25;
    satellite.doppler_hz = 900.0 * index - 2300.0;
    satellite.cn0_dbhz = 48.0;
    satellite.data_seed = static_cast<uint64_t>(prns[index]);
    plan_.synth.satellites.push_back(satellite);
    plan_.channels.push_back(tests::channel_for(channels[index], plan_.synth, satellite, 1 + index % 3,
                                                static_cast<uint32_t>(index)));
  }
  plan_.samples = 48 * 8000;
  plan_.pins = tb::pins_from(msl::synth::synthesize(plan_.synth, plan_.samples));

  msl::model::Scenario scenario;
  scenario.global.fe_cfg = plan_.fe_cfg | MSL_FE_CFG_FE_ENABLE_MASK;
  scenario.global.fe_rate_k = msl::model::fe_rate_k_from_rate(plan_.synth.sample_rate_hz);
  for (const tb::ChannelSetup& setup : plan_.channels) scenario.runs.push_back(env_.channel_run(setup));
  result_ = msl::model::run(scenario, plan_.pins);

  // What the host reads must be the model's records in order, with the drops left out
  host_ = std::make_unique<tb::RecordChecker>(tb_, "host", tb::kEpochFields, 8);
  host_->allow_missing = true;
  for (const msl::model::ChannelResult& channel : result_.channels)
    for (const msl::model::EpochRecord& record : channel.records)
      host_->expect(channel.channel, msl::model::encode_epoch_record(record), false);
  ring_.on_record = [this](const msl::model::RecordImage& image) { host_->seen(image); };

  // A limit on the write responses: the memory presents no new one once it is reached
  memory_.on_complete = [this](const tb::AxiBurst&) {
    if (memory_.log().size() >= allowed_responses_) memory_.set_backpressure(1.0, 1.0, 0.0);
  };
}

void ReenableBench::run_polling(uint64_t cycles) {
  env_.run_polling(cycles, {&ring_}, 1500);
  check_slots("polling");
}

// Copied index plus the OKAY responses of bursts issued since the last enable or restart, up to an error response
uint32_t ReenableBench::expected_write_index() const {
  const std::vector<tb::AxiBurst>& log = memory_.log();
  size_t halt = log.size();
  for (size_t position = log_start_; position < log.size() && halt == log.size(); position++)
    if (log[position].response != MSL_RESP_OKAY) halt = position;
  uint32_t okay = 0;
  for (size_t position = 0; position < halt; position++)
    if (log[position].ring_number >= count_from_ && log[position].response == MSL_RESP_OKAY) okay++;
  return copied_ + okay;
}

void ReenableBench::check_write_index(const std::string& where) {
  uint32_t before = expected_write_index();
  uint32_t seen = axil_.read_ok(MSL_RING_WRITE_INDEX(MSL_RING_EPOCH));
  uint32_t after = expected_write_index();
  tb_.check(seen == before || seen == after,
            where + ": RING_WRITE_INDEX " + std::to_string(seen) + ", expected " + std::to_string(after) +
                " (index " + std::to_string(copied_) + " set by the enable or restart, " +
                std::to_string(after - copied_) + " OKAY responses of the bursts issued since)");
}

void ReenableBench::start_generation(uint64_t first_burst) {
  check_slots("before an enable");
  copied_ = ring_.read_index();
  generation_start_ = first_burst;
  count_from_ = first_burst;
  log_start_ = memory_.log().size();
  generations_.push_back({first_burst, copied_, size_log2_});
}

// Written once BUSY reads 0. Every burst of the current generation answered from the error on was in flight at it,
// and the next record goes to the slot of the write index.
void ReenableBench::restart(const std::string& where) {
  wait_idle(where + ", before the restart");
  const std::vector<tb::AxiBurst>& log = memory_.log();
  size_t error = log_start_;
  while (error < log.size() && log[error].response == MSL_RESP_OKAY) error++;
  for (size_t position = error; position < log.size(); position++)
    if (log[position].ring_number >= generation_start_) uncovered_++;
  check_slots(where + ", before the restart");
  uint32_t index = expected_write_index();
  axil_.write_ok(MSL_RING_STATUS(MSL_RING_EPOCH), MSL_RING_STATUS_HALTED_MASK);
  uint64_t next = issued();
  copied_ = index;
  count_from_ = next;
  log_start_ = memory_.log().size();
  generations_.push_back({next, index, size_log2_});
}

// Each burst goes to the slot after the one before it, from the read index copied at its enable or from the write
// index at a restart
void ReenableBench::check_slots(const std::string& where) {
  const std::vector<tb::AxiBurst>& log = memory_.log();
  for (; checked_slots_ < log.size(); checked_slots_++) {
    const tb::AxiBurst& burst = log[checked_slots_];
    auto generation = generations_.begin();
    for (auto next = generations_.begin(); next != generations_.end() && next->first_burst <= burst.ring_number; ++next)
      generation = next;
    uint64_t slot = (generation->copied + burst.ring_number - generation->first_burst) % (1u << generation->size_log2);
    uint64_t wanted = kBase + 64 * slot;
    tb_.check(burst.address == wanted, where + ": burst " + std::to_string(burst.ring_number) + " went to " +
                                           hex(burst.address, 10) + ", expected " + hex(wanted, 10));
  }
}

// RING_STATUS, with BUSY checked against the bursts the memory holds over the whole read. When no record can be
// issued (settled), BUSY must also read 0 two cycles after the last response.
uint32_t ReenableBench::read_status(const std::string& where, bool settled) {
  uint64_t before = memory_.outstanding();
  uint64_t answered = memory_.log().empty() ? 0 : memory_.log().back().b_cycle;
  uint64_t issued_cycle = tb_.core_cycles();
  uint32_t status = axil_.read_ok(MSL_RING_STATUS(MSL_RING_EPOCH));
  uint64_t after = memory_.outstanding();
  bool busy = (status & MSL_RING_STATUS_BUSY_MASK) != 0;
  if (before > 0 && after > 0) tb_.check(busy, where + ": BUSY reads 0 with " + std::to_string(after) + " bursts unanswered");
  if (settled && before == 0 && after == 0 && issued_cycle > answered + 2)
    tb_.check(!busy, where + ": BUSY reads 1 with every burst answered, the last in cycle " + std::to_string(answered));
  return status;
}

// Write responses held until `bursts` bursts wait for theirs
void ReenableBench::hold_until(unsigned bursts, const std::string& where) {
  allowed_responses_ = UINT64_MAX;
  memory_.set_backpressure(1.0, 1.0, 0.0);
  uint64_t end = tb_.core_cycles() + 200000;
  while (memory_.outstanding() < bursts) {
    if (tb_.core_cycles() > end) tb_.fail(where + ": only " + std::to_string(memory_.outstanding()) + " bursts in flight");
    run_polling(200);
  }
  tb_.run_core_cycles(300);
  uint32_t status = read_status(where);
  tb_.check(status & MSL_RING_STATUS_BUSY_MASK, where + ": RING_STATUS " + hex(status) + " without BUSY, " +
                                                    std::to_string(memory_.outstanding()) + " bursts in flight");
}

// Lets exactly `responses` more write responses through, then holds them again
void ReenableBench::release(uint64_t responses, const std::string& where) {
  allowed_responses_ = memory_.log().size() + responses;
  if (responses == 0) return;
  memory_.set_backpressure(1.0, 1.0, 1.0);
  uint64_t end = tb_.core_cycles() + 20000;
  while (memory_.log().size() < allowed_responses_) {
    if (tb_.core_cycles() > end) tb_.fail(where + ": " + std::to_string(responses) + " write responses never came");
    tb_.run_core_cycles(1);
  }
}

void ReenableBench::wait_idle(const std::string& where) {
  uint64_t end = tb_.core_cycles() + 20000;
  while (read_status(where, true) & MSL_RING_STATUS_BUSY_MASK) {
    if (tb_.core_cycles() > end) tb_.fail(where + ": BUSY never cleared");
    tb_.run_core_cycles(8);
  }
  tb_.check(memory_.outstanding() == 0, where + ": BUSY reads 0 with " + std::to_string(memory_.outstanding()) +
                                            " bursts unanswered");
}

void ReenableBench::disable(const std::string& where) {
  ring_.enable(false);
  check_write_index(where + ", disabled");
}

// The host takes every counted record, then enables; the write index takes the read index
void ReenableBench::enable(const std::string& where) {
  ring_.poll();
  uint64_t before = issued();
  ring_.enable(true);
  start_generation(before);
  uint32_t seen = axil_.read_ok(MSL_RING_WRITE_INDEX(MSL_RING_EPOCH));
  tb_.check(seen == copied_, where + ": RING_WRITE_INDEX " + std::to_string(seen) + " right after the enable, read index " +
                                 std::to_string(copied_));
}

// Disabled with four bursts in flight, enabled once BUSY reads 0
void ReenableBench::drain_after_wait() {
  const std::string where = "enable after BUSY cleared";
  hold_until(4, where);
  uint32_t written = axil_.read_ok(MSL_RING_WRITE_INDEX(MSL_RING_EPOCH));
  disable(where);
  tb_.run_core_cycles(12000);
  check_write_index(where + ", responses held");
  uint32_t status = read_status(where);
  tb_.check(status & MSL_RING_STATUS_BUSY_MASK, where + ": RING_STATUS " + hex(status) + " without BUSY, responses held");

  memory_.set_backpressure(1.0, 1.0, b_ready_);
  allowed_responses_ = UINT64_MAX;
  wait_idle(where);
  check_write_index(where + ", drained");
  uint32_t drained = axil_.read_ok(MSL_RING_WRITE_INDEX(MSL_RING_EPOCH));
  tb_.check(drained == written + 4, where + ": RING_WRITE_INDEX went from " + std::to_string(written) + " to " +
                                        std::to_string(drained) + " over four OKAY responses of a disabled ring");
  enable(where);
  run_polling(40000);
  check_write_index(where + ", running again");
}

// Enabled again while four bursts still wait for their responses, after a disable or with the ring still enabled
void ReenableBench::enable_while_busy(bool disable_first) {
  const std::string where = disable_first ? "enable while BUSY" : "enable written again while BUSY";
  hold_until(4, where);
  if (disable_first) disable(where);
  tb_.run_core_cycles(12000);
  uint32_t status = read_status(where);
  tb_.check(status & MSL_RING_STATUS_BUSY_MASK, where + ": RING_STATUS " + hex(status) + " without BUSY before the enable");
  enable(where);

  // The four old responses first, which must leave the copied index alone
  release(4, where);
  tb_.run_core_cycles(20);
  check_write_index(where + ", after the four old responses");
  memory_.set_backpressure(1.0, 1.0, b_ready_);
  allowed_responses_ = UINT64_MAX;
  run_polling(40000);
  check_write_index(where + ", running again");
}

// The third of four old bursts answered with SLVERR after the enable halts the ring
void ReenableBench::old_burst_error() {
  const std::string where = "old burst answered with SLVERR";
  memory_.set_backpressure(1.0, 1.0, 1.0);
  allowed_responses_ = UINT64_MAX;
  uint64_t end = tb_.core_cycles() + 20000;
  while (memory_.outstanding() > 0) {
    if (tb_.core_cycles() > end) tb_.fail(where + ": bursts never drained");
    tb_.run_core_cycles(1);
  }
  memory_.inject(MSL_RING_EPOCH, issued() + 2, MSL_RESP_SLVERR);
  hold_until(4, where);
  disable(where);
  tb_.run_core_cycles(6000);
  enable(where);
  axil_.write_ok(MSL_IRQ_STATUS, MSL_IRQ_RING_ERROR_MASK);

  memory_.set_backpressure(1.0, 1.0, b_ready_);
  end = tb_.core_cycles() + 20000;
  uint32_t status = 0;
  while (!((status = read_status(where)) & MSL_RING_STATUS_HALTED_MASK)) {
    if (tb_.core_cycles() > end) tb_.fail(where + ": the ring never halted");
    tb_.run_core_cycles(8);
  }
  uint32_t wanted = MSL_RING_STATUS_HALTED_MASK | MSL_RESP_SLVERR << MSL_RING_STATUS_RESP_SHIFT;
  tb_.check((status & ~MSL_RING_STATUS_BUSY_MASK) == wanted, where + ": RING_STATUS " + hex(status));
  uint32_t irq = axil_.read_ok(MSL_IRQ_STATUS);
  tb_.check(irq & MSL_IRQ_RING_ERROR_MASK, where + ": IRQ_STATUS " + hex(irq) + " without RING_ERROR");

  // Halted: records are dropped and the index stays
  uint32_t drops = axil_.read_ok(MSL_RING_DROPS(MSL_RING_EPOCH));
  run_polling(12000);
  check_write_index(where + ", halted");
  uint32_t later = axil_.read_ok(MSL_RING_DROPS(MSL_RING_EPOCH));
  tb_.check(later > drops, where + ": no record dropped while halted (" + std::to_string(drops) + " then " +
                               std::to_string(later) + ")");
  restart(where);
  axil_.write_ok(MSL_IRQ_STATUS, MSL_IRQ_RING_ERROR_MASK);
  status = read_status(where);
  tb_.check(!(status & MSL_RING_STATUS_HALTED_MASK), where + ": RING_STATUS " + hex(status) + " after the restart");
  run_polling(30000);
  check_write_index(where + ", restarted");
}

// The enable issued `offset` cycles after the cycle in which the memory offers the last old response
void ReenableBench::enable_meets_response(int offset) {
  const std::string where = "enable " + std::to_string(offset) + " cycles after the last old response is offered";
  hold_until(2, where);
  disable(where);
  tb_.run_core_cycles(200);
  ring_.poll();
  release(memory_.outstanding() - 1, where);
  tb_.run_core_cycles(20);
  ring_.poll();
  uint64_t before = issued();

  // The response is offered after the edge at which bvalid becomes allowed, so the enable is placed around it
  auto allow = [&] {
    allowed_responses_ = memory_.log().size() + 1;
    memory_.set_backpressure(1.0, 1.0, 1.0);
  };
  auto write = [&] {
    axil_.issue_write(MSL_RING_CFG(MSL_RING_EPOCH), MSL_RING_CFG_ENABLE_MASK | size_log2_ << MSL_RING_CFG_SIZE_LOG2_SHIFT);
  };
  uint64_t written = 0;
  uint64_t answered = 0;
  if (offset >= 0) {
    allow();
    tb_.run_core_cycles(static_cast<uint64_t>(offset));
    written = tb_.core_cycles();
    write();
  } else {
    written = tb_.core_cycles();
    write();
    for (int cycle = 0; cycle < -offset; cycle++) {
      tb_.run_core_cycles(1);
      if (!axil_.busy() && !answered) answered = tb_.core_cycles();
    }
    allow();
  }
  tb_.check(axil_.wait().response == MSL_RESP_OKAY, where + ": RING_CFG write refused");
  if (!answered) answered = tb_.core_cycles();
  tb_.run_core_cycles(20);
  tb_.check(memory_.outstanding() == 0, where + ": the old burst still waits for its response");
  start_generation(before);
  check_write_index(where);
  int64_t response = static_cast<int64_t>(memory_.log().back().b_cycle);
  std::printf("%s: RING_CFG write issued %lld and answered %lld cycles from the old response\n", where.c_str(),
              static_cast<long long>(static_cast<int64_t>(written) - response),
              static_cast<long long>(static_cast<int64_t>(answered) - response));

  memory_.set_backpressure(1.0, 1.0, b_ready_);
  allowed_responses_ = UINT64_MAX;
  run_polling(15000);
  check_write_index(where + ", running again");
}

// A new size is written only with ENABLE 0 and BUSY 0, and the enable carries it
void ReenableBench::resize(unsigned size_log2, const std::string& where) {
  disable(where);
  memory_.set_backpressure(1.0, 1.0, b_ready_);
  allowed_responses_ = UINT64_MAX;
  wait_idle(where);
  ring_.poll();
  uint64_t before = issued();
  size_log2_ = size_log2;
  ring_.configure(kBase, size_log2);
  start_generation(before);
  check_write_index(where);
}

// Old bursts do not count toward the full test of the new generation. In a ring of two records, two old bursts
// still in flight must leave room for two new ones.
void ReenableBench::full_with_old_bursts() {
  const std::string where = "ring of two with two old bursts in flight";
  uint32_t irq = axil_.read_ok(MSL_IRQ_STATUS);
  tb_.check(!(irq & MSL_IRQ_RING_FULL_MASK), "RING_FULL set by drops of a disabled or halted ring: IRQ_STATUS " + hex(irq));
  resize(1, where);
  hold_until(2, where);
  disable(where);
  tb_.run_core_cycles(200);
  ring_.poll();
  axil_.write_ok(MSL_IRQ_STATUS, MSL_IRQ_RING_FULL_MASK);
  enable(where);

  uint64_t old = issued();
  uint64_t end = tb_.core_cycles() + 30000;
  while (issued() < old + 2) {
    if (tb_.core_cycles() > end)
      tb_.fail(where + ": " + std::to_string(issued() - old) + " new bursts issued, the ring counts old bursts as full");
    run_polling(100);
  }
  tb_.check(memory_.outstanding() == 4, where + ": " + std::to_string(memory_.outstanding()) + " bursts outstanding");
  memory_.set_backpressure(1.0, 1.0, b_ready_);
  allowed_responses_ = UINT64_MAX;
  run_polling(20000);
  check_write_index(where + ", running again");
  axil_.write_ok(MSL_IRQ_STATUS, MSL_IRQ_RING_FULL_MASK);
  resize(kSizeLog2, where + ", back to 16 records");
  run_polling(10000);
}

// Every record on the bus against the model, and every record not on the bus or in flight at an error counted as a drop
void ReenableBench::finish() {
  env_.stream_all({&ring_}, 1500);
  for (const tb::ChannelSetup& setup : plan_.channels) env_.stop_channel(setup.channel);
  run_polling(20000);
  wait_idle("end");
  check_write_index("end");
  ring_.poll();

  tb::RecordChecker bus(tb_, "bus", tb::kEpochFields, 8);
  bus.allow_missing = true;
  std::map<int, std::map<uint16_t, size_t>> position;
  for (const msl::model::ChannelResult& channel : result_.channels)
    for (size_t index = 0; index < channel.records.size(); index++) {
      bus.expect(channel.channel, msl::model::encode_epoch_record(channel.records[index]), false);
      position[channel.channel][channel.records[index].epoch] = index;
    }
  std::map<int, size_t> produced;
  size_t bursts = 0;
  for (const tb::AxiBurst& burst : memory_.log()) {
    if (burst.id != MSL_RING_EPOCH) continue;
    msl::model::RecordImage image = tb::image_from_beats(burst.data);
    uint64_t matched = bus.matched();
    bus.seen(image);
    bursts++;
    if (bus.matched() == matched) continue;
    int channel = static_cast<int>(tb::record_bits(image, 0, 8, 6));
    uint16_t epoch = static_cast<uint16_t>(tb::record_bits(image, 0, 32, 16));
    produced[channel] = std::max(produced[channel], position[channel][epoch] + 1);
  }
  size_t records = 0;
  for (const auto& [channel, count] : produced) records += count;
  tb_.check(produced.size() == plan_.channels.size(), "records of only " + std::to_string(produced.size()) + " channels on the bus");
  uint32_t drops = axil_.read_ok(MSL_RING_DROPS(MSL_RING_EPOCH));
  tb_.check(drops == records - bursts + uncovered_,
            "RING_DROPS " + std::to_string(drops) + ", but " + std::to_string(records) + " records were posted, " +
                std::to_string(bursts) + " bursts issued and " + std::to_string(uncovered_) + " in flight at an error");
  std::printf("%llu bursts matched on the bus, %llu records read by the host, %u dropped\n",
              static_cast<unsigned long long>(bus.matched()), static_cast<unsigned long long>(host_->matched()), drops);
  tb_.check(host_->matched() > 100, "the host read only " + std::to_string(host_->matched()) + " records");
}

void ReenableBench::run() {
  setup();
  env_.bring_up();
  env_.clear_status();
  axil_.set_ready_probability(1.0);
  memory_.set_backpressure(1.0, 1.0, b_ready_);
  axil_.write_ok(MSL_FE_RATE_K, msl::model::fe_rate_k_from_rate(plan_.synth.sample_rate_hz));
  axil_.write_ok(MSL_FE_CFG, plan_.fe_cfg | MSL_FE_CFG_FE_ENABLE_MASK);
  ring_.configure(kBase, kSizeLog2);
  for (const tb::ChannelSetup& setup : plan_.channels) {
    uint32_t status = env_.start_channel(setup);
    if ((status & MSL_CH_STATUS_STATE_MASK) != MSL_CH_STATE_ACTIVE)
      tb_.fail("channel " + std::to_string(setup.channel) + " start gave CH_STATUS " + hex(status));
  }
  env_.fe.load(plan_.pins);
  env_.fe.set_gap_probability(0.1);
  env_.fe.run();
  run_polling(30000);
  check_write_index("first records");

  drain_after_wait();
  enable_while_busy(true);
  enable_while_busy(false);
  old_burst_error();
  for (int offset = -10; offset <= 6; offset += 2) enable_meets_response(offset);
  full_with_old_bursts();
  finish();
}

}  // namespace

// Core at 1.5 times the sample clock; 2-bit complex samples on the 8 MHz time line
MSL_TEST(ring_reenable, 23436, 15624) {
  ReenableBench bench(env);
  bench.run();
}
