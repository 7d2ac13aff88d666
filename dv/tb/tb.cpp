// Event loop of the two clock domains
#include "tb.h"

#include <algorithm>
#include <cstdio>
#include <fstream>
#include <limits>
#include <sstream>

#ifdef MSL_TB_TRACE
#include "verilated_fst_c.h"
#endif
#ifdef MSL_TB_SAIF
#include "verilated_saif_c.h"
#endif

namespace tb {

std::string hex(uint64_t value, int digits) {
  char text[32];
  std::snprintf(text, sizeof(text), "0x%0*llx", digits, static_cast<unsigned long long>(value));
  return text;
}

Tb::Tb(VerilatedContext* context, const Options& options)
    : context_(context), options_(options), rng_(options.seed), top_(new Vmsl_top(context, "top")),
      watchdog_(options.watchdog_cycles) {
  top_->core_clk_i = 0;
  top_->fe_clk_i = 0;
  top_->core_rst_ni = 1;
  top_->fe_rst_ni = 1;
  top_->test_mode_i = 0;
  top_->fe_data_i = 0;
  top_->fe_valid_i = 0;
  top_->fe_blank_i = 0;
  top_->s_axil_awvalid_i = 0;
  top_->s_axil_wvalid_i = 0;
  top_->s_axil_bready_i = 0;
  top_->s_axil_arvalid_i = 0;
  top_->s_axil_rready_i = 0;
  top_->m_axi_awready_i = 0;
  top_->m_axi_wready_i = 0;
  top_->m_axi_bvalid_i = 0;
  set_periods(options.core_period_ps, options.fe_period_ps ? options.fe_period_ps : 8 * options.core_period_ps);
  eval();

  // Resets start asserted with a falling edge, so asynchronous resets act before the first clock
  top_->core_rst_ni = 0;
  top_->fe_rst_ni = 0;
  eval();
}

Tb::~Tb() {
  top_->final();

  // Coverage goes to the file named by +verilator+coverage+file+, pass or fail. It is written
  // here because the counters live in the model, which is deleted with this object.
#if VM_COVERAGE
  context_->coveragep()->write();
#endif
#ifdef MSL_TB_TRACE
  if (trace_) trace_->close();
#endif
  close_activity();
}

void Tb::set_periods(uint64_t core_ps, uint64_t fe_ps) {
  core_.period_ps = core_ps;
  fe_.period_ps = fe_ps;

  // Random phase between the clocks so their edges do not always coincide
  if (now_ps_ == 0) {
    core_.next_toggle_ps = core_ps / 2;
    fe_.next_toggle_ps = fe_ps / 2 + rng_.below(fe_ps);
  }
}

void Tb::start_fe_clock() {
  if (fe_.running) {
    fe_.stop_requested = false;
    return;
  }
  fe_.running = true;
  fe_.stop_requested = false;
  fe_.next_toggle_ps = now_ps_ + fe_.period_ps / 2;
}

void Tb::switch_fe_clock(uint64_t first_rise_ps, uint64_t period_ps) {
  uint64_t fall_ps = fe_.level ? fe_.next_toggle_ps : fe_.next_toggle_ps + fe_.period_ps / 2;
  if (first_rise_ps <= fall_ps) fail("sample clock switch to a rising edge before the falling one");
  fe_.resume_ps = first_rise_ps;
  fe_.resume_period_ps = period_ps;
}

void Tb::set_core_reset(bool asserted) {
  top_->core_rst_ni = asserted ? 0 : 1;
  eval();
}

void Tb::set_fe_reset(bool asserted) {
  top_->fe_rst_ni = asserted ? 0 : 1;
  eval();
}

void Tb::eval() {
  inputs_pending_ = false;
  top_->eval();
#ifdef MSL_TB_TRACE
  if (!trace_) {
    context_->traceEverOn(true);
    trace_ = new VerilatedFstC;
    top_->trace(trace_, 99);
    trace_->open("trace.fst");
  }
  trace_->dump(now_ps_);
#endif
#ifdef MSL_TB_SAIF
  // A second eval at the same time goes 1 ps later, because Verilator drops a dump that does not move time
  if (activity_) {
    activity_last_ps_ = std::max(now_ps_, activity_last_ps_ + 1);
    activity_->dump(activity_last_ps_);
  }
#endif
  if (context_->gotError()) {
    context_->gotError(false);
    fail("assertion or $error in the design at " + std::to_string(now_ps_) + " ps");
  }
}

void Tb::open_activity(const std::string& path) {
#ifdef MSL_TB_SAIF
  if (activity_) fail("SAIF window " + path + " opened while " + activity_path_ + " is open");
  context_->traceEverOn(true);
  activity_ = new VerilatedSaifC;
  top_->trace(activity_, 99);
  activity_->open(path.c_str());
  activity_path_ = path;
  activity_start_ps_ = now_ps_;
  activity_last_ps_ = now_ps_;
  activity_->dump(now_ps_);
#else
  fail("SAIF window " + path + " needs a testbench built with MSL_TB_SAIF=1");
#endif
}

void Tb::close_activity() {
#ifdef MSL_TB_SAIF
  if (!activity_) return;
  activity_->close();
  delete activity_;
  activity_ = nullptr;

  // Verilator 5.052 counts DURATION from time 0 rather than from the open, which OpenSTA would
  // take as a much lower activity. The right length is written over the old digits and padded
  // with blanks. T0 keeps the wrong base, and OpenSTA reads only T1 and TC.
  uint64_t duration = activity_last_ps_ - activity_start_ps_;
  std::fstream file(activity_path_, std::ios::in | std::ios::out | std::ios::binary);
  std::string head(512, '\0');
  file.read(&head[0], static_cast<std::streamsize>(head.size()));
  head.resize(static_cast<size_t>(file.gcount()));
  const std::string key = "(DURATION ";
  size_t start = head.find(key);
  size_t end = start == std::string::npos ? start : head.find(')', start);
  std::string digits = std::to_string(duration);
  if (end == std::string::npos || digits.size() > end - start - key.size()) {
    error("no DURATION to correct in " + activity_path_);
    return;
  }
  digits.resize(end - start - key.size(), ' ');
  file.clear();
  file.seekp(static_cast<std::streamoff>(start + key.size()));
  file.write(digits.data(), static_cast<std::streamsize>(digits.size()));
  std::printf("activity %s: %llu ps from %llu ps\n", activity_path_.c_str(), static_cast<unsigned long long>(duration),
              static_cast<unsigned long long>(activity_start_ps_));
#endif
}

void Tb::toggle(Clock& clock, uint8_t& pin) {
  clock.level = !clock.level;
  pin = clock.level;
  uint64_t high = clock.period_ps / 2;
  clock.next_toggle_ps += clock.level ? high : clock.period_ps - high;
  if (!clock.level && clock.resume_ps) {
    clock.next_toggle_ps = clock.resume_ps;
    clock.period_ps = clock.resume_period_ps;
    clock.resume_ps = 0;
  }
  if (!clock.level && clock.stop_requested) {
    clock.running = false;
    clock.stop_requested = false;
  }
}

void Tb::step() {
  constexpr uint64_t kNever = std::numeric_limits<uint64_t>::max();
  uint64_t core_time = core_.running ? core_.next_toggle_ps : kNever;
  uint64_t fe_time = fe_.running ? fe_.next_toggle_ps : kNever;
  uint64_t event_time = events_.empty() ? kNever : events_.begin()->first;
  uint64_t time = std::min(core_time, std::min(fe_time, event_time));
  if (time == kNever) fail("no clock running and no event pending");
  now_ps_ = time;
  context_->time(time);

  // One-off actions land before any edge at the same time
  while (!events_.empty() && events_.begin()->first == time) {
    auto action = std::move(events_.begin()->second);
    events_.erase(events_.begin());
    action();
  }

  bool core_edge = core_time == time;
  bool fe_edge = fe_time == time;
  bool core_rise = core_edge && !core_.level;
  bool fe_rise = fe_edge && !fe_.level;
  if (core_rise)
    for (Agent* agent : core_agents_) agent->before_edge(*this);
  if (fe_rise)
    for (Agent* agent : fe_agents_) agent->before_edge(*this);

  if (core_edge) toggle(core_, top_->core_clk_i);
  if (fe_edge) toggle(fe_, top_->fe_clk_i);
  if (core_rise) core_.rises++;
  if (fe_rise) fe_.rises++;
  if (core_edge || fe_edge) eval();

  // Every eval copies all sampled values for the assertions, so the inputs driven here wait for the next one,
  // at the latest the falling edge of the same clock. An agent reads only the outputs of its own clock domain,
  // which the other domain's inputs reach through synchronizers alone.
  if (core_rise)
    for (Agent* agent : core_agents_) agent->after_edge(*this);
  if (fe_rise)
    for (Agent* agent : fe_agents_) agent->after_edge(*this);
  if (core_rise || fe_rise) inputs_pending_ = true;

  if (core_rise && core_.rises - last_progress_ > watchdog_)
    fail("watchdog: no progress for " + std::to_string(watchdog_) + " core cycles");
}

void Tb::run_core_cycles(uint64_t cycles) {
  uint64_t end = core_.rises + cycles;
  while (core_.rises < end) step();
}

void Tb::run_fe_cycles(uint64_t cycles) {
  uint64_t end = fe_.rises + cycles;
  while (fe_.rises < end) step();
}

void Tb::run_until(const std::function<bool()>& done, uint64_t max_core_cycles, const std::string& what) {
  uint64_t end = core_.rises + max_core_cycles;
  while (!done()) {
    if (core_.rises >= end) fail("timeout after " + std::to_string(max_core_cycles) + " core cycles: " + what);
    step();
  }
}

void Tb::fail(const std::string& message) {
  error(message);
  throw TestFailure(first_error_);
}

void Tb::error(const std::string& message) {
  errors_++;
  if (errors_ == 1) first_error_ = message;
  if (errors_ <= 20)
    std::printf("ERROR @%llu ps core %llu: %s\n", static_cast<unsigned long long>(now_ps_),
                static_cast<unsigned long long>(core_.rises), message.c_str());
}

void Tb::note(const std::string& message) const {
  if (options_.verbose) std::printf("[%llu ps] %s\n", static_cast<unsigned long long>(now_ps_), message.c_str());
}

}  // namespace tb
