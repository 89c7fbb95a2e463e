// Reference model of one correlator lane, written from the tracking rules.
#pragma once

#include <cmath>
#include <cstdint>
#include <deque>
#include <vector>

namespace lane_model {

constexpr int kArms = 6;
constexpr int kAccs = 12;

enum State { kIdle = 0, kPullIn = 1, kTrack = 2 };

struct Status {
  int state = kIdle;
  bool slip = false;
  bool sync = false;
  bool sec_invert = false;
};

struct Phase {
  int32_t carr_cycles = 0;
  uint32_t carr_frac = 0;
  uint32_t carr_rate = 0;
  uint32_t epoch = 0;
  uint32_t chip = 0;
  uint32_t code_frac = 0;
  uint32_t code_rate = 0;
  uint32_t chip_mod33 = 0;
  uint32_t sec_index = 0;
  uint32_t cm_state = 0;
  uint32_t cl_state = 0;
  uint32_t cl_count = 0;
};

struct Config {
  bool l2c = false;
  bool e1 = false;
  int band = 0;
  int s1 = 1;
  int s2 = 1;
  uint32_t code_len = 1023;
  uint32_t dump_chips = 93;
  uint32_t sec_len = 0;
  uint32_t cm_taps = 0, cm_init = 1, cl_taps = 0, cl_init = 1, cl_len = 1;
};

constexpr uint64_t kStepLead = L2C_STEP_LEAD;
constexpr uint64_t kLoadLead = 10;
constexpr uint64_t kL2cSetLead = 100;  // a set with new code fields ahead of an L2C load

struct Update {
  uint64_t apply = 0;
  uint64_t posted = 0;  // sample in whose frame the update reached the lane
  bool set_rates = false;
  uint32_t carr_rate = 0, code_rate = 0;
  bool step = false;
  int step_sixteenths = 0;
  bool load = false;
  bool unready = false;  // a set with new code fields came inside the load lead
  Phase phase;
  Status status;
};

struct Dump {
  int slot = 0;
  uint64_t sample = 0;
  int64_t acc[kAccs] = {};
  bool bad = false, fe_fault = false, parity = false, reload = false, saturated = false;
  Phase phase;
  Status status;
};

struct Snap {
  int slot = 0;
  Phase phase;
  Status status;
  bool last_dump_bad = false, discontinuous = false, band_slip = false;
};

struct Sample {
  int i = 0, q = 0;
  bool bad = false;
};

inline uint32_t lfsr_step(uint32_t state, uint32_t taps) {
  return (state >> 1) ^ ((state & 1u) ? taps : 0u);
}

// Round half away from zero, as the carrier table is stated.
inline int round_away(double x) {
  return x >= 0 ? static_cast<int>(std::floor(x + 0.5)) : -static_cast<int>(std::floor(-x + 0.5));
}

struct Channel {
  Config cfg;
  Phase ph;
  Status status;
  bool pending = false;
  Update upd;
  int64_t acc[kAccs] = {};
  bool bad = false, parity = false, reload = false, saturated = false;
  bool cl_prev_known = false;
  bool last_dump_bad = false;
  bool discontinuous = false;
  bool slip_mark = false;  // slip applied since the last measurement
  bool band_slip = false;
  int slips = 0;
  // counters for the coverage checks
  int steps_word_forward = 0;
  int steps_word_backward = 0;
  int steps_wrap_forward = 0;
  int steps_wrap_backward = 0;
  int cl_reloads_forward = 0;
  int cl_reloads_backward = 0;
  int half_chips_backward = 0;
  int l2c_steps = 0;
  int l2c_loads = 0;
  int l2c_steps_dropped = 0;
  int sync_shifts = 0;
  int e1_doubled = 0;  // E1 arm samples at a level of two
};

class Lane {
 public:
  int slots_used;
  int acc_width;
  uint64_t tmboc_mask = 0;
  std::vector<Channel> ch;
  // code memory contents per slot, one bit per chip
  std::vector<std::vector<uint8_t>> pilot, data, sec;
  // chips whose word is corrupt: zeroed until the reload completes
  std::vector<std::vector<uint8_t>> zeroed;
  std::vector<std::vector<uint32_t>> cm_seq, cl_seq;
  std::deque<Dump> dumps;
  std::deque<Snap> snaps;
  std::deque<int> late_events, refused_events, applied_events;
  std::vector<bool> reload_pending;

