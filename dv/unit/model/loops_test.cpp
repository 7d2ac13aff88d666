// Self-tests of the tracking-loop model against hand-worked records and a synthesized signal
#include <cmath>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "../../tests/loop_truth.h"
#include "msl_loops.h"
#include "msl_synth.h"

using namespace msl;

namespace {

int passed = 0;
int failed = 0;

void check(bool condition, const std::string& name) {
  if (condition) {
    ++passed;
  } else {
    ++failed;
    std::printf("FAIL %s\n", name.c_str());
  }
}

int64_t floor_div(int64_t numerator, int64_t denominator) {
  int64_t quotient = numerator / denominator;
  if ((numerator % denominator != 0) && ((numerator < 0) != (denominator < 0))) --quotient;
  return quotient;
}

// Feeds hand-made records to the fixed-point loops of one channel
struct Feeder {
  model::LoopRegisters registers;
  uint32_t rate_k = model::fe_rate_k_from_rate(8e6);
  model::ChannelRun run;
  std::unique_ptr<model::FixedLoops> loops;
  model::LoopEngine hook;
  model::RateEntry entry;

  explicit Feeder(uint32_t track) {
    run.channel = 5;
    run.track = track;
    run.carr_freq = synth::carr_freq_word(0, 1200.0);
    run.code_freq = synth::code_freq_word(1200.0);
  }

  void start() {
    loops = std::make_unique<model::FixedLoops>(registers, rate_k);
    hook = loops->hook();
    entry.code_inc = model::code_inc_from_freq(run.code_freq, rate_k);
    entry.carr_inc = model::carr_inc_from_freq(run.carr_freq, rate_k);
  }

