#include "rings.h"

#include <cstdio>

namespace tb {

uint16_t ring_register(unsigned index, uint16_t offset) {
  return static_cast<uint16_t>(kRingWindow + kRingStride * index + offset);
}

void ring_program(Harness& harness, Ring& ring, unsigned index, uint64_t base, unsigned log2_records) {
  ring.index = index;
  ring.base = base;
  ring.log2_records = log2_records;
  ring.beats = index == 0 ? 8 : 16;
  ring.read = 0;
  harness.lite_write_ok(ring_register(index, kRingBaseLo), static_cast<uint32_t>(base));
  harness.lite_write_ok(ring_register(index, kRingBaseHi), static_cast<uint32_t>(base >> 32) & 0xFFu);
  harness.lite_write_ok(ring_register(index, kRingCtrl), 1u | log2_records << 8);
  harness.expect_eq(harness.lite_read_ok(ring_register(index, kRingWriteIndex)), 0, "ring starts empty");
}

std::vector<std::vector<uint64_t>> ring_drain(Harness& harness, Ring& ring) {
  std::vector<std::vector<uint64_t>> found;
  const uint32_t write = harness.lite_read_ok(ring_register(ring.index, kRingWriteIndex));
  harness.expect(write - ring.read <= (1u << ring.log2_records), "write index at most one ring ahead");
  if (write == ring.read) return found;
  const unsigned type = ring.index == 0 ? 1u : ring.index == 1 ? 2u : 3u;
  while (ring.read != write) {
    std::vector<uint64_t> record(ring.beats);
    const uint64_t slot = ring.read & ((1u << ring.log2_records) - 1u);
    const uint64_t address = ring.base + slot * 8 * ring.beats;
    for (unsigned beat = 0; beat < ring.beats; beat++) record[beat] = harness.memory.read64(address + 8 * beat);
    harness.expect_eq(record[0] & 0xFF, type, "record type of ring " + std::to_string(ring.index));
    found.push_back(record);
    ring.read++;
  }
  harness.lite_write_ok(ring_register(ring.index, kRingReadIndex), ring.read);
  return found;
}

std::vector<uint64_t> ring_wait_event(Harness& harness, Ring& ring, unsigned code, uint64_t deadline) {
  while (harness.now() < deadline) {
    for (auto& record : ring_drain(harness, ring)) {
      const unsigned seen = (record[0] >> 16) & 0xFFu;
      std::printf("event 0x%02x channel %u arg0 %u at T %llu\n", seen, static_cast<unsigned>((record[0] >> 8) & 0xFF),
                  static_cast<unsigned>(record[2] & 0xFFFFFFFFu), static_cast<unsigned long long>(record[1]));
      if (seen == code) return record;
    }
    harness.cycles(2000);
  }
  char text[64];
  std::snprintf(text, sizeof(text), "no event 0x%02x before the deadline", code);
  throw Failure(text);
}

}  // namespace tb
