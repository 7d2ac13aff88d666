// Acquisition engine at the top level: result registers against the model, budget, hand-off, control and resets
#include <cstdio>

#include "acq.h"
#include "track.h"

namespace {

using msl::model::AcqOutcome;
using msl::model::AcqSettings;
using tests::AcqHost;
using tests::AcqStimulus;

constexpr uint64_t kAcqSearchBudget = 560000;

msl::synth::Satellite satellite(int prn, double chips, double doppler_hz, double cn0_dbhz) {
  msl::synth::Satellite result;
  result.prn = prn;
  result.code_phase_chips = chips;
  result.doppler_hz = doppler_hz;
  result.cn0_dbhz = cn0_dbhz;
  result.data_seed = static_cast<uint64_t>(prn);
  return result;
}

uint32_t acq_error(uint32_t status) { return (status >> msl::model::kAcqStatusErrorShift) & 7; }

void bring_up(tb::Env& env, AcqHost& host, const AcqStimulus& stimulus) {
  env.bring_up();
  env.clear_status();
  host.configure_front_end(stimulus);
  env.axil.write_ok(MSL_IRQ_ENABLE, MSL_IRQ_ACQ_DONE_MASK);
  env.fe.load(stimulus.pins);
  env.fe.run_to(0);
}

// Ring words of a stream segment that starts with pin `position` at sample index `first_index`
std::vector<msl::model::RingWord> segment_words(const AcqStimulus& stimulus, uint64_t position, uint64_t first_index) {
  msl::model::FrontEnd front_end(stimulus.global);
  front_end.push(stimulus.pins.data() + position, stimulus.pins.size() - position);
  std::vector<msl::model::RingWord> words = front_end.words();
  for (msl::model::RingWord& word : words) word.index += first_index / msl::model::kSamplesPerWord;
  return words;
}

// Sample format cases

struct FormatCase {
  msl::synth::Format format;
  double if_hz;
  uint32_t fe_extra;
  bool invert;
  bool pulses;
  uint32_t requant;
  bool next_block;
};

void run_format(tb::Env& env, const FormatCase& entry) {
  tb::Tb& tb = env.tb;
  const double rate = 8e6;
  msl::synth::Config synth;
  synth.format = entry.format;
  synth.sample_rate_hz = rate;
  synth.if_hz = entry.if_hz;
  synth.invert_spectrum = entry.invert;
  synth.seed = tb.options().seed + 40;
  synth.satellites = {satellite(11, 812.4, 1520, 49), satellite(20, 100.9, -2480, 49)};
  if (entry.pulses) synth.pulses = {{9000, 400, 20, true}, {15011, 33, 20, true}, {21000, 3, 20, true}};
  const AcqStimulus stimulus = tests::acq_stimulus(synth, 8000 * 5, entry.fe_extra);

  AcqHost host(env);
  bring_up(env, host, stimulus);
  AcqSettings settings;
  settings.code = AcqSettings::code_word(msl::model::ca_seeds(11), 0, 0);
  settings.center_freq = msl::synth::carr_freq_word(entry.if_hz, 1000);
  settings.bins = 8;
  settings.coherent_ms = 1;
  settings.dwells = 2;
  settings.requant = entry.requant;
  settings.snapshot = entry.next_block ? 0 : 2 * 1024 + 16 * 213;

  // Start ahead of the snapshot so that capture follows the writer
  env.fe.set_gap_probability(0.1);
  tests::stream_to(env, 1500);
  host.program(settings);
  const uint64_t index_before = env.sample_index();
  tb.check(host.start(settings) == 0, "START write answered with an error");
  env.fe.run();
  const uint32_t status = host.wait_done(2000000);
  tb.check(acq_error(status) == 0, "search ended with error " + std::to_string(acq_error(status)));

  // Snapshot start in use, then every result register against the model
  const uint64_t start = env.axil.read64_ok(msl::model::kAcqStartLo);
  if (entry.next_block) {
    tb.check(start % 1024 == 0 && start > index_before && start <= index_before + 2048,
             "ACQ_START " + std::to_string(start) + " with SAMPLE_INDEX " + std::to_string(index_before) + " before START");
  } else {
    tb.check(start == settings.snapshot, "ACQ_START " + std::to_string(start));
  }
  const AcqOutcome expected = msl::model::run_acquisition(stimulus.global, settings,
                                                           msl::model::SampleStore(stimulus.words), start);
  tb.check(expected.error == 0, "model capture error " + std::to_string(expected.error));
  host.check_results(expected, "format " + std::to_string(static_cast<int>(entry.format)));
  tests::check_acq_truth(env, settings, expected, synth.satellites[0], rate, entry.if_hz, "PRN 11");
  std::printf("format %d: %s, %llu cycles\n", static_cast<int>(entry.format), msl::model::describe(expected).c_str(),
              static_cast<unsigned long long>(env.axil.read_ok(msl::model::kAcqCycles)));

  // A second search of the other satellite from the same snapshot position
  settings.code = AcqSettings::code_word(msl::model::ca_seeds(20), 0, 0);
  settings.center_freq = msl::synth::carr_freq_word(entry.if_hz, -2000);
  settings.snapshot = start + 16 * 37;
  host.program(settings);
  tb.check(host.start(settings) == 0, "second START answered with an error");
  host.wait_done(2000000);
  const AcqOutcome second = msl::model::run_acquisition(stimulus.global, settings,
                                                         msl::model::SampleStore(stimulus.words), settings.snapshot);
  host.check_results(second, "second search");
  tests::check_acq_truth(env, settings, second, synth.satellites[1], rate, entry.if_hz, "PRN 20");
}

}  // namespace