  Lane(int slots, int acc_w) : slots_used(slots), acc_width(acc_w) {
    ch.resize(slots);
    pilot.resize(slots);
    data.resize(slots);
    sec.resize(slots);
    zeroed.resize(slots);
    cm_seq.resize(slots);
    cl_seq.resize(slots);
    reload_pending.assign(slots, false);
  }

  // LFSR chip sequences from the initial state, with the short-cycle reload
  void build_sequences(int s) {
    const Config& c = ch[s].cfg;
    cm_seq[s].clear();
    uint32_t state = c.cm_init;
    for (uint32_t k = 0; k < c.code_len; k++) {
      cm_seq[s].push_back(state);
      state = lfsr_step(state, c.cm_taps);
    }
    cl_seq[s].clear();
    state = c.cl_init;
    for (uint32_t k = 0; k < c.cl_len; k++) {
      cl_seq[s].push_back(state);
      state = lfsr_step(state, c.cl_taps);
    }
  }

  // A new set on an IDLE slot. The position is taken into the new code span, since the slot
  // advances under the new lengths until a load replaces it.
  void set_config(int s, const Config& cfg) {
    Channel& c = ch[s];
    c.cfg = cfg;
    build_sequences(s);
    c.ph.chip %= static_cast<uint32_t>(span(c));
    c.ph.chip_mod33 = c.ph.chip % 33;
    c.ph.cl_count %= cfg.cl_len;
  }

  // A set that changed the signal, the lengths or a code register, flagged in sample t. A pending
  // load is prepared again, and it is ready only when the set came 10 samples ahead on L1C and E1
  // and 100 on L2C.
  void code_change(int s, uint64_t t) {
    Channel& c = ch[s];
    if (!c.pending || !c.upd.load) return;
    uint64_t lead = c.cfg.l2c ? kL2cSetLead : kLoadLead;
    if (c.upd.apply < t + lead) c.upd.unready = true;
  }

  void post(int s, const Update& u, uint64_t t) {
    ch[s].pending = true;
    ch[s].upd = u;
    ch[s].upd.posted = t;
  }

  // Generator positions of an L2C channel from its composite chip and CL count
  void place_generators(int s) {
    Channel& c = ch[s];
    c.ph.cm_state = cm_seq[s][c.ph.chip / 2];
    c.ph.cl_state = cl_seq[s][c.ph.cl_count];
  }

  static int carrier_cos(int k) { return round_away(15.0 * std::cos(2 * M_PI * (k + 0.5) / 32)); }
  static int carrier_sin(int k) { return round_away(15.0 * std::sin(2 * M_PI * (k + 0.5) / 32)); }

  uint64_t span(const Channel& c) const {
    return static_cast<uint64_t>(c.cfg.l2c ? 2 * c.cfg.code_len : c.cfg.code_len);
  }

  // E1 replica from the signal definition: E1C r = -c (3 sc_a - sc_b) / 2 on the pilot arms, E1B
  // r = c (3 sc_a + sc_b) / 2 on the data arm. The secondary chip multiplies E1C once synchronized,
  // and at inverted polarity both E1C and E1B are inverted.
  int e1_replica(const Channel& c, int s, int arm, uint32_t arm_chip, uint32_t frac) {
    int sc_a = frac < 0x80000000u ? 1 : -1;
    int sc_b = (((frac >> 16) * 12u) >> 16) % 2 == 0 ? 1 : -1;
    int r;
    if (arm == 5) {
      int chip = data[s][arm_chip] ? -1 : 1;
      r = chip * (3 * sc_a + sc_b) / 2;
      if (c.status.sync && c.status.sec_invert) r = -r;
    } else {
      int chip = pilot[s][arm_chip] ? -1 : 1;
      r = -chip * (3 * sc_a - sc_b) / 2;
      if (c.status.sync) {
        int sec_chip = sec[s][c.ph.sec_index] ? -1 : 1;
        if (c.status.sec_invert) sec_chip = -sec_chip;
        r *= sec_chip;
      }
    }
    return r;
  }

