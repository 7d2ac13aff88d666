// Self-tests of the reference model and the signal synthesizer
#include <chrono>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "msl_model.h"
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

std::string format(const char* pattern, long long a, long long b = 0, long long c = 0) {
  char text[256];
  std::snprintf(text, sizeof(text), pattern, a, b, c);
  return text;
}

uint32_t sample_rate_k(double rate) { return model::fe_rate_k_from_rate(rate); }

// Single-satellite scenario shared by several tests
struct SingleSatellite {
  double rate = 8e6;
  double doppler = 1000;
  double code_offset = 0;  // synthesizer code phase at sample 0, chips
  uint32_t spacing = 7;
  size_t samples = 8e6 * 0.006;
  bool data = false;
  bool noise = false;
  synth::Format fe_format = synth::Format::kComplex2;

  model::Scenario scenario() const {
    model::Scenario out;
    out.global.fe_cfg = static_cast<uint32_t>(fe_format);
    out.global.fe_rate_k = sample_rate_k(rate);
    model::ChannelRun run;
    run.channel = 3;
    run.seeds = model::ca_seeds(5);
    run.track = spacing;
    run.carr_freq = synth::carr_freq_word(0, doppler);
    run.code_freq = synth::code_freq_word(doppler);
    out.runs.push_back(run);
    return out;
  }

  std::vector<model::PinSample> pins() const {
    synth::Config config;
    config.format = fe_format;
    config.sample_rate_hz = rate;
    config.noise = noise;
    config.seed = 7;
    synth::Satellite satellite;
    satellite.prn = 5;
    satellite.code_phase_chips = code_offset;
    satellite.doppler_hz = doppler;
    satellite.data = data;
    satellite.cn0_dbhz = 50;
    config.satellites.push_back(satellite);
    const synth::Output output = synth::synthesize(config, samples);
    std::vector<model::PinSample> pins(samples);
    for (size_t n = 0; n < samples; ++n) pins[n] = {output.data[n], output.blank[n] != 0};
    return pins;
  }
};

double power(int32_t i, int32_t q) { return static_cast<double>(i) * i + static_cast<double>(q) * q; }

// Codes

void test_codes() {
  // IS-GPS-200 Table 3-Ia, first 10 chips in octal
  static const int kFirstChips[32] = {01440, 01620, 01710, 01744, 01133, 01455, 01131, 01454, 01626, 01504, 01642,
                                      01750, 01764, 01772, 01775, 01776, 01156, 01467, 01633, 01715, 01746, 01763,
                                      01063, 01706, 01743, 01761, 01770, 01774, 01127, 01453, 01625, 01712};
  const model::CodeLfsr ca = model::CodeLfsr::decode(model::kCodeLfsrReset);
  check(ca.taps1 == 0x204 && ca.taps2 == 0x3A6 && ca.stages1 == 10 && ca.stages2 == 10, "CODE_LFSR reset fields");

  for (int prn = 1; prn <= 32; ++prn) {
    const std::vector<uint8_t> code = model::lfsr_code(ca, model::ca_seeds(prn), 1023);
    int first = 0;
    for (int chip = 0; chip < 10; ++chip) first = (first << 1) | code[chip];
    check(first == kFirstChips[prn - 1], format("PRN %lld first chips %llo", prn, first));
    check(code == model::ca_code_phase_selector(prn), format("PRN %lld generic LFSR equals phase selector", prn));
    check(code == synth::ca_code(prn), format("PRN %lld model equals synthesizer code", prn));

    int ones = 0;
    for (uint8_t bit : code) ones += bit;
    check(ones == 512, format("PRN %lld balance %lld", prn, ones));
  }

  // Code memory layout
  std::array<uint64_t, model::kCodeMemoryWords> memory{};
  const std::vector<uint8_t> code = model::ca_code_phase_selector(9);
  model::store_code(&memory, 3, code);
  check(model::memory_code(memory, 3, 1023) == code, "code memory slot round trip");
  check(((memory[3 * 16] >> 0) & 1) == code[0] && ((memory[3 * 16 + 1] >> 1) & 1) == code[65],
        "code memory bit placement");
}

// Arithmetic

void test_arithmetic() {
  const uint32_t k = sample_rate_k(40e6 / 7);
  check(k == 788129935u, format("FE_RATE_K at 40/7 MHz is %lld", k));
  check(model::code_inc_from_freq(1023000u * 256u, k) == 768906520u, "code_inc at 40/7 MHz");

  // Independent rounding with 128-bit floor division
  synth::Random random(11);
  bool code_ok = true;
  bool carr_ok = true;
  for (int trial = 0; trial < 20000; ++trial) {
    const uint32_t code_freq = static_cast<uint32_t>(random.next());
    const int32_t carr_freq = static_cast<int32_t>(random.next());
    const uint32_t rate_k = static_cast<uint32_t>(random.next());
    const __int128 code_value = (static_cast<__int128>(code_freq) * rate_k + (1 << 27)) / (static_cast<__int128>(1) << 28);
    __int128 numerator = static_cast<__int128>(carr_freq) * rate_k + (1 << 27);
    __int128 carr_value = numerator / (static_cast<__int128>(1) << 28);
    if (numerator < 0 && carr_value * (static_cast<__int128>(1) << 28) != numerator) carr_value -= 1;
    code_ok &= model::code_inc_from_freq(code_freq, rate_k) == static_cast<uint32_t>(code_value);
    carr_ok &= model::carr_inc_from_freq(carr_freq, rate_k) == static_cast<uint32_t>(carr_value);
  }
  check(code_ok, "code_inc rounding");
  check(carr_ok, "carr_inc rounding with arithmetic shift");

  // Largest legal spacing per rate, from the numerics table
  const struct {
    double rate;
    int largest;
  } rows[] = {{4.092e6, 0}, {5.0e6, 6}, {40e6 / 7, 7}, {8e6, 7}, {32e6, 7}};
  for (const auto& row : rows) {
    const uint32_t inc = model::code_inc_from_freq(1023000u * 256u, sample_rate_k(row.rate));
    int largest = -1;
    for (uint32_t spacing = 0; spacing < 8; ++spacing) {
      if (model::spacing_legal(inc, spacing)) largest = static_cast<int>(spacing);
    }
    check(largest == row.largest, format("largest spacing at %lld Hz is %lld", static_cast<long long>(row.rate), largest));
  }

  // Cos/sin table: octant centres scaled by two, no bias
  int cos_total = 0;
  int sin_total = 0;
  for (uint32_t octant = 0; octant < 8; ++octant) {
    const double angle = 6.283185307179586 * (octant + 0.5) / 8;
    check(model::cos_table(octant) == std::lround(2 * std::cos(angle)), format("cos octant %lld", octant));
    check(model::sin_table(octant) == std::lround(2 * std::sin(angle)), format("sin octant %lld", octant));
    cos_total += model::cos_table(octant);
    sin_total += model::sin_table(octant);
  }
  check(cos_total == 0 && sin_total == 0, "cos/sin table unbiased");

  check(model::wrap_sum(524287) == 524287 && model::wrap_sum(524288) == -524288 && model::wrap_sum(-1) == -1,
        "20-bit sum wrap");

  // Latch sequence with a fractional period
  model::MeasConfig meas;
  meas.first = 1000;
  meas.period_int = 131072;
  meas.period_frac = 0x8000;
  check(model::latch_sample(meas, 0) == 1000 && model::latch_sample(meas, 1) == 132072 &&
            model::latch_sample(meas, 2) == 263145 && model::latch_sample(meas, 3) == 394217,
        "latch samples with half-sample fraction");

  // Period written while latch 1 is current: latch 2 keeps the old step, latch 3 takes the new one
  meas.copies.push_back({2, 140000, 0xC000});
  check(model::latch_sample(meas, 2) == 263145 && model::latch_sample(meas, 3) == 403145 &&
            model::latch_sample(meas, 4) == 543146,
        "latches after a period copy at latch 2");
  meas.copies.push_back({2, 131073, 0});
  check(model::latch_sample(meas, 3) == 394218, "a later copy at the same latch replaces the earlier one");
}

