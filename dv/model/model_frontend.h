#pragma once

#include <array>
#include <cstdint>
#include <deque>

#include "mls_model.h"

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

}  // namespace mls
