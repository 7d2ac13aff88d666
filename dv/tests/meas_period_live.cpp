// Measurement period written while the latch runs, against the model's period copies
#include <algorithm>
#include <memory>

#include "track.h"

namespace {

using msl::model::kSamplesPerBlock;
using tb::hex;

constexpr uint64_t kAdvanceSamples = 67584;

struct Period {
  uint32_t whole = 0;
  uint32_t fraction = 0;
};

enum class When {
  kAfterAdvance,   // as soon as irq_o shows that the latch before it completed
  kMidPeriod,      // half a period before the advance
  kBeforeAdvance,  // a few dozen samples before the advance
  kAcrossAdvance,  // INT before the advance, FRAC after it
  kTwice,          // two changes in mid-period, the second replaces the first
  kOnAdvance,      // INT issued `delay` core cycles before irq_o is due to show the advance
};

struct Change {
  uint64_t latch;  // the latch MEAS_NEXT shows when the change begins
  When when;
  Period period;
  Period replaced;  // kTwice only
  unsigned delay;   // kAfterAdvance: core cycles from irq_o to the INT write, kOnAdvance: before it
  const char* name;
};

class LiveBench {
 public:
  explicit LiveBench(tb::Env& env) : env_(env), tb_(env.tb), axil_(env.axil) {}

  void run();

 private:
  void setup();
  void stream_to(uint64_t sample);
  void write_period(const Period& period, const std::string& where);
  uint64_t latch(uint64_t k) const { return msl::model::latch_sample(meas_, k); }
  // Samples from latch k plus 67,584 to the next word boundary
  uint64_t align(uint64_t k) const { return (16 - (latch(k) + kAdvanceSamples) % 16) % 16; }
  uint64_t read_next() { return axil_.read64_ok(MSL_MEAS_NEXT_LO); }
  struct Copy {
    uint64_t k;
    uint64_t order;  // write order, so that the later write wins at equal k
    Period period;
  };
  static msl::model::MeasConfig with_copies(msl::model::MeasConfig meas, std::vector<Copy> copies);
  void add_copy(uint64_t k, const Period& period, uint64_t order, bool hold_across = false);
  const Change* change_at(uint64_t latch_number, When when) const;
  void change_before_advance(const Change& change);
  void wait_advance(uint64_t latch_number);
  void check_next_after(uint64_t latch_number);
  void compare();

  tb::Env& env_;
  tb::Tb& tb_;
  tb::AxilDriver& axil_;
  tests::TrackPlan plan_;
  msl::model::MeasConfig meas_;
  std::vector<Change> changes_;
  std::vector<Copy> copies_;
  uint64_t writes_ = 0;
  uint32_t fraction_written_ = 0;  // MEAS_PERIOD_FRAC as last written
  uint64_t latches_ = 0;  // latches that must advance in the run

  std::unique_ptr<tb::RingReader> epoch_ring_;
  std::unique_ptr<tb::RingReader> meas_ring_;
  std::vector<msl::model::RecordImage> epoch_images_;
  std::vector<msl::model::RecordImage> meas_images_;
  std::vector<uint32_t> status_seen_;  // MEAS_STATUS after each completion
  int64_t earliest_lead_ = INT64_MAX;  // least fe.taken() at irq_o minus latch plus 67,584
  int64_t word_lead_ = INT64_MAX;      // the same from the word boundary, which is the same for every latch