// Records

void test_records() {
  model::EpochRecord record;
  record.channel = 63;
  record.generation = 3;
  record.cfg_changed = true;
  record.latch_marker = false;
  record.loop.mode = 2;
  record.loop.lock = true;
  record.loop.cn0 = 0xBEEF;
  record.epoch = 0x1234;
  record.early_i = -5;
  record.early_q = 524287;
  record.prompt_i = -524288;
  record.prompt_q = 17;
  record.late_i = 0;
  record.late_q = -1;
  record.track = 0x2AB;
  record.rates.code_inc = 0x89ABCDEF;
  record.rates.carr_inc = 0x01234567;
  const model::RecordImage image = model::encode_epoch_record(record);
  const uint64_t beat0 = 1 | (63ull << 8) | (3ull << 16) | (1ull << 18) | (2ull << 20) | (1ull << 22) |
                         (0x1234ull << 32) | (0xBEEFull << 48);
  check(model::record_beat(image, 0) == beat0, "epoch record beat 0");
  check(image[0] == 1 && image[8] == 0xFB && image[11] == 0xFF, "epoch record little-endian bytes");
  check(model::record_beat(image, 1) == 0x0007FFFFFFFFFFFBull, "epoch record early sums sign-extended");
  check(model::record_beat(image, 4) == 0x2AB && model::record_beat(image, 5) == 0x0123456789ABCDEFull,
        "epoch record beats 4 and 5");
  check(model::record_beat(image, 6) == 0 && model::record_beat(image, 7) == 0, "epoch record beats 6 and 7 zero");
  model::EpochRecord decoded;
  check(model::decode_epoch_record(image, &decoded) && decoded == record, "epoch record round trip");
  model::RecordImage corrupt = image;
  corrupt[3] = 0x80;
  check(!model::decode_epoch_record(corrupt, &decoded), "epoch record unused bit rejected");

  model::MeasRecord meas;
  meas.channel = 17;
  meas.generation = 1;
  meas.loop.mode = 1;
  meas.latch_seq = 9;
  meas.sample = 0x0123456789ABCDEFull;
  meas.code_chip = 1022;
  meas.code_frac = 0xFFFFFFFF;
  meas.prompt_epoch = 0xFFFE;
  meas.marked_epoch = 0xFFFF;
  meas.carr_phase = 0x11223344;
  meas.carr_cycles = 0xFFFFFFF0;
  meas.rates.code_inc = 5;
  meas.rates.carr_inc = 0x80000000;
  const model::RecordImage meas_image = model::encode_meas_record(meas);
  check(model::record_beat(meas_image, 0) == (2 | (17ull << 8) | (1ull << 16) | (1ull << 20) | (9ull << 32)),
        "measurement record beat 0");
  check(model::record_beat(meas_image, 2) == (1022ull | (0xFFFFFFFFull << 32)), "measurement record beat 2");
  check(model::record_beat(meas_image, 3) == (0xFFFEull | (0xFFFFull << 32)), "measurement record beat 3");
  model::MeasRecord meas_decoded;
  check(model::decode_meas_record(meas_image, &meas_decoded) && meas_decoded == meas, "measurement record round trip");

  // Random round trips
  synth::Random random(5);
  bool ok = true;
  for (int trial = 0; trial < 2000; ++trial) {
    model::EpochRecord value;
    value.channel = random.next() & 63;
    value.generation = random.next() & 3;
    value.cfg_changed = random.next() & 1;
    value.latch_marker = random.next() & 1;
    value.loop.mode = random.next() % 3;
    value.loop.lock = random.next() & 1;
    value.loop.cn0 = static_cast<uint16_t>(random.next());
    value.epoch = static_cast<uint16_t>(random.next());
    value.early_i = model::wrap_sum(static_cast<int64_t>(random.next()));
    value.prompt_q = model::wrap_sum(static_cast<int64_t>(random.next()));
    value.late_q = model::wrap_sum(static_cast<int64_t>(random.next()));
    value.track = random.next() & 0x3FF;
    value.rates.code_inc = static_cast<uint32_t>(random.next());
    value.rates.carr_inc = static_cast<uint32_t>(random.next());
    model::EpochRecord back;
    ok &= model::decode_epoch_record(model::encode_epoch_record(value), &back) && back == value;
  }
  check(ok, "random epoch record round trips");
}

// Front end

void test_front_end() {
  // Packing, 2-bit complex with swap and inversion
  model::GlobalConfig global;
  model::FeCfg cfg;
  cfg.format = model::kFormatComplex2;
  cfg.iq_swap = true;
  cfg.spectral_inv = true;
  global.fe_cfg = cfg.encode();
  model::FrontEnd complex_end(global);
  std::vector<model::PinSample> pins(64);
  for (size_t n = 0; n < pins.size(); ++n) pins[n].data = static_cast<uint8_t>(n & 0xF);
  complex_end.push(pins.data(), pins.size());
  complex_end.flush();
  check(complex_end.words().size() == 4, "four words packed");
  bool swap_ok = true;
  for (int sample = 0; sample < 16; ++sample) {
    const uint8_t raw = static_cast<uint8_t>(sample);
    const uint8_t expected = static_cast<uint8_t>((((raw & 3) << 2) | (raw >> 2)) ^ 0x2);
    swap_ok &= complex_end.words()[0].slot(sample) == expected;
  }
  check(swap_ok, "complex swap then Q sign inversion, sample 0 in slot 0");

  // 1-bit real: magnitude cleared, odd samples inverted
  model::FeCfg real_cfg;
  real_cfg.format = model::kFormatReal1;
  real_cfg.spectral_inv = true;
  global.fe_cfg = real_cfg.encode();
  model::FrontEnd real_end(global);
  std::vector<model::PinSample> ones(32);
  for (auto& pin : ones) pin.data = 0xC;
  real_end.push(ones.data(), ones.size());
  real_end.flush();
  bool real_ok = real_end.words().size() == 2;
  for (int sample = 0; sample < 16 && real_ok; ++sample) {
    real_ok &= real_end.words()[0].slot(sample) == ((sample & 1) ? 0x0 : 0x8);
  }
  check(real_ok, "1-bit real magnitude cleared and odd samples inverted");

  // Detector: W = 3, T = 4, one loud pair at pair 20 blanks pairs 18..22
  model::FeCfg det_cfg;
  det_cfg.format = model::kFormatComplex2;
  det_cfg.blank_det = true;
  model::FeBlank blank;
  blank.window = 2;
  blank.threshold = 4;
  global.fe_cfg = det_cfg.encode();
  global.fe_blank = blank.encode();
  model::FrontEnd det_end(global);
  std::vector<model::PinSample> quiet(160);
  quiet[40].data = 0x5;
  quiet[41].data = 0x5;
  quiet[100].blank = true;
  det_end.push(quiet.data(), quiet.size());
  det_end.flush();
  uint64_t mask = 0;
  for (const model::RingWord& word : det_end.words()) mask |= static_cast<uint64_t>(word.blank) << (8 * word.index);
  check(mask == (0x1Full << 18), format("detector window blanking mask 0x%llx", static_cast<long long>(mask)));

  // Pin blanking on a pair with the option set
  det_cfg.blank_det = false;
  det_cfg.blank_pin = true;
  global.fe_cfg = det_cfg.encode();
  model::FrontEnd pin_end(global);
  pin_end.push(quiet.data(), quiet.size());
  pin_end.flush();
  mask = 0;
  for (const model::RingWord& word : pin_end.words()) mask |= static_cast<uint64_t>(word.blank) << (8 * word.index);
  check(mask == (1ull << 50), "pin blanking of pair 50");

  // Look-ahead: a word waits for the delay line
  model::FrontEnd partial(global);
  partial.push(quiet.data(), 47);
  check(partial.words().empty(), "no word before the delay line fills");
  partial.push(quiet.data() + 47, 1);
  check(partial.words().size() == 1, "first word after 48 samples");

  // Clear rounds the index up to a block
  partial.clear();
  check(partial.next_sample_index() == 1024, "clear rounds up to the next block");
  partial.push(quiet.data(), 64);
  check(partial.words().back().index == 64 + 1, "words after the clear start at block 1");

  // AGC counts over a two-word window
  model::GlobalConfig agc_global;
  agc_global.fe_cfg = model::kFormatComplex2;
  agc_global.agc_window = 2;
  model::FrontEnd agc_end(agc_global);
  std::vector<model::PinSample> agc_pins(80);
  for (size_t n = 0; n < agc_pins.size(); ++n) agc_pins[n].data = (n % 4 == 0) ? 0xF : 0x4;
  agc_end.push(agc_pins.data(), agc_pins.size());
  agc_end.flush();
  check(agc_end.agc_windows().size() == 2, "two AGC windows");
  if (!agc_end.agc_windows().empty()) {
    const model::AgcWindow& window = agc_end.agc_windows()[0];
    check(window.i_mag == 32 && window.q_mag == 8 && window.i_neg == 8 && window.q_neg == 8 && window.blanked == 0,
          "AGC counts of the first window");
  }
}

