#include "model_frontend.h"

#include <algorithm>
#include <cstdlib>

namespace mls {

// REGISTER WRITES
void Conditioner::write_hist_len(uint64_t stamp, uint32_t length) {
  pending_.push_back(Write{Kind::kHistLen, stamp, length & 0x00FFFFFFu});
}

void Conditioner::write_blank_ctrl(uint64_t stamp, uint32_t value) {
  pending_.push_back(Write{Kind::kBlankCtrl, stamp, value & 0x1F01u});
}

void Conditioner::write_blank_hold(uint64_t stamp, uint32_t value) {
  pending_.push_back(Write{Kind::kBlankHold, stamp, value & 0xFFFFu});
}

void Conditioner::release(uint64_t stamp) { pending_.push_back(Write{Kind::kRelease, stamp, 1}); }

void Conditioner::apply(const Write& write) {
  switch (write.kind) {
    case Kind::kHistLen:
      length_ = write.value;
      window_start_ = write.stamp + 1;
      counting_ = HistogramSet{};
      counting_.start = window_start_;
      missed_ = 0;
      break;
    case Kind::kBlankCtrl:
      enable_ = write.value & 1u;
      level_ = (write.value >> 8) & 0x1Fu;
      if (!enable_) tail_ = 0;
      break;
    case Kind::kBlankHold:
      hold_ = write.value;
      break;
    case Kind::kRelease:
      ready_ = false;
      break;
  }
}

// HISTOGRAM
void Conditioner::count(const Sample& raw) {
  const int offset = (1 << width_) - 1;
  if (!raw.bad) {
    counting_.counts[(raw.i + offset) / 2]++;
    counting_.counts[16 + (raw.q + offset) / 2]++;
    if (is_saturated(raw, width_)) counting_.counts[32]++;
  }
}

uint32_t Conditioner::hist_data(unsigned select) const { return select < 33 ? held_.counts[select] : 0; }

// ONE SAMPLE
Sample Conditioner::step(const Sample& raw, uint64_t time) {
  while (!pending_.empty() && pending_.front().stamp < time) {
    apply(pending_.front());
    pending_.pop_front();
  }

  if (length_ != 0 && time >= window_start_) {
    count(raw);
    if (time - window_start_ + 1 == length_) {
      if (ready_) {
        missed_ = (missed_ + 1) & 0xFFu;
      } else {
        held_ = counting_;
        ready_ = true;
        loads_++;
      }
      window_start_ = time + 1;
      counting_ = HistogramSet{};
      counting_.start = window_start_;
    }
  }

  Sample delivered = raw;
  if (!enable_) return delivered;
  const bool pulse = !raw.bad && (static_cast<unsigned>(std::abs(raw.i)) >= level_ ||
                                  static_cast<unsigned>(std::abs(raw.q)) >= level_);
  bool blank = pulse;
  if (pulse) {
    tail_ = hold_;
  } else if (tail_ != 0) {
    blank = !raw.bad;
    tail_--;
  }
  if (blank) {
    delivered.i = 0;
    delivered.q = 0;
    blanked_++;
  }
  return delivered;
}

// DELIVERY
Sample Delivery::at(const Scenario& scenario, uint64_t time, unsigned width, unsigned format) const {
  for (const auto& [first, end] : holes) {
    if (time >= first && time < end) return Sample{0, 0, true};
  }
  const Segment* segment = nullptr;
  for (const Segment& candidate : segments) {
    if (candidate.from <= time) segment = &candidate;
  }
  if (segment == nullptr || time < segment->shift || time - segment->shift >= scenario.samples.size()) {
    return Sample{0, 0, true};
  }
  return to_level(scenario.samples[time - segment->shift], width, format);
}

// STALLS
Delivery stall_delivery(uint64_t gap_end, const std::vector<Stop>& stops, std::vector<SlipRecord>& slips) {
  Delivery delivery;
  delivery.segments.push_back(Delivery::Segment{gap_end, gap_end});
  for (const Stop& stop : stops) {
    delivery.holes.emplace_back(gap_end + stop.first, gap_end + stop.first + stop.count);
    slips.push_back(SlipRecord{gap_end + stop.first, 0});
  }
  return delivery;
}

// FIFO FILL
FifoRun fifo_run(const std::vector<uint64_t>& edges, uint64_t frame_zero, uint64_t last_time,
                 const FifoLatency& latency) {
  constexpr uint64_t kPriming = 8;
  constexpr uint64_t kDepth = 16;
  FifoRun run;
  std::vector<uint64_t> accepted;  // write cycles of entries in the FIFO or read from it
  std::vector<uint64_t> reads;     // cycles of pops and discards
  std::vector<uint64_t> drops;
  size_t next_edge = 0;
  size_t drops_handled = 0;
  bool primed = false;

  for (uint64_t time = 1; time <= last_time; time++) {
    const uint64_t pop_cycle = frame_zero + 22 * time - 1;

    // Writes before this tick
    for (; next_edge < edges.size() && edges[next_edge] < pop_cycle; next_edge++) {
      const uint64_t cycle = edges[next_edge];
      const auto seen = std::upper_bound(reads.begin(), reads.end(), cycle >= latency.write ? cycle - latency.write : 0);
      const uint64_t seen_reads = cycle >= latency.write ? static_cast<uint64_t>(seen - reads.begin()) : 0;
      if (accepted.size() - seen_reads >= kDepth) {
        drops.push_back(cycle);
        run.dropped++;
      } else {
        accepted.push_back(cycle);
      }
    }

    // Read side
    uint64_t visible = 0;
    while (visible < accepted.size() && accepted[visible] + latency.read <= pop_cycle) visible++;
    const uint64_t fill = visible - reads.size();
    bool drop_seen = false;
    while (drops_handled < drops.size() && drops[drops_handled] + latency.drop <= pop_cycle) {
      drops_handled++;
      drop_seen = true;
    }
    if (!primed) {
      if (fill < kPriming) continue;
      primed = true;
      run.first_pop = time;
    }
    if (drop_seen) {
      run.slips.push_back(SlipRecord{time, 1});
      for (uint64_t k = fill; k > kPriming; k--) {
        reads.push_back(pop_cycle);
        run.discarded++;
      }
    } else if (fill == 0) {
      run.slips.push_back(SlipRecord{time, 0});
      primed = false;
    } else {
      reads.push_back(pop_cycle);
    }
  }
  run.entries_read = reads.size();
  return run;
}

}  // namespace mls
