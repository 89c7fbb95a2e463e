// Reference model of confirmation tasks, written from the interface specification.
#pragma once

#include <cmath>
#include <cstdint>
#include <functional>
#include <vector>

namespace verify_model {

typedef __int128 s128;
typedef unsigned __int128 u128;

struct Sample {
  int i;
  int q;
  bool bad;
};

struct Settings {
  unsigned code_len;
  unsigned log2_points;
  uint64_t tmboc_mask;
  uint32_t half_bin_word;
  uint32_t update_delay;
  uint32_t cm_taps;
  uint32_t cm_init;
  uint32_t cl_taps;
  uint32_t cl_init;
  uint32_t cl_len;
};

struct Job {
  uint32_t carr_word;
  uint32_t code_rate;
  uint32_t dwell;
  uint64_t step;  // 40 bits
  bool half_bin;
  unsigned m;
  unsigned n;
  unsigned threshold;  // Q4.4
  unsigned signal = 0;  // 0 L1C pilot, 1 CM, 2 CL, 3 E1C
  uint32_t cl_chip = 0;  // CL position of the replica's first odd composite chip
};

struct Candidate {
  unsigned point;
  int bin;
  uint64_t capture_start;
};

struct Phase {
  int32_t carr_cycles;
  uint32_t carr_frac;
  uint32_t carr_rate;
  unsigned epoch;
  unsigned chip;
  uint32_t code_frac;
  uint32_t code_rate;
  unsigned chip_mod33;
  uint32_t cm_state;
  uint32_t cl_state;
  uint32_t cl_count;
};

struct Outcome {
  unsigned dwells = 0;  // rounds of three dwells
  unsigned detections = 0;
  unsigned bad_dwells = 0;
  unsigned best = 0;  // strongest cell of the strongest dwell of the last round
  int best_step = 0;  // its bin, -1, 0 or +1 from the candidate's
  bool best_lean = false;  // its neighbour above is stronger than the one below
  int64_t best_i = 0;
  int64_t best_q = 0;
  uint32_t detect_bits = 0;
  uint32_t bad_bits = 0;
  bool confirmed = false;
  uint64_t load_sample = 0;
  Phase load{};
  bool fine = false;       // the load comes from a fine dwell
  unsigned fine_best = 0;  // its strongest cell
  int load_offset = 0;     // sixteenths of a chip from the estimate
};

inline int table_cos(unsigned k) {
  return static_cast<int>(std::round(15.0 * std::cos(2.0 * M_PI * (k + 0.5) / 32.0)));
}

inline int table_sin(unsigned k) {
  return static_cast<int>(std::round(15.0 * std::sin(2.0 * M_PI * (k + 0.5) / 32.0)));
}

const unsigned SIGNAL_E1C = 3;

inline bool composite_signal(const Job& job) { return job.signal == 1 || job.signal == 2; }

// CM and CL run on composite chips, two per CM chip.
inline Settings nco_settings(const Settings& s, const Job& job) {
  Settings n = s;
  if (composite_signal(job)) n.code_len = 2 * s.code_len;
  return n;
}

// Code phase of a code point at the capture start, 2^-32 chip. An E1C dwell holds D = 2 CODE_LEN
// chips over the N points, and the phase is (p D / N) mod CODE_LEN.
inline s128 point_phase(const Settings& s, const Job& job, unsigned point) {
  if (job.signal == SIGNAL_E1C) {
    s128 chips = (s128(point) * 2 * s.code_len) << (32 - s.log2_points);
    return chips % (s128(s.code_len) << 32);
  }
  return (s128(point) * nco_settings(s, job).code_len) << (32 - s.log2_points);
}

// Threshold of an E1 task, scaled by the replica's mean square of 5/2 as 2 t + floor(t / 2).
inline unsigned scaled_threshold(const Job& job) {
  return job.signal == SIGNAL_E1C ? 2 * job.threshold + job.threshold / 2 : job.threshold;
}

// An E1C job's capture holds two code periods, and a confirmation dwell is one of them.
inline uint32_t confirm_dwell(const Job& job) {
  return job.signal == SIGNAL_E1C ? job.dwell / 2 : job.dwell;
}

inline uint32_t lfsr_next(uint32_t state, uint32_t taps) {
  return (state >> 1) ^ ((state & 1) ? taps : 0u);
}

// CL generator after a number of CL chips from CL_INIT, reloaded every CL_LEN chips.
inline void cl_after(const Settings& s, uint64_t chips, uint32_t* state, uint32_t* count) {
  uint64_t n = chips % s.cl_len;
  uint32_t st = s.cl_init;
  for (uint64_t k = 0; k < n; k++) st = lfsr_next(st, s.cl_taps);
  *state = st;
  *count = static_cast<uint32_t>(n);
}

// Carrier rate of a candidate's bin plus a step: the bin spacing 1/L is formed as step / N,
// floored.
inline uint32_t carrier_rate(const Settings& s, const Job& job, const Candidate& cand,
                             int bin_step = 0) {
  int64_t product = static_cast<int64_t>(cand.bin + bin_step) * static_cast<int64_t>(job.step);
  int64_t points = int64_t(1) << s.log2_points;
  int64_t bin_word = product >= 0 ? product / points : -((-product + points - 1) / points);
  uint32_t rate = job.carr_word + (job.half_bin ? s.half_bin_word : 0u);
  return rate + static_cast<uint32_t>(bin_word);
}

// Code phase in 2^-32 chip at a sample, plus an offset in sixteenths of a chip.
inline s128 code_total(const Settings& s, const Job& job, const Candidate& cand, uint64_t sample,
                       int sixteenths) {
  s128 start = job.signal == SIGNAL_E1C ? point_phase(s, job, cand.point)
                                         : (s128(cand.point) * s.code_len) << (32 - s.log2_points);
  s128 elapsed = s128(sample - cand.capture_start);
  return start + s128(job.code_rate) * elapsed + s128(sixteenths) * (s128(1) << 28);
}

// SEARCH
// A confirmation and a reacquisition run the same dwells. They differ in the
// reference the phases are stated from, the cell spacing and the three rates.
struct Search {
  s128 code_start;      // 2^-32 chip at the reference sample
  uint64_t reference;
  uint64_t carr_start;  // carrier phase at the reference, cycles in bits 63:32
  uint32_t rates[3];    // rates of bin steps -1, 0 and +1
  int spacing;          // sixteenths of a chip between cells
  Job job;
  // A fine dwell runs one dwell at one bin on cells around a centre offset
  // and is decided on its strongest cell alone.
  bool fine = false;
  int centre = 0;
  int fine_step = 0;
  // The CL generator holds this state and count at this CM chip, counted
  // like the code phase from zero.
  u128 cl_pair = 0;
  uint32_t cl_state = 0;
  uint32_t cl_count = 0;
};

// CL generator at a CM chip at or after the search's own.
inline void cl_at(const Settings& s, const Search& sr, u128 pair, uint32_t* state,
                  uint32_t* count) {
  u128 steps = pair - sr.cl_pair;
  if (u128(sr.cl_count) + steps < s.cl_len) {
    uint32_t st = sr.cl_state;
    for (u128 k = 0; k < steps; k++) st = lfsr_next(st, s.cl_taps);
    *state = st;
    *count = static_cast<uint32_t>(sr.cl_count + steps);
  } else {
    cl_after(s, static_cast<uint64_t>((u128(sr.cl_count) + steps) % s.cl_len), state, count);
  }
}

inline Search confirm_search(const Settings& s, const Job& job, const Candidate& cand) {
  Search sr;
  sr.code_start = point_phase(s, job, cand.point);
  sr.reference = cand.capture_start;
  sr.carr_start = 0;
  for (int b = 0; b < 3; b++) sr.rates[b] = carrier_rate(s, job, cand, b - 1);
  sr.spacing = composite_signal(job) ? 8 : 1;
  sr.job = job;
  sr.job.dwell = confirm_dwell(job);
  // A CL job's replica carries cl_chip on its first odd chip, but the point gives the code phase
  // only modulo the period. A point in the upper half lies before the replica's start, which the
  // code phase then counts as the first CM chip of the second period.
  sr.cl_state = s.cl_init;
  if (job.signal == 2) {
    sr.cl_pair = cand.point >= (1u << s.log2_points) / 2 ? s.code_len : 0;
    cl_after(s, job.cl_chip, &sr.cl_state, &sr.cl_count);
  }
  return sr;
}

inline s128 search_total(const Search& sr, uint64_t sample, int sixteenths) {
  return sr.code_start + s128(sr.job.code_rate) * s128(sample - sr.reference) +
         s128(sixteenths) * (s128(1) << 28);
}

inline Phase search_phase(const Settings& n_s, const Search& sr, uint64_t sample, int sixteenths,
                          int bin_step) {
  Phase p{};
  s128 total = search_total(sr, sample, sixteenths);
  u128 chips = u128(total) >> 32;
  p.code_frac = static_cast<uint32_t>(u128(total));
  p.epoch = static_cast<unsigned>((chips / n_s.code_len) & 0xFFFF);
  p.chip = static_cast<unsigned>(chips % n_s.code_len);
  p.chip_mod33 = p.chip % 33;
  p.code_rate = sr.job.code_rate;
  p.carr_rate = sr.rates[bin_step + 1];
  s128 carrier = s128(static_cast<int32_t>(p.carr_rate)) * s128(sample - sr.reference);
  uint64_t phase = static_cast<uint64_t>(u128(carrier)) + sr.carr_start;
  p.carr_frac = static_cast<uint32_t>(phase);
  p.carr_cycles = static_cast<int32_t>(static_cast<uint32_t>(phase >> 32));
  return p;
}

inline bool search_aligned(const Settings& n_s, const Search& sr, uint64_t sample) {
  u128 period = u128(n_s.code_len) << 32;
  return u128(search_total(sr, sample, 0)) % period < u128(sr.job.code_rate);
}

// A dwell start is aligned when the centre cell's code phase lies in the first code step of a
// period.
inline bool aligned(const Settings& s, const Job& job, const Candidate& cand, uint64_t sample) {
  s128 total = code_total(s, job, cand, sample, 0);
  u128 period = u128(s.code_len) << 32;
  return u128(total) % period < u128(job.code_rate);
}

// E1C replica -c (3 sc_a - sc_b) / 2 at one code phase, with sc_a the BOC(1,1) and sc_b the
// BOC(6,1) subcarrier of the chip and c the chip sign. BOC(6,1) is +1 when
// floor(frac[31:16] * 12 / 2^16) is even.
inline int e1c_replica(const std::vector<uint8_t>& code, unsigned chip, uint32_t frac) {
  int c = code[chip] ? -1 : 1;
  int sc_a = (frac < 0x80000000u) ? 1 : -1;
  unsigned twelfth = ((frac >> 16) * 12u) >> 16;
  int sc_b = (twelfth % 2 == 0) ? 1 : -1;
  return -c * (3 * sc_a - sc_b) / 2;
}

// Replica sign of the L1C pilot at one code phase.
inline int pilot_replica(const Settings& s, const std::vector<uint8_t>& code, unsigned chip,
                         uint32_t frac, unsigned mod33) {
  int chip_sign = code[chip] ? -1 : 1;
  int sub;
  if ((s.tmboc_mask >> mod33) & 1) {
    unsigned scaled = ((frac >> 16) * 12u) >> 16;
    sub = (scaled % 2 == 0) ? 1 : -1;
  } else {
    sub = (frac < 0x80000000u) ? 1 : -1;
  }
  return chip_sign * sub;
}

inline Outcome run_search(const Settings& s, const Search& sr, const std::vector<uint8_t>& code,
                          uint64_t first_start,
                          const std::function<Sample(uint64_t)>& sample_at) {
  const int cells = 8;
  const int bins = 3;
  const Job& job = sr.job;
  const bool composite = composite_signal(job);
  const bool e1 = job.signal == SIGNAL_E1C;
  const bool cl = job.signal == 2;
  const int spacing = sr.spacing;
  const Settings n_s = nco_settings(s, job);
  Outcome out;
  const uint32_t* rates = sr.rates;
  struct Cell {
    uint32_t carr;
    unsigned chip;
    uint32_t frac;
    unsigned mod33;
    bool valid;  // generator state known
    uint32_t lfsr;
    uint32_t count;
  } cell[cells];
  const int nbins = sr.fine ? 1 : bins;
  const unsigned rounds = sr.fine ? 1u : job.n;
  const int start_step = sr.fine ? sr.fine_step : -1;
  Phase centre = search_phase(n_s, sr, first_start, 0, start_step);
  // The CL chip count at a period start is the number of CM chips since the capture's period.
  uint32_t start_state = s.cm_init, start_count = 0;
  if (cl) {
    u128 chips = u128(search_total(sr, first_start, 0)) >> 32;
    cl_at(s, sr, chips / 2, &start_state, &start_count);
  }
  for (int k = 0; k < cells; k++) {
    int d = sr.centre + (k - 4) * spacing;
    Phase p = search_phase(n_s, sr, first_start, d, start_step);
    s128 unwrapped = (s128(centre.chip) << 32) + centre.code_frac + s128(d) * (s128(1) << 28);
    cell[k] = {p.carr_frac,    p.chip,      p.code_frac, p.chip_mod33,
               unwrapped >= 0, start_state, start_count};
  }
  const int64_t acc_max = (int64_t(1) << 27) - 1;
  uint64_t sample = first_start;
  u128 fine_powers[8] = {0};
  for (unsigned d = 0; d < rounds; d++) {
    u128 round_power = 0;
    bool round_pass = false;
    bool round_bad = false;
    unsigned round_cell = 0;
    bool round_lean = false;
    int round_step = 0;
    int64_t round_i = 0, round_q = 0;
    for (int b = 0; b < nbins; b++) {
      const uint32_t rate = sr.fine ? rates[sr.fine_step + 1] : rates[b];
      int64_t acc_i[cells] = {0};
      int64_t acc_q[cells] = {0};
      u128 energy = 0;
      bool bad = false;
      for (uint32_t n = 0; n < job.dwell; n++, sample++) {
        Sample x = sample_at(sample);
        energy += u128(x.i * x.i + x.q * x.q);
        bad = bad || x.bad;
        for (int k = 0; k < cells; k++) {
          Cell& c = cell[k];
          unsigned index = c.carr >> 27;
          int cs = table_cos(index);
          int sn = table_sin(index);
          int wipe_i = x.i * cs + x.q * sn;
          int wipe_q = x.q * cs - x.i * sn;
          int r;
          if (composite) {
            bool on = c.valid && (c.chip % 2 == (cl ? 1u : 0u));
            r = on ? ((c.lfsr & 1) ? -1 : 1) : 0;
          } else if (e1) {
            r = e1c_replica(code, c.chip, c.frac);
          } else {
            r = pilot_replica(s, code, c.chip, c.frac, c.mod33);
          }
          if (!x.bad) {
            acc_i[k] = std::max(-acc_max, std::min(acc_max, acc_i[k] + r * wipe_i));
            acc_q[k] = std::max(-acc_max, std::min(acc_max, acc_q[k] + r * wipe_q));
          }
          c.carr += rate;
          uint64_t f = uint64_t(c.frac) + job.code_rate;
          c.frac = static_cast<uint32_t>(f);
          if (f >> 32) {
            c.chip = (c.chip + 1 == n_s.code_len) ? 0 : c.chip + 1;
            c.mod33 = (c.mod33 == 32) ? 0 : c.mod33 + 1;
            if (c.chip % 2 == 0) {
              if (!c.valid) {
                c.valid = c.chip == 0;
              } else if (cl) {
                c.count++;
                c.lfsr = lfsr_next(c.lfsr, s.cl_taps);
                if (c.count == s.cl_len) {
                  c.count = 0;
                  c.lfsr = s.cl_init;
                }
              } else if (c.chip == 0) {
                c.lfsr = s.cm_init;
              } else {
                c.lfsr = lfsr_next(c.lfsr, s.cm_taps);
              }
            }
          }
        }
      }
      u128 best_power = 0;
      unsigned best = 0;
      u128 powers[cells];
      for (int k = 0; k < cells; k++) {
        u128 power = u128(acc_i[k] * acc_i[k]) + u128(acc_q[k] * acc_q[k]);
        powers[k] = power;
        if (k == 0 || power > best_power) {
          best_power = power;
          best = k;
        }
      }
      // A missing neighbour counts as zero power, and a tie leans below.
      for (int k = 0; k < cells; k++) fine_powers[k] = powers[k];
      u128 below = best > 0 ? powers[best - 1] : 0;
      u128 above = best + 1 < unsigned(cells) ? powers[best + 1] : 0;
      bool pass = best_power * 16 >= u128(scaled_threshold(job)) * 225u * energy;
      round_bad = round_bad || bad;
      if (b == 0 || best_power > round_power) {
        round_power = best_power;
        round_pass = pass;
        round_cell = best;
        round_lean = above > below;
        round_step = sr.fine ? sr.fine_step : b - 1;
        round_i = acc_i[best];
        round_q = acc_q[best];
      }
    }
    if (sr.fine) {
      out.dwells = 1;
      out.best = round_cell;
      // Equal powers come in runs on the fine cells, and the middle of the
      // strongest run is taken, rounded up.
      unsigned last = round_cell;
      for (int k = 0; k < cells; k++) {
        if (fine_powers[k] == fine_powers[round_cell]) last = k;
      }
      out.best = (round_cell + last + 1) / 2;
      out.best_step = round_step;
      out.best_i = round_i;
      out.best_q = round_q;
      out.confirmed = true;
      break;
    }
    bool detect = round_pass && !round_bad;
    out.detect_bits |= uint32_t(detect) << d;
    out.bad_bits |= uint32_t(round_bad) << d;
    out.dwells = d + 1;
    out.bad_dwells += round_bad;
    out.best = round_cell;
    out.best_step = round_step;
    out.best_lean = round_lean;
    out.best_i = round_i;
    out.best_q = round_q;
    if (detect) {
      out.detections++;
    }
    if (out.detections >= job.m) {
      out.confirmed = true;
      break;
    }
    if (out.detections + (job.n - out.dwells) < job.m) {
      break;
    }
  }
  if (out.confirmed) {
    uint64_t last_end = first_start + uint64_t(out.dwells) * nbins * job.dwell - 1;
    out.load_sample = last_end + s.update_delay;
    out.load_offset = sr.centre + (int(out.best) - 4) * spacing;
    out.load = search_phase(n_s, sr, out.load_sample, out.load_offset, out.best_step);
    // A load carries no generator state, only the CL count.
    out.load.cm_state = 0;
    out.load.cl_state = 0;
    out.load.cl_count = 0;
    if (cl) {
      u128 chips = u128(search_total(sr, out.load_sample, out.load_offset)) >> 32;
      uint32_t state;
      cl_at(s, sr, chips / 2, &state, &out.load.cl_count);
    }
  }
  return out;
}

inline Outcome run_candidate(const Settings& s, const Job& job, const Candidate& cand,
                             const std::vector<uint8_t>& code, uint64_t first_start,
                             const std::function<Sample(uint64_t)>& sample_at) {
  return run_search(s, confirm_search(s, job, cand), code, first_start, sample_at);
}

// REACQUISITION
struct Estimate {
  uint64_t sample;
  int32_t carr_cycles;
  uint32_t carr_frac;
  uint32_t carr_rate;
  unsigned epoch;
  unsigned chip;
  uint32_t code_frac;
  uint32_t code_rate;
  uint32_t cl_state;
  uint32_t cl_count;
};

struct ReacqSettings {
  uint32_t dwell;  // L1C pilot
  uint32_t dwell_l2;  // CL
  uint32_t step;
  unsigned m;
  unsigned n;
  unsigned threshold;
  uint32_t dwell_e1 = 0;  // E1C
};

// The estimate's code phase counts epoch and chip from zero; its carrier
// phase is taken as is. Both hold at the estimate's sample, which the loop
// engine sets to the sample after its dump. Pilot cells sit a quarter chip apart and CL cells a
// half composite chip apart. The bins are the estimate's rate and one step
// either side. An L2C channel is searched on CL from the estimate's CL state.
inline Search reacq_search(const Settings& s, const Estimate& e, const ReacqSettings& r,
                           bool l2c = false, bool e1 = false) {
  Search sr;
  Job job{};
  job.signal = l2c ? 2 : e1 ? SIGNAL_E1C : 0;
  const Settings n_s = nco_settings(s, job);
  sr.code_start = ((s128(e.epoch) * n_s.code_len + e.chip) << 32) + e.code_frac;
  sr.reference = e.sample;
  sr.carr_start = (uint64_t(uint32_t(e.carr_cycles)) << 32) | e.carr_frac;
  sr.rates[0] = e.carr_rate - r.step;
  sr.rates[1] = e.carr_rate;
  sr.rates[2] = e.carr_rate + r.step;
  sr.spacing = l2c ? 8 : 4;
  sr.job = job;
  sr.job.code_rate = e.code_rate;
  sr.job.dwell = l2c ? r.dwell_l2 : e1 ? r.dwell_e1 : r.dwell;
  sr.job.m = r.m;
  sr.job.n = r.n;
  sr.job.threshold = r.threshold;
  // The estimate's CL state is not used, only its count.
  sr.cl_pair = (u128(e.epoch) * n_s.code_len + e.chip) / 2;
  cl_after(s, e.cl_count, &sr.cl_state, &sr.cl_count);
  return sr;
}

// The fine dwell of a found estimate sits on cells a sixteenth of a CM chip
// apart around the strongest cell of the last round, at that round's bin.
inline Search fine_search(const Search& coarse, const Outcome& found) {
  Search sr = coarse;
  sr.fine = true;
  sr.centre = (int(found.best) - 4) * coarse.spacing;
  sr.spacing = coarse.spacing == 8 ? 2 : 1;
  sr.fine_step = found.best_step;
  return sr;
}

// CODE PARITY
// A bad read discards its attempt. The first one of a task asks for its one reload, and after a
// successful report the candidate is tested again from its first dwell. A bad read after the
// reload, or a failed report, ends the task with a code fault. A word that has turned bad stays
// bad until a reload cures it, and every attempt reads every word of the code.
struct ParityOutcome {
  unsigned parity_events = 0;
  unsigned reloads = 0;
  bool code_fault = false;
  bool fault_in_retry = false;  // the fault event takes the retry's T_0
};

inline ParityOutcome parity_rule(bool reload_ok, bool cures) {
  ParityOutcome p;
  p.parity_events = 1;
  p.reloads = 1;
  if (!reload_ok) {
    p.code_fault = true;
    return p;
  }
  if (!cures) {
    p.parity_events = 2;
    p.code_fault = true;
    p.fault_in_retry = true;
  }
  return p;
}

// First sample at or after a given one at which a dwell of the search can start.
inline uint64_t next_start(const Settings& s, const Search& sr, uint64_t from) {
  const Settings n_s = nco_settings(s, sr.job);
  uint64_t t = from;
  while (!search_aligned(n_s, sr, t)) t++;
  return t;
}

// Start of the fine dwell after rounds that began at t0, with no missed start.
inline uint64_t fine_dwell_start(const Settings& s, const Search& sr, const Outcome& rounds,
                                 uint64_t t0, unsigned lead) {
  uint64_t last_end = t0 + uint64_t(rounds.dwells) * 3 * sr.job.dwell - 1;
  return next_start(s, sr, last_end + 1 + lead);
}

// CL STAGE
// After a confirmed CM candidate every cell sits at the CM stage's load cell
// and rate, and the eight cells of a dwell test eight of the 75 CL periods.
struct ClOutcome {
  unsigned sweeps = 0;
  unsigned detections = 0;
  unsigned bad_sweeps = 0;
  unsigned best = 0;  // strongest cell of the strongest dwell of the last sweep
  unsigned cand = 0;  // its CL candidate
  int64_t best_i = 0;
  int64_t best_q = 0;
  uint32_t detect_bits = 0;
  uint32_t bad_bits = 0;
  bool found = false;
  uint64_t load_sample = 0;
  Phase load{};
};

const unsigned CL_PERIODS = 75;
const unsigned SWEEP_DWELLS = 10;

inline unsigned cl_candidate(unsigned dwell, unsigned cell) {
  unsigned c = 8 * (dwell % SWEEP_DWELLS) + cell;
  return c >= CL_PERIODS ? c - CL_PERIODS : c;
}

inline ClOutcome run_cl_stage(const Settings& s, const Search& cm, const Outcome& cm_out,
                              uint64_t t_cl, const std::function<Sample(uint64_t)>& sample_at) {
  const int cells = 8;
  const Job& job = cm.job;
  const Settings n_s = nco_settings(s, job);
  const int d = (int(cm_out.best) - 4) * cm.spacing + (cm_out.best_lean ? 4 : -4);
  const int step = cm_out.best_step;
  const uint32_t rate = cm.rates[step + 1];
  const int64_t acc_max = (int64_t(1) << 27) - 1;
  ClOutcome out;
  Phase start = search_phase(n_s, cm, t_cl, d, step);
  const unsigned e_cl = start.epoch;
  uint32_t carr = start.carr_frac;
  unsigned chip = start.chip;
  uint32_t frac = start.code_frac;
  uint32_t lfsr[cells];
  uint32_t count[cells];
  uint64_t sample = t_cl;
  for (unsigned n = 0; n < job.n; n++) {
    u128 sweep_power = 0;
    bool sweep_pass = false, sweep_bad = false;
    unsigned sweep_cell = 0, sweep_cand = 0;
    int64_t sweep_i = 0, sweep_q = 0;
    for (unsigned i = 0; i < SWEEP_DWELLS; i++) {
      unsigned j = n * SWEEP_DWELLS + i;
      Phase pj = search_phase(n_s, cm, sample, d, step);
      unsigned periods = (pj.epoch - e_cl) & 0xFFFF;
      for (int k = 0; k < cells; k++) {
        unsigned p = ((cl_candidate(j, k) + periods) % CL_PERIODS) * s.code_len + pj.chip / 2;
        cl_after(s, p, &lfsr[k], &count[k]);
      }
      int64_t acc_i[cells] = {0};
      int64_t acc_q[cells] = {0};
      u128 energy = 0;
      bool bad = false;
      for (uint32_t t = 0; t < job.dwell; t++, sample++) {
        Sample x = sample_at(sample);
        energy += u128(x.i * x.i + x.q * x.q);
        bad = bad || x.bad;
        unsigned index = carr >> 27;
        int wipe_i = x.i * table_cos(index) + x.q * table_sin(index);
        int wipe_q = x.q * table_cos(index) - x.i * table_sin(index);
        for (int k = 0; k < cells; k++) {
          int r = (chip % 2 == 1) ? ((lfsr[k] & 1) ? -1 : 1) : 0;
          if (!x.bad) {
            acc_i[k] = std::max(-acc_max, std::min(acc_max, acc_i[k] + r * wipe_i));
            acc_q[k] = std::max(-acc_max, std::min(acc_max, acc_q[k] + r * wipe_q));
          }
        }
        carr += rate;
        uint64_t f = uint64_t(frac) + job.code_rate;
        frac = static_cast<uint32_t>(f);
        if (f >> 32) {
          chip = (chip + 1 == n_s.code_len) ? 0 : chip + 1;
          if (chip % 2 == 0) {
            for (int k = 0; k < cells; k++) {
              count[k]++;
              lfsr[k] = lfsr_next(lfsr[k], s.cl_taps);
              if (count[k] == s.cl_len) {
                count[k] = 0;
                lfsr[k] = s.cl_init;
              }
            }
          }
        }
      }
      u128 best_power = 0;
      unsigned best = 0;
      for (int k = 0; k < cells; k++) {
        u128 power = u128(acc_i[k] * acc_i[k]) + u128(acc_q[k] * acc_q[k]);
        if (k == 0 || power > best_power) {
          best_power = power;
          best = k;
        }
      }
      bool pass = best_power * 16 >= u128(job.threshold) * 225u * energy;
      sweep_bad = sweep_bad || bad;
      if (i == 0 || best_power > sweep_power) {
        sweep_power = best_power;
        sweep_pass = pass;
        sweep_cell = best;
        sweep_cand = cl_candidate(j, best);
        sweep_i = acc_i[best];
        sweep_q = acc_q[best];
      }
    }
    bool detect = sweep_pass && !sweep_bad;
    out.detect_bits |= uint32_t(detect) << n;
    out.bad_bits |= uint32_t(sweep_bad) << n;
    out.sweeps = n + 1;
    out.bad_sweeps += sweep_bad;
    out.best = sweep_cell;
    out.cand = sweep_cand;
    out.best_i = sweep_i;
    out.best_q = sweep_q;
    if (detect) out.detections++;
    if (out.detections >= job.m) {
      out.found = true;
      break;
    }
    if (out.detections + (job.n - out.sweeps) < job.m) break;
  }
  if (out.found) {
    out.load_sample = t_cl + uint64_t(out.sweeps) * SWEEP_DWELLS * job.dwell - 1 + s.update_delay;
    out.load = search_phase(n_s, cm, out.load_sample, d, step);
    unsigned periods = (out.load.epoch - e_cl) & 0xFFFF;
    out.load.cm_state = 0;
    out.load.cl_state = 0;
    out.load.cl_count = ((out.cand + periods) % CL_PERIODS) * s.code_len + out.load.chip / 2;
  }
  return out;
}

// HANDOVER
// Candidate h places the CM period start h L1C epochs before the estimate's
// epoch. The L2 carrier is the L1 Doppler scaled by 60/77 around the IFs.
inline uint32_t handover_rate(uint32_t l1_rate, uint32_t if_l1, uint32_t if_l2) {
  int64_t doppler = static_cast<int32_t>(l1_rate - if_l1);
  int64_t scaled = doppler * int64_t(3346727763u) + (int64_t(1) << 31);
  int64_t shifted = scaled >= 0 ? scaled / (int64_t(1) << 32)
                                : -((-scaled + (int64_t(1) << 32) - 1) / (int64_t(1) << 32));
  return if_l2 + static_cast<uint32_t>(shifted);
}

inline Search handover_search(const Settings& s, const Estimate& e, const ReacqSettings& r,
                              uint32_t if_l1, uint32_t if_l2, unsigned h) {
  Search sr;
  Job job{};
  job.signal = 1;
  sr.code_start = (s128(h * s.code_len + e.chip) << 32) + e.code_frac;
  sr.reference = e.sample;
  sr.carr_start = 0;
  uint32_t centre = handover_rate(e.carr_rate, if_l1, if_l2);
  sr.rates[0] = centre - r.step;
  sr.rates[1] = centre;
  sr.rates[2] = centre + r.step;
  sr.spacing = 8;
  sr.job = job;
  sr.job.code_rate = e.code_rate;
  sr.job.dwell = r.dwell_l2;
  sr.job.m = r.m;
  sr.job.n = r.n;
  sr.job.threshold = r.threshold;
  return sr;
}

}  // namespace verify_model