// Correlation of a synthesized satellite

void test_correlation() {
  SingleSatellite setup;
  const model::Result result = model::run(setup.scenario(), setup.pins());
  const model::ChannelResult& channel = result.channels[0];
  check(!channel.refused && channel.generation == 1, "channel accepted with generation 1");
  check(channel.records.size() >= 4, format("records produced: %lld", channel.records.size()));

  bool strong = true;
  bool symmetric = true;
  for (size_t n = 1; n < channel.records.size(); ++n) {
    const model::EpochRecord& record = channel.records[n];
    const double prompt = power(record.prompt_i, record.prompt_q);
    const double early = power(record.early_i, record.early_q);
    const double late = power(record.late_i, record.late_q);
    strong &= prompt > 3 * early && prompt > 3 * late;
    symmetric &= std::fabs(early - late) < 0.05 * (early + late);
    check(record.epoch == n && record.channel == 3 && record.generation == 1 && record.track == 7,
          format("record %lld identity", n));
  }
  check(strong, "prompt power far above early and late");
  check(symmetric, "early and late symmetric at zero code error");

  // Signal advanced by a quarter chip favours the early tap
  setup.code_offset = 0.25;
  const model::Result shifted = model::run(setup.scenario(), setup.pins());
  bool early_wins = shifted.channels[0].records.size() >= 3;
  for (size_t n = 1; n < shifted.channels[0].records.size(); ++n) {
    const model::EpochRecord& record = shifted.channels[0].records[n];
    early_wins &= power(record.early_i, record.early_q) > 2 * power(record.late_i, record.late_q);
  }
  check(early_wins, "code offset of +1/4 chip favours early");

  // Double precision agrees in shape
  setup.code_offset = 0;
  const model::Scenario scenario = setup.scenario();
  const model::Result fixed = model::run(scenario, setup.pins());
  const model::SampleStore store(fixed.words);
  const model::DoubleResult exact = model::run_channel_double(scenario, 0, store);
  check(exact.epochs.size() == fixed.channels[0].records.size(), "double run gives the same epochs");
  bool agree = !exact.epochs.empty();
  for (size_t n = 1; n < exact.epochs.size() && n < fixed.channels[0].records.size(); ++n) {
    const double exact_prompt = std::hypot(exact.epochs[n].prompt_i, exact.epochs[n].prompt_q);
    const double fixed_prompt = std::sqrt(power(fixed.channels[0].records[n].prompt_i, fixed.channels[0].records[n].prompt_q));
    // The table entries are scaled by two and have mean magnitude near 2.2 against 1 for exact
    const double ratio = fixed_prompt / exact_prompt;
    agree &= ratio > 1.9 && ratio < 2.5;
  }
  check(agree, "double-precision prompt magnitude matches the fixed-point gain");
}

// Real IF samples through the front-end inversion, and a stream break

void test_real_format() {
  const double rate = 8e6;
  const double intermediate = 1.5e6;
  synth::Config config;
  config.format = synth::Format::kReal2;
  config.sample_rate_hz = rate;
  config.if_hz = intermediate;
  config.invert_spectrum = true;
  config.seed = 9;
  synth::Satellite satellite;
  satellite.prn = 12;
  satellite.doppler_hz = -2200;
  satellite.cn0_dbhz = 48;
  satellite.data = false;
  config.satellites.push_back(satellite);
  const size_t count = static_cast<size_t>(rate * 0.006);
  const synth::Output output = synth::synthesize(config, count);
  std::vector<model::PinSample> pins(count);
  for (size_t n = 0; n < count; ++n) pins[n] = {output.data[n], false};

  model::Scenario scenario;
  model::FeCfg cfg;
  cfg.format = model::kFormatReal2;
  cfg.spectral_inv = true;
  scenario.global.fe_cfg = cfg.encode();
  scenario.global.fe_rate_k = sample_rate_k(rate);
  model::ChannelRun run;
  run.seeds = model::ca_seeds(12);
  run.track = 7;
  run.carr_freq = synth::carr_freq_word(intermediate, satellite.doppler_hz);
  run.code_freq = synth::code_freq_word(satellite.doppler_hz);
  scenario.runs.push_back(run);

  auto prompt_to_late = [&](const model::Scenario& input) {
    const model::Result result = model::run(input, pins);
    double prompt = 0;
    double late = 0;
    for (const model::EpochRecord& record : result.channels[0].records) {
      prompt += power(record.prompt_i, record.prompt_q);
      late += power(record.late_i, record.late_q);
    }
    return prompt / (late + 1);
  };
  const double inverted = prompt_to_late(scenario);
  cfg.spectral_inv = false;
  scenario.global.fe_cfg = cfg.encode();
  const double plain = prompt_to_late(scenario);
  check(inverted > 2.5 && plain < 2,
        format("real IF signal found only with the matching inversion: ratios %lld and %lld per 100", inverted * 100, plain * 100));

  // A clear stops the channel at the block after the break
  cfg.spectral_inv = true;
  scenario.global.fe_cfg = cfg.encode();
  model::FrontEnd front_end(scenario.global);
  front_end.push(pins.data(), 20000);
  front_end.clear();
  front_end.push(pins.data() + 20000, pins.size() - 20000);
  const model::Result broken = model::run(scenario, front_end);
  check(front_end.clear_words().size() == 1 && front_end.clear_words()[0] == 20 * model::kWordsPerBlock,
        "clear after sample 20,000 restarts at block 20");
  check(broken.channels[0].end_sample <= 19 * 1024 && broken.channels[0].records.size() == 2,
        format("stream break stops the channel: end %lld, records %lld", broken.channels[0].end_sample,
               broken.channels[0].records.size()));
}

// Overrun of timed starts and stops by a later clear

