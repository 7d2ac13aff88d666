// Two requests on one register or channel, swept cycle by cycle across the cycle in which they meet
#include <algorithm>
#include <deque>
#include <map>

#include "host.h"
#include "msl_acq.h"
#include "msl_synth.h"

namespace {

using msl::model::kSamplesPerBlock;
using tb::hex;

// Level of irq_o before each core edge, kept as the cycles at which it changes
class IrqTrace : public tb::Agent {
 public:
  explicit IrqTrace(tb::Tb& tb) { tb.add_core_agent(this); }
  void before_edge(tb::Tb& tb) override {
    bool level = tb.pins()->irq_o;
    if (!started_ || level != last_) changes_[tb.core_cycles()] = level;
    started_ = true;
    last_ = level;
  }

  // First cycle in [from, to) with irq_o at `value`, or `to`; every cycle before `to` must have been seen
  uint64_t find(uint64_t from, uint64_t to, bool value) const {
    if (from >= to) return to;
    auto next = changes_.upper_bound(from);
    bool level = next == changes_.begin() ? initial_ : std::prev(next)->second;
    if (level == value) return from;
    for (; next != changes_.end() && next->first < to; ++next)
      if (next->second == value) return next->first;
    return to;
  }
  void forget() {
    changes_.clear();
    initial_ = last_;
  }

 private:
  bool started_ = false;
  bool last_ = false;
  bool initial_ = false;
  std::map<uint64_t, bool> changes_;
};

void open_port(tb::Env& env) {
  env.bring_up();
  env.clear_status();
  env.axil.set_ready_probability(1.0);
  env.axil.write_ok(MSL_FE_CFG, MSL_FE_FORMAT_COMPLEX2 | MSL_FE_CFG_FE_ENABLE_MASK);
}

void release_front_end(tb::Env& env) {
  env.tb.run_fe_cycles(4);
  env.tb.set_fe_reset(false);
  env.wait_fifo_ready();
}

void break_stream(tb::Env& env) {
  env.tb.set_fe_reset(true);
  release_front_end(env);
}

// An open-loop channel far ahead of the writer: it is active but never picked
tb::ChannelSetup parked_channel(tb::Env& env, int channel) {
  tb::ChannelSetup setup;
  setup.channel = channel;
  setup.seeds = msl::model::ca_seeds(channel % 32 + 1);
  setup.code_freq = msl::synth::code_freq_word(0.0);
  setup.start_block = env.sample_index() / kSamplesPerBlock + 1000;
  return setup;
}

uint32_t wait_idle(tb::Env& env, int channel, const std::string& where) {
  uint64_t end = env.tb.core_cycles() + 20000;
  for (;;) {
    uint32_t status = env.channel_status(channel);
    if ((status & MSL_CH_STATUS_STATE_MASK) == MSL_CH_STATE_IDLE) return status;
    if (env.tb.core_cycles() > end) env.tb.fail(where + ": channel " + std::to_string(channel) + " never became idle, CH_STATUS " + hex(status));
    env.tb.run_core_cycles(16);
  }
}

void start_parked(tb::Env& env, int channel, const std::string& where) {
  wait_idle(env, channel, where);
  uint32_t status = env.start_channel(parked_channel(env, channel));
  if ((status & MSL_CH_STATUS_STATE_MASK) != MSL_CH_STATE_ACTIVE)
    env.tb.fail(where + ": start of channel " + std::to_string(channel) + " gave CH_STATUS " + hex(status));
}

uint32_t cause_of(uint32_t status) { return (status & MSL_CH_STATUS_CAUSE_MASK) >> MSL_CH_STATUS_CAUSE_SHIFT; }

const char* cause_name(uint32_t cause) {
  static const char* const names[] = {"none", "host", "overrun", "stream break", "4", "5", "6", "7"};
  return names[cause & 7];
}

// irq_o around one clear aimed at an event, `gap` cycles after the clear takes effect. A later event leaves irq_o low
// from the clear to the event, an event in the same cycle keeps it high, and an earlier one leaves it low. Adds the
// outcome to `pattern`.
void check_aimed_clear(tb::Tb& tb, const IrqTrace& trace, uint64_t from, uint64_t cleared, int64_t gap, uint32_t status,
                       uint32_t bit, const std::string& where, std::string& pattern) {
  const uint64_t end = tb.core_cycles();
  const uint64_t event = static_cast<uint64_t>(static_cast<int64_t>(cleared) + gap);
  uint64_t low = trace.find(from, end, false);
  uint64_t back = low < end ? trace.find(low, end, true) : end;
  pattern += " " + std::to_string(gap) + ":";
  pattern += low == end ? "set" : back < end ? "low" + std::to_string(back - low) : "clear";
  std::string seen = where + ": irq_o low from " + std::to_string(static_cast<int64_t>(low - cleared)) + " to " +
                     std::to_string(static_cast<int64_t>(back - cleared)) + " cycles after the clear took effect";
  if (gap > 0)
    tb.check(low == cleared && back == event, seen + ", expected 0 to " + std::to_string(gap));
  else if (gap == 0)
    tb.check(low == end, seen + ", expected the event in the same cycle to keep the bit set");
  else
    tb.check(low == cleared && back == end, seen + ", expected from 0 on");
  tb.check(((status & bit) != 0) == (gap >= 0), where + ": IRQ_STATUS " + hex(status));
}

// The second request `lead` cycles after the first, or before it when negative, each issued right after a core edge
void at_offset(tb::Env& env, int64_t lead, const std::function<void()>& first, const std::function<void()>& second) {
  if (lead >= 0) {
    first();
    env.tb.run_core_cycles(static_cast<uint64_t>(lead));
    second();
  } else {
    second();
    env.tb.run_core_cycles(static_cast<uint64_t>(-lead));
    first();
  }
}

// W1C of one IRQ_STATUS bit against a stream break that sets it. The clear and the event are each timed alone on
// irq_o, so the sweep knows which point puts both into the same cycle. `prepare` readies what the break will end.
int64_t sweep_break_clear(tb::Env& env, IrqTrace& trace, uint32_t bit, const char* name,
                          const std::function<void(const std::string&)>& prepare) {
  tb::Tb& tb = env.tb;
  tb::AxilDriver& axil = env.axil;
  const std::string what = std::string("W1C of ") + name;

  // Leaves the bit set and FE_STATUS clear, with the event source ready and only this bit enabled
  auto arm = [&](const std::string& where) {
    axil.write_ok(MSL_IRQ_ENABLE, 0);
    if (!(axil.read_ok(MSL_IRQ_STATUS) & bit)) {
      axil.write_ok(MSL_FE_STATUS, MSL_FE_STATUS_STREAM_BREAK_MASK);
      prepare(where);
      break_stream(env);
    }
    axil.write_ok(MSL_FE_STATUS, MSL_FE_STATUS_STREAM_BREAK_MASK);
    prepare(where);
    axil.write_ok(MSL_IRQ_ENABLE, bit);
    tb.run_core_cycles(4);
    if (!tb.top()->irq_o) tb.fail(where + ": irq_o low with " + name + " set and enabled");
  };

  // Clear alone
  arm(what + " alone");
  uint64_t issue = tb.core_cycles();
  axil.issue_write(MSL_IRQ_STATUS, bit);
  axil.wait();
  tb.run_core_cycles(30);
  uint64_t fall = trace.find(issue, tb.core_cycles(), false);
  if (fall == tb.core_cycles()) tb.fail(what + " alone never took irq_o low");
  const int64_t clear_latency = static_cast<int64_t>(fall - issue);

  // Event alone, with the bit clear
  if (axil.read_ok(MSL_IRQ_STATUS) & bit) tb.fail(what + " alone left the bit set");
  uint64_t assert_cycle = tb.core_cycles();
  tb.set_fe_reset(true);
  tb.run_core_cycles(60);
  uint64_t rise = trace.find(assert_cycle, tb.core_cycles(), true);
  if (rise == tb.core_cycles()) tb.fail(std::string("stream break never raised ") + name + " on irq_o");
  const int64_t event_latency = static_cast<int64_t>(rise - assert_cycle);
  release_front_end(env);
  std::printf("%s: clear reaches irq_o after %lld cycles, the break after %lld\n", name,
              static_cast<long long>(clear_latency), static_cast<long long>(event_latency));

  // Gap from the clear to the event, as seen on irq_o, from -4 to +4 cycles
  std::string pattern;
  for (int64_t gap = -4; gap <= 4; gap++) {
    std::string where = what + " with the break " + std::to_string(gap) + " cycles after it";
    arm(where);
    uint64_t issued = 0;
    uint64_t asserted = 0;
    at_offset(env, clear_latency - event_latency + gap,
              [&] {
                issued = tb.core_cycles();
                axil.issue_write(MSL_IRQ_STATUS, bit);
              },
              [&] {
                asserted = tb.core_cycles();
                tb.set_fe_reset(true);
              });
    axil.wait();
    const uint64_t cleared = issued + static_cast<uint64_t>(clear_latency);
    const uint64_t raised = asserted + static_cast<uint64_t>(event_latency);
    if (tb.core_cycles() < std::max(cleared, raised) + 30) tb.run_core_cycles(std::max(cleared, raised) + 30 - tb.core_cycles());
    uint32_t status = axil.read_ok(MSL_IRQ_STATUS);
    uint32_t fe_status = axil.read_ok(MSL_FE_STATUS);
    check_aimed_clear(tb, trace, std::min(issued, asserted), cleared, gap, status, bit, where, pattern);
    tb.check(fe_status & MSL_FE_STATUS_STREAM_BREAK_MASK, where + ": FE_STATUS " + hex(fe_status) + " without STREAM_BREAK");
    release_front_end(env);
    tb.progress();
  }
  std::printf("%s by gap from clear to break:%s\n", name, pattern.c_str());
  return clear_latency - event_latency;
}

// W1C of a register bit that the break sets, where no pin shows when either takes effect. The clear is swept over
// 21 cycles around `aim`, the lead of the break that would meet an IRQ_STATUS clear. Early breaks must leave the bit
// clear and late ones set, with one change between them.
void sweep_register_clear(tb::Env& env, uint32_t address, uint32_t bit, const char* name, int64_t aim,
                          const std::function<void(const std::string&)>& prepare) {
  tb::Tb& tb = env.tb;
  tb::AxilDriver& axil = env.axil;
  std::string pattern;
  int changes = 0;
  bool previous_set = false;
  for (int64_t gap = -10; gap <= 10; gap++) {
    std::string where = std::string("W1C of ") + name + " with the break " + std::to_string(aim + gap) + " cycles after it";
    if (!(axil.read_ok(address) & bit)) {
      axil.write_ok(MSL_FE_STATUS, MSL_FE_STATUS_STREAM_BREAK_MASK);
      prepare(where);
      break_stream(env);
    }
    if (address != MSL_FE_STATUS) {
      axil.write_ok(MSL_FE_STATUS, MSL_FE_STATUS_STREAM_BREAK_MASK);
      prepare(where);
    }
    if (!(axil.read_ok(address) & bit)) tb.fail(where + ": bit not set before the trial");
    at_offset(env, aim + gap, [&] { axil.issue_write(address, bit); }, [&] { tb.set_fe_reset(true); });
    const tb::AxilAccess& clear = axil.wait();
    tb.check(clear.response == 0, where + ": answered " + std::to_string(clear.response));
    tb.run_core_cycles(40);
    bool set = (axil.read_ok(address) & bit) != 0;
    if (gap > -10 && set != previous_set) changes++;
    previous_set = set;
    pattern += " " + std::to_string(aim + gap) + ":" + (set ? "set" : "clear");
    release_front_end(env);
    tb.progress();
  }
  std::printf("%s by lead of the break over the clear:%s\n", name, pattern.c_str());
  tb.check(changes == 1 && previous_set && pattern.find(":clear") != std::string::npos,
           std::string(name) + " does not go from clear to set exactly once over the sweep:" + pattern);
}

}  // namespace

