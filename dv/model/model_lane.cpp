#include <algorithm>

#include "mls_model.h"

namespace mls {

namespace {

// ARM OFFSETS
enum Arm : unsigned { kVeryEarly = 0, kEarly, kPrompt, kLate, kVeryLate, kData, kArms };

void offset_phase(uint32_t& chip, uint32_t& frac, int sixteenths, uint32_t period) {
  const int64_t total = (static_cast<int64_t>(chip) << 32 | frac) + (static_cast<int64_t>(sixteenths) << 28);
  const int64_t span = static_cast<int64_t>(period) << 32;
  const int64_t wrapped = ((total % span) + span) % span;
  chip = static_cast<uint32_t>(wrapped >> 32);
  frac = static_cast<uint32_t>(wrapped);
}

}  // namespace

LaneChannel::LaneChannel(const ChannelConfig& config, const ChannelCode& code, uint64_t tmboc_mask,
                         unsigned acc_width)
    : config_(config), code_(code), tmboc_mask_(tmboc_mask), acc_width_(acc_width) {
  if (config_.signal == 1) {
    cm_ = lfsr_sequence(config_.cm_taps, config_.cm_init, config_.code_len, config_.code_len);
    const uint32_t cl_chips = config_.cl_len != 0 ? config_.cl_len : config_.code_len;
    cl_ = lfsr_sequence(config_.cl_taps, config_.cl_init, config_.cl_len, cl_chips);
  }
}

uint32_t LaneChannel::period() const { return config_.signal == 1 ? 2 * config_.code_len : config_.code_len; }

void LaneChannel::load(const ChannelState& state) {
  state_ = state;
  dump_ = Dump{};
  boundary_chips_ = config_.dump_chips != 0 ? state_.chip % config_.dump_chips : 0;
}

int LaneChannel::pilot_value(uint32_t chip, uint32_t frac) const {
  const int bit = code_.pilot.at(chip) ? -1 : 1;
  int subcarrier = frac < 0x80000000u ? 1 : -1;
  if ((tmboc_mask_ >> (chip % 33)) & 1u) {
    const uint32_t twelfths = ((frac >> 16) * 12u) >> 16;
    subcarrier = (twelfths % 2 == 0) ? 1 : -1;
  }
  return bit * subcarrier;
}

int LaneChannel::arm_sixteenths(unsigned arm) const {
  static const int kSign[] = {1, 1, 0, -1, -1, 0};
  return kSign[arm] * static_cast<int>(arm == kVeryEarly || arm == kVeryLate ? config_.arm_s2 : config_.arm_s1);
}

uint32_t LaneChannel::arm_chip(unsigned arm, const ChannelState& at) const {
  uint32_t chip = at.chip;
  uint32_t frac = at.code_frac;
  offset_phase(chip, frac, arm_sixteenths(arm), period());
  return chip;
}

// E1 REPLICA
// Levels of +-1 and +-2 from the BOC(1,1) and BOC(6,1) signs. The pilot carries the signal's
// minus sign. At inverted polarity the data arm is inverted with the pilot, so that E1B
// symbols keep their true sign.
int LaneChannel::e1_value(unsigned arm, uint32_t chip, uint32_t frac, const ChannelState& at) const {
  const int boc11 = frac < 0x80000000u ? 1 : -1;
  const uint32_t twelfths = ((frac >> 16) * 12u) >> 16;
  const int boc61 = twelfths % 2 == 0 ? 1 : -1;
  const bool inverted = at.sync && at.sec_invert;
  if (arm == kData) {
    const int bit = code_.data.at(chip) ? -1 : 1;
    const int value = bit * boc11 * (boc61 == boc11 ? 2 : 1);
    return inverted ? -value : value;
  }
  const int bit = code_.pilot.at(chip) ? -1 : 1;
  int value = -bit * boc11 * (boc61 == boc11 ? 1 : 2);
  if (at.sync && config_.sec_len != 0) {
    const int secondary = code_.secondary.at(at.sec_index % config_.sec_len) ? -1 : 1;
    value *= inverted ? -secondary : secondary;
  }
  return value;
}

int LaneChannel::arm_value(unsigned arm, const ChannelState& at) const {
  const int sixteenths = arm_sixteenths(arm);
  if (config_.signal == 1) return composite_value(at, sixteenths, arm != kData);
  uint32_t chip = at.chip;
  uint32_t frac = at.code_frac;
  offset_phase(chip, frac, sixteenths, period());
  if (config_.signal == 2) return e1_value(arm, chip, frac, at);
  if (arm == kData) {
    const int bit = code_.data.at(chip) ? -1 : 1;
    return bit * (frac < 0x80000000u ? 1 : -1);
  }
  int value = pilot_value(chip, frac);
  if (at.sync && config_.sec_len != 0) {
    const int secondary = code_.secondary.at(at.sec_index % config_.sec_len) ? -1 : 1;
    value *= at.sec_invert ? -secondary : secondary;
  }
  return value;
}

void LaneChannel::accumulate(unsigned index, int64_t value) {
  const int64_t largest = (int64_t{1} << (acc_width_ - 1)) - 1;
  const int64_t smallest = -(int64_t{1} << (acc_width_ - 1));
  int64_t sum = dump_.acc[index] + value;
  if (sum > largest || sum < smallest) dump_.saturated = true;
  dump_.acc[index] = std::clamp(sum, smallest, largest);
}

std::optional<Dump> LaneChannel::process(const Sample& sample, uint64_t time) {
  // WIPE AND ACCUMULATE
  if (sample.bad) {
    dump_.bad = true;
    dump_.fe_fault = true;
  } else {
    int64_t wiped_i = 0;
    int64_t wiped_q = 0;
    wipe(sample, state_.carr_frac, wiped_i, wiped_q);
    for (unsigned arm = 0; arm < kArms; arm++) {
      const int value = arm_value(arm, state_);
      accumulate(arm, wiped_i * value);
      accumulate(arm + kArms, wiped_q * value);
    }
  }

  // ADVANCE
  const uint64_t carrier = (static_cast<uint64_t>(static_cast<uint32_t>(state_.carr_cycles)) << 32 | state_.carr_frac) +
                           static_cast<uint64_t>(static_cast<int64_t>(static_cast<int32_t>(state_.carr_rate)));
  state_.carr_cycles = static_cast<int32_t>(carrier >> 32);
  state_.carr_frac = static_cast<uint32_t>(carrier);
  bool carried = false;
  advance_code(state_, config_, carried);

  // DUMP BOUNDARY
  // A length that does not divide the code period is counted on across the epoch boundary
  const unsigned length = config_.dump_chips;
  if (!carried || length == 0) return std::nullopt;
  if (period() % length != 0) {
    if (++boundary_chips_ < length) return std::nullopt;
    boundary_chips_ = 0;
  } else if (state_.chip % length != 0) {
    return std::nullopt;
  }
  Dump done = dump_;
  done.sample = time;
  done.chip = state_.chip;
  done.epoch = state_.epoch;
  dump_ = Dump{};
  return done;
}

}  // namespace mls