void test_overrun() {
  SingleSatellite setup;
  setup.samples = 8e6 * 0.012;
  const std::vector<model::PinSample> pins = setup.pins();
  model::Scenario scenario = setup.scenario();
  const model::ChannelRun plain = scenario.runs[0];
  scenario.runs.clear();

  // Writer in block 72: block 10 is still readable, block 9 is not
  const uint64_t index = 72 * model::kSamplesPerBlock + 304;
  const uint64_t blocks[] = {10, 9, 20};
  const int channels[] = {3, 4, 4};
  for (int n = 0; n < 3; ++n) {
    model::ChannelRun run = plain;
    run.channel = channels[n];
    run.start_block = blocks[n];
    run.start_index = index;
    scenario.runs.push_back(run);
  }
  model::Scenario untimed = scenario;
  untimed.runs.resize(1);
  untimed.runs[0].start_index = model::kNoIndex;
  const model::Result result = model::run(scenario, pins);
  const model::Result reference = model::run(untimed, pins);
  const model::ChannelResult& behind = result.channels[0];
  const model::ChannelResult& overrun = result.channels[1];
  const model::ChannelResult& restart = result.channels[2];
  check(behind.cause == model::kCauseNone && !behind.records.empty() &&
            behind.records.size() == reference.channels[0].records.size() &&
            behind.records.back() == reference.channels[0].records.back(),
        "a start 62 blocks behind the writer runs as an untimed one");
  check(overrun.cause == model::kCauseOverrun && overrun.stopped() && overrun.records.empty() && !overrun.refused &&
            overrun.generation == 1 && overrun.end_sample == 9 * model::kSamplesPerBlock,
        "a start 63 blocks behind the writer is overrun at once");
  check(!restart.refused && restart.generation == 2 && restart.cause == model::kCauseNone && !restart.records.empty(),
        "the overrun channel is idle and takes the next start");

  // A clear after sample 20,000 starts the new stream at block 20
  model::FrontEnd front_end(scenario.global);
  front_end.push(pins.data(), 20000);
  front_end.clear();
  front_end.push(pins.data() + 20000, pins.size() - 20000);
  scenario.runs.clear();
  const uint64_t after = 24 * model::kSamplesPerBlock + 48;
  struct Case {
    uint64_t block;
    uint64_t start_index;
    size_t clears;
  };
  const Case cases[] = {{19, after, 1}, {20, after, 1}, {25, 12 * model::kSamplesPerBlock, 0}, {3, model::kNoIndex, 0}};
  for (int n = 0; n < 4; ++n) {
    model::ChannelRun run = plain;
    run.channel = 10 + n;
    run.start_block = cases[n].block;
    run.start_index = cases[n].start_index;
    run.clears_before_start = cases[n].clears;
    scenario.runs.push_back(run);
  }
  const model::Result cleared = model::run(scenario, front_end);
  check(cleared.channels[0].cause == model::kCauseOverrun && cleared.channels[0].records.empty(),
        "a block written before the last clear is overrun");
  check(cleared.channels[1].cause == model::kCauseNone && !cleared.channels[1].records.empty(),
        "the first block after the clear is readable");
  check(cleared.channels[2].cause == model::kCauseStreamBreak && cleared.channels[2].records.empty(),
        "a clear after the start stops a channel waiting for a later block");
  check(cleared.channels[3].cause == model::kCauseStreamBreak && cleared.channels[3].stopped() &&
            cleared.channels[3].end_sample <= 19 * model::kSamplesPerBlock,
        "an untimed run is stopped by the clear after its start block");
}

// Epoch timing against the code-rate arithmetic

void test_epoch_count() {
  SingleSatellite setup;
  setup.samples = 8e6 * 0.0105;
  model::Scenario scenario = setup.scenario();
  scenario.runs[0].code_chip = 700;
  scenario.runs[0].code_frac = 0x12345678;
  scenario.runs[0].start_block = 3;
  const model::Result result = model::run(scenario, setup.pins());
  const model::ChannelResult& channel = result.channels[0];

  const uint32_t inc = model::code_inc_from_freq(scenario.runs[0].code_freq, scenario.global.fe_rate_k);
  const __int128 start = (static_cast<__int128>(700) << 32) + 0x12345678;
  const __int128 spacing = static_cast<__int128>(7 + 1) << 28;
  const __int128 epoch_length = static_cast<__int128>(1023) << 32;
  const uint64_t first = 3 * model::kSamplesPerBlock;
  const uint64_t last = channel.end_sample - 1;
  const __int128 late_last = start + static_cast<__int128>(last - first) * inc - spacing;
  const long long expected = static_cast<long long>(late_last / epoch_length);
  check(static_cast<long long>(channel.records.size()) == expected,
        format("records %lld, code-rate arithmetic %lld", channel.records.size(), expected));
  check(channel.end_sample == (setup.samples - 32) / 16 * 16 / 1024 * 1024, "channel ends at the last complete block");

  bool posts_ok = true;
  for (size_t n = 0; n < channel.records.size(); ++n) {
    const __int128 target = (static_cast<__int128>(n) + 1) * epoch_length + spacing - start;
    const uint64_t post = first + static_cast<uint64_t>((target + inc - 1) / inc);
    posts_ok &= channel.records[n].post_sample == post;
  }
  check(posts_ok, "every record posted when the late tap enters the next epoch");
}

// Rate-table and configuration rules