  model::EpochRecord feed(uint16_t epoch, int32_t prompt_i, int32_t prompt_q, bool cfg_changed = false) {
    model::EpochRecord record;
    record.channel = run.channel;
    record.generation = 1;
    record.epoch = epoch;
    record.cfg_changed = cfg_changed;
    record.track = run.track;
    record.early_i = 1000;
    record.late_i = 600;
    record.prompt_i = prompt_i;
    record.prompt_q = prompt_q;
    hook(run, &record, &entry);
    record.rates = entry;
    return record;
  }
};

// Division and magnitude rules

void test_rules() {
  check(model::loop_divide(5, 0) == 0, "divide by zero gives 0");
  check(model::loop_divide(1, 2) == 16384 && model::loop_divide(-1, 2) == -16384, "halves");
  check(model::loop_divide(1, 3) == 10922 && model::loop_divide(-1, 3) == -10922, "quotient truncates the magnitude");
  check(model::loop_divide(5, 3) == 32767 && model::loop_divide(-5, 3) == -32767, "quotient saturates at 32767");
  check(model::robertson(3, 4) == 4 && model::robertson(-8, 100) == 102 && model::robertson(-100, 40) == 110,
        "Robertson magnitude");
}

// First two records of a 1 ms channel, worked by hand

void test_first_records() {
  Feeder feeder(7);
  feeder.registers.if_freq = synth::carr_freq_word(2e6, 0.0);
  feeder.run.carr_freq = synth::carr_freq_word(2e6, 1200.0);
  feeder.start();
  const int64_t doppler = (static_cast<int64_t>(feeder.run.carr_freq) - feeder.registers.if_freq) * 256;

  model::EpochRecord first = feeder.feed(0, 2000, 500);
  // ae 1000, al 600: tau = 400 / 1600; phi = 500 / 2500
  check(first.fields.update && first.fields.tau == 8192 && first.fields.phi == 6553, "record 0 discriminators");
  check(!first.fields.nu_valid && first.fields.nu == 0, "record 0 has no FLL discriminator");
  check(first.loop.mode == model::kLoopModeFll && !first.loop.lock && first.fields.grid == 0, "record 0 starts in FLL");
  check(first.fields.doppler == doppler, "record 0 keeps the start Doppler");
  check(static_cast<int32_t>(first.fields.carrier_freq) == feeder.run.carr_freq, "record 0 carrier is the start one");
  const int64_t aid = floor_div(doppler * 10894, int64_t{1} << 32);
  const uint32_t code = static_cast<uint32_t>(261888000 + aid + 2048 * 8192 / 131072);
  check(first.fields.code_freq == code, "record 0 code frequency with carrier aiding and DLL");
  const unsigned __int128 code_product = static_cast<unsigned __int128>(code) * feeder.rate_k + (1u << 27);
  check(first.rates.code_inc == static_cast<uint32_t>(code_product >> 28), "record 0 code increment");

  // Reduced prompts: (2000, 500) >> 2 and (1500, 900) >> 2
  model::EpochRecord second = feeder.feed(1, 1500, 900);
  const int64_t cross = 500 * 225 - 125 * 375;
  const int64_t dot = 500 * 375 + 125 * 225;
  const int64_t nu = cross * 32768 / (cross + dot);
  check(second.fields.nu_valid && second.fields.nu == nu, "record 1 FLL discriminator " + std::to_string(second.fields.nu));
  check(second.fields.doppler == doppler + floor_div(6523 * nu, 512), "record 1 FLL update of D");
  check(second.fields.fll_count == 1 && !second.fields.fll_lock, "record 1 FLL counter");
}

// Grid, windows and gaps

void test_windows() {
  Feeder feeder(7 | 5 << 3);  // 6 ms windows
  feeder.start();
  std::vector<uint16_t> epochs;
  for (uint16_t n = 0; n < 46; ++n)
    if (n != 23 && n != 31) epochs.push_back(n);
  bool ends_ok = true;
  bool wake_ok = true;
  bool valid_ok = true;
  for (uint16_t n : epochs) {
    model::EpochRecord record = feeder.feed(n, 3000, 100);
    const uint32_t grid = n % 20;
    const bool end = grid % 6 == 5 || grid == 19;
    ends_ok &= record.fields.grid == grid && record.fields.update == end;
    if (n == 24 || n == 32) wake_ok &= record.fields.wake && record.loop.mode == model::kLoopModeFll;
    // The window of 24 and 25 misses epoch 23, and the next complete window has no previous prompt
    if (n == 25 || n == 37) valid_ok &= !record.fields.nu_valid;
    if (n == 39) valid_ok &= record.fields.nu_valid;
  }
  check(ends_ok, "6 ms windows end at 5, 11, 17 and 19 of every cell, also across gaps");
  check(wake_ok, "a skipped epoch is a wake");
  check(valid_ok, "FLL discriminator invalid after a gap, valid two windows later");

  // Bit sync at epoch 50 with its edge there: from record 52 on the grid counts from 50
  Feeder synced(7 | 19 << 3);
  bool reported = false;
  synced.start();
  synced.loops->bit_sync = [&](const model::ChannelRun&, const model::EpochRecord& record, model::LoopBitSync* report) {
    if (record.epoch != 50) return false;
    report->generation = 1;
    report->epoch = 50;
    report->edge = 50 % 20;
    reported = true;
    return true;
  };
  synced.hook = synced.loops->hook();
  bool sync_ok = true;
  for (uint16_t n = 0; n < 95; ++n) {
    model::EpochRecord record = synced.feed(n, 3000, 100);
    if (n < 52) {
      sync_ok &= record.fields.grid == n % 20 && !record.fields.bit_sync;
    } else {
      sync_ok &= record.fields.grid == static_cast<uint32_t>((n - 50) % 20) && record.fields.bit_sync;
      sync_ok &= record.fields.update == ((n - 50) % 20 == 19);
    }
  }
  check(reported && sync_ok, "bit sync takes effect two records after its report and moves the grid");
}

// Handoff, loss of lock and C/N0

void test_modes() {
  Feeder feeder(7);
  feeder.registers.profiles[0].handoff_ms = 10;
  feeder.registers.profiles[0].lock = 3 << 16 | 96 << 8 | 96;
  feeder.registers.profiles[0].cn0 = 2;
  feeder.start();
  int handoff = -1;
  int lost = -1;
  bool cn0_ok = true;
  for (uint16_t n = 0; n < 40; ++n) {
    // Steady prompt until epoch 20, then a phase of 60 degrees
    const bool turned = n >= 20;
    model::EpochRecord record = feeder.feed(n, turned ? 1500 : 3000, turned ? 2598 : 0);
    if (record.loop.mode == model::kLoopModePll && handoff < 0) handoff = n;
    if (record.fields.loss_of_lock && lost < 0) lost = n;
    if (n == 19) cn0_ok &= record.fields.cn0_ratio == 20480 && record.loop.cn0 == 20480;
    if (n == 39) cn0_ok &= record.loop.cn0 == 20480;
    if (n != 19 && n != 39) cn0_ok &= record.fields.cn0_ratio == 0;
  }
  check(handoff == 10, "handoff at the first window end 10 ms after the start with FLL lock: " + std::to_string(handoff));
  // PLL counter 3 falls by one per failing window from epoch 20, so the lock goes at 22
  check(lost == 22, "loss of lock after three failing windows: " + std::to_string(lost));
  check(cn0_ok, "a clean cell gives the full narrow-wide ratio 20 (20480)");
}

// Closed loop on a synthesized satellite: both arithmetics pull in, hand off and agree

void test_closed_loop() {
  const double rate = 8e6;
  synth::Config config;
  config.format = synth::Format::kComplex2;
  config.sample_rate_hz = rate;
  config.seed = 11;
  synth::Satellite satellite;
  satellite.prn = 9;
  satellite.code_phase_chips = 333.3;
  satellite.doppler_hz = -1700;
  satellite.cn0_dbhz = 45;
  satellite.carrier_phase_cycles = 0.4;
  config.satellites.push_back(satellite);
  const size_t samples = static_cast<size_t>(rate * 0.6);
  const synth::Output output = synth::synthesize(config, samples);
  std::vector<model::PinSample> pins(samples);
  for (size_t n = 0; n < samples; ++n) pins[n] = {output.data[n], false};

  model::Scenario scenario;
  scenario.global.fe_cfg = model::kFormatComplex2;
  scenario.global.fe_rate_k = model::fe_rate_k_from_rate(rate);
  model::LoopRegisters registers;
  for (model::LoopProfile& profile : registers.profiles) profile.handoff_ms = 50 << 16 | 150;
  model::ChannelRun run;
  run.channel = 1;
  run.seeds = model::ca_seeds(9);
  run.track = 7;
  run.start_block = 1;
  const double chips = std::fmod(satellite.code_phase_chips + 0.15 + 1024 * synth::kChipRate *
                                                                  (1 + satellite.doppler_hz / synth::kL1Hz) / rate,
                                 1023.0);
  run.code_chip = static_cast<uint32_t>(chips);
  run.code_frac = static_cast<uint32_t>(std::ldexp(chips - std::floor(chips), 32));
  run.carr_freq = synth::carr_freq_word(0, satellite.doppler_hz + 80);
  run.code_freq = synth::code_freq_word(satellite.doppler_hz + 80);
  scenario.runs.push_back(run);
  model::FixedLoops fixed(registers, scenario.global.fe_rate_k);
  model::DoubleLoops exact(registers, scenario.global.fe_rate_k);
  scenario.loop = fixed.hook();
  scenario.loop_double = exact.hook();

  model::FrontEnd front_end(scenario.global);
  front_end.push(pins.data(), pins.size());
  const model::SampleStore store(front_end.words());
  tests::TruthRecorder fixed_truth(satellite, config);
  tests::TruthRecorder double_truth(satellite, config);
  const model::ChannelResult result =
      model::run_channel(scenario, 0, store, 1, [&](const model::SampleTrace& row) { fixed_truth(row); });
  const model::DoubleResult exact_result =
      model::run_channel_double(scenario, 0, store, [&](const model::SampleTrace& row) { double_truth(row); });

  const size_t count = result.records.size();
  check(count > 550 && exact_result.epochs.size() == count, "both channels run the whole signal");
  if (count < 550 || exact_result.epochs.size() != count) return;
  const model::EpochRecord& last = result.records.back();
  const model::DoubleEpoch& last_exact = exact_result.epochs.back();
  check(last.loop.mode == model::kLoopModePll && last.loop.lock, "fixed point ends in PLL lock");
  check(last_exact.mode == model::kLoopModePll && last_exact.lock, "double precision ends in PLL lock");
  check(std::fabs(last.fields.doppler / 65536.0 - satellite.doppler_hz) < 2.0, "fixed Doppler converges");
  check(std::fabs(last_exact.doppler - satellite.doppler_hz) < 2.0, "double Doppler converges");
  const int64_t end = static_cast<int64_t>(count) - 1;
  check(tests::carrier_excursion(fixed_truth.epochs(), end - 150, end) < 0.1, "fixed carrier phase holds");
  check(tests::code_rms(fixed_truth.epochs(), end - 150, end) < 0.05, "fixed code phase converges");
  check(tests::code_rms(double_truth.epochs(), end - 150, end) < 0.05, "double code phase converges");
  // 45 dB-Hz gives about 19,890, less the losses of the 2-bit samples and the 3-bit carrier table
  check(last.loop.cn0 > 19000 && last.loop.cn0 < 20300, "C/N0 estimate near 45 dB-Hz: " + std::to_string(last.loop.cn0));
}

}  // namespace

int main() {
  test_rules();
  test_first_records();
  test_windows();
  test_modes();
  test_closed_loop();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
