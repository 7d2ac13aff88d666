// Acquisition hand-off against host requests on the same channel window
#include <cstdio>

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

}  // namespace

// Static writes to the hand-off channel's window, back to back from START until well after the channel is active.
// The hand-off is taken between two of them, so every write before it is answered OKAY and overwritten, every write
// after it is answered SLVERR, and the window holds exactly the hand-off.
MSL_TEST(meet_handoff, 125000, 15625) {
  tb::Tb& tb = env.tb;
  tb::AxilDriver& axil = env.axil;
  const int channel = 9;
  msl::synth::Config synth;
  synth.format = msl::synth::Format::kComplex2;
  synth.sample_rate_hz = 8e6;
  synth.seed = tb.options().seed + 90;
  synth.satellites = {satellite(5, 433.7, 2260, 48)};
  const tests::AcqStimulus stimulus = tests::acq_stimulus(synth, 8000 * 12);

  tests::AcqHost host(env);
  env.bring_up();
  env.clear_status();
  host.configure_front_end(stimulus);
  env.fe.load(stimulus.pins);
  env.fe.run_to(0);
  axil.set_ready_probability(1.0);
  axil.write_ok(MSL_CH_CFG(channel), MSL_CH_CFG_OPEN_LOOP_MASK);
  axil.write_ok(MSL_CH_TRACK(channel), 7);

  msl::model::AcqSettings settings;
  settings.code = msl::model::AcqSettings::code_word(msl::model::ca_seeds(5), 0, 0);
  settings.center_freq = msl::synth::carr_freq_word(0, 2200);
  settings.bins = 5;
  settings.coherent_ms = 1;
  settings.dwells = 4;
  settings.requant = 8;
  settings.handoff = true;
  settings.handoff_chan = channel;
  settings.code_freq = msl::synth::code_freq_word(0);
  settings.snapshot = 0;
  tests::stream_to(env, 3000);
  host.program(settings);
  env.fe.run();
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
  const msl::model::AcqHandoff handoff = msl::model::acq_handoff(settings, expected, block);
  const std::pair<uint32_t, uint32_t> window[] = {
      {MSL_CH_SEEDS(channel), handoff.seeds},         {MSL_CH_START_BLOCK(channel), block},
      {MSL_CH_CODE_CHIP(channel), handoff.code_chip}, {MSL_CH_CODE_FRAC(channel), handoff.code_frac},
      {MSL_CH_CARR_PHASE(channel), 0},                {MSL_CH_CARR_FREQ(channel), static_cast<uint32_t>(handoff.carr_freq)},
      {MSL_CH_CODE_FREQ(channel), handoff.code_freq}, {MSL_CH_CFG(channel), MSL_CH_CFG_OPEN_LOOP_MASK}};
  for (const auto& [address, value] : window) {
    const uint32_t seen = axil.read_ok(address);
    tb.check(seen == value, "channel window " + tb::hex(address, 4) + " reads " + tb::hex(seen) + ", hand-off " + tb::hex(value));
  }
  tb.check((axil.read_ok(MSL_CH_TRACK(channel)) & 0x3FF) == 7, "CH_TRACK lost the host's value");
}