// 1-bit real at an IF of 2.1 MHz
MSL_TEST(acq_real1, 125000, 15625) {
  run_format(env, {msl::synth::Format::kReal1, 2.1e6, 0, false, false, 3, false});
}

// 2-bit real with the spectrum inverted by the front end and pulses blanked from the pin
MSL_TEST(acq_real2, 125000, 15625) {
  run_format(env, {msl::synth::Format::kReal2, 2.1e6, MSL_FE_CFG_SPECTRAL_INV_MASK | MSL_FE_CFG_BLANK_PIN_MASK, true,
                   true, 6, false});
}

// 2-bit complex at zero IF, snapshot at the next block
MSL_TEST(acq_complex2, 125000, 15625) {
  run_format(env, {msl::synth::Format::kComplex2, 0, 0, false, false, 8, true});
}

// Full-scale snapshot: a noiseless constant signal against an all-zero code, 20 ms in two splits
MSL_TEST(acq_full_scale, 244379, 122190) {
  tb::Tb& tb = env.tb;
  const double rate = 4.092e6;
  msl::synth::Satellite constant = satellite(1, 0, 0, 120);
  constant.code = std::vector<uint8_t>(1023, 0);
  constant.data = false;
  constant.carrier_phase_cycles = 0.125;
  msl::synth::Config synth;
  synth.format = msl::synth::Format::kComplex2;
  synth.sample_rate_hz = rate;
  synth.noise = false;
  synth.satellites = {constant};
  const AcqStimulus stimulus = tests::acq_stimulus(synth, 4092 * 46);

  AcqHost host(env);
  bring_up(env, host, stimulus);
  for (uint32_t word = 32; word < 48; word++) {
    env.axil.write_ok(MSL_CODE_MEM_LO(word), 0);
    env.axil.write_ok(MSL_CODE_MEM_HI(word), 0);
  }
  AcqSettings settings;
  settings.code = AcqSettings::code_word(0, 1, 2);
  settings.bins = 1;
  settings.requant = 1;
  const uint64_t bound = 40920ull * 40920ull * 90ull;
  for (const auto& [coherent, dwells] : std::vector<std::pair<uint32_t, uint32_t>>{{1, 20}, {20, 1}}) {
    settings.coherent_ms = coherent;
    settings.dwells = dwells;
    const uint64_t snapshot = (env.sample_index() / 1024 + 2) * 1024;
    settings.snapshot = snapshot;
    host.program(settings);
    tb.check(host.start(settings) == 0, "START answered with an error");

    // Pins stop once the snapshot is in, so the next one starts well inside the stimulus
    tests::stream_to(env, snapshot + 4092 * 20 + 4096);
    const uint32_t status = host.wait_done(3000000);
    tb.check(acq_error(status) == 0, "full-scale search ended with error " + std::to_string(acq_error(status)));
    const AcqOutcome expected =
        msl::model::run_acquisition(stimulus.global, settings, msl::model::SampleStore(stimulus.words), snapshot);
    tb.check(expected.error == 0 && (coherent == 1 || expected.peak == bound),
             "model does not reach full scale: " + msl::model::describe(expected));
    host.check_results(expected, std::to_string(coherent) + " ms x " + std::to_string(dwells));
    std::printf("%u ms x %u dwells: peak %llu (bound %llu, 2^38 = %llu)\n", coherent, dwells,
                static_cast<unsigned long long>(expected.peak), static_cast<unsigned long long>(bound),
                1ull << 38);
  }
}

