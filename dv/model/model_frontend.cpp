#include "model_frontend.h"

#include <algorithm>
#include <cstdlib>
#include <limits>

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

// FIFO AND TIME BASE
FifoRun fifo_run(const std::vector<FifoWrite>& writes, uint64_t frame_zero, uint64_t last_time, bool drops_active) {
  constexpr uint64_t kPriming = 8;
  constexpr uint64_t kDepth = 16;
  constexpr unsigned kFirstCount = 34;  // quiet cycles to the first missing sample
  constexpr unsigned kMostMissing = 31;
  struct Entry {
    int64_t index = 0;
    uint64_t seen = 0;  // first core cycle with the entry in the read side's fill
    unsigned missing = 0;
    bool slipped = false;
    bool lost = false;
  };
  FifoRun run;
  run.delivered.assign(last_time + 1, -1);
  run.fill.assign(last_time + 1, 0);
  std::vector<Entry> entries;   // accepted writes in order
  std::vector<uint64_t>& reads = run.reads;
  std::vector<uint64_t> drops;  // core cycles in which the read side sees each drop
  size_t next_write = 0;
  size_t visible = 0;
  size_t drops_seen = 0;
  bool primed = false;
  bool armed = false;
  bool overflow = false;  // a drop seen in this frame
  bool discarding = false;
  bool flushing = false;  // discards behind a lost stop, until a cycle finds the fill at 0
  unsigned quiet = 0;
  unsigned pending = 0;
  bool lost = false;  // the count of the stop being counted passed 31
  bool stop_slipped = false;  // the stop being counted has raised its slip
  const uint64_t first_cycle = writes.empty() ? frame_zero : std::min(writes.front().half / 2, frame_zero);
  const uint64_t last_cycle = frame_zero + 22 * last_time;

  for (uint64_t cycle = first_cycle; cycle < last_cycle; cycle++) {
    // Write side. Write n counts the reads made at core edges before sample edge n - 2.
    for (; next_write < writes.size() && writes[next_write].half / 2 <= cycle; next_write++) {
      const uint64_t judged = next_write >= 2 ? writes[next_write - 2].half : 0;
      const uint64_t read = static_cast<uint64_t>(
          std::lower_bound(reads.begin(), reads.end(), (judged + 1) / 2) - reads.begin());
      const uint64_t core_after = writes[next_write].half / 2 + 1;
      if (entries.size() - read >= kDepth) {
        drops.push_back(core_after + 2);
        run.dropped++;
        run.dropped_indices.push_back(writes[next_write].index);
      } else {
        entries.push_back(Entry{writes[next_write].index, core_after + 1, 0, false});
      }
    }

    // Read side view of the write pointer and the drops
    bool moved = false;
    if (visible < entries.size() && entries[visible].seen <= cycle) {
      // Depth of the stop: the fill with the arriving entry, the samples that the entries ahead
      // still owe and its own count
      if (primed && pending != 0 && !lost) {
        StopDepth stop{entries[visible].index, cycle, pending, static_cast<unsigned>(visible + 1 - reads.size()), 0};
        for (size_t k = reads.size(); k < visible; k++) stop.owed += entries[k].missing;
        run.depths.push_back(stop);
      }
      if (primed && (pending != 0 || lost)) {
        entries[visible].missing = lost ? 0 : pending;
        entries[visible].lost = lost;
        entries[visible].slipped = stop_slipped;
      }
      pending = 0;
      lost = false;
      stop_slipped = false;
      visible++;
      moved = true;
    }
    bool dropped = false;
    for (; drops_seen < drops.size() && drops[drops_seen] <= cycle; drops_seen++) dropped = true;
    overflow = overflow || dropped;
    const uint64_t fill = visible - reads.size();

    // Stall watch. A tick in this cycle sees the count before the watch adds to it, so a count at
    // 31 takes the addition only when such a tick takes one from it.
    const bool tick = cycle >= frame_zero && (cycle - frame_zero) % 22 == 21;
    const unsigned counted = pending;
    const bool taken = tick && primed && !overflow && fill == 0 && armed && counted != 0 && !lost;
    if (armed) {
      if (moved || (dropped && drops_active)) {
        quiet = 0;
      } else {
        quiet++;
        if (quiet == kFirstCount || (quiet > kFirstCount && (quiet - kFirstCount) % 22 == 0)) {
          if (pending < kMostMissing || taken) {
            pending++;
          } else {
            if (!lost) run.lost_stops++;
            lost = true;
          }
        }
      }
    }

    // Discards behind a lost stop, one per cycle outside the last cycle of a frame
    if (flushing) {
      if (fill == 0) {
        flushing = false;
      } else if (!tick) {
        reads.push_back(cycle + 1);
        run.discarded++;
      }
    }

    // Discards after an overflow, one per cycle while the fill is above the priming level
    if (discarding && !tick && fill > kPriming) {
      reads.push_back(cycle + 1);
      run.discarded++;
    } else {
      discarding = false;
    }

    // Tick
    bool primed_next = !flushing && (primed || fill >= kPriming);
    if (tick) {
      const uint64_t time = (cycle - frame_zero) / 22 + 1;
      run.fill[time] = static_cast<uint8_t>(fill);
      if (primed && overflow) {
        run.slips.push_back(SlipRecord{time, 1});
        discarding = true;
      } else if (primed && fill == 0 && armed && counted != 0 && !lost) {
        if (!stop_slipped) run.slips.push_back(SlipRecord{time, 0});
        stop_slipped = true;
        pending--;
      } else if (primed && fill == 0) {
        run.slips.push_back(SlipRecord{time, 0});
        primed_next = false;
      } else if (primed && entries[reads.size()].lost) {
        if (!entries[reads.size()].slipped) run.slips.push_back(SlipRecord{time, 0});
        run.lost_entries++;
        flushing = true;
        primed_next = false;
      } else if (primed && entries[reads.size()].missing != 0) {
        Entry& head = entries[reads.size()];
        if (!head.slipped) run.slips.push_back(SlipRecord{time, 0});
        head.slipped = true;
        head.missing--;
      } else if (primed) {
        run.delivered[time] = entries[reads.size()].index;
        if (run.first_pop == 0) run.first_pop = time;
        reads.push_back(cycle + 1);
      }
      overflow = false;
    }

    // The watch arms in the cycle after a move seen while the band is primed.
    armed = primed_next && (armed || (moved && primed));
    if (!armed) {
      quiet = 0;
      pending = 0;
      lost = false;
      stop_slipped = false;
    }
    run.most_missing = std::max(run.most_missing, pending);
    primed = primed_next;
  }
  run.entries_read = reads.size();
  return run;
}

Delivery delivery_of(const FifoRun& run) {
  Delivery delivery;
  const int64_t none = std::numeric_limits<int64_t>::min();
  int64_t shift = none;
  uint64_t hole = 0;
  bool in_hole = false;
  for (uint64_t time = 0; time < run.delivered.size(); time++) {
    const int64_t index = run.delivered[time];
    if (index < 0) {
      if (!in_hole) hole = time;
      in_hole = true;
      continue;
    }
    if (in_hole) delivery.holes.emplace_back(hole, time);
    in_hole = false;
    if (static_cast<int64_t>(time) - index != shift) {
      shift = static_cast<int64_t>(time) - index;
      delivery.segments.push_back(Delivery::Segment{time, static_cast<uint64_t>(shift)});
    }
  }
  if (in_hole) delivery.holes.emplace_back(hole, run.delivered.size());
  return delivery;
}

}  // namespace mls
