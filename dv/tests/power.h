// Power-control registers and helpers shared by the duty-cycle tests
#pragma once

#include <array>
#include <string>
#include <vector>

#include "host.h"
#include "msl_power.h"
#include "track.h"

namespace tests {

// Power control at 0x0500
constexpr uint32_t kPwrCtrl = 0x0500;
constexpr uint32_t kPwrOnBlocks = 0x0504;
constexpr uint32_t kPwrOffBlocks = 0x0508;
constexpr uint32_t kPwrStatus = 0x050C;
constexpr uint32_t kPwrWakeBlocks = 0x0510;
constexpr uint32_t kPwrLatchGuard = 0x0514;
constexpr uint32_t kPwrOffBlock = 0x0518;
constexpr uint32_t kPwrWakeBlock = 0x051C;
constexpr uint32_t kPwrOnCount = 0x0558;
constexpr uint32_t kPwrOffCount = 0x055C;
// Counters 0 to 6 below PWR_ON_COUNT, 7 and up from 0x0560
constexpr uint32_t pwr_count_lo(int unit) {
  return (unit < 7 ? 0x0520 : 0x0528) + 8 * static_cast<uint32_t>(unit);
}
constexpr uint32_t pwr_count_hi(int unit) { return pwr_count_lo(unit) + 4; }
constexpr int kPwrUnits = 11;

constexpr uint32_t kDutyEnable = 1u << 0;
constexpr uint32_t kForceClocks = 1u << 1;
constexpr uint32_t kStatsClear = 1u << 2;
constexpr uint32_t kIrqWake = 1u << 12;
constexpr uint32_t kIrqRateSwitch = 1u << 11;

inline const char* unit_name(int unit) {
  static const char* const names[kPwrUnits] = {"core",           "lane",        "acquisition", "loop engine",
                                               "data extraction", "measurement", "DMA writer",  "scheduler",
                                               "sample ring",     "AGC statistics", "host channel windows"};
  return names[unit];
}

inline const char* state_name(uint32_t state) {
  static const char* const names[4] = {"ON", "SLEEP", "OFF", "WAKE"};
  return names[state & 3];
}

struct PwrCounters {
  std::array<uint64_t, kPwrUnits> cycles{};
  uint32_t on_blocks = 0;
  uint32_t off_blocks = 0;

