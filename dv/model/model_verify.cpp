#include <algorithm>

#include "mls_model.h"

namespace mls {

namespace {

constexpr unsigned kCells = 8;
constexpr int64_t kCellLimit = (int64_t{1} << 27) - 1;
constexpr unsigned kEventConfirm = 0x02;
constexpr unsigned kEventReacqDone = 0x09;
constexpr unsigned kEventParity = 0x0A;
constexpr uint32_t kCodeFault = 1u << 15;

uint64_t low32(int64_t value) { return static_cast<uint64_t>(value) & 0xFFFFFFFFull; }

}  // namespace

// PILOT STAGE
unsigned __int128 PilotStageSetup::phase(uint64_t time, int sixteenths) const {
  const __int128 elapsed = static_cast<__int128>(time) - static_cast<__int128>(reference);
  return static_cast<unsigned __int128>(static_cast<__int128>(base) + static_cast<__int128>(code_rate) * elapsed +
                                        (static_cast<__int128>(sixteenths) << 28));
}

uint64_t PilotStageSetup::carrier_at(uint32_t rate, uint64_t time) const {
  const int64_t elapsed = static_cast<int64_t>(time - reference);
  return carrier + static_cast<uint64_t>(int64_t{static_cast<int32_t>(rate)} * elapsed);
}

ChannelState PilotStageSetup::state_at(uint64_t time, int sixteenths, uint32_t rate) const {
  const unsigned __int128 q = phase(time, sixteenths);
  const unsigned __int128 chips = q >> 32;
  const uint64_t carrier_phase = carrier_at(rate, time);
  ChannelState state;
  state.code_frac = static_cast<uint32_t>(q);
  state.chip = static_cast<uint32_t>(chips % config.code_len);
  state.epoch = static_cast<uint32_t>((chips / config.code_len) & 0xFFFFu);
  state.carr_cycles = static_cast<int32_t>(carrier_phase >> 32);
  state.carr_frac = static_cast<uint32_t>(carrier_phase);
  state.carr_rate = rate;
  state.code_rate = code_rate;
  return state;
}

int PilotStageSetup::offset(unsigned cell) const { return cell_step * (static_cast<int>(cell) - 4); }

int e1_pilot_value(bool code_bit, uint32_t frac) {
  const bool boc11_neg = (frac >> 31) != 0;
  const uint32_t twelfths = ((frac >> 16) * 12u) >> 16;
  const bool boc61_neg = twelfths % 2 != 0;
  const int magnitude = boc11_neg != boc61_neg ? 2 : 1;
  return (code_bit != boc11_neg ? 1 : -1) * magnitude;
}

PilotStageResult pilot_stage(const PilotStageSetup& setup, const ChannelCode& code, uint64_t tmboc_mask,
                             const std::function<Sample(uint64_t)>& sample_at) {
  PilotStageResult result;
  const uint32_t period = setup.config.code_len;
  const bool e1 = setup.e1;
  // E1 threshold, 5/2 of t rounded down
  const unsigned threshold = e1 ? 2 * setup.threshold + setup.threshold / 2 : setup.threshold;
  LaneChannel replica(e1 ? ChannelConfig{} : setup.config, code, tmboc_mask, 28);

  // CELLS AT T_0
  std::array<ChannelState, kCells> cells{};
  for (unsigned k = 0; k < kCells; k++) {
    const ChannelState state = setup.state_at(setup.start, setup.offset(k), setup.rates[0]);
    cells[k].chip = state.chip;
    cells[k].code_frac = state.code_frac;
  }
  uint32_t carrier = static_cast<uint32_t>(setup.carrier_at(setup.rates[0], setup.start));

  // ROUNDS OF THREE DWELLS
  const unsigned rounds = std::max(1u, setup.confirm_n);
  uint64_t time = setup.start;
  while (result.rounds < rounds) {
    uint64_t best_power = 0;
    bool best_passes = false;
    bool round_bad = false;
    for (unsigned dwell = 0; dwell < 3; dwell++) {
      const uint32_t rate = setup.rates[dwell];
      std::array<int64_t, kCells> acc_i{};
      std::array<int64_t, kCells> acc_q{};
      uint64_t energy = 0;
      bool bad = false;
      for (uint32_t n = 0; n < setup.dwell; n++, time++) {
        const Sample sample = sample_at(time);
        if (sample.bad) {
          bad = true;
        } else {
          energy += static_cast<uint64_t>(sample.i * sample.i + sample.q * sample.q);
          int64_t wiped_i = 0;
          int64_t wiped_q = 0;
          wipe(sample, carrier, wiped_i, wiped_q);
          for (unsigned k = 0; k < kCells; k++) {
            const int value =
                e1 ? e1_pilot_value(code.pilot.at(cells[k].chip) != 0, cells[k].code_frac) : replica.arm_value(2, cells[k]);
            acc_i[k] = std::clamp(acc_i[k] + value * wiped_i, -kCellLimit, kCellLimit);
            acc_q[k] = std::clamp(acc_q[k] + value * wiped_q, -kCellLimit, kCellLimit);
          }
        }
        carrier += rate;
        for (ChannelState& cell : cells) {
          const uint64_t advanced = uint64_t{cell.code_frac} + setup.code_rate;
          cell.code_frac = static_cast<uint32_t>(advanced);
          if (advanced >> 32) cell.chip = cell.chip + 1 == period ? 0 : cell.chip + 1;
        }
      }

      // DWELL DECISION
      unsigned strongest = 0;
      uint64_t power = 0;
      for (unsigned k = 0; k < kCells; k++) {
        const uint64_t cell_power = static_cast<uint64_t>(acc_i[k] * acc_i[k] + acc_q[k] * acc_q[k]);
        if (cell_power > power) {
          power = cell_power;
          strongest = k;
        }
      }
      const bool passes = static_cast<unsigned __int128>(16) * power >=
                          static_cast<unsigned __int128>(225) * threshold * energy;
      round_bad = round_bad || bad;
      if (dwell == 0 || power > best_power) {
        best_power = power;
        best_passes = passes;
        result.bin_step = static_cast<int>(dwell) - 1;
        result.cell = strongest;
        result.acc_i = acc_i[strongest];
        result.acc_q = acc_q[strongest];
      }
    }

    // ROUND DECISION
    if (best_passes && !round_bad) {
      result.detection_mask |= 1u << result.rounds;
      result.detections++;
    }
    if (round_bad) {
      result.bad_mask |= 1u << (16 + result.rounds);
      result.bad_rounds++;
    }
    result.rounds++;
    if (result.detections >= setup.confirm_m) {
      result.confirmed = setup.confirm_m != 0;
      break;
    }
    if (result.detections + (rounds - result.rounds) < setup.confirm_m) break;
  }
  result.end = time - 1;
  if (!result.confirmed) return result;

  // STATE LOAD
  result.apply = setup.start + uint64_t{3} * result.rounds * setup.dwell - 1 + setup.update_delay;
  result.load = setup.state_at(result.apply, setup.offset(result.cell), setup.rates[result.bin_step + 1]);
  return result;
}

// CONFIRMATION OF A PILOT CANDIDATE
PilotStageSetup confirm_setup(const AcqJob& job, const ChannelConfig& config, unsigned points, uint64_t capture_start,
                              unsigned code_point, int bin, uint32_t half_bin_word) {
  PilotStageSetup setup;
  setup.config = config;
  setup.reference = capture_start;
  setup.base = code_point_phase(job.signal, code_point, config.code_len, points);
  setup.code_rate = job.code_rate;
  for (int s = -1; s <= 1; s++) {
    const __int128 product = static_cast<__int128>(bin + s) * static_cast<__int128>(job.step);
    const __int128 shift = product >> __builtin_ctz(points);
    setup.rates[s + 1] = job.carr_word + (job.half_bin ? half_bin_word : 0u) + static_cast<uint32_t>(shift);
  }
  setup.cell_step = 1;
  setup.e1 = job.signal == kJobE1c;
  setup.dwell = setup.e1 ? job.dwell / 2 : job.dwell;
  setup.confirm_m = job.confirm_m;
  setup.confirm_n = job.confirm_n;
  setup.threshold = job.confirm_thr;
  return setup;
}

EventRecord confirm_event(const AcqJob& job, unsigned rank, unsigned code_point, const PilotStageResult& result,
                          uint64_t start) {
  const uint64_t flags = uint64_t{result.confirmed} | uint64_t{result.bin_step == -1} << 3 | uint64_t{rank} << 4 |
                         uint64_t{result.bin_step == 1} << 7;
  const uint64_t arg0 = result.rounds | result.detections << 4 | result.bad_rounds << 8 | result.cell << 12 |
                        uint64_t{code_point & 0xFFFFu} << 16;
  EventRecord event{};
  event[0] = 0x03 | uint64_t{job.channel} << 8 | uint64_t{kEventConfirm} << 16 | uint64_t{job.id & 0xFFu} << 24 | flags << 32;
  event[1] = start;
  event[2] = arg0 | uint64_t{result.detection_mask | result.bad_mask} << 32;
  event[3] = low32(result.acc_i) | low32(result.acc_q) << 32;
  return event;
}

// REACQUISITION AROUND AN ESTIMATE
PilotStageSetup reacq_setup(const ReacqRequest& request, const ReacqSettings& settings, const ChannelConfig& config) {
  const ChannelState& e = request.phase;
  PilotStageSetup setup;
  setup.config = config;
  setup.reference = request.sample;
  setup.base = ((static_cast<unsigned __int128>(e.epoch) * config.code_len + e.chip) << 32) + e.code_frac;
  setup.carrier = static_cast<uint64_t>(static_cast<uint32_t>(e.carr_cycles)) << 32 | e.carr_frac;
  setup.code_rate = e.code_rate;
  for (int s = -1; s <= 1; s++) setup.rates[s + 1] = e.carr_rate + static_cast<uint32_t>(s) * settings.step;
  setup.cell_step = 4;
  setup.e1 = config.signal == kSignalE1;
  setup.dwell = settings.dwell;
  setup.confirm_m = settings.m;
  setup.confirm_n = settings.n;
  setup.threshold = settings.threshold;
  setup.update_delay = settings.update_delay;
  return setup;
}

// PARITY OF VERIFICATION READS
// The start words are the word of the centre chip at T_0 and its two neighbours. Dwell words
// are read before the first cell that needs them reaches them, so the latest read of a word is
// the first sample of the attempt at which a cell holds one of its chips.
WordRead first_read(const PilotStageSetup& setup, uint64_t start, uint64_t end, unsigned word) {
  const uint32_t words = (setup.config.code_len + 31) / 32;
  const uint32_t centre = static_cast<uint32_t>((setup.phase(start, 0) >> 32) % setup.config.code_len) / 32;
  WordRead read;
  if (word == centre || word == (centre + 1) % words || (word + 1) % words == centre) {
    read.read = true;
    read.start_word = true;
    read.latest = start;
    return read;
  }
  const int lowest = setup.offset(0);
  const int highest = setup.offset(kCells - 1);
  for (uint64_t time = start; time <= end; time++) {
    for (const int sixteenths : {lowest, highest}) {
      const uint32_t chip = static_cast<uint32_t>((setup.phase(time, sixteenths) >> 32) % setup.config.code_len);
      if (chip / 32 != word) continue;
      read.read = true;
      read.latest = time;
      return read;
    }
  }
  return read;
}

uint64_t period_start(const PilotStageSetup& setup, uint64_t from) {
  const unsigned __int128 span = static_cast<unsigned __int128>(setup.config.code_len) << 32;
  for (uint64_t time = from;; time++) {
    if (setup.phase(time, 0) % span < setup.code_rate) return time;
  }
}

EventRecord verify_parity_event(unsigned channel, uint64_t sample, unsigned word) {
  EventRecord event{};
  event[0] = 0x03 | uint64_t{channel} << 8 | uint64_t{kEventParity} << 16;
  event[1] = sample;
  event[2] = 1 | uint64_t{word} << 32;
  return event;
}

EventRecord code_fault_confirm(const AcqJob& job, unsigned rank, unsigned code_point, uint64_t sample) {
  EventRecord event{};
  event[0] = 0x03 | uint64_t{job.channel} << 8 | uint64_t{kEventConfirm} << 16 | uint64_t{job.id & 0xFFu} << 24 |
             uint64_t{rank} << 36;
  event[1] = sample;
  event[2] = kCodeFault | uint64_t{code_point & 0xFFFFu} << 16;
  return event;
}

EventRecord code_fault_reacq(unsigned channel, uint64_t sample) {
  EventRecord event{};
  event[0] = 0x03 | uint64_t{channel} << 8 | uint64_t{kEventReacqDone} << 16;
  event[1] = sample;
  event[2] = kCodeFault;
  return event;
}

}  // namespace mls
