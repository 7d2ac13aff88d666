// Codes from the code memory beside LFSR codes, and the window locked while a memory channel runs
#include <array>
#include <memory>

#include "track.h"

namespace {

using CodeImage = std::array<uint64_t, msl::model::kCodeMemoryWords>;

constexpr uint32_t kCodeLength = 1023;
constexpr uint32_t kWordsPerSlot = msl::model::kCodeSlotChips / 64;
constexpr uint32_t kSlots[] = {2, 5};
constexpr uint32_t kSpareWord = 200;

msl::synth::Satellite satellite(int prn, double chips, double doppler_hz) {
  msl::synth::Satellite result;
  result.prn = prn;
  result.code_phase_chips = chips;
  result.doppler_hz = doppler_hz;
  result.cn0_dbhz = 48.0;
  result.data_seed = static_cast<uint64_t>(prn);
  return result;
}

// Chip n of slot s is bit (1024 s + n) mod 64 of word (1024 s + n) / 64
void pack(CodeImage& image, uint32_t slot, const std::vector<uint8_t>& bits) {
  for (uint32_t chip = 0; chip < bits.size(); chip++) {
    uint32_t position = slot * msl::model::kCodeSlotChips + chip;
    if (bits[chip]) image[position / 64] |= uint64_t{1} << (position % 64);
  }
}

std::vector<uint32_t> slot_words() {
  std::vector<uint32_t> words;
  for (uint32_t slot : kSlots)
    for (uint32_t word = 0; word < kWordsPerSlot; word++) words.push_back(slot * kWordsPerSlot + word);
  return words;
}

void check_contents(tb::Env& env, const CodeImage& image, const std::string& where) {
  for (uint32_t word : slot_words()) {
    uint32_t low = env.axil.read_ok(MSL_CODE_MEM_LO(word));
    uint32_t high = env.axil.read_ok(MSL_CODE_MEM_HI(word));
    uint64_t seen = uint64_t{high} << 32 | low;
    env.tb.check(seen == image[word], where + ": code word " + std::to_string(word) + " reads " + tb::hex(seen, 16) +
                                          ", expected " + tb::hex(image[word], 16));
  }
}

// Every access is refused while a memory channel is not idle
void check_locked(tb::Env& env, const std::string& where) {
  const uint32_t word = kSlots[0] * kWordsPerSlot + 3;
  const std::pair<uint32_t, const char*> writes[] = {{MSL_CODE_MEM_LO(word), "low half"},
                                                     {MSL_CODE_MEM_HI(word), "high half"},
                                                     {MSL_CODE_MEM_LO(kSpareWord), "spare low half"}};
  for (const auto& [address, name] : writes) {
    uint32_t response = env.axil.write32(address, 0xA5A5'5A5Au ^ address);
    env.tb.check(response == MSL_RESP_SLVERR,
                 where + ": write of the " + name + " answered " + std::to_string(response) + ", expected SLVERR");
  }
  for (uint32_t address : {MSL_CODE_MEM_LO(kSlots[1] * kWordsPerSlot + 7), MSL_CODE_MEM_HI(kSpareWord)}) {
    uint32_t response = 0;
    env.axil.read32(address, &response);
    env.tb.check(response == MSL_RESP_SLVERR,
                 where + ": read of " + tb::hex(address, 4) + " answered " + std::to_string(response) + ", expected SLVERR");
  }
}

}  // namespace

// 2-bit complex at 8 MHz, core at eight times the sample clock
MSL_TEST(code_memory, 125000, 15625) {
  tb::Tb& tb = env.tb;

  // Two random 1023-chip codes, each with a random unused chip 1023
  auto image = std::make_shared<CodeImage>();
  std::vector<std::vector<uint8_t>> codes;
  for (uint32_t slot : kSlots) {
    std::vector<uint8_t> bits(msl::model::kCodeSlotChips);
    for (uint8_t& bit : bits) bit = static_cast<uint8_t>(tb.rng().below(2));
    pack(*image, slot, bits);
    bits.resize(kCodeLength);
    tb.check(msl::model::memory_code(*image, slot, kCodeLength) == bits, "model reads slot " + std::to_string(slot) +
                                                                               " differently from the packing");
    codes.push_back(bits);
  }

  tests::TrackPlan plan;
  plan.synth.format = msl::synth::Format::kComplex2;
  plan.synth.sample_rate_hz = 8e6;
  plan.synth.seed = tb.options().seed + 2;
  msl::synth::Satellite first = satellite(1, 402.5, 1700.0);
  first.code = codes[0];
  msl::synth::Satellite second = satellite(1, 17.25, -2300.0);
  second.code = codes[1];
  plan.synth.satellites = {first, second, satellite(7, 733.0, 400.0), satellite(21, 250.75, -900.0)};
  plan.samples = 8000 * 9;

  // LFSR channels start with the plan, memory channels from the first action
  plan.channels.push_back(tests::channel_for(8, plan.synth, plan.synth.satellites[2], 1, 2));
  plan.channels.push_back(tests::channel_for(9, plan.synth, first, 2, 5));
  plan.channels.push_back(tests::channel_for(10, plan.synth, second, 3, 0));
  plan.channels.push_back(tests::channel_for(11, plan.synth, plan.synth.satellites[3], 1, 7));
  plan.channels.push_back(tests::channel_for(40, plan.synth, first, 2, 3));
  plan.channels[1].code_source = 1;
  plan.channels[1].code_slot = kSlots[0];
  plan.channels[2].code_source = 1;
  plan.channels[2].code_slot = kSlots[1];
  plan.channels[4].code_source = 1;
  plan.channels[4].code_slot = kSlots[1];
  plan.skip_start = {1, 2, 4};

  std::vector<tb::ChannelSetup> late = {plan.channels[1], plan.channels[2], plan.channels[4]};
  plan.actions.push_back({0, [image, late](tb::Env& env) {
                            // Loading is allowed beside active LFSR channels
                            for (uint32_t word : slot_words()) {
                              env.axil.write_ok(MSL_CODE_MEM_LO(word), static_cast<uint32_t>((*image)[word]));
                              env.axil.write_ok(MSL_CODE_MEM_HI(word), static_cast<uint32_t>((*image)[word] >> 32));
                            }
                            check_contents(env, *image, "after loading");
                            for (const tb::ChannelSetup& setup : late) {
                              uint32_t status = env.start_channel(setup);
                              env.tb.check(!(status & MSL_CH_STATUS_REFUSED_MASK),
                                           "memory channel " + std::to_string(setup.channel) + " start gave CH_STATUS " +
                                               tb::hex(status));
                            }
                            check_locked(env, "memory channels started");
                          }});
  plan.actions.push_back({4 * 8000 + 300, [](tb::Env& env) { check_locked(env, "memory channels tracking"); }});
  plan.min_records_per_channel = 6;
  tests::TrackOutcome outcome = tests::run_track(
      env, plan, [image](msl::model::Scenario& scenario) { scenario.global.code_memory = *image; });

  // Nothing changed while locked, and the refused low-half write left the staging register alone
  check_contents(env, *image, "after the channels stopped");
  uint32_t last_word = slot_words().back();
  uint32_t staged = static_cast<uint32_t>((*image)[last_word]);
  env.axil.write_ok(MSL_CODE_MEM_HI(kSpareWord), 0x1357'9BDFu);
  uint32_t low = env.axil.read_ok(MSL_CODE_MEM_LO(kSpareWord));
  uint32_t high = env.axil.read_ok(MSL_CODE_MEM_HI(kSpareWord));
  tb.check(low == staged && high == 0x1357'9BDFu, "high-half write after the lock wrote " + tb::hex(high) + "_" +
                                                      tb::hex(low) + ", staged low half was " + tb::hex(staged));

  // The synthesized codes must stand out on their own slots, or the bit-exact match proves little
  double reference = tests::mean_prompt_power(outcome.result.channels[4]);
  for (size_t run : {0u, 1u, 2u, 3u}) {
    double power = tests::mean_prompt_power(outcome.result.channels[run]);
    std::printf("channel %d prompt power %.0f, wrong-code channel %.0f\n", plan.channels[run].channel, power, reference);
    tb.check(power > 8 * reference, "channel " + std::to_string(plan.channels[run].channel) +
                                        " prompt power is not far above the wrong-code channel");
  }
}
