// Code generator: programmable LFSR pair, code memory and the C/A helpers
#include <stdexcept>

#include "msl_model.h"

namespace msl {
namespace model {

namespace {

constexpr int kCaLength = 1023;
constexpr uint32_t kAllOnes = 0x3FF;

// IS-GPS-200 Table 3-Ia, G2 delay in chips for PRN 1..32
constexpr int kG2Delay[32] = {5,   6,   7,   8,   17,  18,  139, 140, 141, 251, 252, 254, 255, 256, 257, 258,
                              469, 470, 471, 472, 473, 474, 509, 512, 513, 514, 515, 516, 859, 860, 861, 862};

// IS-GPS-200 Table 3-Ia, G2 phase selector stages for PRN 1..32
constexpr int kPhaseSelector[32][2] = {{2, 6}, {3, 7}, {4, 8},  {5, 9}, {1, 9}, {2, 10}, {1, 8}, {2, 9},
                                       {3, 10}, {2, 3}, {3, 4}, {5, 6},  {6, 7}, {7, 8}, {8, 9},  {9, 10},
                                       {1, 4}, {2, 5}, {3, 6}, {4, 7},  {5, 8}, {6, 9}, {1, 3},  {4, 6},
                                       {5, 7}, {6, 8}, {7, 9}, {8, 10}, {1, 6}, {2, 7}, {3, 8},  {4, 9}};

int parity(uint32_t value) { return __builtin_parity(value); }

uint32_t stage_mask(uint32_t stages) { return stages >= 32 ? ~0u : ((1u << stages) - 1); }

void check_prn(int prn) {
  if (prn < 1 || prn > 32) throw std::out_of_range("PRN must be 1..32");
}

}  // namespace

uint32_t lfsr_step(uint32_t state, uint32_t taps, uint32_t stages) {
  const uint32_t feedback = parity(state & taps & stage_mask(stages));
  return ((state << 1) | feedback) & stage_mask(stages);
}

std::vector<uint8_t> lfsr_code(const CodeLfsr& lfsr, uint32_t seeds, uint32_t length) {
  uint32_t state1 = seeds & kAllOnes & stage_mask(lfsr.stages1);
  uint32_t state2 = (seeds >> 10) & kAllOnes & stage_mask(lfsr.stages2);
  std::vector<uint8_t> code(length);
  for (uint32_t chip = 0; chip < length; ++chip) {
    const int out1 = lfsr.stages1 ? (state1 >> (lfsr.stages1 - 1)) & 1 : 0;
    const int out2 = lfsr.stages2 ? (state2 >> (lfsr.stages2 - 1)) & 1 : 0;
    code[chip] = static_cast<uint8_t>(out1 ^ out2);
    state1 = lfsr_step(state1, lfsr.taps1, lfsr.stages1);
    state2 = lfsr_step(state2, lfsr.taps2, lfsr.stages2);
  }
  return code;
}

std::vector<uint8_t> memory_code(const std::array<uint64_t, kCodeMemoryWords>& memory, uint32_t slot,
                                 uint32_t length) {
  std::vector<uint8_t> code(length);
  for (uint32_t chip = 0; chip < length; ++chip) {
    const uint32_t bit = slot * kCodeSlotChips + chip;
    code[chip] = static_cast<uint8_t>((memory[(bit / 64) % kCodeMemoryWords] >> (bit % 64)) & 1);
  }
  return code;
}

void store_code(std::array<uint64_t, kCodeMemoryWords>* memory, uint32_t slot, const std::vector<uint8_t>& bits) {
  for (size_t chip = 0; chip < bits.size() && chip < static_cast<size_t>(kCodeSlotChips); ++chip) {
    const uint32_t bit = slot * kCodeSlotChips + static_cast<uint32_t>(chip);
    uint64_t& word = (*memory)[(bit / 64) % kCodeMemoryWords];
    const uint64_t mask = 1ull << (bit % 64);
    word = bits[chip] ? (word | mask) : (word & ~mask);
  }
}

int ca_g2_delay(int prn) {
  check_prn(prn);
  return kG2Delay[prn - 1];
}

uint32_t ca_g2_seed(int prn) {
  const CodeLfsr ca;
  uint32_t state = kAllOnes;
  for (int step = 0; step < kCaLength - ca_g2_delay(prn); ++step) state = lfsr_step(state, ca.taps2, ca.stages2);
  return state;
}

uint32_t ca_seeds(int prn) { return kAllOnes | (ca_g2_seed(prn) << 10); }

// Written out stage by stage without lfsr_step so that it can check the generic form
std::vector<uint8_t> ca_code_phase_selector(int prn) {
  check_prn(prn);
  const int tap_a = kPhaseSelector[prn - 1][0];
  const int tap_b = kPhaseSelector[prn - 1][1];
  int g1[11];
  int g2[11];
  for (int stage = 1; stage <= 10; ++stage) g1[stage] = g2[stage] = 1;

  std::vector<uint8_t> code(kCaLength);
  for (int chip = 0; chip < kCaLength; ++chip) {
    code[chip] = static_cast<uint8_t>(g1[10] ^ g2[tap_a] ^ g2[tap_b]);
    const int feedback1 = g1[3] ^ g1[10];
    const int feedback2 = g2[2] ^ g2[3] ^ g2[6] ^ g2[8] ^ g2[9] ^ g2[10];
    for (int stage = 10; stage >= 2; --stage) {
      g1[stage] = g1[stage - 1];
      g2[stage] = g2[stage - 1];
    }
    g1[1] = feedback1;
    g2[1] = feedback2;
  }
  return code;
}

}  // namespace model
}  // namespace msl
