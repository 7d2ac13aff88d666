// Acquisition hand-off against host requests on the same channel window
#include <cmath>
#include <cstdio>
#include <map>

#include "acq.h"

namespace {

msl::synth::Satellite satellite(int prn, double chips, double doppler_hz, double cn0_dbhz) {
  msl::synth::Satellite result;
  result.prn = prn;
  result.code_phase_chips = chips;
  result.doppler_hz = doppler_hz;
  result.cn0_dbhz = cn0_dbhz;
  result.data_seed = static_cast<uint64_t>(prn);
  return result;
}

// Front end, the channel open loop with CH_TRACK 7, and a search for PRN 5 that hands off to it, not yet started
msl::model::AcqSettings prepare_search(tb::Env& env, tests::AcqHost& host, const tests::AcqStimulus& stimulus,
                                       int channel) {
  env.bring_up();
  env.clear_status();
  host.configure_front_end(stimulus);
  env.fe.load(stimulus.pins);
  env.fe.run_to(0);
  env.axil.set_ready_probability(1.0);
  env.axil.write_ok(MSL_CH_CFG(channel), MSL_CH_CFG_OPEN_LOOP_MASK);
  env.axil.write_ok(MSL_CH_TRACK(channel), 7);

  msl::model::AcqSettings settings;
  settings.code = msl::model::AcqSettings::code_word(msl::model::ca_seeds(5), 0, 0);
  settings.center_freq = msl::synth::carr_freq_word(0, 2200);
  settings.bins = 5;
  settings.coherent_ms = 1;
  settings.dwells = 4;
  settings.requant = 8;
  settings.handoff = true;
  settings.handoff_chan = static_cast<uint32_t>(channel);
  settings.code_freq = msl::synth::code_freq_word(0);
  settings.snapshot = 0;
  tests::stream_to(env, 3000);
  host.program(settings);
  env.fe.run();
  return settings;
}

msl::synth::Config prn5_synth(tb::Env& env) {
  msl::synth::Config synth;
  synth.format = msl::synth::Format::kComplex2;
  synth.sample_rate_hz = 8e6;
  synth.seed = env.tb.options().seed + 90;
  synth.satellites = {satellite(5, 433.7, 2260, 48)};
  return synth;
}

void check_window(tb::Env& env, int channel, const msl::model::AcqHandoff& handoff, uint32_t block) {
  const std::pair<uint32_t, uint32_t> window[] = {
      {MSL_CH_SEEDS(channel), handoff.seeds},         {MSL_CH_START_BLOCK(channel), block},
      {MSL_CH_CODE_CHIP(channel), handoff.code_chip}, {MSL_CH_CODE_FRAC(channel), handoff.code_frac},
      {MSL_CH_CARR_PHASE(channel), 0},                {MSL_CH_CARR_FREQ(channel), static_cast<uint32_t>(handoff.carr_freq)},
      {MSL_CH_CODE_FREQ(channel), handoff.code_freq}, {MSL_CH_CFG(channel), MSL_CH_CFG_OPEN_LOOP_MASK}};
  for (const auto& [address, value] : window) {
    const uint32_t seen = env.axil.read_ok(address);
    env.tb.check(seen == value, "channel window " + tb::hex(address, 4) + " reads " + tb::hex(seen) + ", hand-off " + tb::hex(value));
  }
  env.tb.check((env.axil.read_ok(MSL_CH_TRACK(channel)) & 0x3FF) == 7, "CH_TRACK lost the host's value");
}

}  // namespace