// Cold search over 64 bins at 1 ms from a snapshot in the ring while 64 channels track at 32 MHz
MSL_TEST(acq_cold_64ch, 31250, 2222) {
  tb::Tb& tb = env.tb;
  const double rate = 32e6;
  msl::synth::Config synth;
  synth.format = msl::synth::Format::kComplex2;
  synth.sample_rate_hz = rate;
  synth.seed = tb.options().seed + 64;
  for (int prn = 1; prn <= 8; prn++)
    synth.satellites.push_back(satellite(prn, 100.0 * prn + 0.3, 400.0 * prn - 1800.0, 46.0));
  const size_t samples = 32000 * 3 + 8000;
  const AcqStimulus stimulus = tests::acq_stimulus(synth, samples);

  // Tracking channels and their expected records
  msl::model::Scenario scenario;
  scenario.global = stimulus.global;
  std::vector<tb::ChannelSetup> channels;
  for (int channel = 0; channel < 64; channel++) {
    msl::synth::Satellite aimed = synth.satellites[channel % 8];
    aimed.code_phase_chips += 0.05 * (channel / 8);
    channels.push_back(tests::channel_for(channel, synth, aimed, 1 + channel % 4, channel % 8));
    scenario.runs.push_back(env.channel_run(channels.back()));
  }
  const msl::model::Result result = msl::model::run(scenario, stimulus.pins);

  AcqHost host(env);
  bring_up(env, host, stimulus);
  env.memory.set_backpressure(0.6, 0.7, 0.5);
  tb::RecordChecker checker(tb, "epoch", tb::kEpochFields, 8);
  tb::RingReader ring(tb, env.axil, env.memory, MSL_RING_EPOCH);
  ring.configure(0x22'0000'0000ull, 8);
  ring.on_record = [&](const msl::model::RecordImage& image) { checker.seen(image); };
  const uint64_t complete = (samples - 64) / 1024 * 1024;
  for (const msl::model::ChannelResult& channel : result.channels)
    for (const msl::model::EpochRecord& record : channel.records)
      checker.expect(channel.channel, msl::model::encode_epoch_record(record), record.post_sample + 1024 <= complete);
  for (const tb::ChannelSetup& setup : channels) {
    const uint32_t status = env.start_channel(setup);
    tb.check((status & MSL_CH_STATUS_REFUSED_MASK) == 0, "channel " + std::to_string(setup.channel) + " refused");
  }

  // PRN 3 from the millisecond after block 2, already in the ring when the search starts
  AcqSettings settings;
  settings.code = AcqSettings::code_word(msl::model::ca_seeds(3), 0, 0);
  settings.center_freq = 0;
  settings.bins = 64;
  settings.coherent_ms = 1;
  settings.dwells = 1;
  settings.requant = 16;
  settings.snapshot = 2 * 1024 + 16 * 5;
  host.program(settings);
  tests::stream_to(env, settings.snapshot + 32000 + 2048, {&ring});
  env.fe.run();
  tb.check(host.start(settings) == 0, "START answered with an error");
  const uint64_t start = host.start_cycle();
  const uint64_t done = host.wait_irq(kAcqSearchBudget * 2);
  const uint64_t measured = done - start;
  ring.poll();
  const uint32_t engine_cycles = env.axil.read_ok(msl::model::kAcqCycles);
  std::printf("cold search, 64 bins at 1 ms, 64 channels tracking at 32 MHz: %llu core cycles from the START response "
              "to irq_o (ACQ_CYCLES %u), budget %llu\n",
              static_cast<unsigned long long>(measured), engine_cycles, static_cast<unsigned long long>(kAcqSearchBudget));
  tb.check(measured <= kAcqSearchBudget, "cold search took " + std::to_string(measured) + " cycles");

  // ACQ_CYCLES starts when the write reaches the unit, before its response, and stops before irq_o rises
  tb.check(engine_cycles <= kAcqSearchBudget && engine_cycles + 16 >= measured && engine_cycles <= measured + 16,
           "ACQ_CYCLES " + std::to_string(engine_cycles) + " against " + std::to_string(measured) + " seen by the host");

  const uint32_t status = host.status();
  tb.check(acq_error(status) == 0, "search ended with error " + std::to_string(acq_error(status)));
  const AcqOutcome expected = tests::acq_expected(stimulus, settings, settings.snapshot);
  tb.check(expected.error == 0, "model capture error");
  host.check_results(expected, "cold search");
  tests::check_acq_truth(env, settings, expected, synth.satellites[2], rate, 0, "PRN 3");

  // Tracking went on undisturbed
  env.stream_all({&ring});
  uint64_t timeout = tb.core_cycles() + 400000;
  while (!checker.all_required_seen() && tb.core_cycles() < timeout) env.run_polling(4000, {&ring});
  checker.finish();
  const uint32_t drops = env.axil.read_ok(MSL_RING_DROPS(MSL_RING_EPOCH));
  const uint32_t irq = env.axil.read_ok(MSL_IRQ_STATUS);
  tb.check(drops == 0, "RING_DROPS(0) = " + std::to_string(drops));
  tb.check((irq & (MSL_IRQ_CHAN_STOP_MASK | MSL_IRQ_STREAM_BREAK_MASK)) == 0, "IRQ_STATUS = " + tb::hex(irq));
  std::printf("%llu epoch records matched\n", static_cast<unsigned long long>(checker.matched()));
}

