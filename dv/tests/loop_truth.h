// Channel NCOs against the synthesizer's true code and carrier phase
#pragma once

#include <cmath>
#include <cstdint>
#include <vector>

#include "msl_model.h"
#include "msl_synth.h"

namespace tests {

struct EpochTruth {
  int64_t epoch = 0;
  uint64_t sample = 0;        // first sample of the prompt epoch
  double code_error = 0;      // chips, NCO minus truth
  double carrier_error = 0;   // cycles, truth minus NCO, in [-0.5, 0.5)
};

inline double wrap_to(double value, double period) { return value - period * std::floor(value / period + 0.5); }

// Fed with the per-sample trace of one channel, keeps the first sample of every prompt epoch
class TruthRecorder {
 public:
  TruthRecorder(const msl::synth::Satellite& satellite, const msl::synth::Config& config)
      : config_(config),
        code_start_(satellite.code_phase_chips),
        code_step_(msl::synth::kChipRate * (1.0 + satellite.doppler_hz / msl::synth::kL1Hz) / config.sample_rate_hz),
        carrier_start_(satellite.carrier_phase_cycles),
        carrier_step_((config.if_hz + satellite.doppler_hz) / config.sample_rate_hz) {}

  void operator()(const msl::model::SampleTrace& row) {
    if (row.prompt_epoch == last_epoch_) return;
    last_epoch_ = row.prompt_epoch;

    EpochTruth truth;
    truth.epoch = row.prompt_epoch;
    truth.sample = row.sample;
    // Position in first-rate sample periods, so that rate switches and their dead intervals are on the time line
    const double sample = msl::synth::sample_position(config_, row.sample);
    const double nco_code = row.code_chip + std::ldexp(static_cast<double>(row.code_frac), -32) +
                            static_cast<double>(msl::synth::kCodeLength) * static_cast<double>(row.prompt_epoch);
    truth.code_error = wrap_to(nco_code - (code_start_ + code_step_ * sample), msl::synth::kCodeLength);

    // Only the fraction of a cycle matters, so the integer parts are dropped first
    const double carrier = carrier_start_ + carrier_step_ * sample;
    const double nco_fraction = std::ldexp(static_cast<double>(static_cast<uint32_t>(row.carr)), -32);
    truth.carrier_error = wrap_to(carrier - std::floor(carrier) - nco_fraction, 1.0);
    epochs_.push_back(truth);
  }

  const std::vector<EpochTruth>& epochs() const { return epochs_; }

 private:
  msl::synth::Config config_;
  double code_start_;
  double code_step_;
  double carrier_start_;
  double carrier_step_;
  int64_t last_epoch_ = INT64_MIN;
  std::vector<EpochTruth> epochs_;
};

inline double code_rms(const std::vector<EpochTruth>& epochs, int64_t first, int64_t last) {
  double sum = 0;
  int64_t count = 0;
  for (const EpochTruth& truth : epochs) {
    if (truth.epoch < first || truth.epoch > last) continue;
    sum += truth.code_error * truth.code_error;
    count++;
  }
  return count ? std::sqrt(sum / static_cast<double>(count)) : NAN;
}

// Largest excursion of the unwrapped carrier error from where it stood at epoch first. A
// Costas loop may settle on either half cycle, so a slip shows as a step of about 0.5.
inline double carrier_excursion(const std::vector<EpochTruth>& epochs, int64_t first, int64_t last,
                                int64_t* worst_epoch = nullptr) {
  double unwrapped = 0;
  double previous = 0;
  bool started = false;
  double worst = 0;
  for (const EpochTruth& truth : epochs) {
    if (truth.epoch < first || truth.epoch > last) continue;
    if (started) unwrapped += wrap_to(truth.carrier_error - previous, 1.0);
    started = true;
    previous = truth.carrier_error;
    if (std::fabs(unwrapped) > worst) {
      worst = std::fabs(unwrapped);
      if (worst_epoch) *worst_epoch = truth.epoch;
    }
  }
  return started ? worst : NAN;
}

}  // namespace tests
