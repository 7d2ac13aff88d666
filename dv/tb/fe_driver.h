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
    switches_.clear();
    stage_ = kIdle;
  }
  // New stream contents from the next sample on, for a time line decided while the stream runs
  void replace(const std::vector<msl::model::PinSample>& samples) { samples_ = samples; }
  void append(const std::vector<msl::model::PinSample>& samples) {
    samples_.insert(samples_.end(), samples.begin(), samples.end());
  }
  void set_gap_probability(double probability) { gap_probability_ = probability; }

  // Driving stops after `limit` samples in total have been taken by the pins
  void run() { limit_ = UINT64_MAX; }
  void pause() { limit_ = position_ + (tb_.top()->fe_valid_i ? 1 : 0); }
  void run_to(uint64_t limit) { limit_ = limit; }

  // Sample-rate switch at sample `first`. The sample clock keeps its period through the strobe cycle
  // after sample first - 1. With no dead time sample `first` is taken at the end of that cycle and the new period
  // starts there. Otherwise that edge carries no sample, and the clock is held low, as a glitch-free clock mux does
  // while it changes source, until the first new edge dead_ps later, which takes sample `first`.
  struct RateSwitch {
    uint64_t first = 0;
    uint64_t period_ps = 0;
    uint64_t dead_ps = 0;
    uint64_t old_period_ps = 0;
    uint64_t last_old_ps = 0;  // edges that took samples first - 1 and first
    uint64_t first_new_ps = 0;
    uint64_t last_old_core = 0;  // core rising edges at those times
    uint64_t first_new_core = 0;
    int strobes = 0;        // fe_rate_switch_o cycles seen in the cycle after sample first - 1
    int stray_strobes = 0;  // and anywhere else
    uint64_t last_old_edge = 0;  // sample-clock edge numbers of the last old sample and of the last strobe seen
    uint64_t strobe_edge = 0;
    bool done = false;
  };
  void switch_at(uint64_t first, uint64_t period_ps, uint64_t dead_ps) {
    if (position_ >= first) tb_.fail("rate switch at sample " + std::to_string(first) + " set after it was taken");
    switches_.push_back(RateSwitch());
    RateSwitch& change = switches_.back();
    change.first = first;
    change.period_ps = period_ps;
    change.dead_ps = dead_ps;
    stage_ = kWaiting;
  }
  const std::vector<RateSwitch>& switches() const { return switches_; }

  uint64_t taken() const { return position_; }
  bool exhausted() const { return position_ >= samples_.size(); }
  const std::vector<msl::model::PinSample>& samples() const { return samples_; }

  void before_edge(Tb& tb) override {
    bool valid = tb.pins()->fe_valid_i;
    if (valid) position_++;

    // Strobe in the cycle after the last old sample only
    if (tb.pins()->fe_rate_switch_o) {
      if (!switches_.empty()) switches_.back().strobe_edge = tb.fe_cycles();
      if (stage_ == kStrobe)
        switches_.back().strobes++;
      else if (!switches_.empty())
        switches_.back().stray_strobes++;
      else
        stray_strobes_++;
    }

    if (stage_ == kStrobe) stage_ = switches_.back().dead_ps ? kHold : kNew;
    if (stage_ == kNew && valid) {
      RateSwitch& change = switches_.back();
      change.first_new_ps = tb.now_ps();
      change.first_new_core = tb.core_cycles();
      change.done = true;
      stage_ = kIdle;
    }
    if (stage_ == kWaiting && valid && position_ == switches_.back().first) {
      RateSwitch& change = switches_.back();
      change.last_old_ps = tb.now_ps();
      change.last_old_core = tb.core_cycles();
      change.last_old_edge = tb.fe_cycles();
      change.old_period_ps = tb.fe_clock().period_ps;
      stage_ = kStrobe;
    }
  }

  int stray_strobes() const { return stray_strobes_; }

  void after_edge(Tb& tb) override {
    Vmsl_top* top = tb.pins();
    bool valid = position_ < samples_.size() && position_ < limit_ && !tb.rng().chance(gap_probability_);
    if (stage_ == kStrobe) {
      RateSwitch& change = switches_.back();
      valid = change.dead_ps == 0 && position_ < samples_.size();
      if (!change.dead_ps) tb.switch_fe_clock(change.last_old_ps + change.old_period_ps, change.period_ps);
    } else if (stage_ == kHold) {
      RateSwitch& change = switches_.back();
      tb.switch_fe_clock(change.last_old_ps + change.old_period_ps + change.dead_ps, change.period_ps);
      valid = position_ < samples_.size();
      stage_ = kNew;
    } else if (stage_ == kNew) {
      valid = position_ < samples_.size();
    }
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
  enum Stage { kIdle, kWaiting, kStrobe, kHold, kNew };

  Tb& tb_;
  std::vector<msl::model::PinSample> samples_;
  uint64_t position_ = 0;
  uint64_t limit_ = UINT64_MAX;
  double gap_probability_ = 0.0;
  std::vector<RateSwitch> switches_;
  Stage stage_ = kIdle;
  int stray_strobes_ = 0;
};

}  // namespace tb