// Assisted search with a hand-off to an open-loop channel, then one refused by the busy channel
MSL_TEST(acq_assist, 125000, 15625) {
  tb::Tb& tb = env.tb;
  const double rate = 8e6;
  const int channel = 9;
  const uint32_t track = 7;
  msl::synth::Config synth;
  synth.format = msl::synth::Format::kComplex2;
  synth.sample_rate_hz = rate;
  synth.seed = tb.options().seed + 9;
  synth.satellites = {satellite(5, 433.7, 2260, 48), satellite(17, 12.0, -900, 48)};
  const size_t samples = 8000 * 24;
  const AcqStimulus stimulus = tests::acq_stimulus(synth, samples);

  AcqHost host(env);
  bring_up(env, host, stimulus);
  tb::RecordChecker checker(tb, "epoch", tb::kEpochFields, 8);
  tb::RingReader ring(tb, env.axil, env.memory, MSL_RING_EPOCH);
  ring.configure(0x05'0000'0000ull, 6);
  ring.on_record = [&](const msl::model::RecordImage& image) { checker.seen(image); };
  env.axil.write_ok(MSL_CH_CFG(channel), MSL_CH_CFG_OPEN_LOOP_MASK);
  env.axil.write_ok(MSL_CH_TRACK(channel), track);

  // PRN 5 with a supplied Doppler of 2,200 Hz, five bins, 1 ms x 4
  AcqSettings settings;
  settings.code = AcqSettings::code_word(msl::model::ca_seeds(5), 0, 0);
  settings.center_freq = msl::synth::carr_freq_word(0, 2200);
  settings.bins = 5;
  settings.coherent_ms = 1;
  settings.dwells = 4;
  settings.requant = 8;
  settings.handoff = true;
  settings.handoff_chan = channel;
  settings.code_freq = msl::synth::code_freq_word(0);
  settings.snapshot = 0;
  tests::stream_to(env, 3000, {&ring});
  host.program(settings);
  env.fe.run();
  tb.check(host.start(settings) == 0, "START answered with an error");
  const uint32_t status = host.wait_done(2000000, {&ring}, 2000);
  const uint64_t start = env.axil.read64_ok(msl::model::kAcqStartLo);
  const uint32_t block = env.axil.read_ok(msl::model::kAcqHandoffBlock);
  const AcqOutcome expected =
      msl::model::run_acquisition(stimulus.global, settings, msl::model::SampleStore(stimulus.words), start);
  host.check_results(expected, "assisted search", expected.found ? msl::model::kAcqStatusHandedOff : 0);
  tests::check_acq_truth(env, settings, expected, synth.satellites[0], rate, 0, "PRN 5");
  tb.check((status & msl::model::kAcqStatusHandedOff) != 0, "ACQ_STATUS " + tb::hex(status) + " without HANDED_OFF");
  const uint32_t channel_status = env.channel_status(channel);
  tb.check((channel_status & MSL_CH_STATUS_STATE_MASK) == MSL_CH_STATE_ACTIVE,
           "channel after the hand-off: CH_STATUS " + tb::hex(channel_status));

  // The channel window holds the hand-off, and its records follow the model of that start
  const msl::model::AcqHandoff handoff = msl::model::acq_handoff(settings, expected, block);
  const std::pair<uint32_t, uint32_t> window[] = {
      {MSL_CH_SEEDS(channel), handoff.seeds},       {MSL_CH_START_BLOCK(channel), block},
      {MSL_CH_CODE_CHIP(channel), handoff.code_chip}, {MSL_CH_CODE_FRAC(channel), handoff.code_frac},
      {MSL_CH_CARR_PHASE(channel), 0},              {MSL_CH_CARR_FREQ(channel), static_cast<uint32_t>(handoff.carr_freq)},
      {MSL_CH_CODE_FREQ(channel), handoff.code_freq}, {MSL_CH_CFG(channel), MSL_CH_CFG_OPEN_LOOP_MASK}};
  for (const auto& [address, value] : window) {
    const uint32_t seen = env.axil.read_ok(address);
    tb.check(seen == value, "channel window " + tb::hex(address, 4) + " reads " + tb::hex(seen) + ", expected " + tb::hex(value));
  }
  msl::model::Scenario scenario;
  scenario.global = stimulus.global;
  scenario.runs = {msl::model::acq_handoff_run(handoff, true, track)};
  const msl::model::Result result = msl::model::run(scenario, stimulus.pins);
  const uint64_t complete = (samples - 64) / 1024 * 1024;
  size_t required = 0;
  double prompt = 0;
  double sides = 0;
  for (const msl::model::EpochRecord& record : result.channels[0].records) {
    const bool needed = record.post_sample + 1024 <= complete;
    required += needed;
    checker.expect(channel, msl::model::encode_epoch_record(record), needed);
    prompt += std::hypot(record.prompt_i, record.prompt_q);
    sides += (std::hypot(record.early_i, record.early_q) + std::hypot(record.late_i, record.late_q)) / 2;
  }
  tb.check(required >= 6, "model gives only " + std::to_string(required) + " records after the hand-off");
  std::printf("hand-off channel: mean prompt magnitude %.0f, early and late %.0f\n", prompt / required, sides / required);
  tb.check(prompt > 1.2 * sides, "hand-off channel does not hold the code: prompt " + std::to_string(prompt) +
                                     " against early and late " + std::to_string(sides));

  // A second search that names the same, now active, channel is refused
  settings.code = AcqSettings::code_word(msl::model::ca_seeds(17), 0, 0);
  settings.center_freq = msl::synth::carr_freq_word(0, -1000);
  host.program(settings);
  tb.check(host.start(settings) == 0, "second START answered with an error");
  const uint32_t refused = host.wait_done(2000000, {&ring}, 2000);
  const uint64_t second_start = env.axil.read64_ok(msl::model::kAcqStartLo);
  const AcqOutcome second =
      msl::model::run_acquisition(stimulus.global, settings, msl::model::SampleStore(stimulus.words), second_start);
  tb.check(second.found, "model does not find PRN 17: " + msl::model::describe(second));
  host.check_results(second, "refused hand-off", second.found ? msl::model::kAcqStatusHandoffRefused : 0);
  tb.check((refused & msl::model::kAcqStatusHandoffRefused) && !(refused & msl::model::kAcqStatusHandedOff),
           "ACQ_STATUS " + tb::hex(refused) + " after a hand-off to a busy channel");
  tb.check((env.channel_status(channel) & MSL_CH_STATUS_REFUSED_MASK) != 0, "CH_STATUS.REFUSED not set");
  tb.check((env.axil.read_ok(MSL_IRQ_STATUS) & MSL_IRQ_REFUSED_MASK) != 0, "IRQ_STATUS.REFUSED not set");

  env.stream_all({&ring});
  uint64_t timeout = tb.core_cycles() + 200000;
  while (!checker.all_required_seen() && tb.core_cycles() < timeout) env.run_polling(2000, {&ring});
  checker.finish();
  std::printf("%llu epoch records of the hand-off channel matched\n", static_cast<unsigned long long>(checker.matched()));
}

