// Clocks, resets and agents around the Verilated msl_top
#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vmsl_top.h"
#include "verilated.h"

class VerilatedFstC;
class VerilatedSaifC;

namespace tb {

struct TestFailure : std::runtime_error {
  explicit TestFailure(const std::string& message) : std::runtime_error(message) {}
};

class Rng {
 public:
  explicit Rng(uint64_t seed) : engine_(seed) {}
  uint64_t next() { return engine_(); }
  uint64_t below(uint64_t bound) { return bound ? engine_() % bound : 0; }
  uint64_t range(uint64_t low, uint64_t high) { return low + below(high - low + 1); }
  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(engine_); }
  bool chance(double probability) { return uniform() < probability; }

 private:
  std::mt19937_64 engine_;
};

class Tb;

// Agents sample the pins before a rising edge and drive new inputs after it
class Agent {
 public:
  virtual ~Agent() = default;
  virtual void before_edge(Tb&) {}
  virtual void after_edge(Tb&) {}
};

struct Clock {
  uint64_t period_ps = 1000;
  uint64_t next_toggle_ps = 0;
  bool level = false;
  bool running = true;
  bool stop_requested = false;
  uint64_t rises = 0;
  uint64_t resume_ps = 0;  // held low after the next falling edge until this rising edge, then resume_period_ps
  uint64_t resume_period_ps = 0;
};

struct Options {
  std::string test;
  uint64_t seed = 1;
  uint64_t core_period_ps = 2222;
  uint64_t fe_period_ps = 0;  // 0 lets the test choose
  uint64_t watchdog_cycles = 2000000;
  bool verbose = false;
  bool trace = false;
  bool force_clocks = false;  // PWR_CTRL.FORCE_CLOCKS set at every bring-up
};

class Tb {
 public:
  Tb(VerilatedContext* context, const Options& options);
  ~Tb();

  // Inputs driven after an edge are settled lazily, at the next edge or when someone looks at the pins
  Vmsl_top* top() {
    if (inputs_pending_) eval();
    return top_.get();
  }
  // The agents' own view, with no settling: an agent reads outputs only before an edge of its own clock
  Vmsl_top* pins() { return top_.get(); }
  Rng& rng() { return rng_; }
  const Options& options() const { return options_; }
  uint64_t now_ps() const { return now_ps_; }
  uint64_t core_cycles() const { return core_.rises; }
  uint64_t fe_cycles() const { return fe_.rises; }
  Clock& core_clock() { return core_; }
  Clock& fe_clock() { return fe_; }

  void set_periods(uint64_t core_ps, uint64_t fe_ps);
  void add_core_agent(Agent* agent) { core_agents_.push_back(agent); }
  void add_fe_agent(Agent* agent) { fe_agents_.push_back(agent); }

  // Resets are asynchronous and may change at any time
  void set_core_reset(bool asserted);
  void set_fe_reset(bool asserted);
  bool core_in_reset() const { return top_->core_rst_ni == 0; }
  bool fe_in_reset() const { return top_->fe_rst_ni == 0; }
  void stop_fe_clock() { fe_.stop_requested = true; }
  void start_fe_clock();
  // Clock mux: the sample clock stays low after its next falling edge, rises at first_rise_ps and then runs at
  // period_ps
  void switch_fe_clock(uint64_t first_rise_ps, uint64_t period_ps);

  // One-off actions at an absolute time
  void at(uint64_t time_ps, std::function<void()> action) { events_.emplace(time_ps, std::move(action)); }

  void step();
  void run_core_cycles(uint64_t cycles);
  void run_fe_cycles(uint64_t cycles);
  void run_until(const std::function<bool()>& done, uint64_t max_core_cycles, const std::string& what);

  // Watchdog
  void progress() { last_progress_ = core_.rises; }
  void set_watchdog(uint64_t cycles) { watchdog_ = cycles; }

  // Soft errors are collected and reported at the end; fail() stops the test
  [[noreturn]] void fail(const std::string& message);
  void error(const std::string& message);
  void check(bool condition, const std::string& message) {
    if (!condition) error(message);
  }
  int error_count() const { return errors_; }
  const std::string& first_error() const { return first_error_; }
  void note(const std::string& message) const;
  void eval();

  // Switching activity of one window into a SAIF file, in a build with MSL_TB_SAIF
  void open_activity(const std::string& path);
  void close_activity();

 private:
  void toggle(Clock& clock, uint8_t& pin);

  VerilatedContext* context_;
  Options options_;
  Rng rng_;
  std::unique_ptr<Vmsl_top> top_;
  Clock core_;
  Clock fe_;
  uint64_t now_ps_ = 0;
  std::vector<Agent*> core_agents_;
  std::vector<Agent*> fe_agents_;
  std::multimap<uint64_t, std::function<void()>> events_;
  uint64_t last_progress_ = 0;
  uint64_t watchdog_;
  int errors_ = 0;
  std::string first_error_;
  bool inputs_pending_ = false;
  class VerilatedFstC* trace_ = nullptr;
  class VerilatedSaifC* activity_ = nullptr;
  std::string activity_path_;
  uint64_t activity_start_ps_ = 0;
  uint64_t activity_last_ps_ = 0;
};

std::string hex(uint64_t value, int digits = 8);

}  // namespace tb