// A W1C of IRQ_STATUS.STREAM_BREAK, CHAN_STOP or ACQ_DONE, of FE_STATUS.STREAM_BREAK or of CH_STOPPED against a
// front-end reset whose break sets the same bit, by stopping an active channel or ending a search in capture. The
// sample clock is eight core clocks and carries no samples, so a search waits in capture until the break.
MSL_TEST(meet_break_w1c, 125000, 15625) {
  tb::Tb& tb = env.tb;
  IrqTrace trace(tb);
  open_port(env);
  auto channel = [&](const std::string& where) { start_parked(env, 21, where); };
  int64_t break_aim = sweep_break_clear(env, trace, MSL_IRQ_STREAM_BREAK_MASK, "STREAM_BREAK", channel);
  trace.forget();
  int64_t stop_aim = sweep_break_clear(env, trace, MSL_IRQ_CHAN_STOP_MASK, "CHAN_STOP", channel);
  trace.forget();
  sweep_register_clear(env, MSL_FE_STATUS, MSL_FE_STATUS_STREAM_BREAK_MASK, "FE_STATUS.STREAM_BREAK", break_aim,
                       [](const std::string&) {});
  sweep_register_clear(env, MSL_CH_STOPPED_LO, 1u << 21, "CH_STOPPED bit 21", stop_aim, channel);
  sweep_break_clear(env, trace, MSL_IRQ_ACQ_DONE_MASK, "ACQ_DONE", [&](const std::string& where) {
    uint32_t status = env.axil.read_ok(msl::model::kAcqStatus);
    if (status && ((status >> msl::model::kAcqStatusErrorShift) & 7) != 2)
      tb.error(where + ": ACQ_STATUS " + hex(status) + " after a break in capture, expected error STREAM_BREAK");
    env.axil.write_ok(msl::model::kAcqCtrl, msl::model::kAcqCtrlStart);
    tb.run_core_cycles(50);
    if (!(env.axil.read_ok(msl::model::kAcqCtrl) & msl::model::kAcqCtrlBusy)) tb.fail(where + ": search not busy after START");
  });
}

// A host stop against a stream break on one active channel, from the break 12 cycles ahead of the stop write to
// 30 cycles behind it. Whichever wins, cause, CH_STOPPED and CHAN_STOP must agree, and once a break comes late
// enough to leave the host cause, no later one may take it.
MSL_TEST(meet_stop_break, 125000, 15625) {
  tb::Tb& tb = env.tb;
  tb::AxilDriver& axil = env.axil;
  IrqTrace trace(tb);
  open_port(env);
  const int channel = 38;
  const uint32_t mask = 1u << (channel % 32);

  std::string pattern;
  int64_t last_break = INT64_MIN;
  int64_t first_host = INT64_MAX;
  std::map<int64_t, int64_t> rise_after_break;
  for (int64_t lead = -12; lead <= 30; lead++) {
    std::string where = "break " + std::to_string(lead) + " cycles after the stop";
    axil.write_ok(MSL_FE_STATUS, MSL_FE_STATUS_STREAM_BREAK_MASK);
    axil.write_ok(MSL_IRQ_STATUS, MSL_IRQ_MASK);
    axil.write_ok(MSL_CH_STOPPED_HI, 0xFFFFFFFFu);
    start_parked(env, channel, where);
    uint32_t before = env.channel_status(channel);
    axil.write_ok(MSL_IRQ_ENABLE, MSL_IRQ_CHAN_STOP_MASK);
    tb.run_core_cycles(8);

    uint64_t asserted = 0;
    at_offset(env, lead, [&] { axil.issue_write(MSL_CH_CMD(channel), MSL_CH_CMD_STOP); },
              [&] {
                asserted = tb.core_cycles();
                tb.set_fe_reset(true);
              });
    const tb::AxilAccess& stop = axil.wait();
    tb.check(stop.response == 0, where + ": stop answered " + std::to_string(stop.response));
    tb.run_core_cycles(200);
    uint32_t status = wait_idle(env, channel, where);
    uint32_t stopped = axil.read_ok(MSL_CH_STOPPED_HI);
    uint32_t irq = axil.read_ok(MSL_IRQ_STATUS);
    uint64_t rise = trace.find(asserted, tb.core_cycles(), true);
    release_front_end(env);

    uint32_t cause = cause_of(status);
    pattern += std::string(" ") + std::to_string(lead) + ":" + (cause == msl::model::kCauseHost ? "H" : cause == msl::model::kCauseStreamBreak ? "B" : "?");
    tb.check((status & MSL_CH_STATUS_GEN_MASK) == (before & MSL_CH_STATUS_GEN_MASK),
             where + ": generation moved, CH_STATUS " + hex(before) + " then " + hex(status));
    if (cause == msl::model::kCauseStreamBreak) {
      last_break = lead;
      rise_after_break[static_cast<int64_t>(rise - asserted)]++;
      tb.check((stopped & mask) && (irq & MSL_IRQ_CHAN_STOP_MASK),
               where + ": cause stream break with CH_STOPPED_HI " + hex(stopped) + " IRQ_STATUS " + hex(irq));
    } else if (cause == msl::model::kCauseHost) {
      first_host = std::min(first_host, lead);
      tb.check(!(stopped & mask) && !(irq & MSL_IRQ_CHAN_STOP_MASK),
               where + ": cause host with CH_STOPPED_HI " + hex(stopped) + " IRQ_STATUS " + hex(irq));
    } else {
      tb.error(where + ": CH_STATUS " + hex(status) + " gives cause " + cause_name(cause));
    }
    tb.progress();
  }
  std::printf("cause by cycles from stop to break:%s\n", pattern.c_str());
  tb.check(last_break != INT64_MIN && first_host != INT64_MAX, "the sweep never crossed the meeting:" + pattern);
  tb.check(last_break < first_host, "a break " + std::to_string(last_break) + " cycles after the stop took the cause, but one " +
                                        std::to_string(first_host) + " cycles after it did not");
  std::string distances;
  for (const auto& [distance, count] : rise_after_break) distances += " " + std::to_string(distance) + "x" + std::to_string(count);
  std::printf("CHAN_STOP on irq_o after the break:%s cycles\n", distances.c_str());
}

namespace {

// A start whose block is already overrun, followed by a stop 0 to 12 cycles after the start's response. The start
// stops the channel at once with OVERRUN, so the stop finds it stopping or idle and changes nothing.
void stop_after_overrun(tb::Env& env, uint64_t start_block, const std::string& name) {
  tb::Tb& tb = env.tb;
  tb::AxilDriver& axil = env.axil;
  const int channel = 45;
  const uint32_t mask = 1u << (channel % 32);
  for (uint64_t delay = 0; delay <= 12; delay++) {
    std::string where = name + ", stop " + std::to_string(delay) + " cycles after the start";
    axil.write_ok(MSL_IRQ_STATUS, MSL_IRQ_MASK);
    axil.write_ok(MSL_CH_STOPPED_HI, 0xFFFFFFFFu);
    uint32_t before = wait_idle(env, channel, where);
    tb::ChannelSetup setup = parked_channel(env, channel);
    setup.start_block = start_block;
    msl::model::ChannelRun run = env.channel_run(setup);
    axil.write_ok(MSL_CH_CFG(channel), run.cfg);
    axil.write_ok(MSL_CH_SEEDS(channel), run.seeds);
    axil.write_ok(MSL_CH_START_BLOCK(channel), static_cast<uint32_t>(run.start_block));
    axil.write_ok(MSL_CH_CODE_FREQ(channel), run.code_freq);
    axil.write_ok(MSL_CH_CMD(channel), MSL_CH_CMD_START);
    tb.run_core_cycles(delay);
    axil.write_ok(MSL_CH_CMD(channel), MSL_CH_CMD_STOP);
    uint32_t status = wait_idle(env, channel, where);
    uint32_t stopped = axil.read_ok(MSL_CH_STOPPED_HI);
    uint32_t irq = axil.read_ok(MSL_IRQ_STATUS);
    uint32_t generation = (before & MSL_CH_STATUS_GEN_MASK) >> MSL_CH_STATUS_GEN_SHIFT;
    uint32_t want_generation = (generation + 1) & 3;
    tb.check(cause_of(status) == msl::model::kCauseOverrun && !(status & MSL_CH_STATUS_REFUSED_MASK),
             where + ": CH_STATUS " + hex(status) + ", cause " + cause_name(cause_of(status)) + ", expected overrun");
    tb.check((status & MSL_CH_STATUS_GEN_MASK) >> MSL_CH_STATUS_GEN_SHIFT == want_generation,
             where + ": CH_STATUS " + hex(status) + ", expected generation " + std::to_string(want_generation));
    tb.check((stopped & mask) && (irq & MSL_IRQ_CHAN_STOP_MASK),
             where + ": CH_STOPPED_HI " + hex(stopped) + " IRQ_STATUS " + hex(irq) + ", expected the overrun stop in both");
    tb.progress();
  }
}

std::vector<msl::model::PinSample> random_pins(tb::Tb& tb, size_t count) {
  std::vector<msl::model::PinSample> pins(count);
  for (msl::model::PinSample& pin : pins) pin.data = static_cast<uint8_t>(tb.rng().below(16));
  return pins;
}

// Feeds `samples` more samples and waits until the writer has taken all but the delay line
void feed(tb::Env& env, uint64_t samples) {
  uint64_t target = env.fe.taken() + samples;
  env.fe.run_to(target);
  env.tb.run_until([&] { return env.fe.taken() >= target; }, 100 * samples * 8 + 10000, "samples taken");
  env.tb.run_core_cycles(400);
}

}  // namespace

// Stop against the overrun of a start, once for a block written before the last FIFO clear and once for a block
// 63 behind the writer. The samples are paused, so the writer's block does not move during a sweep.
MSL_TEST(meet_stop_overrun, 31250, 15625) {
  tb::Tb& tb = env.tb;
  open_port(env);
  env.fe.load(random_pins(tb, 80 * kSamplesPerBlock));
  env.fe.set_gap_probability(0.0);

  feed(env, 3 * kSamplesPerBlock + 300);
  break_stream(env);
  env.clear_status();
  uint64_t index = env.sample_index();
  tb.check(index % kSamplesPerBlock == 0 && index >= 4 * kSamplesPerBlock,
           "SAMPLE_INDEX " + std::to_string(index) + " after the clear, expected a block start after block 3");
  stop_after_overrun(env, 1, "block 1 written before the clear");

  feed(env, 67 * kSamplesPerBlock);
  uint64_t writer = env.sample_index() / kSamplesPerBlock;
  std::printf("writer in block %llu\n", static_cast<unsigned long long>(writer));
  stop_after_overrun(env, writer - 63, "block 63 behind the writer");
  uint64_t after = env.sample_index() / kSamplesPerBlock;
  tb.check(after == writer, "the writer moved from block " + std::to_string(writer) + " to " + std::to_string(after));
}

