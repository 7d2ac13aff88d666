// Duty-cycle sequencer and propagation of sleeping channels
#pragma once

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "msl_model.h"

namespace msl {
namespace model {

constexpr uint32_t kPwrOnBlocksReset = 100;
constexpr uint32_t kPwrOffBlocksReset = 890;
constexpr uint32_t kPwrWakeBlocksReset = 10;
constexpr uint32_t kPwrLatchGuardReset = 67584;
constexpr uint64_t kLatchAdvanceSamples = 67584;

enum PwrState : uint32_t { kPwrOn = 0, kPwrSleep = 1, kPwrOff = 2, kPwrWake = 3 };

struct DutyConfig {
  uint32_t on_blocks = kPwrOnBlocksReset;
  uint32_t off_blocks = kPwrOffBlocksReset;
  uint32_t wake_blocks = kPwrWakeBlocksReset;
  uint32_t guard = kPwrLatchGuardReset;
};

// A write of PWR_CTRL.DUTY_ENABLE, placed by the writer's current block when it lands
struct DutyWrite {
  uint64_t block = 0;
  bool enable = false;
};

// How the sequencer handled one candidate block
enum class DutyOutcome { kTaken, kCut, kSkipped };

struct DutyDecision {
  uint64_t candidate = 0;  // Bc at which the writer arrived, after postponements
  DutyOutcome outcome = DutyOutcome::kTaken;
  uint64_t latch = kNoIndex;  // latch that was checked, when one was
  uint64_t off_block = 0;     // Boff
  uint64_t on_block = 0;      // Bon
  uint64_t wake_block = 0;    // W
  uint32_t postponed = 0;     // blocks added while held
};

struct DutyPlan {
  std::vector<DutyDecision> decisions;
  std::vector<SleepInterval> intervals;  // taken and cut decisions, in order
  // Decisions whose outcome would depend on the cycle in which the latch advances
  std::vector<std::string> timing_dependent;

  // PWR_ON_COUNT and PWR_OFF_COUNT increments for the blocks started in (after, upto]; both ends
  // must lie outside every interval by at least one block
  uint64_t off_blocks_between(uint64_t after, uint64_t upto) const;
  // The sequencer state while the writer is well inside block b
  PwrState state_in(uint64_t block) const;
  const SleepInterval* interval_at(uint64_t block) const;  // Boff <= b < W
};

// Sequencer decisions from the writes of DUTY_ENABLE up to the writer's block end_block. hold(b) is true
// while an acquisition search runs or a rate switch is armed when the writer reaches b.
DutyPlan plan_duty(const DutyConfig& config, const std::vector<DutyWrite>& writes, const MeasConfig& meas,
                   uint64_t end_block, const std::function<bool(uint64_t block)>& hold = nullptr);

// First block a channel started at start_block reads from the ring. Blocks from Boff to W - 1 are never read, so
// a start inside an interval reads W first, and the overrun rule at the start applies to that block.
uint64_t first_read_block(const std::vector<SleepInterval>& intervals, uint64_t start_block);

// Propagation of one sleeping context from its next block to the wake block
struct PropagatedPhase {
  uint32_t code_chip = 0;
  uint32_t code_frac = 0;
  uint64_t epoch = 0;  // epoch count plus E, not wrapped
  uint64_t carr = 0;   // {carr_cycles, carr_phase}
};

PropagatedPhase propagate(uint32_t code_chip, uint32_t code_frac, uint64_t epoch, uint64_t carr, uint32_t code_inc,
                          uint32_t carr_inc, uint32_t length, uint64_t blocks);

}  // namespace model
}  // namespace msl