// Static writes to the hand-off channel's window, back to back from START until well after the channel is active.
// The hand-off is taken between two of them, so every write before it is answered OKAY and overwritten, every write
// after it is answered SLVERR, and the window holds exactly the hand-off.
MSL_TEST(meet_handoff, 125000, 15625) {
  tb::Tb& tb = env.tb;
  tb::AxilDriver& axil = env.axil;
  const int channel = 9;
  const tests::AcqStimulus stimulus = tests::acq_stimulus(prn5_synth(env), 8000 * 12);
  tests::AcqHost host(env);
  const msl::model::AcqSettings settings = prepare_search(env, host, stimulus, channel);
  tb.check(host.start(settings) == 0, "START answered with an error");

  // Alternate CH_START_BLOCK and CH_CARR_PHASE with values the hand-off never writes
  uint64_t okay = 0;
  uint64_t refused = 0;
  uint64_t late_okay = 0;
  uint64_t end = tb.core_cycles() + 2000000;
  while (refused < 40) {
    if (tb.core_cycles() > end) tb.fail("no write was refused within 2,000,000 cycles of START");
    uint64_t count = okay + refused;
    uint32_t address = count % 2 ? MSL_CH_CARR_PHASE(channel) : MSL_CH_START_BLOCK(channel);
    uint32_t value = count % 2 ? 0x80000000u | static_cast<uint32_t>(count) : 0xF0000000u | static_cast<uint32_t>(count);
    uint32_t response = axil.write32(address, value);
    if (response == 0) {
      okay++;
      if (refused) late_okay++;
    } else {
      tb.check(response == 2, "window write answered " + std::to_string(response));
      refused++;
    }
    if (count % 1000 == 0) tb.progress();
  }
  std::printf("%llu window writes answered OKAY before the hand-off\n", static_cast<unsigned long long>(okay));
  tb.check(late_okay == 0, std::to_string(late_okay) + " window writes answered OKAY after the first SLVERR");

  const uint32_t status = host.wait_done(2000000);
  const uint64_t start = axil.read64_ok(msl::model::kAcqStartLo);
  const uint32_t block = axil.read_ok(msl::model::kAcqHandoffBlock);
  const msl::model::AcqOutcome expected =
      msl::model::run_acquisition(stimulus.global, settings, msl::model::SampleStore(stimulus.words), start);
  tb.check(expected.found, "model does not find PRN 5: " + msl::model::describe(expected));
  tb.check((status & msl::model::kAcqStatusHandedOff) && !(status & msl::model::kAcqStatusHandoffRefused),
           "ACQ_STATUS " + tb::hex(status) + ", expected HANDED_OFF");
  host.check_results(expected, "search under window writes", msl::model::kAcqStatusHandedOff);

  const uint32_t channel_status = env.channel_status(channel);
  tb.check((channel_status & (MSL_CH_STATUS_STATE_MASK | MSL_CH_STATUS_GEN_MASK | MSL_CH_STATUS_REFUSED_MASK)) ==
               (MSL_CH_STATE_ACTIVE | 1u << MSL_CH_STATUS_GEN_SHIFT),
           "CH_STATUS " + tb::hex(channel_status) + " after the hand-off, expected active in generation 1");
  check_window(env, channel, msl::model::acq_handoff(settings, expected, block), block);
}