// A start whose block lies before the last FIFO clear, against a front-end reset from 16 cycles before the start
// write to 24 cycles after it. An early break refuses the start, a late one finds the channel stopped by its overrun,
// and in between the channel is stopped by the break. The order of the three must hold across the sweep.
MSL_TEST(meet_start_break, 31250, 15625) {
  tb::Tb& tb = env.tb;
  tb::AxilDriver& axil = env.axil;
  open_port(env);
  env.fe.load(random_pins(tb, 8 * kSamplesPerBlock));
  env.fe.set_gap_probability(0.0);
  feed(env, 3 * kSamplesPerBlock + 300);
  break_stream(env);
  const int channel = 50;
  const uint32_t mask = 1u << (channel % 32);

  std::string pattern;
  int last_rank = 0;
  std::map<char, int> seen;
  for (int64_t lead = -16; lead <= 24; lead++) {
    std::string where = "break " + std::to_string(lead) + " cycles after the start";
    axil.write_ok(MSL_FE_STATUS, MSL_FE_STATUS_STREAM_BREAK_MASK);
    axil.write_ok(MSL_IRQ_STATUS, MSL_IRQ_MASK);
    axil.write_ok(MSL_CH_STOPPED_HI, 0xFFFFFFFFu);
    uint32_t before = wait_idle(env, channel, where);
    tb::ChannelSetup setup = parked_channel(env, channel);
    setup.start_block = 1;
    msl::model::ChannelRun run = env.channel_run(setup);
    axil.write_ok(MSL_CH_CFG(channel), run.cfg);
    axil.write_ok(MSL_CH_SEEDS(channel), run.seeds);
    axil.write_ok(MSL_CH_START_BLOCK(channel), static_cast<uint32_t>(run.start_block));
    axil.write_ok(MSL_CH_CODE_FREQ(channel), run.code_freq);
    tb.run_core_cycles(8);

    at_offset(env, lead, [&] { axil.issue_write(MSL_CH_CMD(channel), MSL_CH_CMD_START); }, [&] { tb.set_fe_reset(true); });
    const tb::AxilAccess& start = axil.wait();
    tb.check(start.response == 0, where + ": start answered " + std::to_string(start.response));
    tb.run_core_cycles(200);
    uint32_t status = wait_idle(env, channel, where);
    uint32_t stopped = axil.read_ok(MSL_CH_STOPPED_HI);
    uint32_t irq = axil.read_ok(MSL_IRQ_STATUS);
    release_front_end(env);

    uint32_t old_generation = (before & MSL_CH_STATUS_GEN_MASK) >> MSL_CH_STATUS_GEN_SHIFT;
    uint32_t generation = (status & MSL_CH_STATUS_GEN_MASK) >> MSL_CH_STATUS_GEN_SHIFT;
    uint32_t cause = cause_of(status);
    char outcome = '?';
    int rank = 0;
    if (status & MSL_CH_STATUS_REFUSED_MASK) {
      outcome = 'R';
      rank = 1;
      tb.check(generation == old_generation && (irq & MSL_IRQ_REFUSED_MASK) && !(stopped & mask) && !(irq & MSL_IRQ_CHAN_STOP_MASK),
               where + ": refused start with CH_STATUS " + hex(status) + " IRQ_STATUS " + hex(irq) + " CH_STOPPED_HI " + hex(stopped));
    } else if (cause == msl::model::kCauseStreamBreak || cause == msl::model::kCauseOverrun) {
      outcome = cause == msl::model::kCauseStreamBreak ? 'B' : 'O';
      rank = cause == msl::model::kCauseStreamBreak ? 2 : 3;
      tb.check(generation == ((old_generation + 1) & 3) && (stopped & mask) && (irq & MSL_IRQ_CHAN_STOP_MASK) && !(irq & MSL_IRQ_REFUSED_MASK),
               where + ": taken start stopped with cause " + cause_name(cause) + ", CH_STATUS " + hex(status) + " IRQ_STATUS " +
                   hex(irq) + " CH_STOPPED_HI " + hex(stopped));
    } else {
      tb.error(where + ": CH_STATUS " + hex(status) + " gives cause " + cause_name(cause) + " without REFUSED");
    }
    tb.check(rank >= last_rank, where + ": outcome " + std::string(1, outcome) + " after a later-ranked one in the sweep");
    last_rank = std::max(last_rank, rank);
    seen[outcome]++;
    pattern += " " + std::to_string(lead) + ":" + outcome;
    tb.progress();
  }
  std::printf("start outcome by cycles from start to break (R refused, B break, O overrun):%s\n", pattern.c_str());
  tb.check(seen['R'] && seen['O'], "the sweep never crossed the meeting:" + pattern);
}

namespace {

// W1C of one IRQ_STATUS bit aimed at events that fall on an exact grid of core cycles, `period_limit` cycles apart
// at most. The grid and the clear latency are measured first, then each trial aims one clear at one event.
void sweep_grid_clear(tb::Env& env, IrqTrace& trace, uint32_t bit, const char* name, uint64_t period_limit) {
  tb::Tb& tb = env.tb;
  tb::AxilDriver& axil = env.axil;
  axil.write_ok(MSL_IRQ_ENABLE, 0);
  axil.write_ok(MSL_IRQ_STATUS, bit);
  axil.write_ok(MSL_IRQ_ENABLE, bit);

  // A rise of irq_o as soon as the bit is enabled comes from an event during the writes, not on the grid
  tb.run_core_cycles(8);
  for (int attempt = 0; attempt < 3 && tb.top()->irq_o; attempt++) {
    axil.write_ok(MSL_IRQ_STATUS, bit);
    tb.run_core_cycles(8);
  }
  if (tb.top()->irq_o) tb.fail(std::string(name) + " still high after three clears");

  auto next_rise = [&](const std::string& what) {
    uint64_t from = tb.core_cycles();
    uint64_t checked = from;
    while (tb.core_cycles() < from + 2 * period_limit) {
      tb.run_core_cycles(64);
      uint64_t rise = trace.find(checked, tb.core_cycles(), true);
      if (rise < tb.core_cycles()) return rise;
      checked = tb.core_cycles();
    }
    tb.fail(std::string(name) + " never reached irq_o while waiting for " + what);
  };
  auto run_to = [&](uint64_t cycle) {
    if (tb.core_cycles() > cycle) tb.fail("aim point " + std::to_string(cycle) + " already passed");
    tb.run_core_cycles(cycle - tb.core_cycles());
  };

  // Grid and clear latency
  uint64_t rise = next_rise("the first event");
  uint64_t issue = tb.core_cycles() + 8;
  run_to(issue);
  axil.issue_write(MSL_IRQ_STATUS, bit);
  axil.wait();
  tb.run_core_cycles(30);
  uint64_t fall = trace.find(issue, tb.core_cycles(), false);
  if (fall == tb.core_cycles()) tb.fail(std::string("W1C of ") + name + " alone never took irq_o low");
  const uint64_t clear_latency = fall - issue;
  uint64_t second = next_rise("the second event");
  axil.write_ok(MSL_IRQ_STATUS, bit);
  uint64_t third = next_rise("the third event");
  const uint64_t period = second - rise;
  tb.check(third - second == period, std::string(name) + " events " + std::to_string(period) + " and " +
                                         std::to_string(third - second) + " cycles apart, so they are not on a grid");
  std::printf("%s every %llu cycles, clear reaches irq_o after %llu\n", name, static_cast<unsigned long long>(period),
              static_cast<unsigned long long>(clear_latency));

  // After a clear that comes too late, one event passes to set the bit again
  std::string pattern;
  uint64_t event = third;
  for (int64_t gap : {3, 2, 1, 0, -1}) {
    event += period;
    std::string where = std::string("W1C of ") + name + " taking effect " + std::to_string(gap) + " cycles before an event";
    if (!(axil.read_ok(MSL_IRQ_STATUS) & bit)) {
      event += period;
      run_to(event - period + 100);
    }
    if (!(axil.read_ok(MSL_IRQ_STATUS) & bit)) tb.fail(where + ": bit not set before the trial");
    const uint64_t cleared = static_cast<uint64_t>(static_cast<int64_t>(event) - gap);
    run_to(cleared - clear_latency);
    axil.issue_write(MSL_IRQ_STATUS, bit);
    axil.wait();
    run_to(std::max(cleared, event) + 30);
    check_aimed_clear(tb, trace, cleared - 20, cleared, gap, axil.read_ok(MSL_IRQ_STATUS), bit, where, pattern);
    tb.progress();
  }
  std::printf("%s by cycles from clear to event:%s\n", name, pattern.c_str());
}

}  // namespace

// W1C of IRQ_STATUS.MEAS_DONE against latch completions. The sample clock is exactly 1.5 core clocks with no gaps
// and no channel is active, so every latch completes at the same point of its 131,072-sample period.
MSL_TEST(meet_latch_w1c, 23436, 15624) {
  tb::Tb& tb = env.tb;
  tb::AxilDriver& axil = env.axil;
  IrqTrace trace(tb);
  open_port(env);
  const uint64_t period_samples = 131072;
  env.fe.load(random_pins(tb, 10 * period_samples));
  env.fe.set_gap_probability(0.0);
  env.fe.run();
  tb.run_core_cycles(2000);
  uint64_t first = env.sample_index() + 4096;
  axil.write_ok(MSL_MEAS_PERIOD_INT, static_cast<uint32_t>(period_samples));
  axil.write_ok(MSL_MEAS_PERIOD_FRAC, 0);
  axil.write_ok(MSL_MEAS_FIRST_LO, static_cast<uint32_t>(first));
  axil.write_ok(MSL_MEAS_FIRST_HI, static_cast<uint32_t>(first >> 32));
  axil.write_ok(MSL_MEAS_CTRL, MSL_MEAS_CTRL_ENABLE_MASK);
  uint32_t sequence = axil.read_ok(MSL_MEAS_STATUS) & 0xFFFF;
  uint64_t from = tb.core_cycles();
  sweep_grid_clear(env, trace, MSL_IRQ_MEAS_DONE_MASK, "MEAS_DONE", 2 * period_samples);

  // No latch was lost to a clear
  uint32_t last = axil.read_ok(MSL_MEAS_STATUS) & 0xFFFF;
  uint64_t events = (tb.core_cycles() - from) * 2 / 3 / period_samples;
  tb.check(((last - sequence) & 0xFFFF) == events, "MEAS_STATUS sequence went from " + std::to_string(sequence) + " to " +
                                                      std::to_string(last) + " over " + std::to_string(events) + " periods");
}

