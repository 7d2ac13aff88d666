// Gate watch from the PWR_COUNT enable counters, shared by the gated-clock tests
#pragma once

#include <array>
#include <string>
#include <vector>

#include "power.h"

namespace tests {

using GateCounts = std::array<uint64_t, kPwrUnits>;

constexpr uint32_t kEveryGate = ((1u << kPwrUnits) - 1) & ~1u;

inline uint32_t gate_bit(int unit) { return 1u << unit; }

inline GateCounts read_gate_counts(tb::Env& env, uint32_t units) {
  GateCounts counts{};
  for (int unit = 1; unit < kPwrUnits; unit++)
    if (units & gate_bit(unit)) counts[unit] = env.axil.read64_ok(pwr_count_lo(unit));
  return counts;
}

inline std::string moved_units(const GateCounts& before, const GateCounts& after, uint32_t units) {
  std::string text;
  for (int unit = 1; unit < kPwrUnits; unit++) {
    if (!(units & gate_bit(unit)) || before[unit] == after[unit]) continue;
    text += std::string(text.empty() ? "" : ", ") + unit_name(unit) + " +" + std::to_string(after[unit] - before[unit]);
  }
  return text;
}

// Waits until none of the units' counters moves over `quiet` core cycles. Fails after `limit` cycles.
inline void wait_gates_closed(tb::Env& env, uint32_t units, const std::string& where, uint64_t quiet = 200,
                              uint64_t limit = 200000) {
  if (env.tb.options().force_clocks) env.tb.fail(where + ": gate tests need PWR_CTRL.FORCE_CLOCKS clear");
  uint64_t end = env.tb.core_cycles() + limit;
  GateCounts before = read_gate_counts(env, units);
  std::string moved;
  while (env.tb.core_cycles() < end) {
    env.tb.run_core_cycles(quiet);
    GateCounts after = read_gate_counts(env, units);
    moved = moved_units(before, after, units);
    if (moved.empty()) return;
    before = after;
  }
  env.tb.fail(where + ": gates never all closed, still moving: " + moved);
}

// Counters that must not move between two reads, for example while a unit waits for an event
inline void expect_gates_still(tb::Env& env, const GateCounts& before, uint32_t units, const std::string& where) {
  GateCounts after = read_gate_counts(env, units);
  std::string moved = moved_units(before, after, units);
  env.tb.check(moved.empty(), where + ": gate opened, " + moved);
}

}  // namespace tests
