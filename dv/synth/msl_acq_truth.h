// Acquisition trials: seeded satellites and their truth at the snapshot start
#pragma once

#include <cmath>
#include <cstdint>
#include <string>

#include "msl_synth.h"

namespace msl {
namespace synth {

struct AcqTruth {
  int prn = 1;
  double doppler_hz = 0;
  double code_chips = 0;  // code phase of the signal at the snapshot start, [0, 1023)
};

// Code phase in chips of a satellite at a sample, modulo the code length
inline double truth_chips_at(const Satellite& satellite, double sample_rate_hz, uint64_t sample) {
  const double rate = kChipRate * (1.0 + satellite.doppler_hz / kL1Hz) / sample_rate_hz;
  const double chips = satellite.code_phase_chips + rate * static_cast<double>(sample);
  return chips - kCodeLength * std::floor(chips / kCodeLength);
}

inline AcqTruth acq_truth(const Satellite& satellite, double sample_rate_hz, uint64_t snapshot_start) {
  AcqTruth truth;
  truth.prn = satellite.prn;
  truth.doppler_hz = satellite.doppler_hz;
  truth.code_chips = truth_chips_at(satellite, sample_rate_hz, snapshot_start);
  return truth;
}

// Distance in chips between two code phases on the 1,023-chip circle
inline double code_distance(double first, double second) {
  double distance = std::fmod(std::fabs(first - second), static_cast<double>(kCodeLength));
  return std::fmin(distance, kCodeLength - distance);
}

// One satellite of a trial: PRN, code phase and Doppler drawn from the seed, Doppler inside the span
inline Satellite trial_satellite(uint64_t seed, double cn0_dbhz, double lowest_hz, double highest_hz) {
  Random random(seed * 0x2545F4914F6CDD1Dull + 17);
  Satellite satellite;
  satellite.prn = 1 + static_cast<int>(random.next() % 32);
  satellite.code_phase_chips = random.uniform() * kCodeLength;
  satellite.doppler_hz = lowest_hz + random.uniform() * (highest_hz - lowest_hz);
  satellite.carrier_phase_cycles = random.uniform();
  satellite.cn0_dbhz = cn0_dbhz;
  satellite.data_seed = seed;
  satellite.first_bit = random.next() % 1000;
  return satellite;
}

}  // namespace synth
}  // namespace msl