// Abort, start while busy, static settings, bad settings, overrun and a stream break during capture
MSL_TEST(acq_control, 125000, 15625) {
  tb::Tb& tb = env.tb;
  const double rate = 8e6;
  msl::synth::Config synth;
  synth.format = msl::synth::Format::kComplex2;
  synth.sample_rate_hz = rate;
  synth.seed = tb.options().seed + 3;
  synth.satellites = {satellite(22, 777.1, -3100, 46)};
  const size_t samples = 8000 * 30;
  const AcqStimulus stimulus = tests::acq_stimulus(synth, samples);
  const msl::model::SampleStore store(stimulus.words);
  AcqHost host(env);
  bring_up(env, host, stimulus);
  tests::stream_to(env, 4096);

  // Abort while idle, and START with ABORT, do nothing
  env.axil.write_ok(msl::model::kAcqCtrl, msl::model::kAcqCtrlAbort);
  env.axil.write_ok(msl::model::kAcqCtrl, msl::model::kAcqCtrlAbort | msl::model::kAcqCtrlStart);
  tb.run_core_cycles(200);
  tb.check(host.status() == 0 && !host.busy() && !tb.top()->irq_o, "abort while idle changed the engine");

  // Bad settings end at once
  AcqSettings settings;
  settings.code = AcqSettings::code_word(msl::model::ca_seeds(22), 0, 0);
  settings.center_freq = msl::synth::carr_freq_word(0, -3000);
  settings.requant = 8;
  for (const auto& [bins, coherent, dwells] :
       std::vector<std::tuple<uint32_t, uint32_t, uint32_t>>{{0, 1, 1}, {65, 1, 1}, {4, 0, 1}, {4, 1, 0}, {4, 7, 3}}) {
    settings.bins = bins;
    settings.coherent_ms = coherent;
    settings.dwells = dwells;
    host.program(settings);
    host.start(settings);
    const uint32_t status = host.wait_done(2000, {}, 50);
    tb.check(acq_error(status) == msl::model::kAcqErrorBadConfig,
             "bins " + std::to_string(bins) + " coherent " + std::to_string(coherent) + " dwells " +
                 std::to_string(dwells) + ": ACQ_STATUS " + tb::hex(status));
    env.axil.write_ok(MSL_IRQ_STATUS, MSL_IRQ_MASK);
  }

  // A search with a START and a settings write while busy
  settings.bins = 4;
  settings.coherent_ms = 1;
  settings.dwells = 2;
  settings.snapshot = 8 * 1024;
  host.program(settings);
  env.fe.run();
  tb.check(host.start(settings) == 0, "START answered with an error");
  tb.run_core_cycles(40000);
  tb.check(host.busy(), "not busy during the search");
  tb.check(env.axil.write32(msl::model::kAcqCtrl, settings.ctrl_word(true)) == 0, "START while busy answered with an error");
  tb.check((host.status() & msl::model::kAcqStatusStartRefused) != 0, "START_REFUSED not set");
  tb.check(env.axil.write32(msl::model::kAcqSearch, 0x00010101) == MSL_RESP_SLVERR, "ACQ_SEARCH write while busy not refused");
  tb.check(env.axil.read_ok(msl::model::kAcqSearch) == settings.search_word(), "ACQ_SEARCH changed while busy");
  host.wait_done(2000000);
  const AcqOutcome first = msl::model::run_acquisition(stimulus.global, settings, store, settings.snapshot);
  host.check_results(first, "search with a refused START", msl::model::kAcqStatusStartRefused);
  env.axil.write_ok(MSL_IRQ_STATUS, MSL_IRQ_MASK);

  // Abort in the search; the irq follows within the bound plus the register path
  settings.bins = 8;
  settings.snapshot = 16 * 1024;
  host.program(settings);
  tb.check(host.start(settings) == 0, "START answered with an error");
  tb.run_core_cycles(60000);
  tb.check(host.busy(), "not busy before the abort");
  env.axil.write_ok(msl::model::kAcqCtrl, msl::model::kAcqCtrlAbort);
  const uint64_t abort_cycle = tb.core_cycles();
  const uint64_t irq_cycle = host.wait_irq(200);
  std::printf("abort to irq_o: %llu cycles after the write response\n",
              static_cast<unsigned long long>(irq_cycle - abort_cycle));
  tb.check(irq_cycle - abort_cycle <= 8, "irq_o " + std::to_string(irq_cycle - abort_cycle) + " cycles after the abort");
  uint32_t status = host.status();
  tb.check(!host.busy() && status == (msl::model::kAcqStatusDone | msl::model::kAcqErrorAborted << 5),
           "after the abort ACQ_STATUS " + tb::hex(status));
  host.check_kept(first, "after the abort");
  env.axil.write_ok(MSL_IRQ_STATUS, MSL_IRQ_MASK);

  // A snapshot start that the writer has left behind is an overrun
  tests::stream_to(env, 72000);
  settings.snapshot = 1024;
  host.program(settings);
  host.start(settings);
  status = host.wait_done(20000, {}, 100);
  tb.check(acq_error(status) == msl::model::kAcqErrorOverrun, "old snapshot start: ACQ_STATUS " + tb::hex(status));

  // Stream break during capture: the front end is reset while capture waits for words
  const uint64_t ahead = (env.sample_index() / 1024 + 4) * 1024;
  settings.snapshot = ahead;
  host.program(settings);
  host.start(settings);
  tests::stream_to(env, env.fe.taken() + 1024 * 6);
  tb.check(host.busy(), "not busy in capture");
  env.fe.pause();
  tb.set_fe_reset(true);
  tb.run_fe_cycles(3);
  tb.set_fe_reset(false);
  status = host.wait_done(20000, {}, 100);
  tb.check(acq_error(status) == msl::model::kAcqErrorStreamBreak, "stream break in capture: ACQ_STATUS " + tb::hex(status));
  host.check_kept(first, "after the stream break");
  env.wait_fifo_ready();

  // A start while the break is flagged ends at once
  host.start(settings);
  status = host.wait_done(2000, {}, 50);
  tb.check(acq_error(status) == msl::model::kAcqErrorStreamBreak, "start during a break: ACQ_STATUS " + tb::hex(status));
  env.clear_status();

  // After the break a search runs on the new stream, against the model of that segment
  const uint64_t position = env.fe.taken();
  const uint64_t index = (env.sample_index() + 1023) / 1024 * 1024;
  const AcqStimulus segment{stimulus.synth, stimulus.pins, stimulus.global, segment_words(stimulus, position, index)};
  settings.snapshot = index + 16 * 3;
  host.program(settings);
  host.start(settings);
  env.fe.run();
  status = host.wait_done(2000000);
  tb.check(acq_error(status) == 0, "search after the break ended with error " + std::to_string(acq_error(status)));
  const AcqOutcome after =
      msl::model::run_acquisition(segment.global, settings, msl::model::SampleStore(segment.words), settings.snapshot);
  host.check_results(after, "search after the break");
}