void test_rules() {
  SingleSatellite setup;
  setup.samples = 8e6 * 0.009;
  model::Scenario scenario = setup.scenario();
  model::ChCfg cfg;
  cfg.open_loop = true;
  scenario.runs[0].cfg = cfg.encode();
  model::OpenLoopUpdate update;
  update.epoch = 5;
  update.code_inc = model::code_inc_from_freq(scenario.runs[0].code_freq, scenario.global.fe_rate_k) + 1000;
  update.carr_inc = 0x00100000;
  scenario.runs[0].ol_updates.push_back(update);
  model::TrackWrite write;
  write.block = 18;  // boundary 3 sits near sample 24,000, in block 23
  write.value = 3 | (4 << 3) | (1 << 8);
  scenario.runs[0].track_writes.push_back(write);

  const std::vector<model::PinSample> pins = setup.pins();
  model::FrontEnd front_end(scenario.global);
  front_end.push(pins.data(), pins.size());
  const model::SampleStore store(front_end.words());

  std::vector<model::SampleTrace> trace;
  const model::ChannelResult channel =
      model::run_channel(scenario, 0, store, 1, [&](const model::SampleTrace& row) { trace.push_back(row); });
  check(channel.records.size() >= 7, "open-loop run long enough");
  if (channel.records.size() < 7) return;

  // Rates in the records: new from record 3 (E - 2)
  check(channel.records[2].rates.code_inc != update.code_inc && channel.records[3].rates.code_inc == update.code_inc &&
            channel.records[3].rates.carr_inc == update.carr_inc,
        "open-loop update lands at record E - 2");
  check(channel.records[3].loop.mode == 0 && !channel.records[3].loop.lock && channel.records[3].loop.cn0 == 0,
        "open-loop records carry mode 0");

  // Increments switch at the word after the word holding boundary 5
  uint64_t boundary = 0;
  for (const model::SampleTrace& row : trace) {
    if (row.prompt_epoch == 5) {
      boundary = row.sample;
      break;
    }
  }
  const uint64_t switch_sample = (boundary / 16 + 1) * 16;
  bool steps_ok = boundary != 0;
  for (size_t n = 1; n < trace.size(); ++n) {
    const uint64_t step = (static_cast<uint64_t>(trace[n].code_frac) - trace[n - 1].code_frac) & 0xFFFFFFFFull;
    const uint32_t expected = trace[n - 1].sample >= switch_sample ? update.code_inc : update.code_inc - 1000;
    steps_ok &= static_cast<uint32_t>(step) == expected;
  }
  check(steps_ok, "code increment switches at the word after boundary 5");

  // Track change applied at the first boundary whose block reads it
  size_t changed = 0;
  for (size_t n = 0; n < channel.records.size(); ++n) {
    if (channel.records[n].cfg_changed) changed = n;
  }
  uint64_t boundary_of_changed = 0;
  for (const model::SampleTrace& row : trace) {
    if (row.prompt_epoch == static_cast<int64_t>(changed)) {
      boundary_of_changed = row.sample;
      break;
    }
  }
  uint64_t boundary_before = 0;
  for (const model::SampleTrace& row : trace) {
    if (row.prompt_epoch == static_cast<int64_t>(changed) - 1) {
      boundary_before = row.sample;
      break;
    }
  }
  check(changed > 0 && boundary_of_changed / 1024 >= write.block && boundary_before / 1024 < write.block,
        format("CFG_CHANGED on record %lld, the first boundary in block >= %lld", changed, write.block));
  check(channel.records[changed].track == write.value && channel.records[changed - 1].track == 7,
        "track field follows the boundary");
  int changed_count = 0;
  for (const model::EpochRecord& record : channel.records) changed_count += record.cfg_changed ? 1 : 0;
  check(changed_count == 1, "CFG_CHANGED set once");

  // Illegal spacing change is ignored at 4.092 MHz
  SingleSatellite slow;
  slow.rate = 4.092e6;
  slow.spacing = 0;
  slow.samples = 4.092e6 * 0.005;
  model::Scenario slow_scenario = slow.scenario();
  slow_scenario.runs[0].track_writes.push_back({4, 2});
  const model::Result slow_result = model::run(slow_scenario, slow.pins());
  bool no_flag = !slow_result.channels[0].records.empty();
  for (const model::EpochRecord& record : slow_result.channels[0].records) no_flag &= !record.cfg_changed && record.track == 0;
  check(no_flag && slow_result.channels[0].spacing_refused, "illegal spacing change ignored and flagged");

  slow_scenario.runs[0].track = 1;
  const model::Result refused = model::run(slow_scenario, slow.pins());
  check(refused.channels[0].refused && refused.channels[0].records.empty() && refused.channels[0].generation == 0,
        "illegal start refused without records");

  // A second start without a stop is refused, after a stop it advances the generation
  model::Scenario twice = setup.scenario();
  twice.runs.push_back(twice.runs[0]);
  twice.runs[0].stop_block = 20;
  twice.runs.push_back(twice.runs[0]);
  twice.runs[2].start_block = 30;
  twice.runs[2].stop_block = UINT64_MAX;
  const model::Result restarts = model::run(twice, pins);
  check(!restarts.channels[0].refused && restarts.channels[0].generation == 1 && !restarts.channels[1].refused &&
            restarts.channels[1].generation == 2 && restarts.channels[2].refused,
        "restart after stop advances the generation, start while active is refused");
}

// CH_TRACK with AT_EPOCH and host stops at an unknown block

void test_at_epoch() {
  SingleSatellite setup;
  setup.samples = 8e6 * 0.012;
  const std::vector<model::PinSample> pins = setup.pins();
  const uint32_t wide = 7;
  const uint32_t narrow = 2 | (4 << 3) | (1 << 8);
  auto at_epoch = [](uint32_t value, uint32_t epoch) { return value | model::kTrackAtEpoch | epoch << model::kTrackApplyEpochShift; };
  auto flagged = [](const model::ChannelResult& channel) {
    std::vector<uint32_t> epochs;
    for (const model::EpochRecord& record : channel.records)
      if (record.cfg_changed) epochs.push_back(record.epoch);
    return epochs;
  };

  // Written early: applies exactly at boundary 6, whatever the block of the write
  for (uint64_t block : {1ull, 20ull, 40ull}) {
    model::Scenario scenario = setup.scenario();
    scenario.runs[0].track_writes.push_back({block, at_epoch(narrow, 6)});
    const model::Result result = model::run(scenario, pins);
    const model::ChannelResult& channel = result.channels[0];
    bool tracks = channel.records.size() > 9;
    for (const model::EpochRecord& record : channel.records)
      tracks &= record.track == (record.epoch >= 6 ? narrow : wide);
    check(tracks && flagged(channel) == std::vector<uint32_t>{6},
          format("AT_EPOCH write in block %lld applies at boundary 6", block));
    check(channel.records.size() > 6 && channel.records[6].boundary_sample / 1024 > block,
          "boundary 6 lies after the write");
  }

  // Written after the block of boundary 6 started: the next boundary whose block reads it
  {
    model::Scenario scenario = setup.scenario();
    const model::Result plain = model::run(scenario, pins);
    const uint64_t late = plain.channels[0].records.at(6).boundary_sample / 1024 + 1;
    scenario.runs[0].track_writes.push_back({late, at_epoch(narrow, 6)});
    const model::Result result = model::run(scenario, pins);
    const std::vector<uint32_t> epochs = flagged(result.channels[0]);
    check(epochs.size() == 1 && epochs[0] == 7, "late AT_EPOCH write applies at the next boundary");
  }

  // A plain write replaces a pending setting before it takes effect
  {
    model::Scenario scenario = setup.scenario();
    scenario.runs[0].track_writes.push_back({2, at_epoch(narrow, 8)});
    scenario.runs[0].track_writes.push_back({4, 5});
    const model::Result result = model::run(scenario, pins);
    const model::ChannelResult& channel = result.channels[0];
    bool tracks = !channel.records.empty();
    for (const model::EpochRecord& record : channel.records) tracks &= record.track == (record.epoch >= 1 ? 5u : wide);
    check(tracks && flagged(channel) == std::vector<uint32_t>{1}, "plain write cancels the pending setting");
  }

  // Once in force, the setting stays when a later AT_EPOCH write waits for its own epoch
  {
    model::Scenario scenario = setup.scenario();
    scenario.runs[0].track_writes.push_back({2, at_epoch(narrow, 3)});
    const model::Result first = model::run(scenario, pins);
    const uint64_t after = first.channels[0].records.at(4).post_sample / 1024 + 1;
    scenario.runs[0].track_writes.push_back({after, at_epoch(wide, 9)});
    const model::Result result = model::run(scenario, pins);
    const model::ChannelResult& channel = result.channels[0];
    bool tracks = channel.records.size() > 10;
    for (const model::EpochRecord& record : channel.records)
      tracks &= record.track == (record.epoch >= 9 ? wide : record.epoch >= 3 ? narrow : wide);
    check(tracks && flagged(channel) == (std::vector<uint32_t>{3, 9}), "two AT_EPOCH changes in turn");
  }

  // An illegal setting at its epoch is ignored and flagged
  {
    SingleSatellite slow;
    slow.rate = 4.092e6;
    slow.spacing = 0;
    slow.samples = 4.092e6 * 0.008;
    model::Scenario scenario = slow.scenario();
    scenario.runs[0].track_writes.push_back({1, at_epoch(3, 4)});
    const model::Result result = model::run(scenario, slow.pins());
    bool unchanged = !result.channels[0].records.empty();
    for (const model::EpochRecord& record : result.channels[0].records) unchanged &= !record.cfg_changed && record.track == 0;
    check(unchanged && result.channels[0].spacing_refused, "illegal AT_EPOCH spacing ignored and flagged");
  }

  // A stop at an unknown block ends the run for the generation count, and the model runs on
  {
    model::Scenario scenario = setup.scenario();
    scenario.runs[0].stopped_anywhere = true;
    scenario.runs.push_back(scenario.runs[0]);
    scenario.runs[1].stopped_anywhere = false;
    scenario.runs[1].start_block = 60;
    const model::Result result = model::run(scenario, pins);
    check(result.channels[0].cause == model::kCauseHost && result.channels[0].records.size() > 10 &&
              !result.channels[1].refused && result.channels[1].generation == 2,
          "stop at an unknown block");
  }
}

