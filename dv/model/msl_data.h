// Reference model of data extraction: bit sync, bit sums, frame sync and navigation-bit records
#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "msl_model.h"

namespace msl {
namespace model {

constexpr uint8_t kNavRecordType = 3;
constexpr int kBitEpochs = 20;
constexpr int kSubframeBits = 300;
constexpr int kNavBufferBits = 64;
constexpr uint32_t kTowLimit = 100799;
constexpr uint32_t kDeBitSyncReset = 0x00000810u;

// DE_CTRL and DE_BIT_SYNC as written by the host
struct DataConfig {
  bool enable = false;
  uint32_t mon_channel = 0;
  uint32_t count = 16;
  uint32_t margin = 8;
  static DataConfig decode(uint32_t ctrl, uint32_t bit_sync);
  uint32_t ctrl() const;
  uint32_t bit_sync() const;
};

// Fields that follow every epoch record inside the block and reach the measurement record of a marked one
struct DataStatus {
  bool bit_sync = false;
  bool frame_sync = false;
  bool inverted = false;
  uint32_t bit_count = 0;  // k with frame sync
  uint32_t bit_epoch = 0;  // j with bit sync
  uint32_t tow = 0;        // with frame sync
  bool operator==(const DataStatus& other) const;
  bool operator!=(const DataStatus& other) const { return !(*this == other); }
};

// Report to the loop engine, one per bit sync
struct BitSyncReport {
  uint32_t channel = 0;
  uint32_t generation = 0;
  uint16_t epoch = 0;     // record that completed bit sync
  uint32_t edge_pos = 0;  // epoch mod 20
};

// Navigation-bit record (ring 2)
struct NavRecord {
  uint32_t channel = 0;
  uint32_t generation = 0;
  bool bit_sync = false;
  bool frame_sync = false;
  bool inverted = false;
  uint32_t count = 0;  // 1 to 64
  uint16_t first_epoch = 0;
  uint64_t bits = 0;  // polarity corrected, earliest in bit 0
  uint32_t tow = 0;
  size_t record_index = 0;   // epoch record that wrote it (not encoded)
  uint64_t post_sample = 0;  // and that record's posting sample (not encoded)
};

// Last complete bit of the monitored channel (DE_MON)
struct BitMonitor {
  bool valid = false;
  uint32_t magnitude = 0;
  bool raw_bit = false;
  uint32_t encode() const;
};

// What one epoch record did
struct DataStep {
  DataStatus status;
  uint32_t ch_data = 0;  // CH_DATA after the record
  bool fresh = false;    // the record started a fresh state
  uint32_t frame = 0;    // frame state after the record: 0 search, 1 candidate, 2 synced
  uint32_t run = 0;      // contiguous complete bits after the record
  bool report_valid = false;
  BitSyncReport report;
  bool nav_valid = false;
  NavRecord nav;
  bool frame_sync_event = false;
  bool frame_loss_event = false;
  bool bit_complete = false;
  BitMonitor bit;  // the bit completed by this record
};

// One channel's data-extraction state, fed the channel's records in order as they leave the loop engine
class DataChannel {
 public:
  explicit DataChannel(const DataConfig& config) : config_(config) {}

  // Marks that the channel went idle or DE_CTRL.ENABLE was clear since the last record
  void reset() { live_ = false; }
  DataStep push(const EpochRecord& record);
  uint32_t ch_data() const { return live_ ? ch_data_ : 0; }
  const DataStatus& status() const { return status_; }

 private:
  enum Frame { kSearch = 0, kCandidate = 1, kSynced = 2 };

  void fresh(const EpochRecord& record);
  void complete_bit(const EpochRecord& record, DataStep* step);
  bool check_candidate();
  bool check_synced();
  void search();
  void write_buffer(const EpochRecord& record, DataStep* step);
  DataStatus current_status() const;

  DataConfig config_;
  bool live_ = false;
  uint32_t generation_ = 0;
  uint16_t epoch_ = 0;
  uint32_t position_ = 0;
  bool sign_ = false;
  bool lock_ = false;
  bool bit_sync_ = false;
  uint32_t bins_[kBitEpochs] = {};
  int64_t sum_ = 0;
  uint32_t run_ = 0;
  uint32_t shift_ = 0;  // last 32 raw bits, newest in bit 0
  Frame frame_ = kSearch;
  bool polarity_ = false;
  uint32_t k_ = 0;
  uint32_t tow_ = 0;
  uint32_t stored_tow_ = 0;
  uint64_t buffer_ = 0;
  uint32_t buffer_count_ = 0;
  uint16_t buffer_epoch_ = 0;
  DataStatus status_;
  uint32_t ch_data_ = 0;
};

// Every record of one channel run, with the state fresh at the first record
struct DataRun {
  std::vector<DataStep> steps;  // one per epoch record
  std::vector<NavRecord> nav;
  std::vector<BitSyncReport> reports;
  size_t frame_sync_events = 0;
  size_t frame_loss_events = 0;
};

DataRun run_data(const DataConfig& config, const ChannelResult& channel);

// Decoded TOW of the HOW word from the last raw bits, and the count that follows
uint32_t tow_of(uint32_t shift);
bool word_parity(uint32_t shift);  // parity of the word whose last bit is in bit 0, with D29* and D30* above it
uint32_t next_tow(uint32_t tow);
uint32_t ch_data_value(const DataStatus& status, uint16_t epoch);

// Measurement record with the data-extraction beats 6 and 7, and the navigation-bit record
RecordImage encode_meas_record(const MeasRecord& record, const DataStatus& status);
RecordImage encode_nav_record(const NavRecord& record);
bool decode_nav_record(const RecordImage& image, NavRecord* record);
DataStatus decode_data_status(const RecordImage& image);
std::string describe(const NavRecord& record);
std::string describe(const DataStatus& status);

}  // namespace model
}  // namespace msl
