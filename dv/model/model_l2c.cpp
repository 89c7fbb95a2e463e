#include "mls_model.h"

namespace mls {

// LFSR POSITIONS
// The state at a position is found by stepping from the initial state with the reload, so the
// model never shares the jump arithmetic of the block.
uint32_t lfsr_state_at(uint32_t taps, uint32_t init, uint32_t length, uint64_t position) {
  Lfsr lfsr;
  lfsr.taps = taps;
  lfsr.init = init;
  lfsr.length = length;
  lfsr.reset();
  const uint64_t steps = length != 0 ? position % length : position;
  for (uint64_t k = 0; k < steps; k++) lfsr.step();
  return lfsr.state;
}

int64_t floor_div(int64_t value, int64_t divisor) {
  const int64_t quotient = value / divisor;
  return (value % divisor != 0 && (value < 0) != (divisor < 0)) ? quotient - 1 : quotient;
}

namespace {

uint32_t period_of(const ChannelConfig& config) { return config.signal == 1 ? 2 * config.code_len : config.code_len; }

uint32_t cl_modulus(const ChannelConfig& config) { return config.cl_len != 0 ? config.cl_len : config.code_len; }

uint32_t wrap_count(int64_t count, uint32_t modulus) {
  const int64_t wrapped = count % static_cast<int64_t>(modulus);
  return static_cast<uint32_t>(wrapped < 0 ? wrapped + modulus : wrapped);
}

}  // namespace

// CODE NCO
void advance_code(ChannelState& phase, const ChannelConfig& config, bool& carried) {
  const uint64_t code = uint64_t{phase.code_frac} + phase.code_rate;
  phase.code_frac = static_cast<uint32_t>(code);
  carried = (code >> 32) != 0;
  if (!carried) return;
  phase.chip++;
  if (phase.chip == period_of(config)) {
    phase.chip = 0;
    phase.epoch = (phase.epoch + 1) & 0xFFFFu;
    if (config.sec_len != 0) phase.sec_index = (phase.sec_index + 1) % config.sec_len;
  }
  if (config.signal == 1 && phase.chip % 2 == 0) {
    phase.cl_count = wrap_count(int64_t{phase.cl_count} + 1, cl_modulus(config));
    phase.cl_history = true;
  }
}

// CODE STEP
// The CL position follows the CM chips the step crosses. A step that leaves the CM chip places
// the CL generator anew, so the chip before it is unknown again.
void apply_code_step(ChannelState& phase, const ChannelConfig& config, int sixteenths) {
  const int64_t period = period_of(config);
  const int64_t total = (int64_t{phase.chip} << 32 | phase.code_frac) + int64_t{sixteenths} * (int64_t{1} << 28);
  const int64_t target = floor_div(total, int64_t{1} << 32);
  const int64_t epochs = floor_div(target, period);
  phase.code_frac = static_cast<uint32_t>(total);
  if (config.signal == 1) {
    const int64_t crossed = floor_div(target, 2) - floor_div(phase.chip, 2);
    phase.cl_count = wrap_count(int64_t{phase.cl_count} + crossed, cl_modulus(config));
    if (crossed != 0) phase.cl_history = false;
  }
  phase.chip = static_cast<uint32_t>(target - epochs * period);
  phase.epoch = static_cast<uint32_t>((int64_t{phase.epoch} + epochs) & 0xFFFF);
  if (config.sec_len != 0) {
    phase.sec_index = wrap_count(int64_t{phase.sec_index} + epochs, config.sec_len);
  }
}

// GENERATOR STATES OF A LOAD
void fill_generator_states(ChannelState& phase, const ChannelConfig& config) {
  if (config.signal != 1) return;
  phase.cm_state = lfsr_state_at(config.cm_taps, config.cm_init, config.code_len, phase.chip / 2);
  phase.cl_state = lfsr_state_at(config.cl_taps, config.cl_init, config.cl_len, phase.cl_count);
}

// L2C REPLICA
int LaneChannel::composite_value(const ChannelState& at, int sixteenths, bool want_cl) const {
  const int64_t total = (int64_t{at.chip} << 32 | at.code_frac) + int64_t{sixteenths} * (int64_t{1} << 28);
  const int64_t target = floor_div(total, int64_t{1} << 32);
  const int64_t period = period_of(config_);
  const int64_t chip = target - floor_div(target, period) * period;
  if (!want_cl) {
    if (chip % 2 == 1) return 0;
    return cm_.at(static_cast<size_t>(chip / 2)) ? -1 : 1;
  }
  if (chip % 2 == 0) return 0;
  const int64_t crossed = floor_div(target, 2) - floor_div(at.chip, 2);
  if (crossed < 0 && !at.cl_history) return 0;
  const uint32_t index = wrap_count(int64_t{at.cl_count} + crossed, static_cast<uint32_t>(cl_.size()));
  return cl_.at(index) ? -1 : 1;
}

}  // namespace mls