// Taps and sums recomputed from the traced NCO state

void test_taps_and_sums() {
  SingleSatellite setup;
  setup.samples = 8e6 * 0.006;
  setup.noise = true;
  setup.data = true;
  model::Scenario scenario = setup.scenario();
  scenario.runs[0].code_chip = 1022;
  scenario.runs[0].code_frac = 0x80000000u;  // the early tap starts exactly on chip 0 of epoch 1
  scenario.runs[0].start_block = 1;
  model::FeCfg cfg = model::FeCfg::decode(scenario.global.fe_cfg);
  cfg.blank_pin = true;
  scenario.global.fe_cfg = cfg.encode();

  std::vector<model::PinSample> pins = setup.pins();
  for (size_t n = 3000; n < pins.size(); n += 5003) pins[n].blank = true;
  model::FrontEnd front_end(scenario.global);
  front_end.push(pins.data(), pins.size());
  const model::SampleStore store(front_end.words());
  std::vector<model::SampleTrace> trace;
  const model::ChannelResult channel =
      model::run_channel(scenario, 0, store, 1, [&](const model::SampleTrace& row) { trace.push_back(row); });

  const std::vector<uint8_t> code = model::ca_code_phase_selector(5);
  const __int128 length = static_cast<__int128>(1023) << 32;
  const __int128 spacing = static_cast<__int128>(8) << 28;
  bool taps_ok = !trace.empty();
  std::vector<std::array<int64_t, 6>> sums(channel.records.size() + 2, std::array<int64_t, 6>{});
  for (const model::SampleTrace& row : trace) {
    const __int128 unwrapped = row.prompt_epoch * length + (static_cast<__int128>(row.code_chip) << 32) + row.code_frac;
    const __int128 phases[3] = {unwrapped + spacing, unwrapped, unwrapped - spacing};
    const uint32_t chips[3] = {row.chip_early, row.chip_prompt, row.chip_late};
    const int64_t epochs[3] = {row.epoch_early, row.epoch_prompt, row.epoch_late};
    for (int tap = 0; tap < 3; ++tap) {
      __int128 epoch = phases[tap] / length;
      if (phases[tap] < 0) epoch -= 1;
      const __int128 chip = (phases[tap] - epoch * length) >> 32;
      taps_ok &= epochs[tap] == epoch && chips[tap] == chip;
      if (epoch < 0 || epoch >= static_cast<__int128>(sums.size()) || store.blanked(row.sample)) continue;

      const uint8_t slot = store.slot(row.sample);
      const int i_value = ((slot & 8) ? -1 : 1) * ((slot & 4) ? 3 : 1);
      const int q_value = ((slot & 2) ? -1 : 1) * ((slot & 1) ? 3 : 1);
      const uint32_t octant = static_cast<uint32_t>(row.carr >> 29) & 7;
      const int wiped_i = i_value * model::cos_table(octant) + q_value * model::sin_table(octant);
      const int wiped_q = q_value * model::cos_table(octant) - i_value * model::sin_table(octant);
      const int chip_value = code[static_cast<size_t>(chip)] ? -1 : 1;
      sums[static_cast<size_t>(epoch)][2 * tap] += wiped_i * chip_value;
      sums[static_cast<size_t>(epoch)][2 * tap + 1] += wiped_q * chip_value;
    }
  }
  check(taps_ok, "tap chip and epoch indices equal floor arithmetic on the unwrapped phase");
  check(trace.front().epoch_early == 1 && trace.front().epoch_late == 0, "early tap starts in epoch 1");

  bool sums_ok = channel.records.size() >= 3;
  for (size_t n = 0; n < channel.records.size(); ++n) {
    const model::EpochRecord& record = channel.records[n];
    sums_ok &= record.early_i == sums[n][0] && record.early_q == sums[n][1] && record.prompt_i == sums[n][2] &&
               record.prompt_q == sums[n][3] && record.late_i == sums[n][4] && record.late_q == sums[n][5];
  }
  check(sums_ok, "record sums equal sums recomputed from the trace and the phase-selector code");
  check(channel.records.size() >= 1 && channel.records[0].early_i == 0 && channel.records[0].early_q == 0,
        "record 0 early sums empty when the early tap starts in epoch 1");
}

// Measurement latch

void test_measurement() {
  SingleSatellite setup;
  setup.samples = 8e6 * 0.05;
  model::Scenario scenario = setup.scenario();
  scenario.meas.enable = true;
  scenario.meas.first = 20000;
  scenario.meas.period_int = 131072;
  scenario.meas.period_frac = 0x4000;

  const std::vector<model::PinSample> pins = setup.pins();
  model::FrontEnd front_end(scenario.global);
  front_end.push(pins.data(), pins.size());
  const model::SampleStore store(front_end.words());
  std::vector<model::SampleTrace> trace;
  const model::ChannelResult channel =
      model::run_channel(scenario, 0, store, 1, [&](const model::SampleTrace& row) { trace.push_back(row); });

  check(channel.meas_records.size() == 3, format("measurement records %lld", channel.meas_records.size()));
  bool fields_ok = true;
  bool markers_ok = true;
  for (const model::MeasRecord& meas : channel.meas_records) {
    const model::SampleTrace& row = trace[meas.sample];
    fields_ok &= meas.sample == model::latch_sample(scenario.meas, meas.latch_seq);
    fields_ok &= meas.code_chip == row.code_chip && meas.code_frac == row.code_frac &&
                 meas.prompt_epoch == static_cast<uint16_t>(row.prompt_epoch) &&
                 meas.carr_phase == static_cast<uint32_t>(row.carr) && meas.carr_cycles == (row.carr >> 32);
    fields_ok &= meas.marked_epoch == static_cast<uint16_t>(row.prompt_epoch + 1);
    fields_ok &= meas.channel == 3 && meas.generation == 1;
    markers_ok &= channel.records.at(meas.marked_epoch).latch_marker;
  }
  int markers = 0;
  for (const model::EpochRecord& record : channel.records) markers += record.latch_marker ? 1 : 0;
  check(fields_ok, "measurement fields equal the traced state at S");
  check(markers_ok && markers == 3, "markers on the first boundary after each latch");
}

// Latch loads and clears: latch 0 is taken before a load, span 1 loses latch 1 to a clear, a set loads again
void test_measurement_loads() {
  SingleSatellite setup;
  setup.samples = 8e6 * 0.05;
  model::Scenario scenario = setup.scenario();
  scenario.meas.enable = true;
  scenario.meas.first = 20000;
  scenario.meas.period_int = 131072;
  model::MeasConfig load = scenario.meas;
  load.first = 60000;
  model::MeasConfig clear = load;
  clear.enable = false;
  model::MeasConfig set = load;
  set.first = 270000;
  scenario.meas_writes = {{26000, load}, {200000, clear}, {250000, set}};

  const std::vector<model::PinSample> pins = setup.pins();
  model::FrontEnd front_end(scenario.global);
  front_end.push(pins.data(), pins.size());
  const model::SampleStore store(front_end.words());
  std::vector<model::SampleTrace> trace;
  const model::ChannelResult channel =
      model::run_channel(scenario, 0, store, 1, [&](const model::SampleTrace& row) { trace.push_back(row); });

  const struct {
    uint64_t sample;
    uint16_t seq;
    size_t span;
  } expected[] = {{20000, 0, 0}, {60000, 0, 1}, {191072, 1, 1}, {270000, 0, 3}};
  bool records_ok = channel.meas_records.size() == 4;
  for (size_t n = 0; records_ok && n < 4; ++n) {
    const model::MeasRecord& meas = channel.meas_records[n];
    const model::SampleTrace& row = trace[meas.sample];
    records_ok &= meas.sample == expected[n].sample && meas.latch_seq == expected[n].seq &&
                  meas.meas_span == expected[n].span;
    records_ok &= meas.code_chip == row.code_chip && meas.code_frac == row.code_frac &&
                  meas.prompt_epoch == static_cast<uint16_t>(row.prompt_epoch);
  }
  check(records_ok, "latch taken before a load keeps its sample and sequence number, a clear takes none");

  // Span 0 is loaded over before it advances and span 1 is cleared before latch 1 advances
  const model::Result result = model::run(scenario, pins);
  const std::vector<model::LatchCompletion>& done = result.completions;
  check(done.size() == 2 && done[0].meas_span == 1 && done[0].seq == 0 && done[0].sample == 60000 &&
            done[0].records == 1 && done[0].index == 127584 && done[1].meas_span == 3 && done[1].seq == 0 &&
            done[1].records == 1 && done[1].status() == (0u | 1u << 16),
        format("latch completions %lld", static_cast<long long>(done.size())));
  check(result.latches == std::vector<uint64_t>({20000, 60000, 191072, 270000}), "latches over the spans");
}

