// Register fields, record encoders and the initialization arithmetic
#include <algorithm>
#include <cstdio>
#include <cmath>

#include "msl_model.h"

namespace msl {
namespace model {

namespace {

uint64_t bits(uint64_t value, int high, int low) {
  const int width = high - low + 1;
  const uint64_t mask = width >= 64 ? ~0ull : ((1ull << width) - 1);
  return (value >> low) & mask;
}

uint64_t place(uint64_t value, int high, int low) {
  const int width = high - low + 1;
  const uint64_t mask = width >= 64 ? ~0ull : ((1ull << width) - 1);
  return (value & mask) << low;
}

uint64_t pack_pair(uint32_t low, uint32_t high) {
  return static_cast<uint64_t>(low) | (static_cast<uint64_t>(high) << 32);
}

void put_beat(RecordImage* image, int beat, uint64_t value) {
  for (int byte = 0; byte < 8; ++byte) {
    (*image)[beat * 8 + byte] = static_cast<uint8_t>(value >> (8 * byte));
  }
}

int32_t sum_field(uint64_t beat, int half) {
  return static_cast<int32_t>(static_cast<uint32_t>(beat >> (32 * half)));
}

bool sum_is_extended(int32_t value) { return wrap_sum(value) == value; }

}  // namespace

// Register fields

FeCfg FeCfg::decode(uint32_t value) {
  FeCfg cfg;
  cfg.format = bits(value, 1, 0);
  cfg.iq_swap = bits(value, 2, 2);
  cfg.spectral_inv = bits(value, 3, 3);
  cfg.fe_enable = bits(value, 4, 4);
  cfg.blank_pin = bits(value, 5, 5);
  cfg.blank_det = bits(value, 6, 6);
  return cfg;
}

uint32_t FeCfg::encode() const {
  return place(format, 1, 0) | place(iq_swap, 2, 2) | place(spectral_inv, 3, 3) | place(fe_enable, 4, 4) |
         place(blank_pin, 5, 5) | place(blank_det, 6, 6);
}

FeBlank FeBlank::decode(uint32_t value) {
  FeBlank blank;
  blank.window = bits(value, 3, 0);
  blank.threshold = bits(value, 14, 8);
  return blank;
}

uint32_t FeBlank::encode() const { return place(window, 3, 0) | place(threshold, 14, 8); }

CodeLfsr CodeLfsr::decode(uint32_t value) {
  CodeLfsr lfsr;
  lfsr.taps1 = bits(value, 9, 0);
  lfsr.taps2 = bits(value, 19, 10);
  lfsr.stages1 = std::clamp<uint32_t>(bits(value, 23, 20), kLfsrStagesMin, kLfsrStagesMax);
  lfsr.stages2 = std::clamp<uint32_t>(bits(value, 27, 24), kLfsrStagesMin, kLfsrStagesMax);
  return lfsr;
}

uint32_t code_lfsr_stored(uint32_t written) { return CodeLfsr::decode(written).encode(); }

uint32_t CodeLfsr::encode() const {
  return place(taps1, 9, 0) | place(taps2, 19, 10) | place(stages1, 23, 20) | place(stages2, 27, 24);
}

ChTrack ChTrack::decode(uint32_t value) {
  ChTrack track;
  track.spacing = bits(value, 2, 0);
  track.int_len = bits(value, 7, 3);
  track.profile = bits(value, 9, 8);
  return track;
}

uint32_t ChTrack::encode() const { return place(spacing, 2, 0) | place(int_len, 7, 3) | place(profile, 9, 8); }

bool ChTrack::operator==(const ChTrack& other) const {
  return spacing == other.spacing && int_len == other.int_len && profile == other.profile;
}

ChCfg ChCfg::decode(uint32_t value) {
  ChCfg cfg;
  cfg.code_source = bits(value, 0, 0);
  cfg.code_slot = bits(value, 4, 1);
  cfg.open_loop = bits(value, 5, 5);
  return cfg;
}

uint32_t ChCfg::encode() const { return place(code_source, 0, 0) | place(code_slot, 4, 1) | place(open_loop, 5, 5); }

bool RingWord::operator==(const RingWord& other) const {
  return index == other.index && slots == other.slots && blank == other.blank;
}

// Arithmetic

uint32_t code_inc_from_freq(uint32_t code_freq, uint32_t fe_rate_k) {
  const uint64_t product = static_cast<uint64_t>(code_freq) * fe_rate_k;
  return static_cast<uint32_t>((product + (1ull << 27)) >> 28);
}

uint32_t carr_inc_from_freq(int32_t carr_freq, uint32_t fe_rate_k) {
  const int64_t product = static_cast<int64_t>(carr_freq) * static_cast<int64_t>(fe_rate_k);
  return static_cast<uint32_t>((product + (1ll << 27)) >> 28);
}

uint32_t fe_rate_k_from_rate(double sample_rate_hz) {
  return static_cast<uint32_t>(std::llround(std::ldexp(1.0, 52) / sample_rate_hz));
}

bool spacing_legal(uint32_t code_inc, uint32_t spacing) {
  const uint64_t span = 15ull * code_inc + (static_cast<uint64_t>(spacing) + 1) * (1ull << 29);
  return span < (1ull << 34);
}

uint32_t rs_scale_code(uint32_t increment, uint32_t inc_scale) {
  const unsigned __int128 product = static_cast<unsigned __int128>(increment) * inc_scale;
  return static_cast<uint32_t>((product + (1u << 23)) >> 24);
}

uint32_t rs_scale_carr(uint32_t increment, uint32_t inc_scale) {
  const __int128 product = static_cast<__int128>(static_cast<int32_t>(increment)) * inc_scale;
  return static_cast<uint32_t>((product + (1 << 23)) >> 24);
}

uint32_t rs_dead(uint64_t cycles, uint32_t core_ratio, uint32_t ratio) {
  const unsigned __int128 x = static_cast<unsigned __int128>(cycles) * core_ratio;
  const unsigned __int128 y = static_cast<unsigned __int128>(ratio) << 8;
  return x > y ? static_cast<uint32_t>((x - y) >> 24) : 0;
}

int cos_table(uint32_t octant) {
  static const int table[8] = {2, 1, -1, -2, -2, -1, 1, 2};
  return table[octant & 7];
}

int sin_table(uint32_t octant) {
  static const int table[8] = {1, 2, 2, 1, -1, -2, -2, -1};
  return table[octant & 7];
}

int32_t wrap_sum(int64_t sum) {
  const uint32_t low = static_cast<uint32_t>(sum) & ((1u << kSumBits) - 1);
  const uint32_t sign = 1u << (kSumBits - 1);
  return static_cast<int32_t>(low ^ sign) - static_cast<int32_t>(sign);
}

// Records

uint64_t record_beat(const RecordImage& image, int beat) {
  uint64_t value = 0;
  for (int byte = 7; byte >= 0; --byte) value = (value << 8) | image[beat * 8 + byte];
  return value;
}

RecordImage encode_epoch_record(const EpochRecord& record) {
  RecordImage image{};
  put_beat(&image, 0,
           place(kEpochRecordType, 7, 0) | place(record.channel, 13, 8) | place(record.generation, 17, 16) |
               place(record.cfg_changed, 18, 18) | place(record.latch_marker, 19, 19) |
               place(record.loop.mode, 21, 20) | place(record.loop.lock, 22, 22) | place(record.epoch, 47, 32) |
               place(record.loop.cn0, 63, 48));
  put_beat(&image, 1, pack_pair(record.early_i, record.early_q));
  put_beat(&image, 2, pack_pair(record.prompt_i, record.prompt_q));
  put_beat(&image, 3, pack_pair(record.late_i, record.late_q));
  const LoopFields& loop = record.fields;
  put_beat(&image, 4,
           place(record.track, 9, 0) | place(loop.update, 10, 10) | place(loop.nu_valid, 11, 11) |
               place(loop.fll_lock, 12, 12) | place(loop.pll_lock, 13, 13) | place(loop.loss_of_lock, 14, 14) |
               place(loop.bit_sync, 15, 15) | place(loop.grid, 20, 16) | place(loop.pll_count, 25, 21) |
               place(loop.fll_count, 30, 26) | place(loop.wake, 31, 31) | place(loop.carrier_freq, 63, 32));
  put_beat(&image, 5, pack_pair(record.rates.code_inc, record.rates.carr_inc));
  put_beat(&image, 6,
           place(static_cast<uint16_t>(loop.tau), 15, 0) | place(static_cast<uint16_t>(loop.phi), 31, 16) |
               place(static_cast<uint16_t>(loop.nu), 47, 32) | place(loop.cn0_ratio, 63, 48));
  put_beat(&image, 7, pack_pair(static_cast<uint32_t>(loop.doppler), loop.code_freq));
  return image;
}

bool decode_epoch_record(const RecordImage& image, EpochRecord* record) {
  const uint64_t beat0 = record_beat(image, 0);
  if (bits(beat0, 7, 0) != kEpochRecordType) return false;
  const uint64_t used0 = place(~0ull, 22, 0) & ~place(~0ull, 15, 14);
  if ((beat0 & ~(used0 | place(~0ull, 63, 32))) != 0) return false;

  EpochRecord out;
  out.channel = bits(beat0, 13, 8);
  out.generation = bits(beat0, 17, 16);
  out.cfg_changed = bits(beat0, 18, 18);
  out.latch_marker = bits(beat0, 19, 19);
  out.loop.mode = bits(beat0, 21, 20);
  out.loop.lock = bits(beat0, 22, 22);
  out.epoch = bits(beat0, 47, 32);
  out.loop.cn0 = bits(beat0, 63, 48);
  out.early_i = sum_field(record_beat(image, 1), 0);
  out.early_q = sum_field(record_beat(image, 1), 1);
  out.prompt_i = sum_field(record_beat(image, 2), 0);
  out.prompt_q = sum_field(record_beat(image, 2), 1);
  out.late_i = sum_field(record_beat(image, 3), 0);
  out.late_q = sum_field(record_beat(image, 3), 1);
  const uint64_t beat4 = record_beat(image, 4);
  const uint64_t beat6 = record_beat(image, 6);
  const uint64_t beat7 = record_beat(image, 7);
  out.track = bits(beat4, 9, 0);
  out.fields.update = bits(beat4, 10, 10);
  out.fields.nu_valid = bits(beat4, 11, 11);
  out.fields.fll_lock = bits(beat4, 12, 12);
  out.fields.pll_lock = bits(beat4, 13, 13);
  out.fields.loss_of_lock = bits(beat4, 14, 14);
  out.fields.bit_sync = bits(beat4, 15, 15);
  out.fields.grid = bits(beat4, 20, 16);
  out.fields.pll_count = bits(beat4, 25, 21);
  out.fields.fll_count = bits(beat4, 30, 26);
  out.fields.wake = bits(beat4, 31, 31);
  out.fields.carrier_freq = bits(beat4, 63, 32);
  out.fields.tau = static_cast<int16_t>(bits(beat6, 15, 0));
  out.fields.phi = static_cast<int16_t>(bits(beat6, 31, 16));
  out.fields.nu = static_cast<int16_t>(bits(beat6, 47, 32));
  out.fields.cn0_ratio = bits(beat6, 63, 48);
  out.fields.doppler = static_cast<int32_t>(bits(beat7, 31, 0));
  out.fields.code_freq = bits(beat7, 63, 32);
  out.rates.code_inc = bits(record_beat(image, 5), 31, 0);
  out.rates.carr_inc = bits(record_beat(image, 5), 63, 32);

  for (int32_t sum : {out.early_i, out.early_q, out.prompt_i, out.prompt_q, out.late_i, out.late_q}) {
    if (!sum_is_extended(sum)) return false;
  }
  *record = out;
  return true;
}

RecordImage encode_meas_record(const MeasRecord& record) {
  RecordImage image{};
  put_beat(&image, 0,
           place(kMeasRecordType, 7, 0) | place(record.channel, 13, 8) | place(record.generation, 17, 16) |
               place(record.loop.mode, 21, 20) | place(record.loop.lock, 22, 22) | place(record.latch_seq, 47, 32) |
               place(record.loop.cn0, 63, 48));
  put_beat(&image, 1, record.sample);
  put_beat(&image, 2, place(record.code_chip, 9, 0) | place(record.code_frac, 63, 32));
  put_beat(&image, 3, place(record.prompt_epoch, 15, 0) | place(record.marked_epoch, 47, 32));
  put_beat(&image, 4, pack_pair(record.carr_phase, record.carr_cycles));
  put_beat(&image, 5, pack_pair(record.rates.code_inc, record.rates.carr_inc));
  return image;
}

bool decode_meas_record(const RecordImage& image, MeasRecord* record) {
  const uint64_t beat0 = record_beat(image, 0);
  if (bits(beat0, 7, 0) != kMeasRecordType) return false;
  const uint64_t used0 = place(~0ull, 13, 0) | place(~0ull, 17, 16) | place(~0ull, 22, 20) | place(~0ull, 63, 32);
  if ((beat0 & ~used0) != 0) return false;
  const uint64_t beat2 = record_beat(image, 2);
  const uint64_t beat3 = record_beat(image, 3);
  if (bits(beat2, 31, 10) != 0 || bits(beat3, 31, 16) != 0 || bits(beat3, 63, 48) != 0) return false;
  if (record_beat(image, 6) != 0 || record_beat(image, 7) != 0) return false;

  MeasRecord out;
  out.channel = bits(beat0, 13, 8);
  out.generation = bits(beat0, 17, 16);
  out.loop.mode = bits(beat0, 21, 20);
  out.loop.lock = bits(beat0, 22, 22);
  out.latch_seq = bits(beat0, 47, 32);
  out.loop.cn0 = bits(beat0, 63, 48);
  out.sample = record_beat(image, 1);
  out.code_chip = bits(beat2, 9, 0);
  out.code_frac = bits(beat2, 63, 32);
  out.prompt_epoch = bits(beat3, 15, 0);
  out.marked_epoch = bits(beat3, 47, 32);
  out.carr_phase = bits(record_beat(image, 4), 31, 0);
  out.carr_cycles = bits(record_beat(image, 4), 63, 32);
  out.rates.code_inc = bits(record_beat(image, 5), 31, 0);
  out.rates.carr_inc = bits(record_beat(image, 5), 63, 32);
  *record = out;
  return true;
}

bool EpochRecord::operator==(const EpochRecord& other) const {
  return encode_epoch_record(*this) == encode_epoch_record(other);
}

bool MeasRecord::operator==(const MeasRecord& other) const {
  return encode_meas_record(*this) == encode_meas_record(other);
}

std::string describe(const EpochRecord& record) {
  char text[640];
  const LoopFields& loop = record.fields;
  std::snprintf(text, sizeof(text),
                "epoch ch %u gen %u n %u cfg %d mark %d mode %u lock %d cn0 %u E %d,%d P %d,%d L %d,%d track 0x%03x "
                "inc 0x%08x 0x%08x upd %d nuv %d fl %d pl %d lol %d bs %d b %u pc %u fc %u wake %d cf %d tau %d phi %d "
                "nu %d q %u D %d code %u",
                record.channel, record.generation, record.epoch, record.cfg_changed, record.latch_marker,
                record.loop.mode, record.loop.lock, record.loop.cn0, record.early_i, record.early_q, record.prompt_i,
                record.prompt_q, record.late_i, record.late_q, record.track, record.rates.code_inc,
                record.rates.carr_inc, loop.update, loop.nu_valid, loop.fll_lock, loop.pll_lock, loop.loss_of_lock,
                loop.bit_sync, loop.grid, loop.pll_count, loop.fll_count, loop.wake,
                static_cast<int32_t>(loop.carrier_freq), loop.tau, loop.phi, loop.nu, loop.cn0_ratio, loop.doppler,
                loop.code_freq);
  return text;
}

std::string describe(const MeasRecord& record) {
  char text[320];
  std::snprintf(text, sizeof(text),
                "meas ch %u gen %u seq %u S %llu chip %u frac 0x%08x epoch %u marked %u carr 0x%08x:%08x inc 0x%08x "
                "0x%08x mode %u lock %d cn0 %u",
                record.channel, record.generation, record.latch_seq, static_cast<unsigned long long>(record.sample),
                record.code_chip, record.code_frac, record.prompt_epoch, record.marked_epoch, record.carr_cycles,
                record.carr_phase, record.rates.code_inc, record.rates.carr_inc, record.loop.mode, record.loop.lock,
                record.loop.cn0);
  return text;
}

}  // namespace model
}  // namespace msl
