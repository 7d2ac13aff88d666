// Error responses on the epoch ring with later bursts in flight: write index, slots, drops and restart
#include <algorithm>
#include <map>
#include <memory>

#include "track.h"

namespace {

using tb::hex;

constexpr unsigned kSizeLog2 = 6;
constexpr uint32_t kSize = 1u << kSizeLog2;
constexpr uint64_t kBase = 0x27'0000'0000ull;
constexpr uint64_t kResponseDelay = 5000;
constexpr uint64_t kNone = UINT64_MAX;

class InflightBench {
 public:
  explicit InflightBench(tb::Env& env)
      : env_(env), tb_(env.tb), axil_(env.axil), memory_(env.memory), ring_(env.tb, env.axil, env.memory, MSL_RING_EPOCH) {}

  void run();

 private:
  // Slots as the specification hands them out, from the read index copied at the enable and from the write index
  // at each restart
  struct Segment {
    uint64_t first_burst;
    uint32_t index;
  };
  struct Halt {
    uint64_t failed;
    uint64_t restart;  // first burst after the restart
    uint32_t drops_before;
    uint32_t drops_after;
  };

  void setup();
  uint64_t issued() const { return memory_.log().size() + memory_.outstanding(); }
  bool answered(uint64_t burst) {
    collect("answers");
    return burst < by_number_.size();
  }
  uint32_t slot_of(uint64_t burst) const;
  uint32_t expected_write_index() const;
  void collect(const std::string& where);
  void check_range(const std::string& where);
  void poll(const std::string& where);
  void run_polling(uint64_t cycles, const std::string& where);
  void wait_until(const std::function<bool()>& done, uint64_t limit, const std::string& what);
  uint32_t read_status(const std::string& where);
  void wait_idle(const std::string& where);
  unsigned error_case(uint64_t first, unsigned later, uint32_t response, bool restart_while_busy);
  void finish();

  tb::Env& env_;
  tb::Tb& tb_;
  tb::AxilDriver& axil_;
  tb::AxiMemory& memory_;
  tb::RingReader ring_;
  tests::TrackPlan plan_;
  msl::model::Result result_;
  std::unique_ptr<tb::RecordChecker> host_;

