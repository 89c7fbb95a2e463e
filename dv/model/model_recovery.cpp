#include <algorithm>

#include "mls_model.h"

namespace mls {

// BUMP-JUMP
int BumpJump::update(int64_t very_early, int64_t prompt, int64_t very_late, unsigned limit) {
  const unsigned early_next = very_early > prompt ? std::min(early + 1, 255u) : (early == 0 ? 0 : early - 1);
  const unsigned late_next = very_late > prompt ? std::min(late + 1, 255u) : (late == 0 ? 0 : late - 1);
  if (early_next >= limit || late_next >= limit) {
    const int step = early_next >= late_next ? 8 : -8;
    clear();
    return step;
  }
  early = early_next;
  late = late_next;
  return 0;
}

// CODE STEP IN THE LANE
// A step across the code boundary moves the epoch and the secondary index with the chip.
void apply_code_step(ChannelState& phase, int sixteenths, const ChannelConfig& config) {
  const int64_t period = config.signal == 1 ? 2 * int64_t{config.code_len} : config.code_len;
  int64_t total = (int64_t{phase.chip} << 32 | phase.code_frac) + (int64_t{sixteenths} << 28);
  int epochs = 0;
  if (total < 0) {
    total += period << 32;
    epochs = -1;
  } else if (total >= period << 32) {
    total -= period << 32;
    epochs = 1;
  }
  phase.chip = static_cast<uint32_t>(total >> 32);
  phase.code_frac = static_cast<uint32_t>(total);
  phase.epoch = (phase.epoch + static_cast<uint32_t>(epochs)) & 0xFFFFu;
  if (config.sec_len != 0) phase.sec_index = (phase.sec_index + config.sec_len + epochs) % config.sec_len;
}

}  // namespace mls
