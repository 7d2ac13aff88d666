// Interrupt status races against host clears, and IRQ_ENABLE masking of irq_o
#include <map>

#include "host.h"
#include "msl_synth.h"

namespace {

// Level of irq_o just before each core edge
class IrqProbe : public tb::Agent {
 public:
  explicit IrqProbe(tb::Tb& tb) { tb.add_core_agent(this); }
  void before_edge(tb::Tb& tb) override {
    if (recording_) levels_[tb.core_cycles()] = tb.pins()->irq_o;
  }
  void start() {
    levels_.clear();
    recording_ = true;
  }
  void stop() { recording_ = false; }
  bool level(uint64_t cycle) const {
    auto found = levels_.find(cycle);
    return found != levels_.end() && found->second;
  }
  // First cycle at or after `from` and before `to` with irq_o at `value`, or `to`
  uint64_t find(uint64_t from, uint64_t to, bool value) const {
    for (uint64_t cycle = from; cycle < to; cycle++)
      if (levels_.count(cycle) && levels_.at(cycle) == value) return cycle;
    return to;
  }

 private:
  bool recording_ = false;
  std::map<uint64_t, uint8_t> levels_;
};

uint64_t wait_level(tb::Env& env, IrqProbe& probe, bool value, uint64_t limit, const std::string& what) {
  uint64_t from = env.tb.core_cycles();
  uint64_t end = from + limit;
  while (env.tb.core_cycles() < end) {
    env.tb.run_core_cycles(1);
    uint64_t cycle = probe.find(from, env.tb.core_cycles(), value);
    if (cycle < env.tb.core_cycles()) return cycle;
  }
  env.tb.fail("irq_o never went " + std::string(value ? "high" : "low") + " while waiting for " + what);
}

// A clear that happens to meet an event leaves the bit set, so it is repeated once
void clear_agc(tb::Env& env, IrqProbe& probe, uint64_t period) {
  for (int attempt = 0; attempt < 2; attempt++) {
    uint64_t from = env.tb.core_cycles();
    env.axil.write_ok(MSL_IRQ_STATUS, MSL_IRQ_AGC_MASK);
    while (env.tb.core_cycles() < from + period / 2) {
      env.tb.run_core_cycles(1);
      if (probe.find(from, env.tb.core_cycles(), false) < env.tb.core_cycles()) return;
    }
  }
  env.tb.fail("irq_o stays high after two clears of AGC");
}

void run_to_cycle(tb::Tb& tb, uint64_t cycle) {
  if (tb.core_cycles() > cycle) tb.fail("sweep point " + std::to_string(cycle) + " already passed");
  tb.run_core_cycles(cycle - tb.core_cycles());
}

}  // namespace