  std::vector<Segment> segments_;
  size_t scanned_ = 0;                      // log entries seen by collect
  std::vector<size_t> by_number_;           // log position of each answered epoch burst
  std::map<uint32_t, uint64_t> slot_burst_;  // latest burst at each free-running slot index
  std::vector<Halt> halts_;
};

void InflightBench::setup() {
  plan_.synth.format = msl::synth::Format::kComplex2;
  plan_.synth.sample_rate_hz = 8e6;
  plan_.synth.seed = tb_.options().seed + 23;
  const int prns[] = {3, 8, 14, 19, 26, 30};
  const int channels[] = {2, 11, 27, 34, 50, 61};
  for (int index = 0; index < 6; index++) {
    msl::synth::Satellite satellite;
    satellite.prn = prns[index];
    satellite.code_phase_chips = 170.25 * index + 11.5;
    satellite.doppler_hz = 800.0 * index - 2100.0;
    satellite.cn0_dbhz = 47.0;
    satellite.data_seed = static_cast<uint64_t>(prns[index]);
    plan_.synth.satellites.push_back(satellite);
    plan_.channels.push_back(tests::channel_for(channels[index], plan_.synth, satellite, 1 + index % 3,
                                                static_cast<uint32_t>(index)));
  }
  plan_.samples = 36 * 8000;
  plan_.pins = tb::pins_from(msl::synth::synthesize(plan_.synth, plan_.samples));

  msl::model::Scenario scenario;
  scenario.global.fe_cfg = plan_.fe_cfg | MSL_FE_CFG_FE_ENABLE_MASK;
  scenario.global.fe_rate_k = msl::model::fe_rate_k_from_rate(plan_.synth.sample_rate_hz);
  for (const tb::ChannelSetup& setup : plan_.channels) scenario.runs.push_back(env_.channel_run(setup));
  result_ = msl::model::run(scenario, plan_.pins);

  // The host reads the model's records in order, less the drops and the records the write index never covers
  host_ = std::make_unique<tb::RecordChecker>(tb_, "host", tb::kEpochFields, 8);
  host_->allow_missing = true;
  for (const msl::model::ChannelResult& channel : result_.channels)
    for (const msl::model::EpochRecord& record : channel.records)
      host_->expect(channel.channel, msl::model::encode_epoch_record(record), false);
  ring_.on_record = [this](const msl::model::RecordImage& image) { host_->seen(image); };
}

uint32_t InflightBench::slot_of(uint64_t burst) const {
  auto segment = segments_.begin();
  for (auto next = segments_.begin(); next != segments_.end() && next->first_burst <= burst; ++next) segment = next;
  return segment->index + static_cast<uint32_t>(burst - segment->first_burst);
}

// Index of the last segment plus its OKAY responses up to the first error response
uint32_t InflightBench::expected_write_index() const {
  const Segment& segment = segments_.back();
  uint32_t index = segment.index;
  const std::vector<tb::AxiBurst>& log = memory_.log();
  for (uint64_t burst = segment.first_burst; burst < by_number_.size(); burst++) {
    if (log[by_number_[burst]].response != MSL_RESP_OKAY) break;
    index++;
  }
  return index;
}

// Newly answered bursts: each must go to the slot of its segment
void InflightBench::collect(const std::string& where) {
  const std::vector<tb::AxiBurst>& log = memory_.log();
  for (; scanned_ < log.size(); scanned_++) {
    const tb::AxiBurst& burst = log[scanned_];
    if (burst.id != MSL_RING_EPOCH) continue;
    if (burst.ring_number != by_number_.size()) tb_.fail(where + ": epoch bursts answered out of order");
    by_number_.push_back(scanned_);
    uint32_t slot = slot_of(burst.ring_number);
    uint64_t wanted = kBase + 64ull * (slot % kSize);
    tb_.check(burst.address == wanted, where + ": burst " + std::to_string(burst.ring_number) + " went to " +
                                           hex(burst.address, 10) + ", expected slot " + std::to_string(slot % kSize) +
                                           " at " + hex(wanted, 10));
    slot_burst_[slot] = burst.ring_number;
  }
}

// The slots from the read index up to the write index hold exactly the records of OKAY writes, slot for slot
void InflightBench::check_range(const std::string& where) {
  collect(where);
  uint32_t before = expected_write_index();
  uint32_t seen = axil_.read_ok(MSL_RING_WRITE_INDEX(MSL_RING_EPOCH));
  collect(where);
  uint32_t after = expected_write_index();
  tb_.check(seen == before || seen == after, where + ": RING_WRITE_INDEX " + std::to_string(seen) + ", expected " +
                                                 std::to_string(after));
  for (uint32_t index = ring_.read_index(); index != seen && index - ring_.read_index() <= kSize; index++) {
    std::string slot = where + ": slot " + std::to_string(index % kSize) + " (index " + std::to_string(index) + ")";
    auto found = slot_burst_.find(index);
    if (found == slot_burst_.end()) {
      tb_.error(slot + " is below the write index, but no answered burst went there");
      continue;
    }
    const tb::AxiBurst& burst = memory_.log()[by_number_[found->second]];
    tb_.check(burst.response == MSL_RESP_OKAY, slot + " is below the write index and holds burst " +
                                                   std::to_string(found->second) + ", whose write was answered " +
                                                   std::to_string(burst.response));
    std::array<uint64_t, 8> beats{};
    for (int beat = 0; beat < 8; beat++) beats[beat] = memory_.read64(burst.address + 8 * beat);
    if (burst.response == MSL_RESP_OKAY)
      tb_.check(beats == burst.data, slot + " differs from burst " + std::to_string(found->second));
  }
}

void InflightBench::poll(const std::string& where) {
  check_range(where);
  ring_.poll();
}

void InflightBench::run_polling(uint64_t cycles, const std::string& where) {
  uint64_t end = tb_.core_cycles() + cycles;
  while (tb_.core_cycles() < end) {
    tb_.run_core_cycles(std::min<uint64_t>(1000, end - tb_.core_cycles()));
    poll(where);
  }
}

// Steps single cycles so that nothing else happens after the condition, with the host reading now and then
void InflightBench::wait_until(const std::function<bool()>& done, uint64_t limit, const std::string& what) {
  uint64_t end = tb_.core_cycles() + limit;
  uint64_t next_poll = tb_.core_cycles() + 1000;
  while (!done()) {
    if (tb_.core_cycles() > end) tb_.fail(what + " not reached in " + std::to_string(limit) + " cycles");
    tb_.run_core_cycles(1);
    if (tb_.core_cycles() >= next_poll) {
      poll(what);
      next_poll = tb_.core_cycles() + 1000;
    }
  }
}

uint32_t InflightBench::read_status(const std::string& where) {
  uint32_t status = axil_.read_ok(MSL_RING_STATUS(MSL_RING_EPOCH));
  collect(where);
  return status;
}

void InflightBench::wait_idle(const std::string& where) {
  uint64_t end = tb_.core_cycles() + 20000;
  while (read_status(where) & MSL_RING_STATUS_BUSY_MASK) {
    if (tb_.core_cycles() > end) tb_.fail(where + ": BUSY never cleared");
    tb_.run_core_cycles(8);
  }
  tb_.check(memory_.outstanding() == 0,
            where + ": BUSY reads 0 with " + std::to_string(memory_.outstanding()) + " bursts unanswered");
}

// Burst `first` (or the next one issued) is answered with `response` while `later` bursts of the ring follow it.
// Returns how many followed it.
unsigned InflightBench::error_case(uint64_t first, unsigned later, uint32_t response, bool restart_while_busy) {
  std::string where = "error " + std::to_string(response) + " with " + std::to_string(later) + " later bursts";
  uint32_t drops_before = axil_.read_ok(MSL_RING_DROPS(MSL_RING_EPOCH));
  uint64_t failed = std::max(first, issued());
  memory_.inject(MSL_RING_EPOCH, failed, response);
  memory_.hold_responses(MSL_RING_EPOCH, failed);
  wait_until([&] { return issued() >= failed + later + 1 && (failed == 0 || answered(failed - 1)); }, 400000,
             where + ": bursts in flight");
  uint32_t failed_index = slot_of(failed);
  poll(where + ", before the error");
  tb_.check(ring_.read_index() == failed_index, where + ": the host read up to " + std::to_string(ring_.read_index()) +
                                                    ", the failed burst goes to index " + std::to_string(failed_index));

  // The error response alone
  memory_.hold_responses(MSL_RING_EPOCH, failed + 1);
  wait_until([&] { return answered(failed); }, 20000, where + ": the error response");
  uint32_t status = read_status(where);
  uint32_t halted = MSL_RING_STATUS_HALTED_MASK | response << MSL_RING_STATUS_RESP_SHIFT;
  tb_.check((status & ~MSL_RING_STATUS_BUSY_MASK) == halted, where + ": RING_STATUS " + hex(status) + " after the error");
  uint32_t irq = axil_.read_ok(MSL_IRQ_STATUS);
  tb_.check(irq & MSL_IRQ_RING_ERROR_MASK, where + ": IRQ_STATUS " + hex(irq) + " without RING_ERROR");
  axil_.write_ok(MSL_IRQ_STATUS, MSL_IRQ_RING_ERROR_MASK);

  // A restart while the later bursts are in flight is ignored
  if (restart_while_busy) {
    tests::require(tb_, (status & MSL_RING_STATUS_BUSY_MASK) && memory_.outstanding() > 0,
                   where + ": later bursts in flight at the restart");
    axil_.write_ok(MSL_RING_STATUS(MSL_RING_EPOCH), MSL_RING_STATUS_HALTED_MASK);
    status = read_status(where);
    tb_.check((status & ~MSL_RING_STATUS_BUSY_MASK) == halted,
              where + ": RING_STATUS " + hex(status) + " after a restart written while BUSY reads 1");
  }

  // The later responses, all OKAY, leave the index at the failed slot
  memory_.hold_responses(MSL_RING_EPOCH, kNone);
  wait_idle(where);
  check_range(where + ", drained");
  uint32_t written = axil_.read_ok(MSL_RING_WRITE_INDEX(MSL_RING_EPOCH));
  uint64_t restart = issued();
  unsigned followed = static_cast<unsigned>(restart - failed - 1);
  tb_.check(written == failed_index, where + ": RING_WRITE_INDEX " + std::to_string(written) + " once BUSY reads 0, " +
                                         "expected " + std::to_string(failed_index) + ", the index of the failed burst");
  for (uint64_t burst = failed + 1; burst < restart; burst++)
    tests::require(tb_, memory_.log()[by_number_[burst]].response == MSL_RESP_OKAY, where + ": later bursts answered OKAY");

  // Restart: the next record goes to the failed slot
  segments_.push_back({restart, expected_write_index()});
  axil_.write_ok(MSL_RING_STATUS(MSL_RING_EPOCH), MSL_RING_STATUS_HALTED_MASK);
  uint32_t drops_after = axil_.read_ok(MSL_RING_DROPS(MSL_RING_EPOCH));
  status = read_status(where);
  tb_.check((status & (MSL_RING_STATUS_HALTED_MASK | MSL_RING_STATUS_RESP_MASK)) == 0,
            where + ": RING_STATUS " + hex(status) + " after the restart");
  halts_.push_back({failed, restart, drops_before, drops_after});
  wait_until([&] { return answered(restart); }, 100000, where + ": the first record after the restart");
  const tb::AxiBurst& next = memory_.log()[by_number_[restart]];
  uint64_t wanted = kBase + 64ull * (failed_index % kSize);
  tb_.check(next.address == wanted, where + ": the first record after the restart went to " + hex(next.address, 10) +
                                        ", expected " + hex(wanted, 10) + ", the failed slot");
  run_polling(20000, where + ", after the restart");
  std::printf("%s: burst %llu failed at index %u, %u later bursts, drops %u then %u\n", where.c_str(),
              static_cast<unsigned long long>(failed), failed_index, followed, drops_before, drops_after);
  return followed;
}

// Every record on the bus against the model, and RING_DROPS against the records that never reached the bus plus
// those in flight at each error
void InflightBench::finish() {
  env_.fe.run();
  while (!env_.fe.exhausted()) run_polling(2000, "streaming");
  run_polling(20000, "end of stream");
  for (const tb::ChannelSetup& setup : plan_.channels) env_.stop_channel(setup.channel);
  run_polling(20000, "stopped");
  wait_idle("end");
  poll("end");

  tb::RecordChecker bus(tb_, "bus", tb::kEpochFields, 8);
  bus.allow_missing = true;
  std::map<int, std::map<uint16_t, size_t>> position;
  for (const msl::model::ChannelResult& channel : result_.channels)
    for (size_t index = 0; index < channel.records.size(); index++) {
      bus.expect(channel.channel, msl::model::encode_epoch_record(channel.records[index]), false);
      position[channel.channel][channel.records[index].epoch] = index;
    }
  struct Placed {
    int channel;
    size_t position;
  };
  std::vector<Placed> placed;
  std::map<int, size_t> produced;
  for (size_t burst = 0; burst < by_number_.size(); burst++) {
    msl::model::RecordImage image = tb::image_from_beats(memory_.log()[by_number_[burst]].data);
    uint64_t matched = bus.matched();
    bus.seen(image);
    if (bus.matched() == matched) tb_.fail("burst " + std::to_string(burst) + " carries no record of the model");
    int channel = static_cast<int>(tb::record_bits(image, 0, 8, 6));
    size_t index = position[channel][static_cast<uint16_t>(tb::record_bits(image, 0, 32, 16))];
    placed.push_back({channel, index});
    produced[channel] = std::max(produced[channel], index + 1);
  }
  tests::require(tb_, produced.size() == plan_.channels.size(), "records of every channel on the bus");

  // Per error, the records each channel posted between its last burst before the failed one and its first after
  // the restart were either in flight at the error or dropped while the ring was halted
  uint64_t uncovered = 0;
  for (const Halt& halt : halts_) {
    std::map<int, size_t> last_before;
    std::map<int, size_t> first_after;
    std::map<int, size_t> in_flight;
    for (uint64_t burst = 0; burst < placed.size(); burst++) {
      const Placed& record = placed[burst];
      if (burst < halt.failed) last_before[record.channel] = record.position;
      else if (burst < halt.restart) in_flight[record.channel]++;
      else if (!first_after.count(record.channel)) first_after[record.channel] = record.position;
    }
    size_t skipped = 0;
    for (const tb::ChannelSetup& setup : plan_.channels) {
      tests::require(tb_, last_before.count(setup.channel) && first_after.count(setup.channel),
                     "records of channel " + std::to_string(setup.channel) + " on both sides of an error");
      skipped += first_after[setup.channel] - last_before[setup.channel] - 1 - in_flight[setup.channel];
    }
    uint64_t in_flight_total = halt.restart - halt.failed;
    uncovered += in_flight_total;
    tb_.check(halt.drops_after - halt.drops_before == in_flight_total + skipped,
              "error on burst " + std::to_string(halt.failed) + ": RING_DROPS grew by " +
                  std::to_string(halt.drops_after - halt.drops_before) + ", expected " + std::to_string(in_flight_total) +
                  " records in flight at the error and " + std::to_string(skipped) + " dropped while halted");
  }

  size_t records = 0;
  for (const auto& [channel, count] : produced) records += count;
  uint32_t drops = axil_.read_ok(MSL_RING_DROPS(MSL_RING_EPOCH));
  uint64_t wanted = records - by_number_.size() + uncovered;
  tb_.check(drops == wanted, "end: RING_DROPS " + std::to_string(drops) + ", expected " + std::to_string(wanted) + " (" +
                                 std::to_string(records) + " records posted, " + std::to_string(by_number_.size()) +
                                 " bursts, " + std::to_string(uncovered) + " of them in flight at an error)");
  uint32_t irq = axil_.read_ok(MSL_IRQ_STATUS);
  tb_.check(!(irq & (MSL_IRQ_RING_FULL_MASK | MSL_IRQ_RING_ERROR_MASK)), "end: IRQ_STATUS " + hex(irq));
  std::printf("%zu bursts, %llu records read by the host, %u dropped\n", by_number_.size(),
              static_cast<unsigned long long>(host_->matched()), drops);
  tb_.check(host_->matched() > 100, "the host read only " + std::to_string(host_->matched()) + " records");
}

void InflightBench::run() {
  setup();
  env_.bring_up();
  env_.clear_status();
  axil_.set_ready_probability(1.0);
  memory_.set_backpressure(1.0, 1.0, 1.0);
  memory_.set_response_delay(kResponseDelay);
  axil_.write_ok(MSL_FE_RATE_K, msl::model::fe_rate_k_from_rate(plan_.synth.sample_rate_hz));
  axil_.write_ok(MSL_FE_CFG, plan_.fe_cfg | MSL_FE_CFG_FE_ENABLE_MASK);
  ring_.configure(kBase, kSizeLog2);
  segments_.push_back({0, ring_.read_index()});
  for (const tb::ChannelSetup& setup : plan_.channels) {
    uint32_t status = env_.start_channel(setup);
    if ((status & MSL_CH_STATUS_STATE_MASK) != MSL_CH_STATE_ACTIVE)
      tb_.fail("channel " + std::to_string(setup.channel) + " start gave CH_STATUS " + hex(status));
  }
  env_.fe.load(plan_.pins);
  env_.fe.set_gap_probability(0.1);
  env_.fe.run();

  // SLVERR for the burst at index 32 with three more behind it, then DECERR with two and three. Four bursts are
  // the most in flight, so three later ones are exact, while two can become three when a record comes just then.
  unsigned followed = error_case(32, 3, MSL_RESP_SLVERR, false);
  tests::require(tb_, followed == 3, "three bursts behind the first error");
  bool seen_two = false;
  for (int attempt = 0; attempt < 4 && !seen_two; attempt++)
    seen_two = error_case(0, 2, MSL_RESP_DECERR, true) == 2;
  tests::require(tb_, seen_two, "two bursts behind an error");
  followed = error_case(0, 3, MSL_RESP_DECERR, true);
  tests::require(tb_, followed == 3, "three bursts behind the last error");
  finish();
}

}  // namespace

// Core at 1.5 times the sample clock; 2-bit complex samples on the 8 MHz time line
MSL_TEST(ring_error_inflight, 23436, 15624) {
  InflightBench bench(env);
  bench.run();
}
