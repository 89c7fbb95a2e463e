#include <algorithm>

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
// The CL position follows the CM chips the step crosses. Every step on L2C places the
// generators anew, so the CL chip before the current one is unknown again.
void apply_l2c_step(ChannelState& phase, const ChannelConfig& config, int sixteenths) {
  const int64_t period = period_of(config);
  const int64_t total = (int64_t{phase.chip} << 32 | phase.code_frac) + int64_t{sixteenths} * (int64_t{1} << 28);
  const int64_t target = floor_div(total, int64_t{1} << 32);
  const int64_t epochs = floor_div(target, period);
  phase.code_frac = static_cast<uint32_t>(total);
  if (config.signal == 1) {
    const int64_t crossed = floor_div(target, 2) - floor_div(phase.chip, 2);
    phase.cl_count = wrap_count(int64_t{phase.cl_count} + crossed, cl_modulus(config));
    phase.cl_history = false;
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

namespace mls {

// VERIFICATION CL STAGE
uint32_t cl_candidate(unsigned dwell, unsigned cell) {
  const unsigned candidate = 8 * (dwell % 10) + cell;
  return candidate >= 75 ? candidate - 75 : candidate;
}

ClStageResult cl_stage(const ClStageSetup& setup, const std::function<Sample(uint64_t)>& sample_at) {
  const ChannelConfig& config = setup.config;
  const int64_t period = 2 * int64_t{config.code_len};
  const std::vector<uint8_t> cl = lfsr_sequence(config.cl_taps, config.cl_init, config.cl_len, config.cl_len);
  auto total_chips = [&](uint64_t time) {
    const __int128 q = static_cast<__int128>(setup.base) + static_cast<__int128>(setup.code_rate) * (time - setup.reference) +
                       static_cast<__int128>(setup.offset) * (int64_t{1} << 28);
    return static_cast<int64_t>(q >> 32);
  };
  auto epoch_of = [&](int64_t chips) { return static_cast<uint32_t>((chips / period) & 0xFFFF); };
  const uint32_t start_epoch = epoch_of(total_chips(setup.start));
  const int64_t largest = (int64_t{1} << 27) - 1;

  ClStageResult result;
  const unsigned rounds = std::max(1u, setup.confirm_n);
  for (unsigned sweep = 0; sweep < rounds; sweep++) {
    bool bad_sweep = false;
    bool pass = false;
    uint64_t best_power = 0;
    unsigned best_cell = 0;
    unsigned best_dwell = 0;
    int64_t best_i = 0;
    int64_t best_q = 0;
    bool first = true;
    for (unsigned j = 10 * sweep; j < 10 * sweep + 10; j++) {
      const uint64_t first_sample = setup.start + uint64_t{j} * setup.dwell;
      const int64_t chips_j = total_chips(first_sample);
      const uint32_t chip_j = static_cast<uint32_t>(chips_j % period);
      const uint32_t periods = (epoch_of(chips_j) - start_epoch) & 0xFFFFu;
      std::array<int64_t, 8> position{};
      for (unsigned k = 0; k < 8; k++) {
        position[k] = int64_t{(cl_candidate(j, k) + periods) % 75} * config.code_len + chip_j / 2;
      }

      // DWELL
      std::array<int64_t, 8> acc_i{};
      std::array<int64_t, 8> acc_q{};
      uint64_t floor_sum = 0;
      bool bad = false;
      for (uint64_t time = first_sample; time < first_sample + setup.dwell; time++) {
        const Sample sample = sample_at(time);
        if (sample.bad) {
          bad = true;
          continue;
        }
        floor_sum += static_cast<uint64_t>(sample.i * sample.i + sample.q * sample.q);
        const int64_t chips = total_chips(time);
        if (chips % 2 == 0) continue;
        const int64_t carrier = static_cast<int64_t>(static_cast<int32_t>(setup.carr_rate)) * static_cast<int64_t>(time - setup.reference);
        int64_t wiped_i = 0;
        int64_t wiped_q = 0;
        wipe(sample, static_cast<uint32_t>(carrier), wiped_i, wiped_q);
        const int64_t moved = chips / 2 - chips_j / 2;
        for (unsigned k = 0; k < 8; k++) {
          const int value = cl[static_cast<size_t>((position[k] + moved) % config.cl_len)] ? -1 : 1;
          acc_i[k] = std::clamp(acc_i[k] + value * wiped_i, -largest, largest);
          acc_q[k] = std::clamp(acc_q[k] + value * wiped_q, -largest, largest);
        }
      }

      // DWELL DECISION
      unsigned cell = 0;
      uint64_t power = 0;
      std::array<uint64_t, 8> powers{};
      for (unsigned k = 0; k < 8; k++) {
        powers[k] = static_cast<uint64_t>(acc_i[k] * acc_i[k] + acc_q[k] * acc_q[k]);
        if (k == 0 || powers[k] > power) {
          power = powers[k];
          cell = k;
        }
      }
      result.powers.push_back(power);
      bad_sweep = bad_sweep || bad;
      if (first || power > best_power) {
        first = false;
        best_power = power;
        best_cell = cell;
        best_dwell = j;
        best_i = acc_i[cell];
        best_q = acc_q[cell];
        pass = static_cast<unsigned __int128>(16) * power >= static_cast<unsigned __int128>(225) * setup.threshold * floor_sum;
      }
    }

    // SWEEP DECISION
    result.sweeps = sweep + 1;
    if (pass && !bad_sweep) {
      result.detections++;
      result.detection_mask |= 1u << sweep;
    }
    if (bad_sweep) {
      result.bad_sweeps++;
      result.bad_mask |= 1u << (16 + sweep);
    }
    result.cell = best_cell;
    result.candidate = cl_candidate(best_dwell, best_cell);
    result.acc_i = best_i;
    result.acc_q = best_q;
    if (result.detections >= setup.confirm_m) {
      result.found = setup.confirm_m != 0;
      break;
    }
    if (result.detections + (rounds - result.sweeps) < setup.confirm_m) break;
  }
  if (!result.found) return result;

  // STATE LOAD
  result.apply = setup.start + uint64_t{10} * result.sweeps * setup.dwell - 1 + setup.update_delay;
  const __int128 q = static_cast<__int128>(setup.base) + static_cast<__int128>(setup.code_rate) * (result.apply - setup.reference) +
                     static_cast<__int128>(setup.offset) * (int64_t{1} << 28);
  const int64_t chips = static_cast<int64_t>(q >> 32);
  ChannelState& load = result.load;
  load.code_frac = static_cast<uint32_t>(q);
  load.chip = static_cast<uint32_t>(chips % period);
  load.epoch = epoch_of(chips);
  const int64_t carrier = static_cast<int64_t>(static_cast<int32_t>(setup.carr_rate)) * static_cast<int64_t>(result.apply - setup.reference);
  load.carr_cycles = static_cast<int32_t>(static_cast<uint64_t>(carrier) >> 32);
  load.carr_frac = static_cast<uint32_t>(carrier);
  load.carr_rate = setup.carr_rate;
  load.code_rate = setup.code_rate;
  const uint32_t periods = (load.epoch - start_epoch) & 0xFFFFu;
  load.cl_count = ((result.candidate + periods) % 75) * config.code_len + load.chip / 2;
  return result;
}

}  // namespace mls

namespace mls {

// VERIFICATION CM STAGE
// A CL job's replica carries CL position c0 at its sample 0. A code point of N / 2 or more lies
// before that sample, so its code period starts CODE_LEN CM chips before c0.
uint32_t cl_job_position(const CmStageSetup& setup, uint64_t cm_chip) {
  const ChannelConfig& config = setup.config;
  const int64_t back = 2 * uint64_t{setup.code_point} >= setup.points ? config.code_len : 0;
  return wrap_count(int64_t{setup.cl_chip} + static_cast<int64_t>(cm_chip % config.cl_len) - back, config.cl_len);
}

CmStageResult cm_stage(const CmStageSetup& setup, const std::function<Sample(uint64_t)>& sample_at) {
  const ChannelConfig& config = setup.config;
  const bool cl = setup.signal == 2;
  const int64_t period = 2 * int64_t{config.code_len};
  const std::vector<uint8_t> cm = lfsr_sequence(config.cm_taps, config.cm_init, config.code_len, config.code_len);
  const std::vector<uint8_t> cl_code =
      cl ? lfsr_sequence(config.cl_taps, config.cl_init, config.cl_len, config.cl_len) : std::vector<uint8_t>{};
  const int64_t largest = (int64_t{1} << 27) - 1;
  auto phase = [&](uint64_t time, int offset) {
    return static_cast<__int128>(setup.base) + static_cast<__int128>(setup.code_rate) * (time - setup.reference) +
           static_cast<__int128>(offset) * (int64_t{1} << 28);
  };
  auto total = [&](uint64_t time, int offset) { return static_cast<int64_t>(phase(time, offset) >> 32); };

  // A cell that starts in the period before the centre's waits for chip 0.
  const int64_t centre_start = total(setup.start, 0);
  std::array<int64_t, 8> known_from{};
  for (unsigned k = 0; k < 8; k++) {
    const int64_t chips = total(setup.start, 8 * (static_cast<int>(k) - 4));
    known_from[k] = chips / period < centre_start / period ? (centre_start / period) * period : chips;
  }

  // CL CELLS AT T_0
  // Each cell keeps its own chip, fraction, flag and CL count, stepped as the unit steps them.
  struct ClCell {
    int64_t chip = 0;
    uint32_t frac = 0;
    bool known = false;
    uint32_t count = 0;
  };
  std::array<ClCell, 8> cells{};
  if (cl) {
    const __int128 centre = phase(setup.start, 0);
    const uint32_t count = cl_job_position(setup, static_cast<uint64_t>(centre >> 33));
    const int64_t into_period = static_cast<int64_t>(centre % (static_cast<__int128>(period) << 32));
    for (unsigned k = 0; k < 8; k++) {
      const int offset = 8 * (static_cast<int>(k) - 4);
      const __int128 q = phase(setup.start, offset);
      cells[k].chip = static_cast<int64_t>((q >> 32) % period);
      cells[k].frac = static_cast<uint32_t>(q);
      cells[k].known = into_period + int64_t{offset} * (int64_t{1} << 28) >= 0;
      cells[k].count = count;
    }
  }

  CmStageResult result;
  const std::array<uint32_t, 3>& rates = setup.rates;
  uint32_t carrier = static_cast<uint32_t>(static_cast<int64_t>(static_cast<int32_t>(rates[0])) *
                                           static_cast<int64_t>(setup.start - setup.reference));
  const unsigned rounds = std::max(1u, setup.confirm_n);
  for (unsigned round = 0; round < rounds; round++) {
    bool bad_round = false;
    bool pass = false;
    bool first = true;
    uint64_t best_power = 0;
    for (unsigned j = 3 * round; j < 3 * round + 3; j++) {
      const uint32_t rate = rates[j % 3];
      const uint64_t first_sample = setup.start + uint64_t{j} * setup.dwell;
      std::array<int64_t, 8> acc_i{};
      std::array<int64_t, 8> acc_q{};
      uint64_t floor_sum = 0;
      bool bad = false;
      for (uint64_t time = first_sample; time < first_sample + setup.dwell; time++, carrier += rate) {
        const Sample sample = sample_at(time);
        std::array<int, 8> values{};
        for (unsigned k = 0; k < 8; k++) {
          if (cl) {
            const ClCell& cell = cells[k];
            if (cell.known && cell.chip % 2 == 1) values[k] = cl_code.at(cell.count) ? -1 : 1;
            continue;
          }
          const int64_t chips = total(time, 8 * (static_cast<int>(k) - 4));
          const int64_t chip = chips % period;
          if (chips >= known_from[k] && chip % 2 == 0) values[k] = cm[static_cast<size_t>(chip / 2)] ? -1 : 1;
        }

        // CL NCOS
        for (ClCell& cell : cells) {
          const uint64_t advanced = uint64_t{cell.frac} + setup.code_rate;
          cell.frac = static_cast<uint32_t>(advanced);
          if (!cl || (advanced >> 32) == 0) continue;
          cell.chip = cell.chip + 1 == period ? 0 : cell.chip + 1;
          if (cell.chip % 2 == 1) continue;
          if (!cell.known) {
            cell.known = cell.chip == 0;
          } else {
            cell.count = cell.count + 1 == config.cl_len ? 0 : cell.count + 1;
          }
        }

        if (sample.bad) {
          bad = true;
          continue;
        }
        floor_sum += static_cast<uint64_t>(sample.i * sample.i + sample.q * sample.q);
        int64_t wiped_i = 0;
        int64_t wiped_q = 0;
        wipe(sample, carrier, wiped_i, wiped_q);
        for (unsigned k = 0; k < 8; k++) {
          if (values[k] == 0) continue;
          acc_i[k] = std::clamp(acc_i[k] + values[k] * wiped_i, -largest, largest);
          acc_q[k] = std::clamp(acc_q[k] + values[k] * wiped_q, -largest, largest);
        }
      }
      unsigned cell = 0;
      uint64_t power = 0;
      std::array<uint64_t, 8> powers{};
      for (unsigned k = 0; k < 8; k++) {
        powers[k] = static_cast<uint64_t>(acc_i[k] * acc_i[k] + acc_q[k] * acc_q[k]);
        if (k == 0 || powers[k] > power) {
          power = powers[k];
          cell = k;
        }
      }
      bad_round = bad_round || bad;
      if (first || power > best_power) {
        first = false;
        best_power = power;
        result.cell = cell;
        result.lean = (cell < 7 ? powers[cell + 1] : 0) > (cell > 0 ? powers[cell - 1] : 0);
        result.bin_step = static_cast<int>(j % 3) - 1;
        result.acc_i = acc_i[cell];
        result.acc_q = acc_q[cell];
        pass = static_cast<unsigned __int128>(16) * power >= static_cast<unsigned __int128>(225) * setup.threshold * floor_sum;
      }
    }
    result.rounds = round + 1;
    if (pass && !bad_round) {
      result.detections++;
      result.detection_mask |= 1u << round;
    }
    if (bad_round) {
      result.bad_rounds++;
      result.bad_mask |= 1u << (16 + round);
    }
    if (result.detections >= setup.confirm_m) {
      result.confirmed = setup.confirm_m != 0;
      break;
    }
    if (result.detections + (rounds - result.rounds) < setup.confirm_m) break;
  }
  if (!cl || !result.confirmed) return result;

  // STATE LOAD OF A CL CANDIDATE
  result.apply = setup.start + uint64_t{3} * result.rounds * setup.dwell - 1 + setup.update_delay;
  const int offset = 8 * (static_cast<int>(result.cell) - 4);
  const __int128 q = phase(result.apply, offset);
  const uint64_t chips = static_cast<uint64_t>(q >> 32);
  const uint32_t rate = rates[result.bin_step + 1];
  const int64_t carrier_phase = static_cast<int64_t>(static_cast<int32_t>(rate)) * static_cast<int64_t>(result.apply - setup.reference);
  ChannelState& load = result.load;
  load.code_frac = static_cast<uint32_t>(q);
  load.chip = static_cast<uint32_t>(chips % static_cast<uint64_t>(period));
  load.epoch = static_cast<uint32_t>((chips / static_cast<uint64_t>(period)) & 0xFFFF);
  load.carr_cycles = static_cast<int32_t>(static_cast<uint64_t>(carrier_phase) >> 32);
  load.carr_frac = static_cast<uint32_t>(carrier_phase);
  load.carr_rate = rate;
  load.code_rate = setup.code_rate;
  load.cl_count = cl_job_position(setup, static_cast<uint64_t>(q >> 33));
  return result;
}

}  // namespace mls
