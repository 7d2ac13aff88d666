// Sample-clock driver for fe_data_i, fe_valid_i and fe_blank_i
#pragma once

#include <cstdint>
#include <vector>

#include "msl_model.h"
#include "msl_synth.h"
#include "tb.h"

namespace tb {

// Pin samples of a synthesized stream
inline std::vector<msl::model::PinSample> pins_from(const msl::synth::Output& output) {
  std::vector<msl::model::PinSample> pins(output.data.size());
  for (size_t index = 0; index < pins.size(); index++) {
    pins[index].data = output.data[index];
    pins[index].blank = output.blank[index];
  }
  return pins;
}

class FeDriver : public Agent {
 public:
  explicit FeDriver(Tb& tb) : tb_(tb) { tb.add_fe_agent(this); }

  void load(const std::vector<msl::model::PinSample>& samples) {
    samples_ = samples;
    position_ = 0;
  }
  void append(const std::vector<msl::model::PinSample>& samples) {
    samples_.insert(samples_.end(), samples.begin(), samples.end());
  }
  void set_gap_probability(double probability) { gap_probability_ = probability; }

  // Driving stops after `limit` samples in total have been taken by the pins
  void run() { limit_ = UINT64_MAX; }
  void pause() { limit_ = position_ + (tb_.top()->fe_valid_i ? 1 : 0); }
  void run_to(uint64_t limit) { limit_ = limit; }

  uint64_t taken() const { return position_; }
  bool exhausted() const { return position_ >= samples_.size(); }
  const std::vector<msl::model::PinSample>& samples() const { return samples_; }

  void before_edge(Tb& tb) override {
    if (tb.top()->fe_valid_i) position_++;
  }

  void after_edge(Tb& tb) override {
    Vmsl_top* top = tb.top();
    bool valid = position_ < samples_.size() && position_ < limit_ && !tb.rng().chance(gap_probability_);
    top->fe_valid_i = valid;
    if (valid) {
      top->fe_data_i = samples_[position_].data & 0xF;
      top->fe_blank_i = samples_[position_].blank;
    } else {
      // Data pins carry junk in gaps so a design that ignores valid is caught
      top->fe_data_i = tb.rng().below(16);
      top->fe_blank_i = tb.rng().below(2);
    }
  }

 private:
  Tb& tb_;
  std::vector<msl::model::PinSample> samples_;
  uint64_t position_ = 0;
  uint64_t limit_ = UINT64_MAX;
  double gap_probability_ = 0.0;
};

}  // namespace tb