// Each reset alone during a search, with a register access in the first cycle after it
MSL_TEST(acq_resets, 125000, 15625) {
  tb::Tb& tb = env.tb;
  msl::synth::Config synth;
  synth.format = msl::synth::Format::kComplex2;
  synth.sample_rate_hz = 8e6;
  synth.seed = tb.options().seed + 8;
  synth.satellites = {satellite(30, 55.5, 880, 46)};
  const AcqStimulus stimulus = tests::acq_stimulus(synth, 8000 * 30);
  AcqHost host(env);
  bring_up(env, host, stimulus);
  AcqSettings settings;
  settings.code = AcqSettings::code_word(msl::model::ca_seeds(30), 0, 0);
  settings.center_freq = msl::synth::carr_freq_word(0, 500);
  settings.bins = 8;
  settings.dwells = 2;
  settings.requant = 8;
  settings.threshold = 0x0140;
  settings.bin_step = 256 * 400;

  // Front-end reset after capture: the search carries on and matches the model
  settings.snapshot = 1024 * 3;
  host.program(settings);
  env.fe.run();
  host.start(settings);
  tests::stream_to(env, settings.snapshot + 8000 * 2 + 4096);
  tb.run_core_cycles(20000);
  tb.check(host.busy(), "search over before the front-end reset");
  env.fe.pause();
  tb.set_fe_reset(true);
  tb.run_fe_cycles(2);
  tb.set_fe_reset(false);
  env.axil.issue_read(msl::model::kAcqCtrl);
  const tb::AxilAccess& first_access = env.axil.wait();
  tb.check(first_access.response == 0 && (first_access.read_data & msl::model::kAcqCtrlBusy),
           "ACQ_CTRL read at the front-end reset release: " + tb::hex(first_access.read_data));
  uint32_t status = host.wait_done(2000000);
  const AcqOutcome expected =
      msl::model::run_acquisition(stimulus.global, settings, msl::model::SampleStore(stimulus.words), settings.snapshot);
  host.check_results(expected, "search across a front-end reset");
  tb.check(acq_error(status) == 0, "front-end reset after capture ended the search");
  env.wait_fifo_ready();
  env.clear_status();

  // Core reset in the search: every register at its reset value, first access in the first cycle
  uint64_t position = env.fe.taken();
  uint64_t index = (env.sample_index() + 1023) / 1024 * 1024;
  AcqStimulus segment{stimulus.synth, stimulus.pins, stimulus.global, segment_words(stimulus, position, index)};
  settings.snapshot = index + 16 * 9;
  host.program(settings);
  env.fe.run();
  host.start(settings);
  tests::stream_to(env, position + 8000 * 2 + 4096);
  tb.run_core_cycles(30000);
  tb.check(host.busy(), "search over before the core reset");
  env.fe.pause();
  const uint64_t first_cycles = env.reset_monitor.first_cycles_checked();
  tb.set_core_reset(true);
  tb.run_core_cycles(3 + tb.rng().below(5));
  tb.set_core_reset(false);
  env.axil.issue_read(msl::model::kAcqStatus);
  const tb::AxilAccess& after_reset = env.axil.wait();
  tb.check(after_reset.response == 0 && after_reset.read_data == 0,
           "ACQ_STATUS read in the first cycle after the core reset: " + tb::hex(after_reset.read_data) + " resp " +
               std::to_string(after_reset.response));
  tb.check(env.reset_monitor.first_cycles_checked() == first_cycles + 1, "first cycle after the core reset not seen");
  const std::pair<uint32_t, uint32_t> resets[] = {
      {msl::model::kAcqCtrl, 0},
      {msl::model::kAcqCode, 0},
      {msl::model::kAcqCenterFreq, 0},
      {msl::model::kAcqBinStep, msl::model::kAcqBinStepReset},
      {msl::model::kAcqSearch, msl::model::kAcqSearchReset},
      {msl::model::kAcqSnapshotLo, 0},
      {msl::model::kAcqSnapshotHi, 0},
      {msl::model::kAcqThreshold, msl::model::kAcqThresholdReset},
      {msl::model::kAcqHandoffChan, 0},
      {msl::model::kAcqCodeFreq, msl::model::kAcqCodeFreqReset},
      {msl::model::kAcqRequant, msl::model::kAcqRequantReset},
      {msl::model::kAcqHandoffBlock, 0},
      {msl::model::kAcqPeakLo, 0},
      {msl::model::kAcqPeakHi, 0},
      {msl::model::kAcqPeakPhase, 0},
      {msl::model::kAcqPeakBin, 0},
      {msl::model::kAcqSecondLo, 0},
      {msl::model::kAcqSecondHi, 0},
      {msl::model::kAcqStatus, 0},
      {msl::model::kAcqCycles, 0},
      {msl::model::kAcqStartLo, 0},
      {msl::model::kAcqStartHi, 0}};
  for (const auto& [address, value] : resets) {
    const uint32_t seen = env.axil.read_ok(address);
    tb.check(seen == value, "after the core reset " + tb::hex(address, 4) + " reads " + tb::hex(seen) + ", reset value " +
                                tb::hex(value));
  }
  tb.check(!tb.top()->irq_o, "irq_o after the core reset");

  // The engine runs again on the restarted stream
  env.wait_fifo_ready();
  env.clear_status();
  host.configure_front_end(stimulus);
  env.axil.write_ok(MSL_IRQ_ENABLE, MSL_IRQ_ACQ_DONE_MASK);
  position = env.fe.taken();
  index = env.sample_index();
  segment.words = segment_words(stimulus, position, index);
  settings.snapshot = index + 1024 + 16 * 4;
  host.program(settings);
  env.fe.run();
  host.start(settings);
  status = host.wait_done(2000000);
  tb.check(acq_error(status) == 0, "search after the core reset ended with error " + std::to_string(acq_error(status)));
  const AcqOutcome again =
      msl::model::run_acquisition(segment.global, settings, msl::model::SampleStore(segment.words), settings.snapshot);
  host.check_results(again, "search after the core reset");

  // Front-end reset during capture ends the search with STREAM_BREAK
  settings.snapshot = (env.sample_index() / 1024 + 3) * 1024;
  host.program(settings);
  host.start(settings);
  tests::stream_to(env, env.fe.taken() + 1024 * 5);
  env.fe.pause();
  tb.set_fe_reset(true);
  tb.run_fe_cycles(1);
  tb.set_fe_reset(false);
  env.axil.issue_read(msl::model::kAcqCtrl);
  const tb::AxilAccess& release_access = env.axil.wait();
  tb.check(release_access.response == 0, "ACQ_CTRL read at the front-end reset release answered with an error");
  status = host.wait_done(20000, {}, 100);
  tb.check(acq_error(status) == msl::model::kAcqErrorStreamBreak, "front-end reset in capture: ACQ_STATUS " + tb::hex(status));
  tb.check(status == (msl::model::kAcqStatusDone | msl::model::kAcqErrorStreamBreak << msl::model::kAcqStatusErrorShift),
           "ACQ_STATUS " + tb::hex(status) + " after the capture error");
  host.check_kept(again, "after the capture error");
}