// A rate switch armed while a search runs waits for the search to end, and the hand-off that ends it is refused
// because ARMED is still set. Nothing is written into the window and the channel stays idle. Both rates are 8 MHz,
// so the stream runs on unchanged across the switch.
MSL_TEST(meet_handoff_armed, 125000, 15625) {
  tb::Tb& tb = env.tb;
  tb::AxilDriver& axil = env.axil;
  const int channel = 9;
  const tests::AcqStimulus stimulus = tests::acq_stimulus(prn5_synth(env), 8000 * 16);
  tests::AcqHost host(env);
  const msl::model::AcqSettings settings = prepare_search(env, host, stimulus, channel);

  // Window values that no hand-off of this search writes
  const std::pair<uint32_t, uint32_t> window[] = {
      {MSL_CH_CFG(channel), MSL_CH_CFG_OPEN_LOOP_MASK | 5u << MSL_CH_CFG_CODE_SLOT_SHIFT},
      {MSL_CH_SEEDS(channel), 0x5A5A5u},
      {MSL_CH_START_BLOCK(channel), 0x00ABCDEFu},
      {MSL_CH_CODE_CHIP(channel), 0x2A5u},
      {MSL_CH_CODE_FRAC(channel), 0x12345678u},
      {MSL_CH_CARR_PHASE(channel), 0x9ABCDEF0u},
      {MSL_CH_CARR_FREQ(channel), 0x0BADF00Du},
      {MSL_CH_CODE_FREQ(channel), 0x0F9F1234u}};
  for (const auto& [address, value] : window) axil.write_ok(address, value);
  const uint32_t rate_k = stimulus.global.fe_rate_k + 1;
  axil.write_ok(MSL_RS_RATE_K, rate_k);
  axil.write_ok(MSL_RS_RATIO, 1u << 24);
  axil.write_ok(MSL_RS_INC_SCALE, 1u << 24);
  axil.write_ok(MSL_RS_PERIOD_INT, 16000000);
  axil.write_ok(MSL_RS_PERIOD_FRAC, 0);
  axil.write_ok(MSL_RS_CORE_RATIO, 1u << 29);

  tb.check(host.start(settings) == 0, "START answered with an error");
  tb.run_core_cycles(20000);
  axil.write_ok(MSL_RS_CTRL, MSL_RS_CTRL_ARM_MASK);
  tb.check(host.busy(), "the search ended before ARM, so the two never met");
  uint32_t control = axil.read_ok(MSL_RS_CTRL);
  tb.check(control == MSL_RS_CTRL_ARMED_MASK, "RS_CTRL " + tb::hex(control) + " during the search, expected ARMED alone");

  const uint32_t status = host.wait_done(2000000);
  control = axil.read_ok(MSL_RS_CTRL);
  const uint64_t done_block = env.sample_index() / msl::model::kSamplesPerBlock;
  const uint64_t start = axil.read64_ok(msl::model::kAcqStartLo);
  const msl::model::AcqOutcome expected =
      msl::model::run_acquisition(stimulus.global, settings, msl::model::SampleStore(stimulus.words), start);
  tb.check(expected.found, "model does not find PRN 5: " + msl::model::describe(expected));
  tb.check((status & msl::model::kAcqStatusHandoffRefused) && !(status & msl::model::kAcqStatusHandedOff),
           "ACQ_STATUS " + tb::hex(status) + " after a hand-off while ARMED, expected HANDOFF_REFUSED");
  host.check_results(expected, "search with a switch armed", msl::model::kAcqStatusHandoffRefused);
  tb.check(control & MSL_RS_CTRL_ARMED_MASK, "RS_CTRL " + tb::hex(control) + " at the end of the search, ARMED already clear");
  const uint32_t channel_status = env.channel_status(channel);
  tb.check((channel_status & (MSL_CH_STATUS_STATE_MASK | MSL_CH_STATUS_GEN_MASK | MSL_CH_STATUS_REFUSED_MASK)) ==
               MSL_CH_STATUS_REFUSED_MASK,
           "CH_STATUS " + tb::hex(channel_status) + " after the refused hand-off, expected idle, generation 0, REFUSED");
  tb.check(axil.read_ok(MSL_IRQ_STATUS) & MSL_IRQ_REFUSED_MASK, "IRQ_STATUS.REFUSED not set by the refused hand-off");
  for (const auto& [address, value] : window) {
    const uint32_t seen = axil.read_ok(address);
    tb.check(seen == value, "channel window " + tb::hex(address, 4) + " reads " + tb::hex(seen) + " after the refused hand-off, " +
                                "expected " + tb::hex(value) + " as written before the search");
  }
  tb.check((axil.read_ok(MSL_CH_TRACK(channel)) & 0x3FF) == 7, "CH_TRACK lost the host's value");

  // The switch goes ahead once the search is over
  uint64_t end = tb.core_cycles() + 12 * 1024 * 8 + 20000;
  while (!(axil.read_ok(MSL_RS_CTRL) & MSL_RS_CTRL_DONE_MASK)) {
    if (tb.core_cycles() > end) tb.fail("rate switch not done within 12 blocks of the search's end");
    tb.run_core_cycles(500);
  }
  const uint32_t switch_block = axil.read_ok(MSL_RS_BLOCK);
  tb.check(switch_block >= done_block - 2 + 4 && switch_block <= done_block + 4,
           "RS_BLOCK " + std::to_string(switch_block) + " with the search done in block " + std::to_string(done_block));
  tb.check(axil.read_ok(MSL_FE_RATE_K) == rate_k, "FE_RATE_K did not take RS_RATE_K");
  tb.check(axil.read_ok(MSL_MEAS_PERIOD_INT) == 16000000, "MEAS_PERIOD_INT did not take RS_PERIOD_INT");
}

