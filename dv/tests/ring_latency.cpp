// Sample-to-ring latency from the pins, seen through SAMPLE_INDEX
#include <algorithm>
#include <cmath>
#include <cstdio>

#include "host.h"

namespace {

using msl::model::kSamplesPerWord;

constexpr uint64_t kBoundFeCycles = 40;
constexpr uint64_t kBoundCoreCycles = 10;
constexpr uint64_t kDelaySamples = 2 * msl::model::kBlankDelayPairs;
constexpr size_t kSamplesPerRun = 4096;

// Edge time of every sample the pins take
class SampleTimes : public tb::Agent {
 public:
  explicit SampleTimes(tb::Tb& tb) { tb.add_fe_agent(this); }
  void before_edge(tb::Tb& tb) override {
    if (recording && tb.pins()->fe_valid_i) times.push_back(tb.now_ps());
  }
  uint64_t taken_by(uint64_t time_ps) const {
    return static_cast<uint64_t>(std::upper_bound(times.begin(), times.end(), time_ps) - times.begin());
  }
  bool recording = false;
  std::vector<uint64_t> times;
};

// One SAMPLE_INDEX_LO read: the value was sampled between the two times
struct Reading {
  uint64_t issued_ps;
  uint64_t answered_ps;
  uint64_t index;
};

struct RunResult {
  uint64_t worst_ps = 0;
  uint64_t worst_floor_ps = 0;
  uint64_t bound_ps = 0;
};

RunResult measure(tb::Env& env, SampleTimes& times, double ratio, uint32_t fe_cfg, uint32_t fe_blank) {
  tb::Tb& tb = env.tb;
  uint64_t fe_ps = tb.fe_clock().period_ps;
  uint64_t core_ps = static_cast<uint64_t>(std::floor(static_cast<double>(fe_ps) / ratio));
  tb.set_periods(core_ps, fe_ps);
  std::string where = "ratio " + std::to_string(static_cast<double>(fe_ps) / static_cast<double>(core_ps));

  // Samples stay off the pins until the FIFO is out of its clear
  std::vector<msl::model::PinSample> pins(kSamplesPerRun);
  for (msl::model::PinSample& pin : pins) {
    pin.data = static_cast<uint8_t>(tb.rng().below(16));
    pin.blank = tb.rng().chance(0.02);
  }
  env.fe.run_to(0);
  env.fe.load(pins);
  env.fe.set_gap_probability(0.0);
  env.bring_up();
  env.clear_status();
  env.axil.write_ok(MSL_FE_BLANK, fe_blank);
  env.axil.write_ok(MSL_FE_CFG, fe_cfg | MSL_FE_CFG_FE_ENABLE_MASK);
  uint64_t base = env.sample_index();
  uint32_t lost_before = env.axil.read_ok(MSL_FE_LOST);

  // Back-to-back reads while every sample clock carries a sample
  std::vector<Reading> readings;
  times.times.clear();
  times.recording = true;
  env.fe.run();
  uint64_t drain_ps = 0;
  while (true) {
    Reading reading;
    reading.issued_ps = tb.now_ps();
    reading.index = env.axil.read_ok(MSL_SAMPLE_INDEX_LO);
    reading.answered_ps = tb.now_ps();
    readings.push_back(reading);
    if (!env.fe.exhausted()) continue;
    if (!drain_ps) drain_ps = tb.now_ps() + 2 * (kBoundFeCycles * fe_ps + kBoundCoreCycles * core_ps);
    if (tb.now_ps() > drain_ps) break;
  }
  times.recording = false;
  if (times.times.size() != pins.size())
    tb.fail(where + ": " + std::to_string(times.times.size()) + " sample edges seen");

  // The delay line holds back the last 32 samples once the pins go quiet
  uint64_t settled = base + pins.size() - kDelaySamples;
  tb.check(readings.back().index == settled, where + ": SAMPLE_INDEX settled at " +
                                                 std::to_string(readings.back().index) + ", expected " +
                                                 std::to_string(settled));
  uint32_t lost = env.axil.read_ok(MSL_FE_LOST);
  tb.check(lost == lost_before,
           where + ": FE_LOST moved from " + std::to_string(lost_before) + " to " + std::to_string(lost));

  // No word may appear before 16 pairs have come in behind it
  uint64_t previous = base;
  for (const Reading& reading : readings) {
    uint64_t taken = times.taken_by(reading.answered_ps);
    uint64_t packed = taken > kDelaySamples ? (taken - kDelaySamples) / kSamplesPerWord * kSamplesPerWord : 0;
    if (reading.index < previous || reading.index % kSamplesPerWord || reading.index > base + packed) {
      tb.error(where + ": SAMPLE_INDEX " + std::to_string(reading.index) + " after " + std::to_string(taken) +
               " samples (base " + std::to_string(base) + ", previous " + std::to_string(previous) + ")");
      break;
    }
    previous = reading.index;
  }

  // Latency of every word that 16 pairs followed
  RunResult result;
  result.bound_ps = kBoundFeCycles * fe_ps + kBoundCoreCycles * core_ps;
  uint64_t words = (pins.size() - kDelaySamples) / kSamplesPerWord;
  size_t next = 0;
  size_t failures = 0;
  for (uint64_t word = 0; word < words; word++) {
    uint64_t last_ps = times.times[word * kSamplesPerWord + kSamplesPerWord - 1];
    uint64_t needed = base + (word + 1) * kSamplesPerWord;
    while (next < readings.size() && readings[next].index < needed) {
      if (readings[next].issued_ps > last_ps)
        result.worst_floor_ps = std::max(result.worst_floor_ps, readings[next].issued_ps - last_ps);
      next++;
    }
    if (next == readings.size()) {
      tb.error(where + ": word " + std::to_string(word) + " never became readable");
      break;
    }
    uint64_t latency = readings[next].answered_ps - last_ps;
    result.worst_ps = std::max(result.worst_ps, latency);
    if (latency > result.bound_ps && failures++ < 5)
      tb.error(where + ": word " + std::to_string(word) + " readable " + std::to_string(latency) +
               " ps after its last sample, bound " + std::to_string(result.bound_ps) + " ps");
  }

  double worst_fe = static_cast<double>(result.worst_ps) / static_cast<double>(fe_ps);
  double read_cycles = static_cast<double>(readings.back().answered_ps - readings.front().issued_ps) /
                       static_cast<double>(readings.size() * core_ps);
  std::printf("%s (core %llu ps, fe %llu ps, FE_CFG 0x%02x): %llu words, a read every %.1f core cycles, worst latency %llu "
              "ps (%.2f sample clocks, at least %llu ps), bound %llu ps, slack %lld ps\n",
              where.c_str(), static_cast<unsigned long long>(core_ps), static_cast<unsigned long long>(fe_ps), fe_cfg,
              static_cast<unsigned long long>(words), read_cycles, static_cast<unsigned long long>(result.worst_ps),
              worst_fe, static_cast<unsigned long long>(result.worst_floor_ps),
              static_cast<unsigned long long>(result.bound_ps),
              static_cast<long long>(result.bound_ps) - static_cast<long long>(result.worst_ps));
  return result;
}

}  // namespace

