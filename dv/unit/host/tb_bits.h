// Bit-field access to Verilator ports of any width
#pragma once
#include <cstddef>
#include <cstdint>

#include "verilated.h"

template <class T>
inline void setf(T& sig, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    T bit = T(1) << (lsb + i);
    sig = ((value >> i) & 1) ? T(sig | bit) : T(sig & ~bit);
  }
}

template <std::size_t N>
inline void setf(VlWide<N>& sig, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int b = lsb + i;
    uint32_t mask = 1u << (b % 32);
    if ((value >> i) & 1) {
      sig[b / 32] |= mask;
    } else {
      sig[b / 32] &= ~mask;
    }
  }
}

template <class T>
inline uint64_t getf(const T& sig, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) value |= uint64_t((sig >> (lsb + i)) & 1) << i;
  return value;
}

template <std::size_t N>
inline uint64_t getf(const VlWide<N>& sig, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int b = lsb + i;
    value |= uint64_t((sig[b / 32] >> (b % 32)) & 1) << i;
  }
  return value;
}

// Field positions in msl_host_pkg::dma_ring_ctrl_t and dma_ring_status_t, last field at bit 0
namespace ring_fields {
constexpr int kRings = 3;
constexpr int kDropsClear = 0;
constexpr int kRestart = kDropsClear + kRings;
constexpr int kSync = kRestart + kRings;
constexpr int kReadIndex = kSync + kRings;
constexpr int kSizeLog2 = kReadIndex + 32 * kRings;
constexpr int kBase = kSizeLog2 + 5 * kRings;
constexpr int kEnable = kBase + 40 * kRings;
constexpr int kError = 0;
constexpr int kFull = kError + 1;
constexpr int kBusy = kFull + 1;
constexpr int kResp = kBusy + kRings;
constexpr int kHalted = kResp + 2 * kRings;
constexpr int kDrops = kHalted + kRings;
constexpr int kWriteIndex = kDrops + 32 * kRings;
}  // namespace ring_fields

// Field positions in msl_pkg::host_loop_t
namespace loop_fields {
constexpr int kOpenLoop = 0;
constexpr int kOpenLoopChan = kOpenLoop + 1;
constexpr int kOpenLoopValid = kOpenLoopChan + 6;
constexpr int kOl = kOpenLoopValid + 1;
constexpr int kOlValid = kOl + 86;
constexpr int kStart = kOlValid + 1;
constexpr int kStartValid = kStart + 187;
}  // namespace loop_fields

// Field positions in msl_pkg::cm_req_t
namespace cm_fields {
constexpr int kAddrW = 8;
constexpr int kWdata = 0;
constexpr int kAddr = kWdata + 64;
constexpr int kWe = kAddr + kAddrW;
constexpr int kReq = kWe + 1;
}  // namespace cm_fields

// Field positions in msl_pkg::host_cfg_t
namespace cfg_fields {
constexpr int kRateK = 0;
constexpr int kFeEnable = kRateK + 32;
}  // namespace cfg_fields

// Field positions in msl_pkg::rs_host_t
namespace rs_fields {
constexpr int kIrq = 0;
constexpr int kPeriodFrac = kIrq + 1;
constexpr int kPeriodInt = kPeriodFrac + 16;
constexpr int kRateK = kPeriodInt + 32;
constexpr int kCommit = kRateK + 32;
constexpr int kArmed = kCommit + 1;
}  // namespace rs_fields

// Field positions in msl_pkg::acq_handoff_req_t, after the 169-bit acq_handoff_t, and
// acq_handoff_rsp_t
namespace handoff_fields {
constexpr int kValid = 169;
constexpr int kRefused = 0;
constexpr int kDone = kRefused + 1;
constexpr int kReady = kDone + 1;
}  // namespace handoff_fields

// Valid bit of msl_pkg::epoch_ack_write_t, above the 24-bit acknowledgement
constexpr int kAckValid = 24;

// Field positions in msl_pkg::sched_status_t for 64 channels
namespace sched_fields {
constexpr int kRefused = 0;
constexpr int kStopped = kRefused + 1;
constexpr int kActive = kStopped + 64;
constexpr int kStatus = kActive + 64;
}  // namespace sched_fields