// W1C of IRQ_STATUS.WAKE against the end of off intervals. With no channel, one on block, one off block and one
// settling block, the sequencer repeats every three blocks on the same cycles.
MSL_TEST(meet_wake_w1c, 23436, 15624) {
  tb::Tb& tb = env.tb;
  tb::AxilDriver& axil = env.axil;
  IrqTrace trace(tb);
  open_port(env);
  env.fe.load(random_pins(tb, 120 * kSamplesPerBlock));
  env.fe.set_gap_probability(0.0);
  env.fe.run();
  tb.run_core_cycles(2000);
  axil.write_ok(MSL_PWR_ON_BLOCKS, 1);
  axil.write_ok(MSL_PWR_OFF_BLOCKS, 1);
  axil.write_ok(MSL_PWR_WAKE_BLOCKS, 1);
  axil.write_ok(MSL_PWR_CTRL, MSL_PWR_CTRL_DUTY_ENABLE_MASK | (tb.options().force_clocks ? MSL_PWR_CTRL_FORCE_CLOCKS_MASK : 0));
  uint32_t off_before = axil.read_ok(MSL_PWR_OFF_COUNT);
  uint64_t from = tb.core_cycles();
  sweep_grid_clear(env, trace, MSL_IRQ_WAKE_MASK, "WAKE", 4 * 1536 * 3);

  // One off block per interval, so none was skipped around the clears
  uint64_t intervals = (tb.core_cycles() - from) / (3 * 1536);
  uint32_t off_blocks = axil.read_ok(MSL_PWR_OFF_COUNT) - off_before;
  tb.check(off_blocks + 1 >= intervals && off_blocks <= intervals + 1,
           std::to_string(off_blocks) + " blocks started with fe_enable_o low over " + std::to_string(intervals) + " intervals");
}

namespace {

// A 256-chip code at exactly four samples a chip, so that each block ends one epoch: sets FE_RATE_K and CODE_LENGTH,
// starts the samples and returns the CH_CODE_FREQ that gives a quarter chip per sample in the model
uint32_t block_code(tb::Env& env) {
  const uint32_t rate_k = 1u << 28;
  const uint32_t quarter_chip = 1u << 30;
  uint32_t low = 0;
  uint32_t high = 0xFFFFFFFFu;
  while (low < high) {
    uint32_t middle = low + (high - low) / 2;
    if (msl::model::code_inc_from_freq(middle, rate_k) < quarter_chip)
      low = middle + 1;
    else
      high = middle;
  }
  if (msl::model::code_inc_from_freq(low, rate_k) != quarter_chip)
    env.tb.fail("no CH_CODE_FREQ gives a code increment of a quarter chip in the model");
  env.axil.write_ok(MSL_FE_RATE_K, rate_k);
  env.axil.write_ok(MSL_CODE_LENGTH, 256);
  env.fe.load(random_pins(env.tb, 80 * kSamplesPerBlock));
  env.fe.set_gap_probability(0.0);
  env.fe.run();
  env.tb.run_core_cycles(2000);
  return low;
}

}  // namespace

// W1C of IRQ_STATUS.RING_FULL against drops. One open-loop channel runs a 256-chip code at exactly four samples a
// chip, so each block ends one epoch and posts one record, and the epoch ring holds a single record that is never
// read, so every record after the first is dropped on the same cycle of its block.
MSL_TEST(meet_full_w1c, 23436, 15624) {
  tb::Tb& tb = env.tb;
  tb::AxilDriver& axil = env.axil;
  IrqTrace trace(tb);
  open_port(env);
  const uint32_t code_freq = block_code(env);
  tb::RingReader ring(tb, axil, env.memory, MSL_RING_EPOCH);
  ring.configure(0x09'0000'0000ull, 0);
  tb::ChannelSetup setup = parked_channel(env, 12);
  setup.start_block = env.sample_index() / kSamplesPerBlock + 2;
  setup.code_freq = code_freq;
  uint32_t status = env.start_channel(setup);
  if ((status & MSL_CH_STATUS_STATE_MASK) != MSL_CH_STATE_ACTIVE) tb.fail("channel 12 start gave CH_STATUS " + hex(status));
  uint64_t end = tb.core_cycles() + 8 * 1536;
  uint32_t drops = 0;
  while ((drops = axil.read_ok(MSL_RING_DROPS(MSL_RING_EPOCH))) == 0) {
    if (tb.core_cycles() > end) tb.fail("no record dropped within eight blocks of the start");
    tb.run_core_cycles(100);
  }
  tb.run_core_cycles(10 * 1536);

  sweep_grid_clear(env, trace, MSL_IRQ_RING_FULL_MASK, "RING_FULL", 2 * 1536);
  uint32_t later = axil.read_ok(MSL_RING_DROPS(MSL_RING_EPOCH));
  tb.check(later > drops + 8, "RING_DROPS went from " + std::to_string(drops) + " to " + std::to_string(later));
  tb.check(axil.read_ok(MSL_RING_WRITE_INDEX(MSL_RING_EPOCH)) == 1, "the one-record ring took more than one record");
  status = env.channel_status(12);
  tb.check(status == ((status & MSL_CH_STATUS_GEN_MASK) | MSL_CH_STATE_ACTIVE), "channel 12 after the sweep: CH_STATUS " + hex(status));
}

// W1C of IRQ_STATUS.RATE_SWITCH against switch completions. The switches keep the sample rate, no channel is active
// and the sample clock is exactly 1.5 core clocks, so each completion comes at the same cycle of its switch block B.
// That cycle is measured once, and each later switch has its clear aimed at it.
MSL_TEST(meet_switch_w1c, 23436, 15624) {
  tb::Tb& tb = env.tb;
  tb::AxilDriver& axil = env.axil;
  IrqTrace trace(tb);
  open_port(env);
  env.fe.load(random_pins(tb, 120 * kSamplesPerBlock));
  env.fe.set_gap_probability(0.0);
  env.fe.run();
  tb.run_core_cycles(2000);
  const uint32_t bit = MSL_IRQ_RATE_SWITCH_MASK;
  const uint64_t block_cycles = 1536;
  axil.write_ok(MSL_RS_RATE_K, axil.read_ok(MSL_FE_RATE_K));
  axil.write_ok(MSL_RS_RATIO, 1u << 24);
  axil.write_ok(MSL_RS_INC_SCALE, 1u << 24);
  axil.write_ok(MSL_RS_PERIOD_INT, axil.read_ok(MSL_MEAS_PERIOD_INT));
  axil.write_ok(MSL_RS_PERIOD_FRAC, 0);
  axil.write_ok(MSL_RS_CORE_RATIO, 0xAAAAAAABu);
  axil.write_ok(MSL_IRQ_ENABLE, bit);

  // ARM and wait for B, which is shown as soon as it is decided
  auto arm = [&]() -> uint64_t {
    uint32_t previous = axil.read_ok(MSL_RS_BLOCK);
    uint64_t writer = env.sample_index() / kSamplesPerBlock;
    uint32_t response = axil.write32(MSL_RS_CTRL, MSL_RS_CTRL_ARM_MASK);
    if (response != 0) tb.fail("ARM answered " + std::to_string(response));
    uint32_t block = axil.read_ok(MSL_RS_BLOCK);
    if (block == previous || block < writer + 4 || block > writer + 5)
      tb.fail("RS_BLOCK " + std::to_string(block) + " right after ARM with the writer in block " + std::to_string(writer));
    return block;
  };
  auto wait_done = [&]() {
    uint64_t end = tb.core_cycles() + 8 * block_cycles;
    while (!(axil.read_ok(MSL_RS_CTRL) & MSL_RS_CTRL_DONE_MASK)) {
      if (tb.core_cycles() > end) tb.fail("rate switch not done within eight blocks");
      tb.run_core_cycles(50);
    }
    axil.write_ok(MSL_RS_CTRL, MSL_RS_CTRL_DONE_MASK);
  };
  auto run_to = [&](uint64_t cycle) {
    if (tb.core_cycles() > cycle) tb.fail("aim point " + std::to_string(cycle) + " already passed");
    tb.run_core_cycles(cycle - tb.core_cycles());
  };

  // Completion cycle against B, twice, then the clear latency
  uint64_t reference_block = 0;
  uint64_t reference_rise = 0;
  for (int round = 0; round < 2; round++) {
    axil.write_ok(MSL_IRQ_STATUS, bit);
    uint64_t from = tb.core_cycles() + 8;
    uint64_t block = arm();
    wait_done();
    uint64_t rise = trace.find(from, tb.core_cycles(), true);
    if (rise == tb.core_cycles()) tb.fail("RATE_SWITCH never reached irq_o");
    if (round == 0) {
      reference_block = block;
      reference_rise = rise;
    } else {
      tb.check(rise - reference_rise == block_cycles * (block - reference_block),
               "completions " + std::to_string(rise - reference_rise) + " cycles apart for switch blocks " +
                   std::to_string(block - reference_block) + " apart, so they are not on a grid");
    }
  }
  uint64_t issue = tb.core_cycles();
  axil.issue_write(MSL_IRQ_STATUS, bit);
  axil.wait();
  tb.run_core_cycles(30);
  uint64_t fall = trace.find(issue, tb.core_cycles(), false);
  if (fall == tb.core_cycles()) tb.fail("W1C of RATE_SWITCH alone never took irq_o low");
  const uint64_t clear_latency = fall - issue;
  std::printf("RATE_SWITCH clear reaches irq_o after %llu cycles\n", static_cast<unsigned long long>(clear_latency));

  std::string pattern;
  for (int64_t gap : {3, 2, 1, 0, -1}) {
    std::string where = "W1C of RATE_SWITCH taking effect " + std::to_string(gap) + " cycles before the completion";
    if (!(axil.read_ok(MSL_IRQ_STATUS) & bit)) {
      arm();
      wait_done();
    }
    if (!(axil.read_ok(MSL_IRQ_STATUS) & bit)) tb.fail(where + ": bit not set before the trial");
    uint64_t block = arm();
    const uint64_t event = reference_rise + block_cycles * (block - reference_block);
    const uint64_t cleared = static_cast<uint64_t>(static_cast<int64_t>(event) - gap);
    run_to(cleared - clear_latency);
    axil.issue_write(MSL_IRQ_STATUS, bit);
    axil.wait();
    run_to(std::max(cleared, event) + 30);
    check_aimed_clear(tb, trace, cleared - 20, cleared, gap, axil.read_ok(MSL_IRQ_STATUS), bit, where, pattern);
    wait_done();
    tb.progress();
  }
  std::printf("RATE_SWITCH by cycles from clear to completion:%s\n", pattern.c_str());

  // RS_CTRL.DONE has its own clear path in the rate switch, whose timing the pins do not show, so its W1C is swept
  // over 21 cycles around the completion. A late clear must leave DONE clear, an early one set, with one change.
  pattern.clear();
  int changes = 0;
  bool previous_set = true;
  for (int64_t gap = 10; gap >= -10; gap--) {
    std::string where = "W1C of RS_CTRL.DONE issued " + std::to_string(gap) + " cycles ahead of the aim";
    uint64_t block = arm();
    const uint64_t event = reference_rise + block_cycles * (block - reference_block);
    run_to(static_cast<uint64_t>(static_cast<int64_t>(event - clear_latency) - gap));
    axil.issue_write(MSL_RS_CTRL, MSL_RS_CTRL_DONE_MASK);
    const tb::AxilAccess& clear = axil.wait();
    tb.check(clear.response == 0, where + ": answered " + std::to_string(clear.response));
    run_to(event + 30);
    uint32_t control = axil.read_ok(MSL_RS_CTRL);
    tb.check(!(control & (MSL_RS_CTRL_ARMED_MASK | MSL_RS_CTRL_CANCELLED_MASK)), where + ": RS_CTRL " + hex(control) + " after the completion");
    bool set = (control & MSL_RS_CTRL_DONE_MASK) != 0;
    if (set != previous_set) changes++;
    previous_set = set;
    pattern += " " + std::to_string(gap) + ":" + (set ? "set" : "clear");
    axil.write_ok(MSL_RS_CTRL, MSL_RS_CTRL_DONE_MASK);
    tb.progress();
  }
  std::printf("RS_CTRL.DONE by cycles of the W1C ahead of the aim:%s\n", pattern.c_str());
  tb.check(changes == 1 && !previous_set, "RS_CTRL.DONE does not go from set to clear exactly once over the sweep:" + pattern);
}