  // Replica value of one arm: +-1 or 0 (+-2 on E1); parity_hit reports a zeroed chip.
  int replica(int s, int arm, bool& parity_hit) {
    Channel& c = ch[s];
    const int offsets[5] = {c.cfg.s2, c.cfg.s1, 0, -c.cfg.s1, -c.cfg.s2};
    int offset = arm < 5 ? offsets[arm] : 0;
    int64_t full = static_cast<int64_t>(c.ph.chip) * (1LL << 32) + c.ph.code_frac +
                   static_cast<int64_t>(offset) * (1LL << 28);
    int64_t modulus = static_cast<int64_t>(span(c)) << 32;
    full = ((full % modulus) + modulus) % modulus;
    uint32_t arm_chip = static_cast<uint32_t>(full >> 32);
    uint32_t frac = static_cast<uint32_t>(full & 0xffffffffu);
    if (!c.cfg.l2c) {
      if (zeroed[s][arm_chip]) {
        parity_hit = true;
        return 0;
      }
      if (c.cfg.e1) {
        int r = e1_replica(c, s, arm, arm_chip, frac);
        if (r == 2 || r == -2) c.e1_doubled++;
        return r;
      }
      bool boc11_neg = frac >= 0x80000000u;
      if (arm == 5) {
        return (data[s][arm_chip] ^ boc11_neg) ? -1 : 1;
      }
      uint32_t m33 = arm_chip % 33;
      bool boc61_neg = (((frac >> 16) * 12u) >> 16) & 1u;
      bool sub_neg = ((tmboc_mask >> m33) & 1u) ? boc61_neg : boc11_neg;
      bool neg = pilot[s][arm_chip] ^ sub_neg;
      if (c.status.sync) {
        neg ^= sec[s][c.ph.sec_index] ^ c.status.sec_invert;
      }
      return neg ? -1 : 1;
    }
    // L2C: CM at even composite chips on the data arm, CL at odd chips on the pilot arms
    if (arm == 5) {
      if (arm_chip & 1u) return 0;
      return (cm_seq[s][arm_chip / 2] & 1u) ? -1 : 1;
    }
    if (!(arm_chip & 1u)) return 0;
    uint32_t cl_index;
    if (arm_chip / 2 == c.ph.chip / 2) {
      cl_index = c.ph.cl_count;
    } else {
      if (!c.cl_prev_known) return 0;
      cl_index = c.ph.cl_count == 0 ? c.cfg.cl_len - 1 : c.ph.cl_count - 1;
    }
    return (cl_seq[s][cl_index] & 1u) ? -1 : 1;
  }

