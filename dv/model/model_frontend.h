#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <utility>
#include <vector>

#include "mls_model.h"
#include "scenario_io.h"

namespace mls {

// FRONT-END CONDITIONING OF ONE BAND
struct HistogramSet {
  std::array<uint32_t, 33> counts{};  // I bins 0-15, Q bins 16-31, saturated 32
  uint64_t start = 0;
};

class Conditioner {
 public:
  explicit Conditioner(unsigned width) : width_(width) {}

  // Register writes stamped with T, in stamp order. Each takes effect from sample stamp + 1.
  void write_hist_len(uint64_t stamp, uint32_t length);
  void write_blank_ctrl(uint64_t stamp, uint32_t value);
  void write_blank_hold(uint64_t stamp, uint32_t value);
  void release(uint64_t stamp);

  // Sample T in, delivered sample out.
  Sample step(const Sample& raw, uint64_t time);

  uint32_t hist_data(unsigned select) const;
  uint32_t hist_status() const { return (ready_ ? 1u : 0u) | (missed_ & 0xFFu) << 8; }
  const HistogramSet& held() const { return held_; }
  bool ready() const { return ready_; }
  unsigned loads() const { return loads_; }
  uint32_t blanked() const { return blanked_; }

 private:
  enum class Kind { kHistLen, kBlankCtrl, kBlankHold, kRelease };
  struct Write {
    Kind kind;
    uint64_t stamp;
    uint32_t value;
  };
  void apply(const Write& write);
  void count(const Sample& raw);

  unsigned width_;
  std::deque<Write> pending_;

  // Histogram
  uint32_t length_ = 0;
  uint64_t window_start_ = 0;
  HistogramSet counting_;
  HistogramSet held_;
  bool ready_ = false;
  unsigned missed_ = 0;
  unsigned loads_ = 0;

  // Blanker
  bool enable_ = false;
  unsigned level_ = 0;
  uint32_t hold_ = 0;
  uint32_t tail_ = 0;
  uint32_t blanked_ = 0;
};

// SAMPLE DELIVERY OF ONE BAND
// From each segment's first T on, sample T carries stream sample T - shift. Holes are bad.
struct Delivery {
  struct Segment {
    uint64_t from = 0;
    uint64_t shift = 0;
  };
  std::vector<Segment> segments;
  std::vector<std::pair<uint64_t, uint64_t>> holes;  // first, end

  Sample at(const Scenario& scenario, uint64_t time, unsigned width, unsigned format) const;
};

struct SlipRecord {
  uint64_t time = 0;
  unsigned kind = 0;  // 0 underflow or stall, 1 overflow
};

// STALLS
// Every sample of a stop is missing from the stream. The time base puts a bad sample in its
// place, so the stream keeps the alignment it primed with, and each stop is one slip at the T of
// its first missing sample.
struct Stop {
  uint64_t first = 0;  // stream sample
  uint64_t count = 0;
};

Delivery stall_delivery(uint64_t gap_end, const std::vector<Stop>& stops, std::vector<SlipRecord>& slips);

// FIFO AND TIME BASE OF ONE BAND, CYCLE BY CYCLE
// Times are in half core cycles, with core edge e at 2e, and core cycle c runs from edge c to edge
// c + 1. Each write is given as the time of the sample-clock edge that made it and the stream
// index of its sample, and every rising edge of the enabled band is a write. The read side reads
// in the last cycle of each frame and follows the underflow, overflow and stall rules.
struct FifoWrite {
  uint64_t half = 0;
  int64_t index = 0;  // stream sample
};

// The depth of a stop is fill + owed + count at the move that ends it.
struct StopDepth {
  int64_t index = 0;   // stream sample of the entry whose move ends the stop
  uint64_t cycle = 0;  // core cycle of that move
  unsigned count = 0;
  unsigned fill = 0;  // with the arriving entry, before a pop in that cycle
  unsigned owed = 0;  // missing samples carried by the entries ahead
  unsigned depth() const { return fill + owed + count; }
};

struct FifoRun {
  std::vector<SlipRecord> slips;
  std::vector<int64_t> delivered;  // stream index delivered at each T, -1 for a bad sample
  uint64_t dropped = 0;
  std::vector<int64_t> dropped_indices;  // stream index of every dropped write
  uint64_t discarded = 0;
  uint64_t entries_read = 0;  // popped and discarded
  uint64_t first_pop = 0;     // T of the first delivered entry
  unsigned most_missing = 0;  // largest count of missing samples that the stall watch held
  unsigned lost_stops = 0;    // counts of missing samples that would have passed 31
  unsigned lost_entries = 0;  // lost stops ended by their move before the tick of their first missing sample
  std::vector<StopDepth> depths;  // every stop that ends with a count, at its move
  std::vector<uint8_t> fill;  // read side's fill at each tick, before its pop
  std::vector<uint64_t> reads;  // core edges of pops and discards
};

// drops_active false gives a stall watch that misses the drops, for tests that must tell the two apart.
FifoRun fifo_run(const std::vector<FifoWrite>& writes, uint64_t frame_zero, uint64_t last_time,
                 bool drops_active = true);

// The run's stream as delivery segments and holes. A negative index (lead-in) is a hole.
Delivery delivery_of(const FifoRun& run);

}  // namespace mls
