// Latch bookkeeping shared by the measurement-load tests
#pragma once

#include <cstdint>

#include "msl_model.h"
#include "msl_power.h"

namespace tb::meas {

// A drained host action keeps this far from a block start
constexpr uint64_t kBlockGuard = 64;

// Host actions sit far enough into a block that SAMPLE_INDEX shows the same block as the pins
inline uint64_t place(uint64_t sample) {
  uint64_t offset = sample % msl::model::kSamplesPerBlock;
  return offset < kBlockGuard ? sample + kBlockGuard - offset : sample;
}

inline const msl::model::LatchCompletion* completion_of(const msl::model::Result& result, size_t span,
                                                        uint16_t seq) {
  for (const msl::model::LatchCompletion& completion : result.completions)
    if (completion.meas_span == span && completion.seq == seq) return &completion;
  return nullptr;
}

// MEAS_NEXT: the latch of the last load that has not advanced, where a clear stops it
inline uint64_t shown_latch(const msl::model::Scenario& scenario, uint64_t sample) {
  msl::model::MeasConfig meas = scenario.meas;
  uint64_t stop = sample;
  for (const msl::model::MeasWrite& write : scenario.meas_writes) {
    if (write.index > sample) break;
    if (write.meas.enable) {
      meas = write.meas;
      stop = sample;
    } else if (stop == sample) {
      stop = write.index;
    }
  }
  uint64_t k = 0;
  while (msl::model::latch_sample(meas, k) + msl::model::kLatchAdvanceSamples <= stop) k++;
  return msl::model::latch_sample(meas, k);
}

// MEAS_STATUS once the writer has reached a sample
inline uint32_t status_at(const msl::model::Result& result, uint64_t sample) {
  uint32_t status = 0;
  for (const msl::model::LatchCompletion& completion : result.completions)
    if (completion.index <= sample) status = completion.status();
  return status;
}

}  // namespace tb::meas
