// Duty-cycle sequencer decisions and the propagation arithmetic
#include "msl_power.h"

#include <algorithm>

namespace msl {
namespace model {

namespace {

int64_t floor_block(int64_t sample) {
  return sample >= 0 ? sample / kSamplesPerBlock : -((-sample + kSamplesPerBlock - 1) / kSamplesPerBlock);
}

}  // namespace

DutyPlan plan_duty(const DutyConfig& config, const std::vector<DutyWrite>& writes, const MeasConfig& meas,
                   uint64_t end_block, const std::function<bool(uint64_t block)>& hold) {
  DutyPlan plan;
  std::vector<DutyWrite> ordered = writes;
  std::stable_sort(ordered.begin(), ordered.end(),
                   [](const DutyWrite& a, const DutyWrite& b) { return a.block < b.block; });

  const int64_t guard = config.guard;
  bool enabled = false;
  bool on = true;
  uint64_t candidate = UINT64_MAX;
  uint64_t back_on = 0;  // Bon of the running interval
  uint64_t wake = 0;
  uint32_t postponed = 0;
  size_t next_write = 0;

  for (uint64_t block = 0; block < end_block; ++block) {
    // Arrival of the writer at this block
    if (!on && block >= back_on) {
      on = true;
      candidate = enabled ? wake + config.on_blocks : UINT64_MAX;
    }
    if (on && enabled && block >= candidate) {
      if (hold && hold(block)) {
        ++candidate;
        ++postponed;
      } else {
        DutyDecision decision;
        decision.candidate = block;
        decision.postponed = postponed;
        decision.off_block = block;
        decision.wake_block = block + config.off_blocks + config.wake_blocks;
        postponed = 0;

        if (meas.enable) {
          // Current latch: the first one the writer is not yet 67,584 samples past
          const uint64_t writer = block * kSamplesPerBlock;
          uint64_t k = 0;
          while (latch_sample(meas, k) + kLatchAdvanceSamples <= writer) ++k;
          const uint64_t current = latch_sample(meas, k);
          const int64_t window_start = static_cast<int64_t>(decision.off_block * kSamplesPerBlock) - guard;
          const uint64_t checked = static_cast<int64_t>(current) >= window_start ? current : latch_sample(meas, k + 1);
          decision.latch = checked;

          // The advance rule is sample-exact while the sequencer acts at the block start, so a latch that
          // advances within a block or two of the candidate may be seen on either side of its advance
          auto checked_with = [&](uint64_t index) {
            const uint64_t sample = latch_sample(meas, index);
            return static_cast<int64_t>(sample) >= window_start ? sample : latch_sample(meas, index + 1);
          };
          const bool late = current + kLatchAdvanceSamples < writer + 2 * kSamplesPerBlock;
          const bool early = k > 0 && latch_sample(meas, k - 1) + kLatchAdvanceSamples + kSamplesPerBlock > writer;
          if ((late && checked_with(k + 1) != checked) || (early && checked_with(k - 1) != checked))
            plan.timing_dependent.push_back("candidate " + std::to_string(block) + ": latch " + std::to_string(current) +
                                            " advances too close to it");

          const int64_t window_end = static_cast<int64_t>(decision.wake_block * kSamplesPerBlock) + guard;
          const int64_t latch = static_cast<int64_t>(checked);
          if (latch >= window_start && latch < window_end) {
            const int64_t cut_wake = floor_block(latch - guard);
            const int64_t off = cut_wake - static_cast<int64_t>(config.wake_blocks) -
                                static_cast<int64_t>(decision.off_block);
            if (off >= 1) {
              decision.outcome = DutyOutcome::kCut;
              decision.wake_block = static_cast<uint64_t>(cut_wake);
            } else {
              decision.outcome = DutyOutcome::kSkipped;
              candidate = static_cast<uint64_t>(floor_block(latch + guard) + 1);
              plan.decisions.push_back(decision);
              continue;
            }
          }
        }

        decision.on_block = decision.wake_block - config.wake_blocks;
        plan.decisions.push_back(decision);
        plan.intervals.push_back({decision.off_block, decision.on_block, decision.wake_block});
        on = false;
        back_on = decision.on_block;
        wake = decision.wake_block;
      }
    }

    // Host writes while the writer is inside this block
    for (; next_write < ordered.size() && ordered[next_write].block == block; ++next_write) {
      if (ordered[next_write].enable && !enabled) {
        candidate = on ? block + config.on_blocks : UINT64_MAX;
        postponed = 0;
      }
      enabled = ordered[next_write].enable;
      if (!enabled) candidate = UINT64_MAX;
    }
  }
  return plan;
}

uint64_t DutyPlan::off_blocks_between(uint64_t after, uint64_t upto) const {
  uint64_t count = 0;
  for (const SleepInterval& interval : intervals) {
    const uint64_t first = std::max(interval.off_block, after + 1);
    const uint64_t last = std::min(interval.on_block, upto + 1);
    if (last > first) count += last - first;
  }
  return count;
}

const SleepInterval* DutyPlan::interval_at(uint64_t block) const {
  for (const SleepInterval& interval : intervals)
    if (block >= interval.off_block && block < interval.wake_block) return &interval;
  return nullptr;
}

PwrState DutyPlan::state_in(uint64_t block) const {
  const SleepInterval* interval = interval_at(block);
  if (!interval || block >= interval->on_block) return kPwrOn;
  return kPwrOff;
}

uint64_t first_read_block(const std::vector<SleepInterval>& intervals, uint64_t start_block) {
  for (const SleepInterval& interval : intervals)
    if (start_block >= interval.off_block && start_block < interval.wake_block) return interval.wake_block;
  return start_block;
}

PropagatedPhase propagate(uint32_t code_chip, uint32_t code_frac, uint64_t epoch, uint64_t carr, uint32_t code_inc,
                          uint32_t carr_inc, uint32_t length, uint64_t blocks) {
  const uint64_t skipped = blocks * kSamplesPerBlock;
  const unsigned __int128 total = ((static_cast<unsigned __int128>(code_chip) << 32) | code_frac) +
                                  static_cast<unsigned __int128>(code_inc) * skipped;
  const unsigned __int128 chips = total >> 32;
  const unsigned __int128 epochs = chips / length;

  PropagatedPhase result;
  result.code_chip = static_cast<uint32_t>(chips - epochs * length);
  result.code_frac = static_cast<uint32_t>(total);
  result.epoch = epoch + static_cast<uint64_t>(epochs);
  result.carr = carr + static_cast<uint64_t>(static_cast<int64_t>(static_cast<int32_t>(carr_inc))) * skipped;
  return result;
}

}  // namespace model
}  // namespace msl
