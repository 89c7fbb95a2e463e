#include "model_frontend.h"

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

}  // namespace mls