// A channel that holds a record passes over a latch loaded close behind it, up to the block in which the marked
// record posts, and takes one in a later block
void test_measurement_held() {
  SingleSatellite setup;
  setup.samples = 8e6 * 0.014;
  model::Scenario scenario = setup.scenario();
  scenario.meas.enable = true;
  scenario.meas.first = 20000;
  scenario.meas.period_int = 131072;
  const std::vector<model::PinSample> pins = setup.pins();
  const model::Result alone = model::run(scenario, pins);
  if (alone.channels[0].meas_records.size() != 1) {
    check(false, "one record of latch 20000 without a load");
    return;
  }
  const model::MeasRecord held = alone.channels[0].meas_records[0];
  const uint64_t boundary = alone.channels[0].records.at(held.marked_epoch).boundary_sample;
  const uint64_t post_block = held.post_sample / model::kSamplesPerBlock;
  check((held.post_sample + 1) / model::kSamplesPerBlock == post_block, "marked record posts before a block's end");

  const struct {
    uint64_t first;
    bool taken;
    const char* name;
  } cases[] = {{boundary, false, "at the marked boundary"},
               {held.post_sample + 1, false, "after the marked record in its block"},
               {(post_block + 1) * model::kSamplesPerBlock, true, "in the block after the marked record"}};
  for (const auto& entry : cases) {
    model::Scenario loaded = scenario;
    model::MeasConfig load = scenario.meas;
    load.first = entry.first;
    loaded.meas_writes = {{21000, load}};
    const model::Result result = model::run(loaded, pins);
    const model::ChannelResult& channel = result.channels[0];
    size_t markers = 0;
    for (const model::EpochRecord& record : channel.records) markers += record.latch_marker ? 1 : 0;
    bool records_ok = channel.meas_records.size() == (entry.taken ? 2u : 1u) && channel.meas_records[0] == held &&
                      markers == channel.meas_records.size();
    if (entry.taken && records_ok) records_ok = channel.meas_records[1].sample == entry.first;
    check(records_ok, std::string("latch loaded ") + entry.name + ": records and markers");
    check(result.completions.size() == 1 && result.completions[0].meas_span == 1 &&
              result.completions[0].records == (entry.taken ? 1u : 0u),
          std::string("latch loaded ") + entry.name + ": completion count");
  }
}

// Navigation data

void test_navigation() {
  synth::Random random(3);
  bool detects = true;
  for (int trial = 0; trial < 50; ++trial) {
    const uint32_t data = static_cast<uint32_t>(random.next()) & 0xFFFFFF;
    const int d29 = random.next() & 1;
    const int d30 = random.next() & 1;
    const uint32_t word = synth::gps_encode_word(data, d29, d30);
    detects &= synth::gps_check_word(word, d29, d30);
    for (int a = 0; a < 30; ++a) {
      detects &= !synth::gps_check_word(word ^ (1u << a), d29, d30);
      for (int b = a + 1; b < 30; ++b) {
        detects &= !synth::gps_check_word(word ^ (1u << a) ^ (1u << b), d29, d30);
        for (int c = b + 1; c < 30; ++c) {
          detects &= !synth::gps_check_word(word ^ (1u << a) ^ (1u << b) ^ (1u << c), d29, d30);
        }
      }
    }
  }
  check(detects, "parity detects every error of up to three bits");

  synth::NavData nav(1000, 9);
  bool frames_ok = true;
  for (uint64_t number = 0; number < 6; ++number) {
    const std::vector<uint8_t> bits = nav.subframe(number);
    uint32_t words[10] = {};
    for (int w = 0; w < 10; ++w) {
      for (int b = 0; b < 30; ++b) words[w] = (words[w] << 1) | bits[w * 30 + b];
    }
    uint32_t data[10] = {};
    int d29 = 0;
    int d30 = 0;
    for (int w = 0; w < 10; ++w) {
      frames_ok &= synth::gps_check_word(words[w], d29, d30);
      data[w] = ((d30 ? ~words[w] : words[w]) >> 6) & 0xFFFFFF;
      d29 = (words[w] >> 1) & 1;
      d30 = words[w] & 1;
    }
    frames_ok &= (data[0] >> 16) == 0x8B;
    frames_ok &= (words[1] & 3) == 0 && (words[9] & 3) == 0;
    frames_ok &= ((data[1] >> 7) & 0x1FFFF) == 1000 + number;
    frames_ok &= ((data[1] >> 2) & 7) == number % 5 + 1;
  }
  check(frames_ok, "subframes carry preamble, TOW, ID and valid parity");
}

// Synthesizer levels

void test_synth_levels() {
  synth::Config config;
  config.format = synth::Format::kReal2;
  config.sample_rate_hz = 8e6;
  config.seed = 2;
  synth::Pulse pulse;
  pulse.start = 5000;
  pulse.length = 40;
  pulse.pin = true;
  config.pulses.push_back(pulse);
  const synth::Output output = synth::synthesize(config, 100000);
  int magnitude = 0;
  int negative = 0;
  int pulse_magnitude = 0;
  int blanks = 0;
  for (size_t n = 0; n < output.data.size(); ++n) {
    magnitude += (output.data[n] >> 2) & 1;
    negative += (output.data[n] >> 3) & 1;
    blanks += output.blank[n];
    if (n >= 5000 && n < 5040) pulse_magnitude += (output.data[n] >> 2) & 1;
    if (output.data[n] & 3) magnitude = -1000000;
  }
  // With a one-sigma threshold 31.7 % of Gaussian samples have the magnitude bit
  check(std::fabs(magnitude / 100000.0 - 0.3173) < 0.01, format("magnitude fraction %lld per 100000", magnitude));
  check(std::fabs(negative / 100000.0 - 0.5) < 0.01, "sign balance");
  check(pulse_magnitude == 40 && blanks == 40, "pulse sets magnitude and the blank pin");
}

// Throughput: 64 channels at 32 MHz

void test_performance() {
  const double rate = 32e6;
  const size_t samples = static_cast<size_t>(rate * 0.003);
  synth::Config config;
  config.format = synth::Format::kComplex2;
  config.sample_rate_hz = rate;
  config.seed = 4;
  const synth::Output output = synth::synthesize(config, samples);
  std::vector<model::PinSample> pins(samples);
  for (size_t n = 0; n < samples; ++n) pins[n] = {output.data[n], false};

  model::Scenario scenario;
  scenario.global.fe_cfg = model::kFormatComplex2;
  scenario.global.fe_rate_k = sample_rate_k(rate);
  for (int channel = 0; channel < model::kChannels; ++channel) {
    model::ChannelRun run;
    run.channel = channel;
    run.seeds = model::ca_seeds(channel % 32 + 1);
    run.track = 7;
    run.code_freq = synth::code_freq_word(0);
    run.carr_freq = synth::carr_freq_word(0, channel * 100.0 - 3000);
    scenario.runs.push_back(run);
  }
  const auto begin = std::chrono::steady_clock::now();
  const model::Result result = model::run(scenario, pins);
  const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
  size_t records = 0;
  for (const model::ChannelResult& channel : result.channels) records += channel.records.size();
  std::printf("64 channels, 3 ms at 32 MHz: %zu records in %.2f s\n", records, seconds);
  check(records == 64 * 2, format("records from 64 channels: %lld", records));
  check(seconds < 10, "64 channels at 32 MHz run in seconds");
}


