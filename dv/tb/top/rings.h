#pragma once

#include <cstdint>
#include <vector>

#include "harness.h"

namespace tb {

// RING REGISTERS
constexpr uint16_t kRingWindow = 0x0300;
constexpr uint16_t kRingStride = 0x20;
constexpr uint16_t kRingBaseLo = 0x00;
constexpr uint16_t kRingBaseHi = 0x04;
constexpr uint16_t kRingCtrl = 0x08;
constexpr uint16_t kRingStatus = 0x0C;
constexpr uint16_t kRingReadIndex = 0x10;
constexpr uint16_t kRingWriteIndex = 0x14;
constexpr uint16_t kRingIssueIndex = 0x18;
constexpr uint16_t kRingDrops = 0x1C;

struct Ring {
  unsigned index = 0;  // 0 measurement, 1 correlator, 2 event
  uint64_t base = 0;
  unsigned log2_records = 0;
  unsigned beats = 0;
  uint32_t read = 0;
};

uint16_t ring_register(unsigned index, uint16_t offset);
void ring_program(Harness& harness, Ring& ring, unsigned index, uint64_t base, unsigned log2_records);

// Reads every record between the host read index and the published write index.
std::vector<std::vector<uint64_t>> ring_drain(Harness& harness, Ring& ring);

// Waits for one event record with the given code, failing at the deadline.
std::vector<uint64_t> ring_wait_event(Harness& harness, Ring& ring, unsigned code, uint64_t deadline);

}  // namespace tb