// Readability is seen as SAMPLE_INDEX passing the word, so each figure includes up to one read of slack
MSL_TEST(ring_latency, 125000, 83333) {
  tb::Tb& tb = env.tb;
  env.axil.set_ready_probability(1.0);
  SampleTimes times(tb);

  struct Case {
    uint64_t fe_ps;
    double ratio;
    uint32_t fe_cfg;
    uint32_t fe_blank;
  };
  // Detector window 16 pairs, threshold 40 magnitude bits
  const uint32_t blanking = MSL_FE_CFG_BLANK_PIN_MASK | MSL_FE_CFG_BLANK_DET_MASK;
  const uint32_t detector = 15 | 40 << 8;
  const Case cases[] = {
      {125000, 1.5, MSL_FE_FORMAT_COMPLEX2, 0},
      {125000, 1.5 + 0.3 * tb.rng().uniform(), MSL_FE_FORMAT_REAL1, 0},
      {31250, 1.5, MSL_FE_FORMAT_COMPLEX2, 0},
      {31250, 1.5, MSL_FE_FORMAT_COMPLEX2 | blanking, detector},
      {125000, 2.0 + 2.0 * tb.rng().uniform(), MSL_FE_FORMAT_REAL2, 0},
      {125000, 4.0 + 6.0 * tb.rng().uniform(), MSL_FE_FORMAT_COMPLEX2 | blanking, detector},
      {31250, 31250.0 / 2222.0, MSL_FE_FORMAT_COMPLEX2, 0},
  };
  uint64_t worst_ps = 0;
  double worst_share = 0;
  for (const Case& test_case : cases) {
    tb.set_periods(tb.core_clock().period_ps, test_case.fe_ps);
    RunResult result = measure(env, times, test_case.ratio, test_case.fe_cfg, test_case.fe_blank);
    worst_ps = std::max(worst_ps, result.worst_ps);
    worst_share = std::max(worst_share, static_cast<double>(result.worst_ps) / static_cast<double>(result.bound_ps));
    if (tb.error_count()) break;
  }
  std::printf("worst latency %llu ps, %.1f %% of its bound\n", static_cast<unsigned long long>(worst_ps),
              100.0 * worst_share);
}
