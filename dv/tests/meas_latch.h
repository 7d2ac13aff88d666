// Latch bookkeeping shared by the measurement-load tests
#pragma once

#include <cstdint>
#include <cstdio>
#include <string>

#include "host.h"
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

// Expects every measurement record of the model on ring 1. A record is required when the block after its marked
// record is complete before the run ends; the rest may still be in flight. Returns the number required.
inline size_t expect_meas_records(tb::RecordChecker& checker, const msl::model::Result& result, uint64_t samples) {
  uint64_t complete = (samples - 64) / msl::model::kSamplesPerBlock * msl::model::kSamplesPerBlock;
  size_t required = 0;
  for (const msl::model::ChannelResult& channel : result.channels) {
    for (const msl::model::MeasRecord& record : channel.meas_records) {
      bool needed = record.post_sample + msl::model::kSamplesPerBlock <= complete;
      required += needed;
      checker.expect(channel.channel, msl::model::encode_meas_record(record), needed);
    }
  }
  return required;
}

// End of a run: every required measurement record matched, none dropped on ring 1, MEAS_STATUS as the model has it
inline void check_meas_end(tb::Env& env, tb::RecordChecker& checker, size_t required, uint32_t expected_status) {
  tb::Tb& tb = env.tb;
  checker.finish();
  tb.check(checker.matched() >= required,
           "measurement records matched " + std::to_string(checker.matched()) + " of " + std::to_string(required));
  uint32_t drops = env.axil.read_ok(MSL_RING_DROPS(MSL_RING_MEAS));
  tb.check(drops == 0, "RING_DROPS(1) = " + std::to_string(drops));
  uint32_t status = env.axil.read_ok(MSL_MEAS_STATUS);
  tb.check(status == expected_status,
           "MEAS_STATUS at the end " + tb::hex(status) + ", expected " + tb::hex(expected_status));
  std::printf("%llu measurement records matched\n", static_cast<unsigned long long>(checker.matched()));
}

}  // namespace tb::meas