  void apply_pending(int s, uint64_t t) {
    Channel& c = ch[s];
    if (!c.pending || c.upd.apply > t) return;
    c.pending = false;
    const Update& u = c.upd;
    bool late = u.apply < t;
    if (u.load && (late || u.unready)) {
      refused_events.push_back(s);
      return;
    }
    // an L2C step is placed from the pass of A - kStepLead, which must follow the post
    bool step = u.step;
    if (step && c.cfg.l2c && !u.load && !(u.apply >= kStepLead && u.apply - kStepLead > u.posted)) {
      step = false;
      c.l2c_steps_dropped++;
      if (!late) late_events.push_back(s);
    }
    if (late) late_events.push_back(s);
    Status old = c.status;
    if (u.load) {
      applied_events.push_back(s);
      c.ph = u.phase;
      for (auto& a : c.acc) a = 0;
      c.bad = c.parity = c.reload = c.saturated = false;
      c.cl_prev_known = false;
      c.discontinuous = true;
      if (c.cfg.l2c) {
        place_generators(s);
        c.l2c_loads++;
      }
    }
    // the update that raises sync carries the secondary shift
    if (!u.load && u.status.sync && !old.sync && !c.cfg.l2c && c.cfg.sec_len) {
      c.ph.sec_index = (c.ph.sec_index + u.phase.sec_index) % c.cfg.sec_len;
      c.sync_shifts++;
    }
    if (u.set_rates) {
      c.ph.carr_rate = u.carr_rate;
      c.ph.code_rate = u.code_rate;
    }
    if (step) {
      int64_t len = static_cast<int64_t>(span(c));
      int64_t chip_before = c.ph.chip;
      int64_t full = static_cast<int64_t>(c.ph.chip) * (1LL << 32) + c.ph.code_frac +
                     static_cast<int64_t>(u.step_sixteenths) * (1LL << 28);
      int64_t chip_after = full >> 32;  // floor, before the wrap
      uint32_t old_word = c.ph.chip / 32;
      if (full < 0) {
        c.steps_wrap_backward++;
        full += len << 32;
        c.ph.epoch = (c.ph.epoch - 1) & 0xffffu;
        if (c.cfg.sec_len) c.ph.sec_index = c.ph.sec_index == 0 ? c.cfg.sec_len - 1 : c.ph.sec_index - 1;
      } else if (full >= (len << 32)) {
        c.steps_wrap_forward++;
        full -= len << 32;
        c.ph.epoch = (c.ph.epoch + 1) & 0xffffu;
        if (c.cfg.sec_len) c.ph.sec_index = (c.ph.sec_index + 1) % c.cfg.sec_len;
      }
      c.ph.chip = static_cast<uint32_t>(full >> 32);
      c.ph.code_frac = static_cast<uint32_t>(full & 0xffffffffu);
      c.ph.chip_mod33 = c.ph.chip % 33;
      if (c.cfg.l2c) {
        // the CL generator runs on across the CM period and reloads at its own short cycle
        int64_t moved = (chip_after >> 1) - (chip_before >> 1);
        int64_t count = static_cast<int64_t>(c.ph.cl_count) + moved;
        int64_t cl_len = c.cfg.cl_len;
        if (count >= cl_len) c.cl_reloads_forward++;
        if (count < 0) c.cl_reloads_backward++;
        c.ph.cl_count = static_cast<uint32_t>(((count % cl_len) + cl_len) % cl_len);
        place_generators(s);
        c.cl_prev_known = false;
        c.l2c_steps++;
        if (u.step_sixteenths == -8) c.half_chips_backward++;
      } else {
        uint32_t new_word = c.ph.chip / 32;
        if (new_word != old_word) {
          if (u.step_sixteenths > 0) c.steps_word_forward++;
          else c.steps_word_backward++;
        }
      }
    }
    c.status = u.status;
    if (u.status.slip) {
      c.discontinuous = true;
      c.slip_mark = true;
      c.slips++;
    }
    if (c.status.sync && !old.sync) c.discontinuous = true;
    if (half_cycle(c.cfg, c.status) != half_cycle(c.cfg, old)) c.discontinuous = true;
    if (c.status.state == kTrack && old.state != kTrack) c.band_slip = c.bad;
  }

  // The pilot replica is inverted at inverted polarity, and the snapshot reports the carrier half a
  // cycle back.
  static bool half_cycle(const Config& cfg, const Status& status) {
    return !cfg.l2c && status.sync && status.sec_invert;
  }

  static Phase reported(const Channel& c) {
    Phase p = c.ph;
    if (half_cycle(c.cfg, c.status)) {
      uint64_t carr = (static_cast<uint64_t>(static_cast<uint32_t>(p.carr_cycles)) << 32) | p.carr_frac;
      carr -= uint64_t{1} << 31;
      p.carr_cycles = static_cast<int32_t>(carr >> 32);
      p.carr_frac = static_cast<uint32_t>(carr);
    }
    return p;
  }