// Rate switch: scaling, dead interval, latch conversion, and a channel carried across a switch of the synthesizer

void test_rate_switch() {
  check(model::rs_scale_code(1001, 1u << 23) == 501 && model::rs_scale_code(1000, 1u << 23) == 500,
        "code increment scaled by one half, rounded half up");
  check(model::rs_scale_carr(static_cast<uint32_t>(-3), 1u << 23) == static_cast<uint32_t>(-1) &&
            model::rs_scale_carr(static_cast<uint32_t>(-4), 1u << 23) == static_cast<uint32_t>(-2),
        "carrier increment scaled signed");
  check(model::rs_scale_code(0x80000000u, 1u << 25) == 0, "scaled code increment keeps 32 bits");

  // 16 to 32 MHz at 450 MHz: 28 cycles are short of one old period, 29 are 15.93/256 sample over it
  const uint32_t core_ratio = 305419897;
  const uint32_t ratio = 1u << 25;
  check(model::rs_dead(28, core_ratio, ratio) == 0, "RS_DEAD 0 below one old period");
  check(model::rs_dead(29, core_ratio, ratio) == 15, "RS_DEAD 15 at 29 cycles");

  // Latch 1,000 samples after B doubles and loses half a sample; one at B with a whole dead sample stays at B
  model::MeasConfig meas;
  meas.enable = true;
  meas.first = 100 * 1024 + 1000;
  meas.period_int = 200000;
  model::RateSwitch change;
  change.block = 100;
  change.ratio = ratio;
  change.dead = 0x80;
  change.period_int = 400000;
  change.period_frac = 0x4000;
  model::MeasConfig moved = model::convert_latches(meas, {change});
  check(model::latch_sample(moved, 0) == 104399 && moved.restarts.size() == 1 && moved.restarts[0].sum_frac == 0x8000,
        "converted latch 104399.5");
  check(model::latch_sample(moved, 2) == 904400, "later latches add the new period");
  meas.first = 100 * 1024;
  change.dead = 0x100;
  check(model::latch_sample(model::convert_latches(meas, {change}), 0) == 102400, "converted latch floor at B");
  change.block = 1000;
  meas.first = 1000 * 1024 - 150000;
  moved = model::convert_latches(meas, {change});
  check(model::latch_sample(moved, 0) == 1000 * 1024 - 150000 &&
            model::latch_sample(moved, 1) == 1000 * 1024 + 2 * 50000 - 1,
        "latch before B kept, the next one converted");

  // A period copy at the converted latch gives way to the conversion and is taken at the next advance
  meas.first = 3 * 1024 + 1000;
  meas.period_frac = 0;
  change.block = 3;
  change.dead = 0;
  moved = model::convert_latches(meas, {change});
  moved.copies.push_back({0, 250000, 0});
  check(model::latch_sample(moved, 0) == 5072 && model::latch_sample(moved, 1) == 405072 &&
            model::latch_sample(moved, 2) == 655072,
        "copy at a converted latch taken one advance later");

  // 8 to 16 MHz with 5 us of dead time; the channel must stay on the signal with D from the truth. Without
  // noise the samples are signs only, so the prompt amplitude doubles with the samples per epoch.
  const double old_rate = 8e6;
  const double new_rate = 16e6;
  const double dead_s = 5e-6;
  const uint64_t block = 30;
  synth::Config config;
  config.format = synth::Format::kComplex2;
  config.sample_rate_hz = old_rate;
  config.noise = false;
  config.seed = 7;
  synth::Satellite satellite;
  satellite.prn = 5;
  satellite.doppler_hz = 1000;
  satellite.data = false;
  satellite.cn0_dbhz = 50;
  config.satellites.push_back(satellite);
  config.rate_changes.push_back({block * 1024, new_rate, dead_s});
  const size_t samples = block * 1024 + static_cast<size_t>(new_rate * 0.006);
  const synth::Output output = synth::synthesize(config, samples);
  std::vector<model::PinSample> pins(samples);
  for (size_t n = 0; n < samples; ++n) pins[n] = {output.data[n], output.blank[n] != 0};
  const double position = synth::sample_position(config, block * 1024);
  check(std::fabs(position - (block * 1024.0 + dead_s * old_rate)) < 1e-6, "synthesizer time line jumps by the dead time");

  SingleSatellite setup;
  model::Scenario scenario = setup.scenario();
  change = model::RateSwitch();
  change.block = block;
  change.inc_scale = 1u << 23;
  change.ratio = ratio;
  change.dead = static_cast<uint32_t>(std::lround(dead_s * new_rate * 256));
  change.rate_k = sample_rate_k(new_rate);
  scenario.switches.push_back(change);
  const model::Result result = model::run(scenario, pins);
  const model::ChannelResult& channel = result.channels[0];
  check(channel.rescales == 1, "one rescale");

  bool consecutive = true;
  double before = 0;
  double after = 0;
  double before_angle = 0;
  double after_angle = 0;
  bool strong = true;
  for (size_t n = 1; n < channel.records.size(); ++n) {
    const model::EpochRecord& record = channel.records[n];
    consecutive &= record.epoch == channel.records[n - 1].epoch + 1;
    const double prompt = power(record.prompt_i, record.prompt_q);
    strong &= prompt > 3 * power(record.early_i, record.early_q) && prompt > 3 * power(record.late_i, record.late_q);
    if (record.post_sample < block * 1024) {
      before = prompt;
      before_angle = std::atan2(record.prompt_q, record.prompt_i);
    } else if (after == 0 && record.post_sample > block * 1024 + 20000) {
      after = prompt;
      after_angle = std::atan2(record.prompt_q, record.prompt_i);
    }
  }
  double turn = std::fabs(after_angle - before_angle);
  turn = std::min(turn, 2 * M_PI - turn);
  check(consecutive && channel.records.size() >= 8, format("epochs consecutive across the switch (%lld)", channel.records.size()));
  check(strong, "prompt stays far above early and late across the switch");
  check(after > 3.5 * before && after < 4.5 * before, "prompt amplitude doubles with twice the samples per epoch");
  check(turn < 0.2, "carrier phase continuous across the switch");

  // D = 0 leaves the channel 80 samples, five chips, behind the signal
  scenario.switches[0].dead = 0;
  const model::ChannelResult& wrong = model::run(scenario, pins).channels[0];
  bool lost = !wrong.records.empty();
  for (const model::EpochRecord& record : wrong.records)
    if (record.post_sample > block * 1024 + 20000) lost &= power(record.prompt_i, record.prompt_q) < 0.05 * before;
  check(lost, "without the dead interval the channel loses the code");
}

}  // namespace

int main() {
  test_codes();
  test_arithmetic();
  test_records();
  test_front_end();
  test_correlation();
  test_real_format();
  test_overrun();
  test_epoch_count();
  test_rules();
  test_at_epoch();
  test_taps_and_sums();
  test_measurement();
  test_measurement_loads();
  test_measurement_held();
  test_navigation();
  test_synth_levels();
  test_rate_switch();
  test_performance();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