// W1C of IRQ_STATUS.RING_ERROR against a halt. Every burst of the epoch ring is answered with SLVERR and the channel
// posts one record per block, so after each restart the next record halts the ring on the same cycle of its block.
MSL_TEST(meet_error_w1c, 23436, 15624) {
  tb::Tb& tb = env.tb;
  tb::AxilDriver& axil = env.axil;
  IrqTrace trace(tb);
  open_port(env);
  const uint32_t code_freq = block_code(env);
  const uint32_t bit = MSL_IRQ_RING_ERROR_MASK;
  const uint64_t block_cycles = 1536;
  for (uint64_t burst = 0; burst < 100; burst++) env.memory.inject(MSL_RING_EPOCH, burst, 2);

  tb::RingReader ring(tb, axil, env.memory, MSL_RING_EPOCH);
  ring.configure(0x0B'0000'0000ull, 4);
  tb::ChannelSetup setup = parked_channel(env, 14);
  setup.start_block = env.sample_index() / kSamplesPerBlock + 2;
  setup.code_freq = code_freq;
  uint32_t status = env.start_channel(setup);
  if ((status & MSL_CH_STATUS_STATE_MASK) != MSL_CH_STATE_ACTIVE) tb.fail("channel 14 start gave CH_STATUS " + hex(status));
  axil.write_ok(MSL_IRQ_ENABLE, bit);

  auto run_to = [&](uint64_t cycle) {
    if (tb.core_cycles() > cycle) tb.fail("aim point " + std::to_string(cycle) + " already passed");
    tb.run_core_cycles(cycle - tb.core_cycles());
  };
  auto next_rise = [&](const std::string& what) {
    uint64_t from = tb.core_cycles();
    uint64_t checked = from;
    while (tb.core_cycles() < from + 2 * block_cycles) {
      tb.run_core_cycles(16);
      uint64_t rise = trace.find(checked, tb.core_cycles(), true);
      if (rise < tb.core_cycles()) return rise;
      checked = tb.core_cycles();
    }
    tb.fail("RING_ERROR never reached irq_o while waiting for " + what);
  };
  // A halted ring with SLVERR in 2:1 and no record counted, then restarted once BUSY reads 0
  auto restart = [&](const std::string& where) {
    uint32_t ring_status = axil.read_ok(MSL_RING_STATUS(MSL_RING_EPOCH)) & ~MSL_RING_STATUS_BUSY_MASK;
    tb.check(ring_status == (MSL_RING_STATUS_HALTED_MASK | 2u << MSL_RING_STATUS_RESP_SHIFT),
             where + ": RING_STATUS " + hex(ring_status) + ", expected HALTED with SLVERR");
    uint32_t written = axil.read_ok(MSL_RING_WRITE_INDEX(MSL_RING_EPOCH));
    tb.check(written == 0, where + ": RING_WRITE_INDEX " + std::to_string(written) + " after error responses only");
    uint64_t end = tb.core_cycles() + 2000;
    while (axil.read_ok(MSL_RING_STATUS(MSL_RING_EPOCH)) & MSL_RING_STATUS_BUSY_MASK) {
      if (tb.core_cycles() > end) tb.fail(where + ": BUSY never cleared on the halted ring");
      tb.run_core_cycles(4);
    }
    axil.write_ok(MSL_RING_STATUS(MSL_RING_EPOCH), MSL_RING_STATUS_HALTED_MASK);
  };

  // First halt, then two halts a block apart with the bit cleared between them
  uint64_t end = tb.core_cycles() + 8 * block_cycles;
  while (!(axil.read_ok(MSL_RING_STATUS(MSL_RING_EPOCH)) & MSL_RING_STATUS_HALTED_MASK)) {
    if (tb.core_cycles() > end) tb.fail("the epoch ring never halted");
    tb.run_core_cycles(100);
  }
  uint64_t rises[2] = {0, 0};
  for (int round = 0; round < 2; round++) {
    axil.write_ok(MSL_IRQ_STATUS, bit);
    restart("calibration");
    rises[round] = next_rise("a halt after a restart");
  }
  tb.check(rises[1] - rises[0] == block_cycles, "halts " + std::to_string(rises[1] - rises[0]) + " cycles apart, expected " +
                                                    std::to_string(block_cycles));
  run_to(rises[1] + 100);
  uint64_t issue = tb.core_cycles();
  axil.issue_write(MSL_IRQ_STATUS, bit);
  axil.wait();
  tb.run_core_cycles(30);
  uint64_t fall = trace.find(issue, tb.core_cycles(), false);
  if (fall == tb.core_cycles()) tb.fail("W1C of RING_ERROR alone never took irq_o low");
  const uint64_t clear_latency = fall - issue;
  std::printf("RING_ERROR every %llu cycles after a restart, clear reaches irq_o after %llu\n",
              static_cast<unsigned long long>(block_cycles), static_cast<unsigned long long>(clear_latency));

  // Each trial restarts the ring early in a block and aims the clear at that block's halt
  std::string pattern;
  uint64_t event = rises[1];
  for (int64_t gap : {3, 2, 1, 0, -1}) {
    std::string where = "W1C of RING_ERROR taking effect " + std::to_string(gap) + " cycles before a halt";
    event += block_cycles;
    restart(where);
    if (!(axil.read_ok(MSL_IRQ_STATUS) & bit)) {
      run_to(event + 100);
      event += block_cycles;
      restart(where);
    }
    if (!(axil.read_ok(MSL_IRQ_STATUS) & bit)) tb.fail(where + ": bit not set before the trial");
    const uint64_t cleared = static_cast<uint64_t>(static_cast<int64_t>(event) - gap);
    run_to(cleared - clear_latency);
    axil.issue_write(MSL_IRQ_STATUS, bit);
    axil.wait();
    run_to(std::max(cleared, event) + 30);
    check_aimed_clear(tb, trace, cleared - 20, cleared, gap, axil.read_ok(MSL_IRQ_STATUS), bit, where, pattern);
    run_to(event + 100);
    tb.progress();
  }
  std::printf("RING_ERROR by cycles from clear to halt:%s\n", pattern.c_str());
  restart("after the sweep");
}

namespace {

uint32_t power_state(tb::Env& env) { return env.axil.read_ok(MSL_PWR_STATUS) & MSL_PWR_STATUS_STATE_MASK; }

uint32_t state_of(uint32_t status) { return status & MSL_CH_STATUS_STATE_MASK; }

}  // namespace

// Host commands against the duty-cycle sequencer: a stop of a sleeping channel in OFF, a start in OFF, and a stop
// sent as soon as the sequencer reads WAKE, while the sleeping channels are propagated. Stopped channels go idle
// with cause HOST and post nothing more, the started one joins the others, and the wake completes.
MSL_TEST(meet_stop_sleep, 125000, 15625) {
  tb::Tb& tb = env.tb;
  tb::AxilDriver& axil = env.axil;
  open_port(env);
  axil.write_ok(MSL_FE_RATE_K, msl::model::fe_rate_k_from_rate(8e6));
  env.fe.load(random_pins(tb, 100 * kSamplesPerBlock));
  env.fe.set_gap_probability(0.0);
  env.fe.run();
  tb.run_core_cycles(2000);

  // Epoch numbers of the records, per channel
  tb::RingReader ring(tb, axil, env.memory, MSL_RING_EPOCH);
  ring.configure(0x07'0000'0000ull, 10);
  std::map<int, std::vector<uint64_t>> epochs;
  ring.on_record = [&](const msl::model::RecordImage& image) {
    epochs[static_cast<int>(tb::record_bits(image, 0, 8, 6))].push_back(tb::record_bits(image, 0, 32, 16));
  };

  const int first = 1;
  const int last = 6;
  const int joined = 7;
  uint64_t block = env.sample_index() / kSamplesPerBlock + 2;
  for (int channel = first; channel <= last; channel++) {
    tb::ChannelSetup setup = parked_channel(env, channel);
    setup.start_block = block;
    env.start_channel(setup);
  }
  axil.write_ok(MSL_PWR_ON_BLOCKS, 20);
  axil.write_ok(MSL_PWR_OFF_BLOCKS, 14);
  axil.write_ok(MSL_PWR_WAKE_BLOCKS, 2);
  axil.write_ok(MSL_PWR_CTRL, MSL_PWR_CTRL_DUTY_ENABLE_MASK | (tb.options().force_clocks ? MSL_PWR_CTRL_FORCE_CLOCKS_MASK : 0));

  auto wait_state = [&](uint32_t state, uint64_t limit, uint64_t step) {
    uint64_t end = tb.core_cycles() + limit;
    while (power_state(env) != state) {
      if (tb.core_cycles() > end) tb.fail(std::string("sequencer never reached ") + (state == MSL_PWR_STATE_OFF ? "OFF" : "WAKE"));
      tb.run_core_cycles(step);
    }
  };
  auto records_after = [&](int channel, size_t count) { return epochs[channel].size() - count; };

  // OFF: every channel asleep, then a stop and a start
  uint64_t end = tb.core_cycles() + 30 * 8 * kSamplesPerBlock;
  while (power_state(env) != MSL_PWR_STATE_OFF) {
    if (tb.core_cycles() > end) tb.fail("sequencer never reached OFF");
    tb.run_core_cycles(500);
    ring.poll();
  }
  ring.poll();
  for (int channel = first; channel <= last; channel++) {
    uint32_t status = env.channel_status(channel);
    tb.check(state_of(status) == MSL_CH_STATE_SLEEPING, "channel " + std::to_string(channel) + " in OFF: CH_STATUS " + hex(status));
    tb.check(!epochs[channel].empty(), "channel " + std::to_string(channel) + " posted nothing before the off interval");
  }
  uint32_t before = env.channel_status(first);
  size_t first_count = epochs[first].size();
  env.stop_channel(first);
  tb.run_core_cycles(200);
  uint32_t status = env.channel_status(first);
  tb.check(state_of(status) == MSL_CH_STATE_IDLE && cause_of(status) == msl::model::kCauseHost &&
               (status & MSL_CH_STATUS_GEN_MASK) == (before & MSL_CH_STATUS_GEN_MASK),
           "stop of sleeping channel 1 in OFF: CH_STATUS " + hex(status) + ", expected idle with cause host");
  tb::ChannelSetup late = parked_channel(env, joined);
  late.start_block = env.sample_index() / kSamplesPerBlock + 1;
  status = env.start_channel(late);
  tb.check(!(status & MSL_CH_STATUS_REFUSED_MASK), "start in OFF refused: CH_STATUS " + hex(status));
  tb.run_core_cycles(200);
  status = env.channel_status(joined);
  tb.check(state_of(status) == MSL_CH_STATE_SLEEPING, "channel started in OFF: CH_STATUS " + hex(status) + ", expected sleeping");

  // WAKE: stop channel 2 as soon as the state reads WAKE
  wait_state(MSL_PWR_STATE_WAKE, 20 * 8 * kSamplesPerBlock, 0);
  size_t second_count = epochs[2].size();
  before = env.channel_status(2);
  env.stop_channel(2);
  uint32_t state_after_stop = power_state(env);
  tb.run_core_cycles(2000);
  status = env.channel_status(2);
  tb.check(state_after_stop == MSL_PWR_STATE_WAKE, "the stop in WAKE was answered after the wake had ended, so it met no propagation");
  tb.check(state_of(status) == MSL_CH_STATE_IDLE && cause_of(status) == msl::model::kCauseHost &&
               (status & MSL_CH_STATUS_GEN_MASK) == (before & MSL_CH_STATUS_GEN_MASK),
           "stop of channel 2 in WAKE: CH_STATUS " + hex(status) + ", expected idle with cause host");
  tb.check(power_state(env) == MSL_PWR_STATE_ON, "sequencer not back in ON 2,000 cycles after the stop in WAKE");
  uint32_t irq = axil.read_ok(MSL_IRQ_STATUS);
  tb.check((irq & MSL_IRQ_WAKE_MASK) && !(irq & MSL_IRQ_CHAN_STOP_MASK), "IRQ_STATUS " + hex(irq) + " after the wake, expected WAKE and no CHAN_STOP");
  uint32_t stopped = axil.read_ok(MSL_CH_STOPPED_LO);
  tb.check(stopped == 0, "CH_STOPPED_LO " + hex(stopped) + " after host stops");

  // On interval after the wake
  std::map<int, size_t> counts;
  for (int channel = 3; channel <= joined; channel++) counts[channel] = epochs[channel].size();
  env.run_polling(20 * 8 * kSamplesPerBlock, {&ring}, 1000);
  for (int channel = 3; channel <= joined; channel++) {
    status = env.channel_status(channel);
    tb.check(state_of(status) == MSL_CH_STATE_ACTIVE || state_of(status) == MSL_CH_STATE_SLEEPING,
             "channel " + std::to_string(channel) + " after the wake: CH_STATUS " + hex(status));
    tb.check(epochs[channel].size() > counts[channel], "channel " + std::to_string(channel) + " posted nothing after the wake");
  }
  tb.check(records_after(first, first_count) == 0, std::to_string(records_after(first, first_count)) + " records of channel 1 after its stop in OFF");
  tb.check(records_after(2, second_count) == 0, std::to_string(records_after(2, second_count)) + " records of channel 2 after its stop in WAKE");
}