  void process(uint64_t t, const Sample samples[2], const bool band_slip[2], bool snap) {
    for (int s = 0; s < slots_used; s++) {
      Channel& c = ch[s];
      apply_pending(s, t);
      if (band_slip[c.cfg.band] || samples[c.cfg.band].bad) c.band_slip = true;
      // The slip bit of a snapshot is the slip mark. An IDLE channel has no measurement, so its
      // snapshot clears neither mark.
      if (snap) {
        Snap r;
        r.slot = s;
        r.phase = reported(c);
        r.status = c.status;
        r.status.slip = c.slip_mark;
        r.last_dump_bad = c.last_dump_bad;
        r.discontinuous = c.discontinuous;
        r.band_slip = c.band_slip;
        snaps.push_back(r);
        if (c.status.state != kIdle) {
          c.discontinuous = false;
          c.slip_mark = false;
        }
      }
      bool active = c.status.state != kIdle;
      const Sample& x = samples[c.cfg.band];
      if (active) {
        if (reload_pending[s]) c.reload = true;
        int k = c.ph.carr_frac >> 27;
        int cs = carrier_cos(k), sn = carrier_sin(k);
        int wi = x.i * cs + x.q * sn;
        int wq = x.q * cs - x.i * sn;
        const int64_t max = (1LL << (acc_width - 1)) - 1, min = -(1LL << (acc_width - 1));
        for (int a = 0; a < kArms; a++) {
          bool parity_hit = false;
          int r = replica(s, a, parity_hit);
          if (parity_hit) c.parity = true;
          if (x.bad) continue;
          int64_t vi = c.acc[a] + r * wi, vq = c.acc[a + 6] + r * wq;
          if (vi > max || vi < min || vq > max || vq < min) c.saturated = true;
          c.acc[a] = std::min(max, std::max(min, vi));
          c.acc[a + 6] = std::min(max, std::max(min, vq));
        }
        if (x.bad) {
          c.bad = true;
          c.discontinuous = true;
        }
      }
      advance(s, t, active);
    }
  }

  void advance(int s, uint64_t t, bool active) {
    Channel& c = ch[s];
    uint64_t carr = (static_cast<uint64_t>(static_cast<uint32_t>(c.ph.carr_cycles)) << 32) | c.ph.carr_frac;
    carr += static_cast<uint64_t>(static_cast<int64_t>(static_cast<int32_t>(c.ph.carr_rate)));
    c.ph.carr_cycles = static_cast<int32_t>(carr >> 32);
    c.ph.carr_frac = static_cast<uint32_t>(carr);
    uint64_t code = static_cast<uint64_t>(c.ph.code_frac) + c.ph.code_rate;
    c.ph.code_frac = static_cast<uint32_t>(code);
    if (!(code >> 32)) return;
    uint32_t before = c.ph.chip;
    c.ph.chip++;
    c.ph.chip_mod33 = (c.ph.chip_mod33 + 1) % 33;
    bool wrap = c.ph.chip == span(c);
    if (wrap) {
      c.ph.chip = 0;
      c.ph.epoch = (c.ph.epoch + 1) & 0xffffu;
      if (c.cfg.sec_len) c.ph.sec_index = (c.ph.sec_index + 1) % c.cfg.sec_len;
    }
    if (c.cfg.l2c && (before & 1u)) {
      c.cl_prev_known = true;
      c.ph.cl_count = (c.ph.cl_count + 1) % c.cfg.cl_len;
      c.ph.cl_state = cl_seq[s][c.ph.cl_count];
      c.ph.cm_state = cm_seq[s][c.ph.chip / 2];
    }
    if (active && c.cfg.dump_chips && (c.ph.chip % c.cfg.dump_chips) == 0) {
      Dump d;
      d.slot = s;
      d.sample = t;
      for (int k = 0; k < kAccs; k++) d.acc[k] = c.acc[k];
      d.bad = c.bad || c.parity || c.reload;
      d.fe_fault = c.bad;
      d.parity = c.parity;
      d.reload = c.reload;
      d.saturated = c.saturated;
      d.phase = c.ph;
      d.status = c.status;
      dumps.push_back(d);
      c.last_dump_bad = d.bad;
      for (auto& a : c.acc) a = 0;
      c.bad = c.parity = c.reload = c.saturated = false;
    }
  }
};

}  // namespace lane_model
