// Power-control registers and helpers shared by the duty-cycle tests
#pragma once

#include <array>
#include <string>

#include "host.h"
#include "msl_power.h"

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

}  // namespace tests