namespace {

// Drives the AXI4-Lite slave port with one write queue and one read queue, each presenting its next request in the
// cycle after the previous one completes
class PortDriver : public tb::Agent {
 public:
  struct Completion {
    bool write;
    uint32_t address;
    uint32_t data;
    uint32_t response;
    uint64_t cycle;
  };

  explicit PortDriver(tb::Tb& tb) : tb_(tb) { tb.add_core_agent(this); }

  std::deque<std::pair<uint32_t, uint32_t>> writes;
  std::deque<uint32_t> reads;
  std::vector<Completion> done;
  bool active = false;

  void before_edge(tb::Tb& tb) override {
    if (!active) return;
    Vmsl_top* top = tb.pins();
    if (tb.core_in_reset()) return;
    if (write_busy_) {
      if (top->s_axil_awvalid_i && top->s_axil_awready_o) aw_done_ = true;
      if (top->s_axil_wvalid_i && top->s_axil_wready_o) w_done_ = true;
      if (top->s_axil_bvalid_o && top->s_axil_bready_i) {
        if (!aw_done_ || !w_done_) tb.error("write response before the write was accepted");
        done.push_back({true, writes.front().first, writes.front().second, top->s_axil_bresp_o, tb.core_cycles()});
        writes.pop_front();
        write_busy_ = false;
      }
    } else if (top->s_axil_bvalid_o) {
      tb.error("s_axil_bvalid_o with no write");
    }
    if (read_busy_) {
      if (top->s_axil_arvalid_i && top->s_axil_arready_o) ar_done_ = true;
      if (top->s_axil_rvalid_o && top->s_axil_rready_i) {
        if (!ar_done_) tb.error("read data before the read address was accepted");
        done.push_back({false, reads.front(), top->s_axil_rdata_o, top->s_axil_rresp_o, tb.core_cycles()});
        reads.pop_front();
        read_busy_ = false;
      }
    } else if (top->s_axil_rvalid_o) {
      tb.error("s_axil_rvalid_o with no read");
    }
  }

  void after_edge(tb::Tb&) override {
    if (!active) return;
    if (!write_busy_ && !writes.empty()) {
      write_busy_ = true;
      aw_done_ = w_done_ = false;
    }
    if (!read_busy_ && !reads.empty()) {
      read_busy_ = true;
      ar_done_ = false;
    }
    drive();
  }

  // Presents the queued requests now, for the next edge
  void drive() {
    Vmsl_top* top = tb_.pins();
    if (!write_busy_ && !writes.empty()) {
      write_busy_ = true;
      aw_done_ = w_done_ = false;
    }
    if (!read_busy_ && !reads.empty()) {
      read_busy_ = true;
      ar_done_ = false;
    }
    top->s_axil_awvalid_i = write_busy_ && !aw_done_;
    top->s_axil_awaddr_i = write_busy_ ? writes.front().first : 0;
    top->s_axil_awprot_i = 0;
    top->s_axil_wvalid_i = write_busy_ && !w_done_;
    top->s_axil_wdata_i = write_busy_ ? writes.front().second : 0;
    top->s_axil_wstrb_i = 0xF;
    top->s_axil_bready_i = 1;
    top->s_axil_arvalid_i = read_busy_ && !ar_done_;
    top->s_axil_araddr_i = read_busy_ ? reads.front() : 0;
    top->s_axil_arprot_i = 0;
    top->s_axil_rready_i = 1;
  }

  bool idle() const { return !write_busy_ && !read_busy_ && writes.empty() && reads.empty(); }

 private:
  tb::Tb& tb_;
  bool write_busy_ = false;
  bool read_busy_ = false;
  bool aw_done_ = false;
  bool w_done_ = false;
  bool ar_done_ = false;
};

// The read must return the value the port held when it was taken: the new one after the write, the old one before
void check_pair(tb::Tb& tb, const std::vector<PortDriver::Completion>& done, bool write_first, uint32_t old_value,
                uint32_t new_value, const std::string& where) {
  std::string order;
  for (const PortDriver::Completion& completion : done) order += completion.write ? "W" : "R";
  tb.check(order == (write_first ? "WR" : "RW"), where + ": requests completed in the order " + order + ", expected " +
                                                    (write_first ? "WR" : "RW"));
  for (const PortDriver::Completion& completion : done) {
    tb.check(completion.response == 0, where + ": response " + std::to_string(completion.response));
    if (completion.write || order.size() != 2) continue;
    bool after_write = order == "WR";
    uint32_t want = after_write ? new_value : old_value;
    tb.check(completion.data == want, where + ": read returned " + hex(completion.data) + ", expected " + hex(want) +
                                          (after_write ? " written before it" : " from before the write"));
  }
}

}  // namespace

// A write and a read of MEAS_FIRST_LO presented in the same cycle to an idle port, first in the first cycle after
// the core reset and then twelve times more. Each such pair is a contest, and the contests go to the write, the
// read, the write and so on.
MSL_TEST(meet_rw_order, 125000, 15625) {
  tb::Tb& tb = env.tb;
  PortDriver port(tb);

  tb.set_core_reset(true);
  tb.set_fe_reset(true);
  tb.run_core_cycles(5);
  tb.set_fe_reset(false);
  tb.run_fe_cycles(4);
  env.axil.set_detached(true);
  port.active = true;

  uint32_t held = 0;
  for (int contest = 0; contest < 13; contest++) {
    uint32_t value = contest == 0 ? 0x0001A5C0u : static_cast<uint32_t>(tb.rng().next());
    port.done.clear();
    port.writes.push_back({MSL_MEAS_FIRST_LO, value});
    port.reads.push_back(MSL_MEAS_FIRST_LO);
    if (contest == 0) {
      tb.run_core_cycles(3);
      tb.set_core_reset(false);
    } else {
      tb.run_core_cycles(1 + tb.rng().below(6));
    }
    port.drive();
    tb.run_until([&] { return port.idle(); }, 2000, "write and read of contest " + std::to_string(contest));
    check_pair(tb, port.done, contest % 2 == 0, held, value,
               contest == 0 ? std::string("first cycle after the core reset") : "contest " + std::to_string(contest));
    held = value;
  }
  tb.check(env.reset_monitor.first_cycles_checked() == 1, "first cycle after the core reset not seen");
  port.active = false;
  env.axil.set_detached(false);
  env.axil.write_ok(MSL_MEAS_FIRST_LO, 0);
}

namespace {

// Cycles from each read-address handshake to the first RVALID
class ReadTimer : public tb::Agent {
 public:
  explicit ReadTimer(tb::Tb& tb) { tb.add_core_agent(this); }
  void before_edge(tb::Tb& tb) override {
    Vmsl_top* top = tb.pins();
    if (tb.core_in_reset()) return;
    if (waiting_ && top->s_axil_rvalid_o) {
      latencies.push_back(tb.core_cycles() - handshake_);
      waiting_ = false;
    }
    if (top->s_axil_arvalid_i && top->s_axil_arready_o) {
      handshake_ = tb.core_cycles();
      waiting_ = true;
    }
  }
  std::vector<uint64_t> latencies;

 private:
  bool waiting_ = false;
  uint64_t handshake_ = 0;
};

}  // namespace