  double share(int unit) const {
    return cycles[0] ? static_cast<double>(cycles[unit]) / static_cast<double>(cycles[0]) : 0.0;
  }
};

// The core-cycle count is read after the unit counts, so a unit whose gate was open on every edge shows at
// most 100 % even though its counter kept running between the reads.
inline PwrCounters read_pwr_counters(tb::Env& env) {
  PwrCounters counters;
  for (int unit = 1; unit < kPwrUnits; unit++) counters.cycles[unit] = env.axil.read64_ok(pwr_count_lo(unit));
  counters.cycles[0] = env.axil.read64_ok(pwr_count_lo(0));
  counters.on_blocks = env.axil.read_ok(kPwrOnCount);
  counters.off_blocks = env.axil.read_ok(kPwrOffCount);
  return counters;
}

// No unit can be enabled on more edges than the core clock had
inline void check_shares(tb::Tb& tb, const char* label, const PwrCounters& counters) {
  for (int unit = 1; unit < kPwrUnits; unit++)
    tb.check(counters.cycles[unit] <= counters.cycles[0],
             std::string(label) + ": " + unit_name(unit) + " clock enabled on " + std::to_string(counters.cycles[unit]) +
                 " of " + std::to_string(counters.cycles[0]) + " core cycles, a duty above 100 %");
}

inline void write_duty_config(tb::Env& env, const msl::model::DutyConfig& config) {
  env.axil.write_ok(kPwrOnBlocks, config.on_blocks);
  env.axil.write_ok(kPwrOffBlocks, config.off_blocks);
  env.axil.write_ok(kPwrWakeBlocks, config.wake_blocks);
  env.axil.write_ok(kPwrLatchGuard, config.guard);
}

inline void print_shares(const char* label, const PwrCounters& counters) {
  std::printf("%s:", label);
  for (int unit = 1; unit < kPwrUnits; unit++) std::printf(" %s %.3f %%", unit_name(unit), 100.0 * counters.share(unit));
  std::printf(" (%llu cycles, %u on and %u off blocks)\n", static_cast<unsigned long long>(counters.cycles[0]),
              counters.on_blocks, counters.off_blocks);
}

inline void print_plan(const msl::model::DutyPlan& plan) {
  for (const msl::model::DutyDecision& decision : plan.decisions) {
    const char* outcome = decision.outcome == msl::model::DutyOutcome::kTaken ? "taken"
                          : decision.outcome == msl::model::DutyOutcome::kCut ? "cut"
                                                                               : "skipped";
    std::printf("model candidate %llu: %s", static_cast<unsigned long long>(decision.candidate), outcome);
    if (decision.outcome != msl::model::DutyOutcome::kSkipped)
      std::printf(", Boff %llu Bon %llu W %llu", static_cast<unsigned long long>(decision.off_block),
                  static_cast<unsigned long long>(decision.on_block), static_cast<unsigned long long>(decision.wake_block));
    if (decision.latch != msl::model::kNoIndex)
      std::printf(", latch %llu checked", static_cast<unsigned long long>(decision.latch));
    std::printf("\n");
  }
}

// One stretch of DUTY_ENABLE with its own on, off and wake times. A clear lets a running off interval finish.
struct Burst {
  uint64_t enable = 0;
  uint64_t clear = UINT64_MAX;
  msl::model::DutyConfig config;
};

// Off intervals of every burst from the sequencer model, and the host writes that start and end each burst, for a
// TrackPlan or a DataPlan
template <typename Plan>
msl::model::DutyPlan add_bursts(tb::Tb& tb, Plan& plan, const std::vector<Burst>& bursts,
                                const msl::model::MeasConfig& meas, uint64_t end_block) {
  msl::model::DutyPlan duty;
  for (size_t index = 0; index < bursts.size(); index++) {
    const Burst& burst = bursts[index];
    std::vector<msl::model::DutyWrite> writes = {{burst.enable, true}};
    if (burst.clear != UINT64_MAX) writes.push_back({burst.clear, false});
    uint64_t until = index + 1 < bursts.size() ? bursts[index + 1].enable : end_block;
    msl::model::DutyPlan part = msl::model::plan_duty(burst.config, writes, meas, until);
    print_plan(part);
    for (const std::string& reason : part.timing_dependent) tb.fail("duty-cycle decision depends on timing: " + reason);
    if (!part.intervals.empty() && part.intervals.back().wake_block + 2 > until)
      tb.fail("an off interval of burst " + std::to_string(index) + " runs into the next burst or the end");
    duty.decisions.insert(duty.decisions.end(), part.decisions.begin(), part.decisions.end());
    duty.intervals.insert(duty.intervals.end(), part.intervals.begin(), part.intervals.end());

    bool first = index == 0;
    msl::model::DutyConfig config = burst.config;
    plan.actions.push_back({mid_block(burst.enable), [config, first](tb::Env& env) {
                              write_duty_config(env, config);
                              uint32_t force = env.tb.options().force_clocks ? MSL_PWR_CTRL_FORCE_CLOCKS_MASK : 0;
                              env.axil.write_ok(MSL_PWR_CTRL, force | MSL_PWR_CTRL_DUTY_ENABLE_MASK |
                                                                  (first ? MSL_PWR_CTRL_STATS_CLEAR_MASK : 0));
                            }});
    if (burst.clear != UINT64_MAX)
      plan.actions.push_back({mid_block(burst.clear), [](tb::Env& env) {
                                uint32_t force = env.tb.options().force_clocks ? MSL_PWR_CTRL_FORCE_CLOCKS_MASK : 0;
                                env.axil.write_ok(MSL_PWR_CTRL, force);
                              }});
  }
  return duty;
}

template <typename Plan>
std::vector<int> channel_numbers(const Plan& plan) {
  std::vector<int> channels;
  for (const tb::ChannelSetup& setup : plan.channels) channels.push_back(setup.channel);
  return channels;
}

// Sequencer state and sleeping channels in the middle of an off interval
template <typename Plan>
void add_off_check(Plan& plan, const msl::model::SleepInterval& interval, const std::vector<int>& channels) {
  plan.actions.push_back({mid_block((interval.off_block + interval.on_block) / 2), [interval, channels](tb::Env& env) {
                            std::string where = "in the off interval from block " + std::to_string(interval.off_block);
                            uint32_t state = env.axil.read_ok(MSL_PWR_STATUS) & 3;
                            env.tb.check(state == msl::model::kPwrOff, where + ": PWR_STATUS " + tb::hex(state));
                            uint32_t wake_block = env.axil.read_ok(MSL_PWR_WAKE_BLOCK);
                            env.tb.check(wake_block == interval.wake_block,
                                         where + ": PWR_WAKE_BLOCK " + std::to_string(wake_block) + ", model " +
                                             std::to_string(interval.wake_block));
                            for (int channel : channels) {
                              uint32_t status = env.channel_status(channel);
                              env.tb.check((status & MSL_CH_STATUS_STATE_MASK) == MSL_CH_STATE_SLEEPING,
                                           where + ": channel " + std::to_string(channel) + " CH_STATUS " +
                                               tb::hex(status));
                            }
                          }});
}

template <typename Plan>
void add_off_check(Plan& plan, const msl::model::SleepInterval& interval) {
  add_off_check(plan, interval, channel_numbers(plan));
}

// PWR_ON_COUNT and PWR_OFF_COUNT since the first enable
template <typename Plan>
void add_count_check(Plan& plan, const msl::model::DutyPlan& duty, uint64_t enable_block, uint64_t final_block) {
  uint64_t off = duty.off_blocks_between(enable_block, final_block);
  uint64_t started = final_block - enable_block;
  plan.actions.push_back({mid_block(final_block), [off, started](tb::Env& env) {
                            uint32_t on_count = env.axil.read_ok(MSL_PWR_ON_COUNT);
                            uint32_t off_count = env.axil.read_ok(MSL_PWR_OFF_COUNT);
                            env.tb.check(on_count + off_count == started && off_count == off,
                                         "PWR_ON_COUNT " + std::to_string(on_count) + " PWR_OFF_COUNT " +
                                             std::to_string(off_count) + ", model " + std::to_string(started - off) +
                                             " and " + std::to_string(off));
                          }});
}

}  // namespace tests