// Aborts that meet a capture read, with the hand-off aimed at a running channel and the epoch ring's B channel held.
// Capture follows the writer and is granted each word once, a fixed number of cycles after the pins take its last
// sample, so one abort at each cycle of a 32-cycle word period puts one of them on the grant.
MSL_TEST(acq_abort_capture, 125000, 62500) {
  tb::Tb& tb = env.tb;
  const double rate = 8e6;
  const int channel = 36;
  const uint64_t abort_words = 400;
  const uint64_t word_cycles = 32;
  msl::synth::Config synth;
  synth.format = msl::synth::Format::kComplex2;
  synth.sample_rate_hz = rate;
  synth.seed = tb.options().seed + 36;
  synth.satellites = {satellite(24, 871.6, -760, 48), satellite(29, 247.4, 2650, 48)};
  const size_t samples = 8000 * 60;
  const AcqStimulus stimulus = tests::acq_stimulus(synth, samples);
  const msl::model::SampleStore store(stimulus.words);

  // Running channel on PRN 24 and its records
  AcqHost host(env);
  bring_up(env, host, stimulus);
  env.axil.set_ready_probability(1.0);
  tb::RecordChecker checker(tb, "epoch", tb::kEpochFields, 8);
  tb::RingReader ring(tb, env.axil, env.memory, MSL_RING_EPOCH);
  ring.configure(0x06'0000'0000ull, 6);
  ring.on_record = [&](const msl::model::RecordImage& image) { checker.seen(image); };
  const tb::ChannelSetup setup = tests::channel_on(channel, synth, synth.satellites[0], 2, 0);
  msl::model::Scenario scenario;
  scenario.global = stimulus.global;
  scenario.runs = {env.channel_run(setup)};
  const msl::model::Result result = msl::model::run(scenario, stimulus.pins);
  const uint64_t complete = (samples - 64) / 1024 * 1024;
  for (const msl::model::EpochRecord& record : result.channels[0].records)
    checker.expect(channel, msl::model::encode_epoch_record(record), record.post_sample + 1024 <= complete);
  tb.check((env.start_channel(setup) & MSL_CH_STATUS_REFUSED_MASK) == 0, "channel " + std::to_string(channel) + " refused");

  // PRN 29 over five bins at 2 ms x 1 from the next block, handed off to the running channel
  AcqSettings settings;
  settings.code = AcqSettings::code_word(msl::model::ca_seeds(29), 0, 0);
  settings.center_freq = msl::synth::carr_freq_word(0, 2600);
  settings.bin_step = 128000;
  settings.bins = 5;
  settings.coherent_ms = 2;
  settings.dwells = 1;
  settings.requant = 8;
  settings.handoff = true;
  settings.handoff_chan = channel;
  settings.code_freq = msl::synth::code_freq_word(2650);
  settings.snapshot = 0;
  // Samples without gaps keep the word period at exactly 32 core cycles
  env.fe.set_gap_probability(0.0);
  tests::stream_to(env, 3000, {&ring});
  host.program(settings);
  env.fe.run();

  // START, with ACQ_START checked against SAMPLE_INDEX on either side of it
  auto start_search = [&](const std::string& where) {
    const uint64_t before = env.sample_index();
    tb.check(host.start(settings) == 0, where + ": START answered with an error");
    const uint64_t after = env.sample_index();
    const uint64_t start = env.axil.read64_ok(msl::model::kAcqStartLo);
    const uint64_t earliest = msl::model::acq_start_sample(settings, before);
    const uint64_t latest = msl::model::acq_start_sample(settings, after);
    tb.check(start >= earliest && start <= latest, where + ": ACQ_START " + std::to_string(start) + " outside " +
                                                       std::to_string(earliest) + " to " + std::to_string(latest));
    return start;
  };

  // Whole search, refused by the running channel
  auto whole_search = [&](const std::string& where) {
    const uint64_t start = start_search(where);
    const uint32_t status = host.wait_done(2000000, {&ring}, 2000);
    const AcqOutcome outcome = msl::model::run_acquisition(stimulus.global, settings, store, start);
    tb.check(outcome.error == 0 && outcome.found, where + ": model " + msl::model::describe(outcome));
    host.check_results(outcome, where, msl::model::kAcqStatusHandoffRefused);
    tb.check((status & msl::model::kAcqStatusHandedOff) == 0, where + ": ACQ_STATUS " + tb::hex(status));
    const uint32_t channel_status = env.channel_status(channel);
    tb.check((channel_status & MSL_CH_STATUS_STATE_MASK) == MSL_CH_STATE_ACTIVE &&
                 (channel_status & MSL_CH_STATUS_REFUSED_MASK) != 0,
             where + ": CH_STATUS " + tb::hex(channel_status) + " after the refused hand-off");
    tb.check((env.axil.read_ok(MSL_IRQ_STATUS) & MSL_IRQ_REFUSED_MASK) != 0, where + ": IRQ_STATUS.REFUSED not set");
    env.axil.write_ok(MSL_IRQ_STATUS, MSL_IRQ_MASK);
    return outcome;
  };

  const AcqOutcome first = whole_search("first search");

  // One search per abort cycle, each aborted 400 words into its capture
  const uint32_t aborted = msl::model::kAcqStatusDone | msl::model::kAcqErrorAborted << msl::model::kAcqStatusErrorShift;
  for (uint64_t offset = 0; offset < word_cycles; offset++) {
    const std::string where = "abort " + std::to_string(offset) + " cycles after word " + std::to_string(abort_words);
    env.memory.set_backpressure(1.0, 1.0, 0.0);
    const uint64_t start = start_search(where);
    const uint64_t sample = start + abort_words * msl::model::kSamplesPerWord;
    tb.note(where + ", ACQ_START " + std::to_string(start));
    while (env.fe.taken() + 64 < sample) tb.run_core_cycles(16);
    while (env.fe.taken() < sample) tb.run_core_cycles(1);
    tb.run_core_cycles(offset);
    env.axil.write_ok(msl::model::kAcqCtrl, msl::model::kAcqCtrlAbort);
    host.wait_irq(200);
    const uint32_t status = host.status();
    tb.check(status == aborted, where + ": ACQ_STATUS " + tb::hex(status) + ", expected " + tb::hex(aborted));
    tb.check(!host.busy(), where + ": still busy");
    host.check_kept(first, where);
    const uint32_t irq = env.axil.read_ok(MSL_IRQ_STATUS);
    tb.check((irq & MSL_IRQ_REFUSED_MASK) == 0, where + ": IRQ_STATUS " + tb::hex(irq) + " with REFUSED");
    env.axil.write_ok(MSL_IRQ_STATUS, MSL_IRQ_MASK);
    env.memory.set_backpressure(1.0, 1.0, 1.0);
    env.run_polling(2000, {&ring});
  }

  // The engine searches as before, and tracking went on undisturbed
  whole_search("search after the aborts");
  env.stream_all({&ring});
  const uint64_t timeout = tb.core_cycles() + 200000;
  while (!checker.all_required_seen() && tb.core_cycles() < timeout) env.run_polling(2000, {&ring});
  checker.finish();
  const uint32_t drops = env.axil.read_ok(MSL_RING_DROPS(MSL_RING_EPOCH));
  tb.check(drops == 0, "RING_DROPS(0) = " + std::to_string(drops));
  std::printf("%llu aborted searches, %llu epoch records of channel %d matched\n",
              static_cast<unsigned long long>(word_cycles), static_cast<unsigned long long>(checker.matched()), channel);
}