// Channel-window reads and CH_TRACK writes while 16 channels are picked block after block, so that some reads meet
// the scheduler's read of the window RAM. Global reads are answered five cycles after the address handshake, window
// reads five or six, and each returns the value written last.
MSL_TEST(meet_window_read, 31250, 15625) {
  tb::Tb& tb = env.tb;
  tb::AxilDriver& axil = env.axil;
  ReadTimer timer(tb);
  open_port(env);
  env.fe.load(random_pins(tb, 60 * kSamplesPerBlock));
  env.fe.set_gap_probability(0.0);
  env.fe.run();
  tb.run_core_cycles(4000);

  const int kChannels = 16;
  std::vector<uint32_t> seeds;
  uint64_t block = env.sample_index() / kSamplesPerBlock + 2;
  for (int channel = 0; channel < kChannels; channel++) {
    tb::ChannelSetup setup = parked_channel(env, channel * 3);
    setup.start_block = block;
    setup.seeds = msl::model::ca_seeds(channel + 1);
    seeds.push_back(setup.seeds);
    uint32_t status = env.start_channel(setup);
    tb.check((status & MSL_CH_STATUS_STATE_MASK) == MSL_CH_STATE_ACTIVE, "channel " + std::to_string(channel * 3) + " start gave " + hex(status));
  }

  // Every fifth access writes CH_TRACK with a new integration length and profile, and the next reads one back
  std::vector<uint32_t> tracks(kChannels, 0);
  std::map<uint64_t, uint64_t> global_latency;
  std::map<uint64_t, uint64_t> window_latency;
  const int kReads = 5000;
  int reads = 0;
  for (int index = 0; index < kReads; index++) {
    int channel = static_cast<int>(tb.rng().below(kChannels));
    if (index % 5 == 2) {
      tracks[channel] = static_cast<uint32_t>(tb.rng().below(4)) << MSL_CH_TRACK_INT_LEN_SHIFT |
                        static_cast<uint32_t>(tb.rng().below(4)) << MSL_CH_TRACK_PROFILE_SHIFT;
      axil.write_ok(MSL_CH_TRACK(channel * 3), tracks[channel]);
      continue;
    }
    reads++;
    if (index % 5 == 3) {
      uint32_t data = axil.read_ok(MSL_CH_TRACK(channel * 3));
      window_latency[timer.latencies.back()]++;
      tb.check(data == tracks[channel], "CH_TRACK of channel " + std::to_string(channel * 3) + " read " + hex(data) +
                                            ", last written " + hex(tracks[channel]));
      continue;
    }
    bool global = index % 5 == 4;
    uint32_t address = global ? MSL_CODE_LENGTH : MSL_CH_SEEDS(channel * 3);
    size_t before = timer.latencies.size();
    uint32_t data = axil.read_ok(address);
    if (timer.latencies.size() != before + 1) tb.fail("read " + hex(address, 4) + " was not timed");
    uint64_t latency = timer.latencies.back();
    if (global) {
      global_latency[latency]++;
      tb.check(data == 1023, "CODE_LENGTH read " + hex(data));
    } else {
      window_latency[latency]++;
      tb.check(data == seeds[channel], "CH_SEEDS of channel " + std::to_string(channel * 3) + " read " + hex(data) + ", written " + hex(seeds[channel]));
    }
    if (index % 200 == 0) tb.progress();
  }
  uint64_t want_active = 0;
  for (int channel = 0; channel < kChannels; channel++) want_active |= uint64_t{1} << (channel * 3);
  uint64_t active = uint64_t{axil.read_ok(MSL_CH_ACTIVE_HI)} << 32 | axil.read_ok(MSL_CH_ACTIVE_LO);
  tb.check(active == want_active, "CH_ACTIVE " + hex(active, 16) + " after the reads, expected " + hex(want_active, 16));
  uint64_t index = env.sample_index();
  tb.check(index / kSamplesPerBlock > block + 4, "the writer reached only block " + std::to_string(index / kSamplesPerBlock));

  auto text = [](const std::map<uint64_t, uint64_t>& counts) {
    std::string result;
    for (const auto& [latency, count] : counts) result += " " + std::to_string(latency) + "x" + std::to_string(count);
    return result;
  };
  std::printf("global read latencies:%s\nwindow read latencies:%s\n", text(global_latency).c_str(), text(window_latency).c_str());
  tb.check(global_latency.size() == 1 && global_latency.count(5), "global reads answered after" + text(global_latency) + " cycles, expected 5");
  for (const auto& [latency, count] : window_latency)
    tb.check(latency == 5 || latency == 6, "window reads answered after " + std::to_string(latency) + " cycles (" + std::to_string(count) + " times)");
  tb.check(window_latency.count(6) != 0, "no window read out of " + std::to_string(reads - kReads / 5) + " met a pick");
}

// Stream breaks that reach a channel while it is still stopping after a host stop. Each trial stops the only active
// channel a little later after one of its blocks has been written, so that some stops find the block in the lane,
// and breaks the stream right after the stop's response. A stop that finds a channel stopping changes nothing, so
// the cause stays HOST and neither CH_STOPPED nor CHAN_STOP is set.
MSL_TEST(meet_stopping_break, 31250, 15625) {
  tb::Tb& tb = env.tb;
  tb::AxilDriver& axil = env.axil;
  open_port(env);
  env.fe.load(random_pins(tb, 400 * kSamplesPerBlock));
  env.fe.set_gap_probability(0.0);
  env.fe.run();
  const int channel = 21;
  const uint32_t mask = 1u << channel;

  int stopping_seen = 0;
  std::string pattern;
  for (uint64_t delay = 0; delay <= 120; delay += 6) {
    std::string where = "stop " + std::to_string(delay) + " cycles after a block was written";
    axil.write_ok(MSL_FE_STATUS, MSL_FE_STATUS_STREAM_BREAK_MASK);
    axil.write_ok(MSL_IRQ_STATUS, MSL_IRQ_MASK);
    axil.write_ok(MSL_CH_STOPPED_LO, 0xFFFFFFFFu);
    wait_idle(env, channel, where);
    tb::ChannelSetup setup = parked_channel(env, channel);
    const uint64_t writer = env.sample_index() / kSamplesPerBlock;
    setup.start_block = writer + 2;
    const uint32_t started = env.start_channel(setup);
    if ((started & MSL_CH_STATUS_STATE_MASK) != MSL_CH_STATE_ACTIVE) tb.fail(where + ": start gave CH_STATUS " + hex(started));

    // The second block of the channel has just been written
    const uint64_t written = (writer + 4) * kSamplesPerBlock;
    uint64_t end = tb.core_cycles() + 20000;
    while (env.sample_index() < written) {
      if (tb.core_cycles() > end) tb.fail(where + ": the writer did not reach block " + std::to_string(writer + 4));
    }
    tb.run_core_cycles(delay);
    tb.check(axil.write32(MSL_CH_CMD(channel), MSL_CH_CMD_STOP) == 0, where + ": stop answered with an error");
    tb.set_fe_reset(true);
    const uint32_t at_break = env.channel_status(channel);
    const bool stopping = (at_break & MSL_CH_STATUS_STATE_MASK) == MSL_CH_STATE_STOPPING;
    stopping_seen += stopping;

    tb.run_core_cycles(200);
    const uint32_t status = wait_idle(env, channel, where);
    const uint32_t stopped = axil.read_ok(MSL_CH_STOPPED_LO);
    const uint32_t irq = axil.read_ok(MSL_IRQ_STATUS);
    release_front_end(env);
    pattern += " " + std::to_string(delay) + (stopping ? ":S" : ":I");

    tb.check(cause_of(status) == msl::model::kCauseHost && (status & MSL_CH_STATUS_GEN_MASK) == (started & MSL_CH_STATUS_GEN_MASK),
             where + ": CH_STATUS " + hex(status) + " after start " + hex(started) + ", cause " + cause_name(cause_of(status)) +
                 ", expected host in the same generation");
    tb.check(!(stopped & mask) && !(irq & MSL_IRQ_CHAN_STOP_MASK),
             where + ": CH_STOPPED_LO " + hex(stopped) + " IRQ_STATUS " + hex(irq) + ", expected neither to show the stop");
    tb.check(irq & MSL_IRQ_STREAM_BREAK_MASK, where + ": IRQ_STATUS " + hex(irq) + " without STREAM_BREAK");
    tb.progress();
  }
  std::printf("state read at the break (S stopping, I idle):%s\n", pattern.c_str());
  tb.check(stopping_seen > 0, "no break came while the channel was stopping:" + pattern);
}

namespace {

// BVALID and irq_o before each core edge
class IrqPortTrace : public tb::Agent {
 public:
  explicit IrqPortTrace(tb::Tb& tb) { tb.add_core_agent(this); }
  void before_edge(tb::Tb& tb) override {
    Vmsl_top* top = tb.pins();
    bvalid[tb.core_cycles()] = top->s_axil_bvalid_o;
    irq[tb.core_cycles()] = top->irq_o;
  }
  std::map<uint64_t, bool> bvalid;
  std::map<uint64_t, bool> irq;
};

// First cycle from `from` on at which `trace` holds `value`, or 0
uint64_t first_at(const std::map<uint64_t, bool>& trace, uint64_t from, bool value) {
  for (auto it = trace.lower_bound(from); it != trace.end(); ++it)
    if (it->second == value) return it->first;
  return 0;
}

}  // namespace

// irq_o against writes of IRQ_ENABLE and IRQ_STATUS that change it. The line follows each write in the cycle after
// the write's BVALID is first asserted.
MSL_TEST(meet_irq_latency, 125000, 15625) {
  tb::Tb& tb = env.tb;
  tb::AxilDriver& axil = env.axil;
  open_port(env);
  const uint32_t bit = MSL_IRQ_STREAM_BREAK_MASK;
  IrqPortTrace trace(tb);
  const struct {
    uint32_t address;
    uint32_t data;
    bool level;
    const char* name;
  } steps[] = {{MSL_IRQ_ENABLE, bit, true, "enable"},
               {MSL_IRQ_ENABLE, 0, false, "disable"},
               {MSL_IRQ_ENABLE, bit, true, "enable again"},
               {MSL_IRQ_STATUS, bit, false, "W1C"}};
  for (int round = 0; round < 3; round++) {
    axil.write_ok(MSL_IRQ_ENABLE, 0);
    break_stream(env);
    tb.run_core_cycles(20);
    tb.check(axil.read_ok(MSL_IRQ_STATUS) & bit, "IRQ_STATUS.STREAM_BREAK not set by the break");
    for (const auto& step : steps) {
      const std::string where = std::string(step.name) + " in round " + std::to_string(round);
      tb.run_core_cycles(3 + tb.rng().below(5));
      if (tb.pins()->irq_o == step.level) tb.fail(where + ": irq_o already at the level the write should give");
      const uint64_t issued = tb.core_cycles();
      axil.issue_write(step.address, step.data);
      tb.check(axil.wait().response == 0, where + ": answered with an error");
      tb.run_core_cycles(10);
      const uint64_t response = first_at(trace.bvalid, issued, true);
      const uint64_t change = first_at(trace.irq, issued, step.level);
      tb.check(response != 0 && change == response + 1,
               where + ": BVALID from cycle " + std::to_string(response - issued) + " and irq_o changed in cycle " +
                   std::to_string(change - issued) + " after the write was issued, expected one cycle after BVALID");
    }
  }
}