// The sample clock is exactly eight core clocks, so AGC windows of one word close on a fixed grid
MSL_TEST(irq, 125000, 15625) {
  tb::Tb& tb = env.tb;
  tb::AxilDriver& axil = env.axil;
  IrqProbe probe(tb);

  env.bring_up();
  env.clear_status();
  axil.set_ready_probability(1.0);
  axil.write_ok(MSL_FE_CFG, MSL_FE_FORMAT_COMPLEX2 | MSL_FE_CFG_FE_ENABLE_MASK);
  std::vector<msl::model::PinSample> pins(400000);
  for (msl::model::PinSample& pin : pins) pin.data = static_cast<uint8_t>(tb.rng().below(16));
  env.fe.load(pins);
  env.fe.set_gap_probability(0.0);
  env.fe.run();
  tb.run_core_cycles(4000);
  axil.write_ok(MSL_AGC_WINDOW, 1);
  axil.write_ok(MSL_IRQ_ENABLE, MSL_IRQ_AGC_MASK);
  tb.run_core_cycles(1000);
  probe.start();

  // Event grid: clear right after each event and time the next rise
  const uint64_t period = 16 * tb.fe_clock().period_ps / tb.core_clock().period_ps;
  std::vector<uint64_t> rises;
  for (int index = 0; index < 5; index++) {
    wait_level(env, probe, true, 4 * period, "an AGC window");
    clear_agc(env, probe, period);
    rises.push_back(wait_level(env, probe, true, 2 * period, "the next AGC window"));
    tb.progress();
  }
  for (size_t index = 1; index < rises.size(); index++)
    if ((rises[index] - rises[index - 1]) % period != 0)
      tb.fail("AGC events are not on a " + std::to_string(period) + "-cycle grid: rises at " +
              std::to_string(rises[index - 1]) + " and " + std::to_string(rises[index]));

  // Clear latency from issuing the write to irq_o falling, measured away from events
  uint64_t latency = 0;
  for (int index = 0; index < 3; index++) {
    uint64_t rise = wait_level(env, probe, true, 2 * period, "an AGC window");
    run_to_cycle(tb, rise + period / 4);
    uint64_t issue = tb.core_cycles();
    axil.write_ok(MSL_IRQ_STATUS, MSL_IRQ_AGC_MASK);
    uint64_t fall = wait_level(env, probe, false, period / 2, "the clear");
    if (index > 0 && fall - issue != latency)
      tb.fail("W1C latency changes between writes: " + std::to_string(latency) + " then " + std::to_string(fall - issue));
    latency = fall - issue;
    wait_level(env, probe, true, 2 * period, "the next AGC window");
  }
  std::printf("event period %llu core cycles, W1C to irq_o %llu cycles\n", static_cast<unsigned long long>(period),
              static_cast<unsigned long long>(latency));

  // Sweep the clear across the next event: one offset must leave the bit set with no fall at all
  const int64_t aligned = static_cast<int64_t>(period) - static_cast<int64_t>(latency);
  const int reach = 10;
  std::vector<int64_t> low_runs;
  int64_t kept = -1;
  for (int64_t offset = aligned - reach; offset <= aligned + reach; offset++) {
    clear_agc(env, probe, period);
    uint64_t rise = wait_level(env, probe, true, 2 * period, "the reference event");
    run_to_cycle(tb, rise + static_cast<uint64_t>(offset));
    uint64_t issue = tb.core_cycles();
    axil.write_ok(MSL_IRQ_STATUS, MSL_IRQ_AGC_MASK);
    uint64_t read_start = tb.core_cycles();
    uint32_t status = axil.read_ok(MSL_IRQ_STATUS);
    uint64_t read_done = tb.core_cycles();
    run_to_cycle(tb, rise + 3 * period);
    uint64_t fall = probe.find(issue, rise + 3 * period, false);
    uint64_t back = fall < rise + 3 * period ? probe.find(fall, rise + 3 * period, true) : fall;
    int64_t low = fall < rise + 3 * period ? static_cast<int64_t>(back - fall) : 0;
    low_runs.push_back(low);
    if (low == 0 && kept < 0) kept = offset;
    std::string where = "clear issued " + std::to_string(offset) + " cycles after an event: ";
    tb.check(low < static_cast<int64_t>(period),
             where + "irq_o low for " + std::to_string(low) + " cycles, an AGC event was lost (expected under " +
                 std::to_string(period) + ")");
    if (low > 0 && back < rise + 3 * period)
      tb.check((back - rise) % period == 0, where + "irq_o rose off the event grid at +" + std::to_string(back - rise));

    // The register read right after the write agrees with the trace, allowing two cycles for the output flop
    bool set = (status & MSL_IRQ_AGC_MASK) != 0;
    if (low == 0 || back + 2 <= read_start)
      tb.check(set, where + "IRQ_STATUS " + tb::hex(status) + " right after the write, expected AGC set");
    else if (fall + 2 <= read_start && back >= read_done + 2)
      tb.check(!set, where + "IRQ_STATUS " + tb::hex(status) + " right after the write, expected AGC clear");
    tb.progress();
  }
  std::string pattern;
  for (int64_t low : low_runs) pattern += " " + std::to_string(low);
  std::printf("irq_o low runs over the sweep:%s\n", pattern.c_str());
  if (kept < 0) {
    tb.error("no clear in the sweep coincided with an event and left the bit set (low runs:" + pattern + ")");
  } else {
    // Around the coinciding write, earlier clears leave a shrinking gap and later ones nearly a full period
    for (size_t index = 0; index < low_runs.size(); index++) {
      int64_t offset = aligned - reach + static_cast<int64_t>(index);
      int64_t expected = offset < kept ? kept - offset : offset == kept ? 0 : static_cast<int64_t>(period) + kept - offset;
      tb.check(low_runs[index] == expected, "clear at +" + std::to_string(offset) + ": irq_o low for " +
                                                std::to_string(low_runs[index]) + " cycles, expected " +
                                                std::to_string(expected));
    }
    std::printf("clear coinciding with the event at +%lld (latency estimate +%lld)\n", static_cast<long long>(kept),
                static_cast<long long>(aligned));
  }
  probe.stop();

  // Several status bits at once: AGC, a stall break that stops a channel, and a refused start
  axil.write_ok(MSL_AGC_WINDOW, 0);
  axil.write_ok(MSL_IRQ_ENABLE, 0);
  tb.run_core_cycles(2 * period);
  axil.write_ok(MSL_IRQ_STATUS, MSL_IRQ_MASK & ~MSL_IRQ_AGC_MASK);
  uint64_t block = env.sample_index() / msl::model::kSamplesPerBlock + 2;
  tb::ChannelSetup setup;
  setup.channel = 9;
  setup.start_block = block;
  setup.seeds = msl::model::ca_seeds(9);
  setup.code_freq = msl::synth::code_freq_word(0.0);
  uint32_t started = env.start_channel(setup);
  tb.check((started & MSL_CH_STATUS_STATE_MASK) == MSL_CH_STATE_ACTIVE, "channel 9 did not start: " + tb::hex(started));
  axil.write_ok(MSL_FE_STALL_LIMIT, 2000);
  tb.stop_fe_clock();
  tb.run_core_cycles(6000);
  uint32_t fe_status = axil.read_ok(MSL_FE_STATUS);
  tb.check(fe_status & MSL_FE_STATUS_STREAM_BREAK_MASK, "stopped sample clock gave no stream break: " + tb::hex(fe_status));
  env.start_channel(setup);
  tb.run_core_cycles(100);
  uint32_t status = axil.read_ok(MSL_IRQ_STATUS);
  const uint32_t wanted =
      MSL_IRQ_AGC_MASK | MSL_IRQ_STREAM_BREAK_MASK | MSL_IRQ_CHAN_STOP_MASK | MSL_IRQ_REFUSED_MASK;
  tb.check(status == wanted, "IRQ_STATUS " + tb::hex(status) + ", expected " + tb::hex(wanted));

  // irq_o follows the enabled bits only
  std::vector<uint32_t> masks = {0, MSL_IRQ_MASK, 0xFFFFFFFFu, ~wanted & MSL_IRQ_MASK, wanted};
  for (int bit = 0; bit < 9; bit++) {
    masks.push_back(1u << bit);
    masks.push_back(MSL_IRQ_MASK & ~(1u << bit));
  }
  for (int index = 0; index < 8; index++) masks.push_back(static_cast<uint32_t>(tb.rng().next()));
  for (uint32_t mask : masks) {
    axil.write_ok(MSL_IRQ_ENABLE, mask);
    tb.run_core_cycles(3);
    uint32_t enable = axil.read_ok(MSL_IRQ_ENABLE);
    tb.check(enable == (mask & MSL_IRQ_MASK), "IRQ_ENABLE written " + tb::hex(mask) + " reads " + tb::hex(enable));
    bool expected = (status & mask) != 0;
    tb.check(tb.top()->irq_o == expected, "IRQ_ENABLE " + tb::hex(mask) + " with IRQ_STATUS " + tb::hex(status) +
                                              ": irq_o " + std::to_string(tb.top()->irq_o));
  }
  uint32_t after = axil.read_ok(MSL_IRQ_STATUS);
  tb.check(after == status, "IRQ_ENABLE writes changed IRQ_STATUS to " + tb::hex(after));

  // Clearing one bit at a time drops irq_o only with the last enabled bit
  tb.start_fe_clock();
  tb.run_fe_cycles(64);
  axil.write_ok(MSL_FE_STALL_LIMIT, 0);
  axil.write_ok(MSL_FE_STATUS, MSL_FE_STATUS_STREAM_BREAK_MASK);
  axil.write_ok(MSL_IRQ_ENABLE, MSL_IRQ_MASK);
  uint32_t remaining = status;
  for (int bit = 0; bit < 9; bit++) {
    if (!(status & 1u << bit)) continue;
    axil.write_ok(MSL_IRQ_STATUS, 1u << bit);
    remaining &= ~(1u << bit);
    tb.run_core_cycles(3);
    uint32_t seen = axil.read_ok(MSL_IRQ_STATUS);
    tb.check(seen == remaining, "W1C of bit " + std::to_string(bit) + " left IRQ_STATUS " + tb::hex(seen));
    tb.check(tb.top()->irq_o == (remaining != 0), "irq_o " + std::to_string(tb.top()->irq_o) + " with IRQ_STATUS " +
                                                      tb::hex(remaining) + " all enabled");
  }
}