// START against the end of a search, swept cycle by cycle across it. The search runs on samples already in the ring
// and the front end is held, so every search takes as many cycles as the first. A START that reaches the unit
// before the end is refused, and one that is taken clears ACQ_STATUS and leaves BUSY set, whichever cycle it comes in.
MSL_TEST(meet_start_at_end, 125000, 15625) {
  tb::Tb& tb = env.tb;
  tb::AxilDriver& axil = env.axil;
  env.bring_up();
  env.clear_status();
  axil.set_ready_probability(1.0);
  axil.write_ok(MSL_FE_CFG, MSL_FE_FORMAT_COMPLEX2 | MSL_FE_CFG_FE_ENABLE_MASK);
  axil.write_ok(MSL_FE_RATE_K, static_cast<uint32_t>(std::llround(std::ldexp(1.0, 52) / 8e6)));
  std::vector<msl::model::PinSample> pins(30 * msl::model::kSamplesPerBlock);
  for (msl::model::PinSample& pin : pins) pin.data = static_cast<uint8_t>(tb.rng().below(16));
  env.fe.load(pins);
  tests::stream_to(env, pins.size());
  const uint64_t snapshot = env.sample_index() - 24 * msl::model::kSamplesPerBlock;
  axil.write_ok(msl::model::kAcqSearch, 1u | 1u << 8 | 1u << 16);
  axil.write_ok(msl::model::kAcqSnapshotLo, static_cast<uint32_t>(snapshot));
  axil.write_ok(msl::model::kAcqSnapshotHi, static_cast<uint32_t>(snapshot >> 32));

  auto control = [&] { return axil.read_ok(msl::model::kAcqCtrl); };
  auto wait_end = [&](const std::string& where) {
    uint64_t end = tb.core_cycles() + 2000000;
    while (control() & msl::model::kAcqCtrlBusy) {
      if (tb.core_cycles() > end) tb.fail(where + ": search still busy after 2,000,000 cycles");
      tb.run_core_cycles(100);
    }
  };

  // Length of one search from the START response to the end
  tb.check(axil.write32(msl::model::kAcqCtrl, msl::model::kAcqCtrlStart) == 0, "first START answered with an error");
  wait_end("first search");
  const uint32_t first = axil.read_ok(msl::model::kAcqStatus);
  tb.check((first & msl::model::kAcqStatusDone) && (first >> msl::model::kAcqStatusErrorShift) == 0,
           "first search ended with ACQ_STATUS " + tb::hex(first));
  const uint64_t length = axil.read_ok(msl::model::kAcqCycles);
  std::printf("one search takes %llu cycles\n", static_cast<unsigned long long>(length));

  std::string pattern;
  std::map<char, int> seen;
  for (int64_t lead = -14; lead <= 2; lead++) {
    const std::string where = "START " + std::to_string(lead) + " cycles from the aim point";
    tb.check(axil.write32(msl::model::kAcqCtrl, msl::model::kAcqCtrlStart) == 0, where + ": first START answered with an error");
    tb.run_core_cycles(static_cast<uint64_t>(static_cast<int64_t>(length) + lead));
    tb.check(axil.write32(msl::model::kAcqCtrl, msl::model::kAcqCtrlStart) == 0, where + ": second START answered with an error");
    const uint32_t ctrl = control();
    const uint32_t status = axil.read_ok(msl::model::kAcqStatus);
    char outcome = '?';
    if (status & msl::model::kAcqStatusStartRefused) {
      outcome = 'R';
      wait_end(where);
      const uint32_t final_status = axil.read_ok(msl::model::kAcqStatus);
      const uint32_t expected = msl::model::kAcqStatusDone | msl::model::kAcqStatusStartRefused;
      tb.check((final_status & expected) == expected && (final_status >> msl::model::kAcqStatusErrorShift) == 0,
               where + ": START refused, then ACQ_STATUS " + tb::hex(final_status) + ", expected DONE and START_REFUSED");
    } else {
      outcome = 'T';
      tb.check((ctrl & msl::model::kAcqCtrlBusy) && status == 0,
               where + ": START taken with ACQ_CTRL " + tb::hex(ctrl) + " and ACQ_STATUS " + tb::hex(status) +
                   ", expected BUSY and every status bit clear");
      wait_end(where);
    }
    seen[outcome]++;
    pattern += " " + std::to_string(lead) + ":" + outcome;
    tb.progress();
  }
  std::printf("second START by cycles from the aim point (R refused, T taken):%s\n", pattern.c_str());
  tb.check(seen['R'] && seen['T'], "the sweep never crossed the end of the search:" + pattern);
}