  // A change whose MEAS_NEXT reads straddle the advance from latch n to n + 1
  struct Unsettled {
    uint64_t n;
    Period period;
    uint64_t order;
    uint64_t next;  // MEAS_NEXT read after the FRAC write
    std::string name;
  };
  std::vector<Unsettled> unsettled_;
};

void LiveBench::setup() {
  plan_.synth.format = msl::synth::Format::kComplex2;
  plan_.synth.sample_rate_hz = 8e6;
  plan_.synth.seed = tb_.options().seed + 31;
  for (int prn : {6, 13, 21, 30}) {
    msl::synth::Satellite satellite;
    satellite.prn = prn;
    satellite.code_phase_chips = 31.25 * prn + 0.5;
    satellite.doppler_hz = 210.0 * prn - 3000.0;
    satellite.cn0_dbhz = 47.0;
    satellite.data_seed = static_cast<uint64_t>(prn);
    plan_.synth.satellites.push_back(satellite);
  }
  const int channels[] = {3, 17, 40, 58};
  for (int index = 0; index < 4; index++)
    plan_.channels.push_back(tests::channel_for(channels[index], plan_.synth, plan_.synth.satellites[index], 1 + index,
                                                static_cast<uint32_t>(2 * index + 1)));

  // Period changes, at most one for each latch
  meas_.enable = true;
  meas_.first = 30 * kSamplesPerBlock + 517;
  meas_.period_int = 143357;
  meas_.period_frac = 0x3A5C;
  changes_ = {
      {1, When::kAfterAdvance, {131073, 0x3A5C}, {}, 0, "INT alone changed just after an advance"},
      {2, When::kMidPeriod, {131073, 0xC5A3}, {}, 0, "FRAC alone changed in mid-period"},
      {3, When::kBeforeAdvance, {159053, 0x0001}, {}, 0, "both halves changed close before an advance"},
      {4, When::kAcrossAdvance, {137293, 0xFFFF}, {}, 0, "INT before an advance and FRAC after it"},
      {6, When::kTwice, {145678, 0x8000}, {200000, 0x1234}, 0, "two changes in one period"},
      {7, When::kAfterAdvance, {133337, 0x5A5A}, {}, 4, "both halves changed four cycles after an advance"},
      {9, When::kOnAdvance, {131072, 0x0000}, {}, 0, "both halves changed as irq_o is due"},
      {10, When::kOnAdvance, {142857, 0x7FFF}, {}, 5, "both halves changed 5 cycles before irq_o is due"},
      {11, When::kOnAdvance, {135791, 0xA5A5}, {}, 10, "both halves changed 10 cycles before irq_o is due"},
      {12, When::kOnAdvance, {150001, 0x0F0F}, {}, 15, "both halves changed 15 cycles before irq_o is due"},
      {13, When::kOnAdvance, {139999, 0xF0F0}, {}, 20, "both halves changed 20 cycles before irq_o is due"},
  };
  latches_ = 15;

  // Enough stream for the last advance, with the planned copies giving its place
  msl::model::MeasConfig planned = meas_;
  for (const Change& change : changes_)
    planned.copies.push_back({change.latch + (change.when == When::kAcrossAdvance ? 2 : 1), change.period.whole,
                              change.period.fraction});
  uint64_t needed = msl::model::latch_sample(planned, latches_) + kAdvanceSamples + 64 * kSamplesPerBlock;
  plan_.samples = (needed / kSamplesPerBlock + 1) * kSamplesPerBlock;
  plan_.pins = tb::pins_from(msl::synth::synthesize(plan_.synth, plan_.samples));
}

// Copies in k order, and among equal k in the order of the writes
msl::model::MeasConfig LiveBench::with_copies(msl::model::MeasConfig meas, std::vector<Copy> copies) {
  std::stable_sort(copies.begin(), copies.end(), [](const Copy& left, const Copy& right) {
    return left.k != right.k ? left.k < right.k : left.order < right.order;
  });
  meas.copies.clear();
  for (const Copy& copy : copies) meas.copies.push_back({copy.k, copy.period.whole, copy.period.fraction});
  return meas;
}

// An INT write before the advance to latch k - 1 and its FRAC write after it hold that advance to the period it
// already had, so an earlier write waiting for that copy is never copied
void LiveBench::add_copy(uint64_t k, const Period& period, uint64_t order, bool hold_across) {
  if (hold_across)
    copies_.erase(std::remove_if(copies_.begin(), copies_.end(), [&](const Copy& copy) { return copy.k == k - 1; }),
                  copies_.end());
  copies_.push_back({k, order, period});
  meas_ = with_copies(meas_, copies_);
}

void LiveBench::stream_to(uint64_t sample) {
  std::vector<tb::RingReader*> readers = {epoch_ring_.get(), meas_ring_.get()};
  while (env_.fe.taken() + 1500 < sample) env_.run_polling(2000, readers);
  while (env_.fe.taken() < sample) tb_.run_core_cycles(1);
}

// INT then FRAC, as software changes the period while ENABLE is set
void LiveBench::write_period(const Period& period, const std::string& where) {
  axil_.issue_write(MSL_MEAS_PERIOD_INT, period.whole);
  tb_.check(axil_.wait().response == MSL_RESP_OKAY, where + ": MEAS_PERIOD_INT write refused");
  axil_.issue_write(MSL_MEAS_PERIOD_FRAC, period.fraction);
  tb_.check(axil_.wait().response == MSL_RESP_OKAY, where + ": MEAS_PERIOD_FRAC write refused");
  fraction_written_ = period.fraction;
}

const Change* LiveBench::change_at(uint64_t latch_number, When when) const {
  for (const Change& change : changes_)
    if (change.latch == latch_number && change.when == when) return &change;
  return nullptr;
}

// Changes made while latch n is shown and before it advances. Both MEAS_NEXT reads showing n place the copy at
// the advance to n + 1, so the step from n + 1 to n + 2 is the first new one.
void LiveBench::change_before_advance(const Change& change) {
  const uint64_t n = change.latch;
  const uint64_t advance = latch(n) + kAdvanceSamples;
  std::string where = std::string(change.name) + " at latch " + std::to_string(n);

  if (change.when == When::kMidPeriod || change.when == When::kTwice) {
    stream_to(advance - (uint64_t{change.period.whole} + uint64_t{meas_.period_int}) / 4);
  } else if (change.when == When::kOnAdvance) {
    if (word_lead_ == INT64_MAX) tb_.fail(where + ": no advance seen yet to aim at");
    stream_to(advance - 400);
  } else {
    // Aimed from the earliest advance seen so far, less a word of alignment and about 40 core cycles
    if (earliest_lead_ == INT64_MAX) tb_.fail(where + ": no advance seen yet to aim at");
    stream_to(static_cast<uint64_t>(static_cast<int64_t>(advance) + earliest_lead_ - 16 - 28));
  }
  uint64_t before = read_next();
  tb_.check(before == latch(n), where + ": MEAS_NEXT " + std::to_string(before) + " before the write, expected latch " +
                                     std::to_string(n) + " at " + std::to_string(latch(n)));
  uint64_t issued = tb_.core_cycles();

  // The sample clock is exactly 1.5 core clocks, so the cycle at which irq_o is due follows from the sample count
  if (change.when == When::kOnAdvance) {
    uint64_t due_sample = advance + align(n) + static_cast<uint64_t>(word_lead_);
    stream_to(due_sample - 16);
    uint64_t due = tb_.core_cycles() + (due_sample - env_.fe.taken()) * tb_.fe_clock().period_ps /
                                           tb_.core_clock().period_ps;
    if (tb_.core_cycles() + change.delay < due) tb_.run_core_cycles(due - change.delay - tb_.core_cycles());
    issued = tb_.core_cycles();
  }

  if (change.when == When::kAcrossAdvance) {
    axil_.write_ok(MSL_MEAS_PERIOD_INT, change.period.whole);
    uint64_t held = read_next();
    if (held != latch(n))
      tb_.error(where + ": MEAS_NEXT moved on before the read that follows the MEAS_PERIOD_INT write, so the hold "
                        "across the advance is not certain");
    uint32_t whole = axil_.read_ok(MSL_MEAS_PERIOD_INT);
    tb_.check(whole == change.period.whole, where + ": MEAS_PERIOD_INT reads " + std::to_string(whole) +
                                                " after its write");
    uint32_t fraction = axil_.read_ok(MSL_MEAS_PERIOD_FRAC);
    tb_.check(fraction == fraction_written_, where + ": MEAS_PERIOD_FRAC reads " + hex(fraction) +
                                                 " before its write");
    return;  // FRAC follows the advance, in wait_advance
  }

  if (change.when == When::kTwice) {
    write_period(change.replaced, where + ", first change");
    writes_++;
  }
  write_period(change.period, where);
  uint64_t order = writes_++;
  uint64_t answered = tb_.core_cycles();
  bool shown = tb_.top()->irq_o;
  uint64_t after = read_next();
  std::printf("%s: FRAC answered %llu cycles after the INT write was issued, irq_o %s, MEAS_NEXT then %s\n",
              where.c_str(), static_cast<unsigned long long>(answered - issued), shown ? "high" : "low",
              after == latch(n) ? "shows latch n" : "has moved on");
  if (after == latch(n)) {
    add_copy(n + 1, change.period, order);
  } else {
    unsettled_.push_back(Unsettled{n, change.period, order, after, where});
  }
}

// Steps to the cycle in which irq_o shows the completion of latch n. Every record of the latch is written long
// before its advance, so the completion follows the advance within a few cycles.
void LiveBench::wait_advance(uint64_t n) {
  const uint64_t advance = latch(n) + kAdvanceSamples;
  std::string where = "advance of latch " + std::to_string(n);
  stream_to(std::max(env_.fe.taken(), advance - 3000));
  bool early = tb_.top()->irq_o;
  const uint64_t end = tb_.core_cycles() + 40000;
  while (!tb_.top()->irq_o) {
    if (tb_.core_cycles() > end) tb_.fail(where + ": irq_o never showed MEAS_DONE");
    tb_.run_core_cycles(1);
  }
  int64_t lead = static_cast<int64_t>(env_.fe.taken()) - static_cast<int64_t>(advance);
  if (lead < 0 || lead > 200) {
    tb_.error(where + ": irq_o showed MEAS_DONE " + std::to_string(lead) + " samples past latch + 67,584");
  } else if (!early) {
    earliest_lead_ = std::min(earliest_lead_, lead);
    word_lead_ = std::min(word_lead_, lead - static_cast<int64_t>(align(n)));
  }

  // Writes aimed at the cycles right after the advance go first
  if (const Change* change = change_at(n + 1, When::kAfterAdvance)) {
    tb_.run_core_cycles(change->delay);
    write_period(change->period, std::string(change->name) + " at latch " + std::to_string(n + 1));
    add_copy(n + 2, change->period, writes_++);
  }
  if (const Change* change = change_at(n, When::kAcrossAdvance)) {
    axil_.write_ok(MSL_MEAS_PERIOD_FRAC, change->period.fraction);
    fraction_written_ = change->period.fraction;
    add_copy(n + 2, change->period, writes_++, true);
  }

  check_next_after(n);
  uint32_t status = axil_.read_ok(MSL_MEAS_STATUS);
  tb_.check((status & MSL_MEAS_STATUS_SEQ_MASK) == n, where + ": MEAS_STATUS " + hex(status));
  status_seen_.push_back(status);
  axil_.write_ok(MSL_IRQ_STATUS, MSL_IRQ_MEAS_DONE_MASK);
  tb_.run_core_cycles(4);
  tb_.check(!tb_.top()->irq_o, where + ": irq_o high after the W1C of MEAS_DONE");
  std::printf("%s seen %lld samples past latch + 67,584\n", where.c_str(), static_cast<long long>(lead));
}

// MEAS_NEXT once latch n has advanced. It also settles a change whose reads straddled the advance from latch
// n - 1, which the next step shows: both writes came before that advance (the step to latch n + 1 is new), INT
// before it and FRAC after (the advance kept its period, so the step is the one before), or both after (the
// step is what the registers held before the change).
void LiveBench::check_next_after(uint64_t n) {
  uint64_t next = read_next();
  for (auto pending = unsettled_.begin(); pending != unsettled_.end();) {
    if (pending->n + 1 != n) {
      ++pending;
      continue;
    }
    tb_.check(pending->next == latch(n), pending->name + ": MEAS_NEXT " + std::to_string(pending->next) +
                                             " after the write, but latch " + std::to_string(n) + " is at " +
                                             std::to_string(latch(n)));
    std::vector<Copy> before = copies_;
    before.push_back({n, pending->order, pending->period});
    std::vector<Copy> held = copies_;
    held.erase(std::remove_if(held.begin(), held.end(), [&](const Copy& copy) { return copy.k == n; }), held.end());
    held.push_back({n + 1, pending->order, pending->period});
    std::vector<Copy> after = copies_;
    after.push_back({n + 1, pending->order, pending->period});
    const char* outcome = "of none of the three outcomes";
    bool alike = msl::model::latch_sample(with_copies(meas_, after), n + 1) ==
                 msl::model::latch_sample(with_copies(meas_, held), n + 1);
    if (msl::model::latch_sample(with_copies(meas_, before), n + 1) == next) {
      outcome = "both writes before the advance";
      copies_ = before;
    } else if (msl::model::latch_sample(with_copies(meas_, after), n + 1) == next) {
      outcome = alike ? "both writes after the advance, or INT before it and FRAC after" : "both writes after the advance";
      copies_ = after;
    } else if (msl::model::latch_sample(with_copies(meas_, held), n + 1) == next) {
      outcome = "INT before the advance and FRAC after it";
      copies_ = held;
    } else {
      tb_.error(pending->name + ": the step from latch " + std::to_string(n) + " to " + std::to_string(n + 1) +
                " is " + std::to_string(next - latch(n)) + ", a whole period of no allowed outcome");
      copies_ = after;
    }
    meas_ = with_copies(meas_, copies_);
    std::printf("%s: %s\n", pending->name.c_str(), outcome);
    pending = unsettled_.erase(pending);
  }
  tb_.check(next == latch(n + 1), "after latch " + std::to_string(n) + " advanced: MEAS_NEXT " + std::to_string(next) +
                                      ", expected " + std::to_string(latch(n + 1)) + " (latch " +
                                      std::to_string(latch(n)) + " plus " + std::to_string(latch(n + 1) - latch(n)) +
                                      ")");
}

void LiveBench::compare() {
  msl::model::Scenario scenario;
  scenario.global.fe_cfg = plan_.fe_cfg | MSL_FE_CFG_FE_ENABLE_MASK;
  scenario.global.fe_rate_k = msl::model::fe_rate_k_from_rate(plan_.synth.sample_rate_hz);
  scenario.meas = meas_;
  for (const tb::ChannelSetup& setup : plan_.channels) scenario.runs.push_back(env_.channel_run(setup));
  msl::model::Result result = msl::model::run(scenario, plan_.pins);

  tb::RecordChecker epochs(tb_, "epoch", tb::kEpochFields, 8);
  tb::RecordChecker measurements(tb_, "meas", tb::kMeasFields, 8);
  std::vector<uint32_t> per_latch(latches_, 0);
  uint64_t complete = (plan_.pins.size() - 64) / kSamplesPerBlock * kSamplesPerBlock;
  size_t markers = 0;
  for (const msl::model::ChannelResult& channel : result.channels) {
    tb_.check(!channel.refused, "model refuses channel " + std::to_string(channel.channel));
    for (const msl::model::EpochRecord& record : channel.records) {
      markers += record.latch_marker;
      epochs.expect(channel.channel, msl::model::encode_epoch_record(record),
                    record.post_sample + kSamplesPerBlock <= complete);
    }
    for (const msl::model::MeasRecord& record : channel.meas_records) {
      if (record.latch_seq < latches_) per_latch[record.latch_seq]++;
      measurements.expect(channel.channel, msl::model::encode_meas_record(record), record.latch_seq < latches_);
    }
  }
  for (const msl::model::RecordImage& image : epoch_images_) epochs.seen(image);
  for (const msl::model::RecordImage& image : meas_images_) measurements.seen(image);
  epochs.finish();
  measurements.finish();

  for (uint64_t n = 0; n < latches_ && n < status_seen_.size(); n++) {
    uint32_t wanted = static_cast<uint32_t>(n) | per_latch[n] << MSL_MEAS_STATUS_COUNT_SHIFT;
    tb_.check(status_seen_[n] == wanted, "latch " + std::to_string(n) + " completed with MEAS_STATUS " +
                                             hex(status_seen_[n]) + ", model " + hex(wanted));
    tb_.check(per_latch[n] == plan_.channels.size(), "model gives " + std::to_string(per_latch[n]) +
                                                         " records for latch " + std::to_string(n));
  }
  tb_.check(markers >= latches_ * plan_.channels.size(), "model marks only " + std::to_string(markers) + " records");
  std::printf("%llu epoch and %llu measurement records matched, latches at", static_cast<unsigned long long>(epochs.matched()),
              static_cast<unsigned long long>(measurements.matched()));
  for (uint64_t n = 0; n <= latches_; n++) std::printf(" %llu", static_cast<unsigned long long>(latch(n)));
  std::printf("\n");
}

void LiveBench::run() {
  setup();
  env_.bring_up();
  env_.clear_status();
  axil_.set_ready_probability(1.0);
  env_.memory.set_backpressure(plan_.aw_ready, plan_.w_ready, plan_.b_valid);
  axil_.write_ok(MSL_FE_RATE_K, msl::model::fe_rate_k_from_rate(plan_.synth.sample_rate_hz));
  axil_.write_ok(MSL_FE_CFG, plan_.fe_cfg | MSL_FE_CFG_FE_ENABLE_MASK);

  epoch_ring_ = std::make_unique<tb::RingReader>(tb_, axil_, env_.memory, MSL_RING_EPOCH);
  epoch_ring_->configure(0x21'0000'0000ull, 8);
  epoch_ring_->on_record = [this](const msl::model::RecordImage& image) { epoch_images_.push_back(image); };
  meas_ring_ = std::make_unique<tb::RingReader>(tb_, axil_, env_.memory, MSL_RING_MEAS);
  meas_ring_->configure(0x21'4000'0000ull, 6);
  meas_ring_->on_record = [this](const msl::model::RecordImage& image) { meas_images_.push_back(image); };

  axil_.write_ok(MSL_MEAS_PERIOD_INT, meas_.period_int);
  axil_.write_ok(MSL_MEAS_PERIOD_FRAC, meas_.period_frac);
  fraction_written_ = meas_.period_frac;
  axil_.write_ok(MSL_MEAS_FIRST_LO, static_cast<uint32_t>(meas_.first));
  axil_.write_ok(MSL_MEAS_FIRST_HI, static_cast<uint32_t>(meas_.first >> 32));
  axil_.write_ok(MSL_IRQ_ENABLE, MSL_IRQ_MEAS_DONE_MASK);
  axil_.write_ok(MSL_MEAS_CTRL, MSL_MEAS_CTRL_ENABLE_MASK);
  tb_.check(read_next() == meas_.first, "MEAS_NEXT after the enable");

  for (const tb::ChannelSetup& setup : plan_.channels) {
    uint32_t status = env_.start_channel(setup);
    if ((status & MSL_CH_STATUS_STATE_MASK) != MSL_CH_STATE_ACTIVE)
      tb_.fail("channel " + std::to_string(setup.channel) + " start gave CH_STATUS " + hex(status));
  }

  // Every sample on every sample clock, so that an advance falls at a fixed point of the stream
  env_.fe.load(plan_.pins);
  env_.fe.set_gap_probability(0.0);
  env_.fe.run();
  for (uint64_t n = 0; n < latches_; n++) {
    for (When when : {When::kMidPeriod, When::kTwice, When::kBeforeAdvance, When::kAcrossAdvance, When::kOnAdvance})
      if (const Change* change = change_at(n, when)) change_before_advance(*change);
    wait_advance(n);
  }
  for (const Unsettled& pending : unsettled_) tb_.error(pending.name + ": never settled");

  env_.stream_all({epoch_ring_.get(), meas_ring_.get()});
  for (const tb::ChannelSetup& setup : plan_.channels) env_.stop_channel(setup.channel);
  env_.run_polling(20000, {epoch_ring_.get(), meas_ring_.get()});
  for (unsigned ring : {MSL_RING_EPOCH, MSL_RING_MEAS}) {
    uint32_t drops = axil_.read_ok(MSL_RING_DROPS(ring));
    tb_.check(drops == 0, "RING_DROPS(" + std::to_string(ring) + ") = " + std::to_string(drops));
  }
  uint32_t irq = axil_.read_ok(MSL_IRQ_STATUS);
  tb_.check((irq & (MSL_IRQ_CHAN_STOP_MASK | MSL_IRQ_STREAM_BREAK_MASK | MSL_IRQ_RING_ERROR_MASK)) == 0,
            "IRQ_STATUS = " + hex(irq));
  compare();
}

}  // namespace

// Core at 1.5 times the sample clock with no gaps; 2-bit complex samples on the 8 MHz time line
MSL_TEST(meas_period_live, 23436, 15624) {
  LiveBench bench(env);
  bench.run();
}
