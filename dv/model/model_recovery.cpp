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

// SECONDARY-CODE MATCH
SyncMatch match_secondary(uint32_t window, unsigned last_index, const std::vector<uint8_t>& table, unsigned length,
                          unsigned limit) {
  SyncMatch result;
  unsigned candidates = 0;
  for (unsigned offset = 0; offset < length; offset++) {
    unsigned mismatches = 0;
    for (unsigned i = 0; i < 32; i++) {
      const unsigned bit = (offset + i) % length;
      const unsigned expected = bit < table.size() ? table[bit] : 0u;
      mismatches += ((window >> i) & 1u) != expected;
    }
    for (int inverted = 0; inverted < 2; inverted++) {
      const unsigned count = inverted ? 32 - mismatches : mismatches;
      if (count > limit) continue;
      candidates++;
      result.offset = offset;
      result.inverted = inverted != 0;
      result.mismatches = count;
    }
  }
  result.unique = candidates == 1;
  result.shift = (result.offset + 32 + length - last_index % length) % length;
  return result;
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

namespace mls {

namespace {

constexpr unsigned kCells = 8;
constexpr unsigned kEventReacqDone = 0x09;
constexpr int64_t kCellLimit = (int64_t{1} << 27) - 1;

struct CodePoint {
  uint32_t chip = 0;
  uint32_t frac = 0;
  uint32_t epoch = 0;
};

// Code phase of the estimate at a sample and an offset in sixteenths of a chip.
CodePoint code_at(const ReacqRequest& request, uint32_t period, uint64_t time, int sixteenths) {
  const ChannelState& e = request.phase;
  const __int128 elapsed = static_cast<__int128>(time) - static_cast<__int128>(request.sample);
  const __int128 q = ((static_cast<__int128>(e.epoch) * period + e.chip) << 32) + e.code_frac +
                     static_cast<__int128>(e.code_rate) * elapsed + (static_cast<__int128>(sixteenths) << 28);
  const __int128 chips = q >> 32;
  CodePoint point;
  point.frac = static_cast<uint32_t>(q & 0xFFFFFFFF);
  point.chip = static_cast<uint32_t>(chips % period);
  point.epoch = static_cast<uint32_t>((chips / period) & 0xFFFF);
  return point;
}

uint64_t carrier_at(const ReacqRequest& request, uint32_t rate, uint64_t time) {
  const int64_t elapsed = static_cast<int64_t>(time - request.sample);
  const uint64_t start = static_cast<uint64_t>(static_cast<uint32_t>(request.phase.carr_cycles)) << 32 | request.phase.carr_frac;
  return start + static_cast<uint64_t>(int64_t{static_cast<int32_t>(rate)} * elapsed);
}

uint64_t low32(int64_t value) { return static_cast<uint64_t>(value) & 0xFFFFFFFFull; }

}  // namespace

// REACQUISITION TASK
ReacqOutcome run_reacq(const ReacqRequest& request, const ReacqSettings& settings, const ChannelConfig& config,
                       const ChannelCode& code, uint64_t tmboc_mask, uint64_t first_dwell, const SampleSource& source) {
  ReacqOutcome outcome;
  const uint32_t period = config.code_len;
  const uint32_t length = config.signal == 2 ? settings.dwell_e1 : settings.dwell;
  const uint32_t rate = request.phase.code_rate;
  auto bin_rate = [&](int step) { return request.phase.carr_rate + static_cast<uint32_t>(step) * settings.step; };
  outcome.event[0] = 0x03 | uint64_t{request.channel} << 8 | uint64_t{kEventReacqDone} << 16;

  // BAD SETTINGS
  if (settings.m == 0 || settings.m > settings.n || length < 16 || rate == 0) {
    outcome.event[0] |= uint64_t{4} << 32;
    outcome.event[1] = request.sample;
    return outcome;
  }

  // ROUNDS
  PilotStageSetup setup = reacq_setup(request, settings, config);
  setup.start = first_dwell;
  setup.dwell = length;
  const PilotStageResult rounds =
      pilot_stage(setup, code, tmboc_mask, [&](uint64_t time) { return source.at(time); });
  const int last_step = rounds.bin_step;
  const unsigned last_cell = rounds.cell;

  // EVENT
  outcome.end = rounds.end;
  const uint64_t flags = uint64_t{rounds.confirmed} | uint64_t{last_step == -1} << 3 | uint64_t{last_step == 1} << 7;
  outcome.event[0] |= flags << 32;
  outcome.event[1] = first_dwell;
  const uint64_t arg0 = rounds.rounds | rounds.detections << 4 | rounds.bad_rounds << 8 | uint64_t{last_cell} << 12;
  outcome.event[2] = arg0 | uint64_t{rounds.detection_mask | rounds.bad_mask} << 32;
  outcome.event[3] = low32(rounds.acc_i) | low32(rounds.acc_q) << 32;
  if (!rounds.confirmed) return outcome;
  const uint64_t time = rounds.end + 1;
  LaneChannel replica(config, code, tmboc_mask, 28);
  std::array<ChannelState, kCells> cells{};

  // FINE DWELL START
  const uint32_t carrier_rate = bin_rate(last_step);
  uint64_t fine_start = time + settings.start_lead;
  for (;; fine_start++) {
    const CodePoint point = code_at(request, period, fine_start, 0);
    if ((uint64_t{point.chip} << 32 | point.frac) < rate) break;
  }

  // FINE CELLS A SIXTEENTH OF A CHIP APART AROUND THE BEST CELL
  const int coarse = 4 * (static_cast<int>(last_cell) - 4);
  for (unsigned k = 0; k < kCells; k++) {
    const CodePoint point = code_at(request, period, fine_start, coarse + static_cast<int>(k) - 4);
    cells[k] = ChannelState{};
    cells[k].chip = point.chip;
    cells[k].code_frac = point.frac;
  }
  uint32_t carrier = static_cast<uint32_t>(carrier_at(request, carrier_rate, fine_start));
  std::array<int64_t, kCells> fine_i{};
  std::array<int64_t, kCells> fine_q{};
  for (uint64_t t = fine_start; t < fine_start + length; t++) {
    const Sample sample = source.at(t);
    if (!sample.bad) {
      int64_t wiped_i = 0;
      int64_t wiped_q = 0;
      wipe(sample, carrier, wiped_i, wiped_q);
      for (unsigned k = 0; k < kCells; k++) {
        const int value = replica.arm_value(2, cells[k]);
        fine_i[k] = std::clamp(fine_i[k] + value * wiped_i, -kCellLimit, kCellLimit);
        fine_q[k] = std::clamp(fine_q[k] + value * wiped_q, -kCellLimit, kCellLimit);
      }
    }
    carrier += carrier_rate;
    for (ChannelState& cell : cells) {
      const uint64_t advanced = uint64_t{cell.code_frac} + rate;
      cell.code_frac = static_cast<uint32_t>(advanced);
      if (advanced >> 32) cell.chip = cell.chip + 1 == period ? 0 : cell.chip + 1;
    }
  }
  // On a coarse sample grid several cells share the largest power, and the load takes the
  // middle of the lowest and highest of them.
  std::array<uint64_t, kCells> fine_power{};
  uint64_t largest = 0;
  for (unsigned k = 0; k < kCells; k++) {
    fine_power[k] = static_cast<uint64_t>(fine_i[k] * fine_i[k] + fine_q[k] * fine_q[k]);
    largest = std::max(largest, fine_power[k]);
  }
  unsigned lowest = kCells;
  unsigned highest = 0;
  for (unsigned k = 0; k < kCells; k++) {
    if (fine_power[k] != largest) continue;
    lowest = std::min(lowest, k);
    highest = k;
  }
  const unsigned fine_cell = (lowest + highest + 1) / 2;
  outcome.fine_start = fine_start;
  outcome.fine_cell = fine_cell;
  outcome.offset = coarse + static_cast<int>(fine_cell) - 4;
  outcome.end = fine_start + length - 1;
  outcome.event[2] |= uint64_t{fine_cell} << 16;

  // STATE LOAD AT THE APPLY SAMPLE
  outcome.found = true;
  outcome.apply = fine_start + length - 1 + settings.update_delay;
  const CodePoint point = code_at(request, period, outcome.apply, outcome.offset);
  const uint64_t phase = carrier_at(request, carrier_rate, outcome.apply);
  outcome.load.chip = point.chip;
  outcome.load.code_frac = point.frac;
  outcome.load.epoch = point.epoch;
  outcome.load.carr_cycles = static_cast<int32_t>(phase >> 32);
  outcome.load.carr_frac = static_cast<uint32_t>(phase);
  outcome.load.carr_rate = carrier_rate;
  outcome.load.code_rate = rate;
  return outcome;
}

}  // namespace mls