// Rate-switch constants written while a switch is armed, and FE_RATE_K and MEAS_PERIOD_INT written by the host
// before the commit. The switch commits the constants held at ARM, and the later writes are kept for the next one.
// The rate does not really change, so the stream runs on across the switch.
MSL_TEST(meet_switch_constants, 23436, 15624) {
  tb::Tb& tb = env.tb;
  tb::AxilDriver& axil = env.axil;
  open_port(env);
  env.fe.load(random_pins(tb, 40 * kSamplesPerBlock));
  env.fe.set_gap_probability(0.0);
  env.fe.run();
  tb.run_core_cycles(2000);
  const uint32_t rate_k = axil.read_ok(MSL_FE_RATE_K);
  const uint32_t period = axil.read_ok(MSL_MEAS_PERIOD_INT);
  axil.write_ok(MSL_RS_RATE_K, rate_k + 1);
  axil.write_ok(MSL_RS_RATIO, 1u << 24);
  axil.write_ok(MSL_RS_INC_SCALE, 1u << 24);
  axil.write_ok(MSL_RS_PERIOD_INT, period + 1);
  axil.write_ok(MSL_RS_PERIOD_FRAC, 0x10);
  axil.write_ok(MSL_RS_CORE_RATIO, 0xAAAAAAABu);
  axil.write_ok(MSL_RS_CTRL, MSL_RS_CTRL_ARM_MASK);

  axil.write_ok(MSL_RS_RATE_K, rate_k + 2);
  axil.write_ok(MSL_RS_PERIOD_INT, period + 2);
  axil.write_ok(MSL_RS_PERIOD_FRAC, 0x20);
  axil.write_ok(MSL_FE_RATE_K, rate_k + 3);
  axil.write_ok(MSL_MEAS_PERIOD_INT, period + 3);
  tb.check(axil.read_ok(MSL_RS_CTRL) & MSL_RS_CTRL_ARMED_MASK, "the switch was no longer armed after the writes");

  uint64_t end = tb.core_cycles() + 12 * 1536;
  while (!(axil.read_ok(MSL_RS_CTRL) & MSL_RS_CTRL_DONE_MASK)) {
    if (tb.core_cycles() > end) tb.fail("rate switch not done within twelve blocks");
    tb.run_core_cycles(50);
  }
  const std::pair<uint32_t, uint32_t> expected[] = {{MSL_FE_RATE_K, rate_k + 1},      {MSL_MEAS_PERIOD_INT, period + 1},
                                                    {MSL_MEAS_PERIOD_FRAC, 0x10},       {MSL_RS_RATE_K, rate_k + 2},
                                                    {MSL_RS_PERIOD_INT, period + 2},    {MSL_RS_PERIOD_FRAC, 0x20}};
  for (const auto& [address, value] : expected) {
    const uint32_t seen = axil.read_ok(address);
    tb.check(seen == value, "register " + hex(address, 4) + " reads " + hex(seen) + " after the commit, expected " + hex(value));
  }
}

// A start of a code-memory channel between the low and the high half of a code-memory word. The high half is
// refused while the channel runs and a second low half too, so once the channel is idle again a high-half write
// stores the first low half with it.
MSL_TEST(meet_code_staging, 125000, 15625) {
  tb::Tb& tb = env.tb;
  tb::AxilDriver& axil = env.axil;
  open_port(env);
  const int channel = 12;
  const uint32_t word = 77;
  const uint32_t low = 0x13579BDFu;
  const uint32_t refused_high = 0x2468ACE0u;
  const uint32_t refused_low = 0xFEDCBA98u;
  const uint32_t high = 0x0F1E2D3Cu;

  axil.write_ok(MSL_CODE_MEM_LO(word), low);
  tb::ChannelSetup setup = parked_channel(env, channel);
  setup.code_source = 1;
  setup.code_slot = 3;
  const uint32_t started = env.start_channel(setup);
  if ((started & MSL_CH_STATUS_STATE_MASK) != MSL_CH_STATE_ACTIVE) tb.fail("start gave CH_STATUS " + hex(started));
  uint32_t response = axil.write32(MSL_CODE_MEM_HI(word), refused_high);
  tb.check(response == MSL_RESP_SLVERR, "high half with the channel active answered " + std::to_string(response));
  response = axil.write32(MSL_CODE_MEM_LO(word), refused_low);
  tb.check(response == MSL_RESP_SLVERR, "low half with the channel active answered " + std::to_string(response));

  axil.write_ok(MSL_CH_CMD(channel), MSL_CH_CMD_STOP);
  wait_idle(env, channel, "stop of the code-memory channel");
  axil.write_ok(MSL_CODE_MEM_HI(word), high);
  const uint32_t seen_low = axil.read_ok(MSL_CODE_MEM_LO(word));
  const uint32_t seen_high = axil.read_ok(MSL_CODE_MEM_HI(word));
  tb.check(seen_low == low && seen_high == high, "code word " + std::to_string(word) + " reads " + hex(seen_high) + "_" +
                                                     hex(seen_low) + ", expected " + hex(high) + "_" + hex(low));
}

// Two open-loop updates written back to back, the second before the first has been applied. The second replaces the
// first, so the rate table never holds the first increment and holds the second from record E - 2 on, E being the
// second epoch. Each block ends one epoch.
MSL_TEST(meet_ol_replace, 23436, 15624) {
  tb::Tb& tb = env.tb;
  tb::AxilDriver& axil = env.axil;
  open_port(env);
  const uint32_t code_freq = block_code(env);
  tb::RingReader ring(tb, axil, env.memory, MSL_RING_EPOCH);
  ring.configure(0x09'0000'0000ull, 8);
  std::vector<msl::model::EpochRecord> records;
  ring.on_record = [&](const msl::model::RecordImage& image) {
    msl::model::EpochRecord record;
    if (!msl::model::decode_epoch_record(image, &record)) tb.fail("ring 0 holds a record that is not an epoch record");
    records.push_back(record);
  };

  const int channel = 12;
  tb::ChannelSetup setup = parked_channel(env, channel);
  setup.start_block = env.sample_index() / kSamplesPerBlock + 2;
  setup.code_freq = code_freq;
  const uint32_t status = env.start_channel(setup);
  if ((status & MSL_CH_STATUS_STATE_MASK) != MSL_CH_STATE_ACTIVE) tb.fail("start gave CH_STATUS " + hex(status));
  auto wait_for = [&](const std::function<bool()>& done, const std::string& what) {
    uint64_t end = tb.core_cycles() + 40 * 1536;
    while (!done()) {
      if (tb.core_cycles() > end) tb.fail("no " + what + " within 40 blocks");
      tb.run_core_cycles(200);
      ring.poll();
    }
  };
  wait_for([&] { return records.size() >= 3; }, "third record");

  const msl::model::EpochRecord last = records.back();
  const uint32_t initial = last.rates.code_inc;
  const uint16_t first_epoch = static_cast<uint16_t>(last.epoch + 8);
  const uint16_t second_epoch = static_cast<uint16_t>(last.epoch + 12);
  const uint32_t first_inc = initial + 0x1000;
  const uint32_t second_inc = initial + 0x2000;
  for (const auto& [increment, epoch] : {std::pair<uint32_t, uint16_t>{first_inc, first_epoch}, {second_inc, second_epoch}}) {
    axil.write_ok(MSL_CH_OL_CODE_INC(channel), increment);
    axil.write_ok(MSL_CH_OL_CARR_INC(channel), last.rates.carr_inc);
    axil.write_ok(MSL_CH_OL_EPOCH(channel), epoch);
  }
  const uint16_t final_epoch = static_cast<uint16_t>(second_epoch + 2);
  wait_for([&] { return static_cast<int16_t>(records.back().epoch - final_epoch) >= 0; },
           "record " + std::to_string(final_epoch));

  int checked = 0;
  for (const msl::model::EpochRecord& record : records) {
    if (static_cast<int16_t>(record.epoch - last.epoch) <= 0) continue;
    const bool second_in = static_cast<int16_t>(record.epoch - (second_epoch - 2)) >= 0;
    const uint32_t expected = second_in ? second_inc : initial;
    tb.check(record.rates.code_inc == expected, "record " + std::to_string(record.epoch) + " has code increment " +
                                                    hex(record.rates.code_inc) + ", expected " + hex(expected));
    checked++;
  }
  tb.check(checked >= 14, "only " + std::to_string(checked) + " records after the writes");
}

// Power settings and DUTY_ENABLE written while an off interval runs. The interval keeps the Boff and W it was
// decided with, the next on interval starts at W with the new PWR_ON_BLOCKS, and the next decision takes the new
// off and settling times. No channel is active, so the sequencer passes WAKE at once.
MSL_TEST(meet_duty_writes, 23436, 15624) {
  tb::Tb& tb = env.tb;
  tb::AxilDriver& axil = env.axil;
  open_port(env);
  env.fe.load(random_pins(tb, 80 * kSamplesPerBlock));
  env.fe.set_gap_probability(0.0);
  env.fe.run();
  tb.run_core_cycles(2000);
  const uint32_t clocks = tb.options().force_clocks ? MSL_PWR_CTRL_FORCE_CLOCKS_MASK : 0;
  axil.write_ok(MSL_PWR_ON_BLOCKS, 4);
  axil.write_ok(MSL_PWR_OFF_BLOCKS, 6);
  axil.write_ok(MSL_PWR_WAKE_BLOCKS, 2);
  const uint64_t writer = env.sample_index() / kSamplesPerBlock;
  axil.write_ok(MSL_PWR_CTRL, MSL_PWR_CTRL_DUTY_ENABLE_MASK | clocks);

  auto state = [&] { return axil.read_ok(MSL_PWR_STATUS) & MSL_PWR_STATUS_STATE_MASK; };
  auto wait_for = [&](const std::function<bool()>& done, const std::string& what) {
    uint64_t end = tb.core_cycles() + 30 * 1536;
    while (!done()) {
      if (tb.core_cycles() > end) tb.fail("no " + what + " within 30 blocks");
      tb.run_core_cycles(40);
    }
  };
  wait_for([&] { return state() == MSL_PWR_STATE_OFF; }, "off interval");
  const uint32_t off_block = axil.read_ok(MSL_PWR_OFF_BLOCK);
  const uint32_t wake_block = axil.read_ok(MSL_PWR_WAKE_BLOCK);
  tb.check(off_block >= writer + 4 && off_block <= writer + 5 && wake_block == off_block + 8,
           "first interval from block " + std::to_string(off_block) + " to " + std::to_string(wake_block) +
               " with DUTY_ENABLE set in block " + std::to_string(writer));

  axil.write_ok(MSL_PWR_ON_BLOCKS, 3);
  axil.write_ok(MSL_PWR_OFF_BLOCKS, 5);
  axil.write_ok(MSL_PWR_WAKE_BLOCKS, 3);
  axil.write_ok(MSL_PWR_CTRL, clocks);
  axil.write_ok(MSL_PWR_CTRL, MSL_PWR_CTRL_DUTY_ENABLE_MASK | clocks);
  const uint64_t set_block = env.sample_index() / kSamplesPerBlock;
  tb.check(set_block + 2 < wake_block, "DUTY_ENABLE set again in block " + std::to_string(set_block) +
                                           ", too close to W " + std::to_string(wake_block));
  tb.check(state() == MSL_PWR_STATE_OFF, "the off interval ended when DUTY_ENABLE was set again");

  // Back in ON only once the writer has reached Bon, and the next interval is decided at W + 3
  wait_for([&] { return state() == MSL_PWR_STATE_ON; }, "return to ON");
  const uint64_t back = env.sample_index() / kSamplesPerBlock;
  tb.check(back >= wake_block - 2, "ON again in block " + std::to_string(back) + ", before Bon " + std::to_string(wake_block - 2));
  tb.check(axil.read_ok(MSL_PWR_OFF_BLOCK) == off_block && axil.read_ok(MSL_PWR_WAKE_BLOCK) == wake_block,
           "the running interval's Boff or W changed");
  wait_for([&] { return axil.read_ok(MSL_PWR_OFF_BLOCK) != off_block; }, "second decision");
  const uint32_t second_off = axil.read_ok(MSL_PWR_OFF_BLOCK);
  const uint32_t second_wake = axil.read_ok(MSL_PWR_WAKE_BLOCK);
  tb.check(second_off == wake_block + 3 && second_wake == second_off + 8,
           "second interval from block " + std::to_string(second_off) + " to " + std::to_string(second_wake) + ", expected " +
               std::to_string(wake_block + 3) + " to " + std::to_string(wake_block + 11));
  axil.write_ok(MSL_PWR_CTRL, clocks);
}
