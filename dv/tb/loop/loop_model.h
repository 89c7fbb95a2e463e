// Reference model of the loop engine arithmetic and state machine.
#pragma once

#include <algorithm>
#include <cstdint>
#include <vector>

namespace loop_model {

enum State { IDLE = 0, PULL_IN = 1, TRACK = 2, COAST = 3, REACQ = 4, LOST = 5, ERROR = 6 };
enum EventCode { EV_LOSS_OF_LOCK = 0x03, EV_LOST = 0x04, EV_LOAD_LATE = 0x05, EV_UPDATE_LATE = 0x06,
                 EV_PARITY = 0x0A, EV_SYNC = 0x10, EV_CYCLE_SLIP = 0x11, EV_TRACK = 0x13, EV_CHAN_ERROR = 0x16 };
enum TaskKind { TASK_CONFIRM = 0, TASK_HANDOVER = 1, TASK_REACQ = 2 };
enum ErrorCause { CAUSE_RELOAD_FAIL = 1, CAUSE_PARITY = 2, CAUSE_RELOAD_LIMIT = 3, CAUSE_LENGTHS = 4 };
constexpr unsigned kReloadLimit = 8;
constexpr unsigned kCodeChips = 10230;  // the engine's build in the testbench
constexpr unsigned kShortestE1Table = 25;

struct Profile {
  int32_t pll_k0 = 0, pll_k1 = 0, pll_k2 = 0, fll_k = 0, dll_k0 = 0, dll_k1 = 0, aid_ratio = 0;
  bool third_order = false;
};

struct LockCfg {
  int16_t lock_pli = 26214;
  int16_t loss_pli = 16384;
  uint32_t prompt_min = 0;
  uint8_t lock_dumps = 20;
  uint8_t loss_dumps = 20;
  unsigned cn0_log2 = 5;
  int16_t cn0_offset = 0;
  int16_t cn0_offset_e1 = 1019;
  uint32_t slip_thr = 0;
};

struct RecoverCfg {
  uint16_t coast_window = 50;
  uint8_t return_dumps = 5;
  uint16_t pullin_limit = 100;
  uint16_t reacq_timeout = 500;
  uint8_t reacq_attempts = 3;
  uint8_t bump_limit = 0;
  uint16_t handover_retry = 50;
};

struct ChanCfg {
  bool l2c = false;
  bool e1 = false;
  unsigned code_len = 0;
  unsigned sec_len = 0;
  unsigned dump_chips = 0;
  bool auto_handover = false;
  unsigned pair = 0;
};

// An E1 channel whose code or dump length the build cannot hold.
inline bool no_room(const ChanCfg &k) {
  return k.e1 && (k.code_len > kCodeChips || k.dump_chips == 0 || k.dump_chips > k.code_len);
}

inline bool is_l1c(const ChanCfg &k) { return !k.l2c && !k.e1; }

struct Dump {
  unsigned channel = 0;
  uint64_t sample = 0;
  int32_t acc[12] = {};
  bool fe_fault = false, parity = false, reload = false, saturated = false;
  uint32_t ph_carr = 0, ph_code = 0, ph_chip = 0, ph_frac = 0;
  unsigned ph_sec = 0;
  bool status_sync = false, status_invert = false;  // as the lane applied them
};

// Request to the verification unit: the dump's sample and phase, for the request's channel.
struct Request {
  unsigned kind = TASK_REACQ;
  unsigned channel = 0;
  uint64_t sample = 0;
  uint32_t ph_carr = 0, ph_code = 0, ph_chip = 0, ph_frac = 0;
};

struct Update {
  unsigned channel = 0;
  uint64_t apply = 0;
  bool set_rates = false;
  uint32_t carr_rate = 0, code_rate = 0;
  bool load = false;
  uint32_t ph_carr = 0, ph_code = 0, ph_chip = 0, ph_frac = 0, ph_epoch = 0, ph_cfrac = 0;
  unsigned state = 0;
  bool slip = false, sync = false, invert = false;
  unsigned ph_sec = 0;
  bool step = false;
  int step16 = 0;
};

struct Event {
  unsigned code = 0, channel = 0;
  uint64_t sample = 0;
  uint32_t args[4] = {};
};

struct Record {
  uint64_t beat[16] = {};
};

struct Phase {
  uint32_t carr_rate = 0, code_rate = 0, chip = 0, code_frac = 0, epoch = 0, carr_frac = 0;
};

// FIXED-POINT PRIMITIVES
inline int32_t sat32(__int128 x) {
  if (x > INT32_MAX) return INT32_MAX;
  if (x < INT32_MIN) return INT32_MIN;
  return static_cast<int32_t>(x);
}

inline int64_t sat64(__int128 x) {
  const __int128 hi = static_cast<__int128>(INT64_MAX);
  const __int128 lo = static_cast<__int128>(INT64_MIN);
  if (x > hi) return INT64_MAX;
  if (x < lo) return INT64_MIN;
  return static_cast<int64_t>(x);
}

inline int32_t wrap32(int64_t x) { return static_cast<int32_t>(static_cast<uint32_t>(x)); }

inline __int128 mul_shift(int64_t a, int64_t b, int s) {
  __int128 p = static_cast<__int128>(a) * b;
  p += static_cast<__int128>(1) << (s - 1);
  return p >> s;
}

inline int32_t mul_word(int64_t a, int64_t b, int s) { return sat32(mul_shift(a, b, s)); }
inline int64_t mul_wide(int64_t a, int64_t b, int s) { return sat64(mul_shift(a, b, s)); }

static const uint32_t kAtan[20] = {536870912, 316933406, 167458907, 85004756, 42667331,
                                   21354465,  10679838,  5340245,   2670163,  1335087,
                                   667544,    333772,    166886,    83443,    41722,
                                   20861,     10430,     5215,      2608,     1304};

// Vectoring: returns the raw magnitude and the angle.
inline void vectoring(int32_t X, int32_t Y, bool costas, int64_t &mag, int32_t &angle) {
  int64_t x = 4 * static_cast<int64_t>(X);
  int64_t y = 4 * static_cast<int64_t>(Y);
  uint32_t z = 0;
  if (x < 0) {
    x = -x;
    y = -y;
    z = costas ? 0u : 0x80000000u;
  }
  for (int i = 0; i < 20; i++) {
    int64_t xs = x >> i, ys = y >> i;
    if (y >= 0) {
      x += ys;
      y -= xs;
      z += kAtan[i];
    } else {
      x -= ys;
      y += xs;
      z -= kAtan[i];
    }
  }
  mag = x >> 2;
  angle = static_cast<int32_t>(z);
}

inline int32_t divide(int64_t n, int64_t d) {
  int64_t y = n;
  int64_t z = 0;
  for (int i = 0; i < 20; i++) {
    if (y >= 0) {
      y -= d >> i;
      z += int64_t(1) << (30 - i);
    } else {
      y += d >> i;
      z -= int64_t(1) << (30 - i);
    }
  }
  return static_cast<int32_t>(z);
}

inline uint32_t mitchell(uint64_t x) {
  if (x == 0) return 0;
  int e = 63;
  while (!((x >> e) & 1)) e--;
  uint64_t below = (e == 0) ? 0 : (x & ((uint64_t(1) << e) - 1));
  uint32_t f = (e >= 8) ? static_cast<uint32_t>(below >> (e - 8)) : static_cast<uint32_t>(below << (8 - e));
  return 256u * e + (f & 0xFF);
}

// ENGINE
struct Channel {
  unsigned state = IDLE;
  bool load_pending = false;
  uint64_t load_sample = 0, prev_sample = 0;
  bool prev_valid = false;
  int32_t prev_angle = 0;
  int32_t w = 0, a = 0, k = 0, c0 = 0, k0 = 0;
  unsigned count = 0;
  unsigned state_dumps = 0;
  bool episode = false;
  unsigned attempts = 0;
  unsigned bump_early = 0, bump_late = 0;
  unsigned cn0_count = 0;
  uint64_t sum_mag = 0, sum_pow = 0;
  uint32_t cn0 = 0;
  bool sync = false, invert = false;
  unsigned shift = 0;
  uint32_t window = 0;
  unsigned sign_count = 0, sign_index = 0;
  bool found = false, found_invert = false;
  unsigned found_offset = 0, found_shift = 0, found_mismatches = 0;
  bool armed = false;
  uint32_t reload_sample = 0;
  unsigned reloads = 0;  // successful reports since the code was last clean for an epoch
  bool dirty = false;
};

// A load posted to the lane and not yet reported on.
struct Posted {
  bool valid = false;
  uint64_t apply = 0;
  uint32_t carr_rate = 0, code_rate = 0;
  bool reacq = false;
};

// Match of a sign window against a secondary table, as the sync task runs it.
struct Match {
  unsigned candidates = 0, offset = 0, mismatches = 0;
  bool invert = false;
};

inline Match match_window(uint32_t window, const std::vector<uint8_t> &table, unsigned len, unsigned limit) {
  Match m;
  for (unsigned o = 0; o < len; o++) {
    unsigned miss = 0;
    for (unsigned i = 0; i < 32; i++) miss += ((window >> i) & 1u) != table[(o + i) % len];
    const bool normal = miss <= limit;
    const bool inverted = 32 - miss <= limit;
    if ((normal || inverted) && m.candidates == 0) {
      m.offset = o;
      m.invert = !normal;
      m.mismatches = normal ? miss : 32 - miss;
    }
    m.candidates += unsigned(normal) + unsigned(inverted);
  }
  return m;
}

struct Model {
  Profile profile[4];
  LockCfg lock;
  RecoverCfg recover;
  unsigned chan_profile[32] = {};
  ChanCfg cfg[32];
  std::vector<uint8_t> table[32];
  unsigned sync_limit = 2;
  unsigned channels = 32;
  uint32_t update_delay = 400;
  Channel chan[32];
  std::vector<Update> updates[32];
  std::vector<Record> records[32];
  std::vector<Event> events[32];
  std::vector<Request> requests[32];
  std::vector<Request> request_order;
  std::vector<unsigned> aborts;
  Posted posted[32];
  bool mark[32] = {};
  bool flight[32] = {};
  bool wait[32] = {};
  unsigned wait_count[32] = {};
  unsigned mark_pair[32] = {};
  unsigned drops = 0;
  bool verify_load[32] = {};
  bool rerun_flag[32] = {};
  unsigned rerun_last = 31;
  std::vector<unsigned> reruns;

  // HANDOVER
  void leave(unsigned p) {
    for (unsigned t = 0; t < channels; t++) {
      if (mark[t] && mark_pair[t] == p) {
        aborts.push_back(t);
        mark[t] = false;
      }
      if (wait[t] && mark_pair[t] == p) wait[t] = false;
    }
  }

  bool free_target(unsigned t) const { return chan[t].state == IDLE || chan[t].state == LOST; }

  void handover_request(unsigned t, const Dump &d) {
    Request q;
    q.kind = TASK_HANDOVER;
    q.channel = t;
    q.sample = d.sample + 1;
    q.ph_carr = d.ph_carr;
    q.ph_code = d.ph_code;
    q.ph_chip = d.ph_chip;
    q.ph_frac = d.ph_frac;
    requests[t].push_back(q);
    request_order.push_back(q);
    mark[t] = true;
    flight[t] = true;
    wait[t] = false;
    mark_pair[t] = d.channel;
  }

  void reached_track(const Dump &d) {
    if (!is_l1c(cfg[d.channel])) return;
    for (unsigned t = 0; t < channels; t++) {
      const ChanCfg &k = cfg[t];
      if (t == d.channel || !k.l2c || !k.auto_handover || k.pair != d.channel) continue;
      if (!free_target(t) || flight[t]) continue;
      handover_request(t, d);
    }
  }

  // A kept dump that leaves its channel in TRACK counts the retry waits of its targets.
  void count_retries(const Dump &d) {
    const unsigned target = recover.handover_retry ? recover.handover_retry : 1;
    for (unsigned t = 0; t < channels; t++) {
      if (!wait[t] || mark_pair[t] != d.channel) continue;
      wait_count[t] = std::min(wait_count[t] + 1, 65535u);
      if (wait_count[t] < target || !is_l1c(cfg[d.channel])) continue;
      wait[t] = false;
      if (free_target(t) && !flight[t]) handover_request(t, d);
    }
  }

  // End of a handover task in the verification unit.
  void handover_end(unsigned t, bool loaded) {
    flight[t] = false;
    if (loaded) return;
    mark[t] = false;
    if (chan[mark_pair[t]].state == TRACK && free_target(t)) {
      wait[t] = true;
      wait_count[t] = 0;
    }
  }

  // A command, applied load or ERROR entry of a channel: it leaves TRACK and its own mark and
  // retry wait clear.
  void reset_channel(unsigned c) {
    if (chan[c].state == TRACK) leave(c);
    mark[c] = false;
    wait[c] = false;
  }

  void clear_sync(Channel &ch) {
    ch.sync = ch.invert = false;
    ch.shift = 0;
    ch.window = 0;
    ch.sign_count = ch.sign_index = 0;
    ch.found = false;
  }

  // ERRORS
  void enter_error(unsigned c, unsigned cause, uint64_t sample) {
    reset_channel(c);
    posted[c].valid = false;
    Channel &ch = chan[c];
    ch.state = ERROR;
    ch.episode = false;
    ch.attempts = 0;
    ch.armed = false;
    clear_sync(ch);
    Event e;
    e.code = EV_CHAN_ERROR;
    e.channel = c;
    e.sample = sample;
    e.args[0] = cause;
    events[c].push_back(e);
    Update u;
    u.channel = c;
    u.apply = sample + update_delay;
    u.state = ERROR;
    updates[c].push_back(u);
  }

  void reload_report(unsigned c, bool ok, uint64_t t) {
    Channel &ch = chan[c];
    if (ch.state == IDLE || ch.state == ERROR) return;
    if (ok && ch.reloads == kReloadLimit) {
      enter_error(c, CAUSE_RELOAD_LIMIT, t);
      verify_load[c] = false;
    } else if (ok) {
      if (!ch.armed) ch.reload_sample = uint32_t(t);
      ch.armed = true;
      ch.reloads++;
      ch.dirty = true;
    } else {
      enter_error(c, CAUSE_RELOAD_FAIL, t);
      verify_load[c] = false;
    }
  }

  // Serving a load only posts it. Returns false when the load is dropped.
  bool load(unsigned c, uint64_t apply, const Phase &ph, bool reacq = false, bool from_verify = false,
            unsigned kind = TASK_CONFIRM) {
    if (reacq) kind = TASK_REACQ;
    if (chan[c].state == ERROR || no_room(cfg[c]) || (from_verify && kind == TASK_HANDOVER && !mark[c]) ||
        (from_verify && kind == TASK_REACQ && chan[c].state != REACQ)) {
      drops++;
      return false;
    }
    verify_load[c] = from_verify;
    posted[c].valid = true;
    posted[c].apply = apply;
    posted[c].carr_rate = ph.carr_rate;
    posted[c].code_rate = ph.code_rate;
    posted[c].reacq = from_verify && kind == TASK_REACQ;
    Update u;
    u.channel = c;
    u.apply = apply;
    u.set_rates = true;
    u.carr_rate = ph.carr_rate;
    u.code_rate = ph.code_rate;
    u.load = true;
    u.ph_carr = ph.carr_rate;
    u.ph_code = ph.code_rate;
    u.ph_chip = ph.chip;
    u.ph_frac = ph.code_frac;
    u.ph_epoch = ph.epoch;
    u.ph_cfrac = ph.carr_frac;
    u.state = PULL_IN;
    updates[c].push_back(u);
    return true;
  }

  void start(unsigned c, uint64_t stamp, const Phase &ph) { load(c, stamp + update_delay, ph); }

  // The lane applied the posted load: a reacquisition load goes on with the open loss episode, and
  // any other load ends it.
  void applied(unsigned c) {
    if (!posted[c].valid) return;
    const Posted p = posted[c];
    posted[c].valid = false;
    reset_channel(c);
    Channel &ch = chan[c];
    const bool keep = p.reacq && ch.episode;
    const unsigned attempts = ch.attempts;
    ch = Channel();
    ch.episode = keep;
    ch.attempts = keep ? attempts : 0;
    ch.state = PULL_IN;
    ch.load_pending = true;
    ch.load_sample = p.apply;
    ch.prev_sample = p.apply - 1;
    ch.w = static_cast<int32_t>(p.carr_rate);
    ch.c0 = static_cast<int32_t>(p.carr_rate);
    ch.k0 = static_cast<int32_t>(p.code_rate);
  }

  void refused(unsigned c) { posted[c].valid = false; }

  void stop(unsigned c, uint64_t stamp) {
    reset_channel(c);
    posted[c].valid = false;
    clear_sync(chan[c]);
    chan[c].armed = false;
    chan[c].reloads = 0;
    chan[c].dirty = false;
    chan[c].state = IDLE;
    chan[c].episode = false;
    chan[c].attempts = 0;
    verify_load[c] = false;
    Update u;
    u.channel = c;
    u.apply = stamp + update_delay;
    u.state = IDLE;
    updates[c].push_back(u);
  }

  void late(unsigned lane, unsigned slot, bool refused, uint64_t t, unsigned lane_channels) {
    Event e;
    e.code = refused ? EV_LOAD_LATE : EV_UPDATE_LATE;
    e.channel = lane * lane_channels + slot;
    e.sample = t;
    e.args[0] = lane;
    e.args[1] = slot;
    events[e.channel].push_back(e);
  }

  // One cycle of the rerun flags: serve one, then take this cycle's refusals.
  void rerun_cycle(const std::vector<unsigned> &refused, unsigned channels) {
    int pick = -1;
    for (unsigned k = 1; k <= channels && pick < 0; k++) {
      const unsigned c = (rerun_last + k) % channels;
      if (rerun_flag[c]) pick = int(c);
    }
    if (pick >= 0) {
      rerun_flag[pick] = false;
      rerun_last = unsigned(pick);
      reruns.push_back(unsigned(pick));
      if (mark[pick]) flight[pick] = true;  // the re-run of a handover load is a task of its own
    }
    for (unsigned c : refused) {
      if (verify_load[c]) rerun_flag[c] = true;
    }
  }

  // Returns false when the dump is dropped without a record.
  bool dump(const Dump &d) {
    Channel &ch = chan[d.channel];
    if (ch.state == IDLE || ch.state == ERROR) return false;
    const bool posted_drop = posted[d.channel].valid && (ch.state == PULL_IN || ch.state == TRACK || ch.state == COAST);
    if (posted_drop || (ch.load_pending && d.sample < ch.load_sample)) {
      ch.prev_sample = d.sample;
      return false;
    }
    const Profile &p = profile[chan_profile[d.channel]];
    const bool sync = d.status_sync;

    // DISCRIMINATORS
    int64_t re, rl, rp;
    int32_t ang_e, ang_l, theta;
    vectoring(d.acc[1], d.acc[7], false, re, ang_e);
    vectoring(d.acc[3], d.acc[9], false, rl, ang_l);
    vectoring(d.acc[2], d.acc[8], !sync, rp, theta);
    int64_t rve, rvl;
    int32_t ang_ve, ang_vl;
    vectoring(d.acc[0], d.acc[6], false, rve, ang_ve);
    vectoring(d.acc[4], d.acc[10], false, rvl, ang_vl);
    const int32_t pll = theta;
    int32_t fll = 0;
    if (ch.prev_valid) {
      int32_t delta = wrap32(int64_t(theta) - int64_t(ch.prev_angle));
      if (!sync && (delta > (1 << 30) || delta < -(1 << 30))) {
        delta = static_cast<int32_t>(static_cast<uint32_t>(delta) ^ 0x80000000u);
      }
      fll = delta;
    }
    const int32_t dll = (re + rl == 0) ? 0 : divide(re - rl, re + rl);
    const int32_t m = mul_word(rp, 1304065748, 31);
    const int32_t c = (m == 0) ? 0 : divide(d.acc[2], m);
    const int32_t q = sat32(int64_t(mul_word(c, c, 29)) - (int64_t(1) << 30));
    int32_t pli = (q + (1 << 14)) >> 15;
    if (pli > 32767) pli = 32767;

    // FILTERS
    const int32_t t0 = mul_word(pll, p.pll_k0, 32);
    const int32_t t1 = mul_word(pll, p.pll_k1, 32);
    const int32_t t2 = mul_word(pll, p.pll_k2, 32);
    const int32_t tf = mul_word(fll, p.fll_k, 32);
    const int32_t a_new = sat32(int64_t(ch.a) + t2);
    const int32_t w1 = p.third_order ? sat32(int64_t(ch.w) + a_new) : ch.w;
    const int32_t w_new = sat32(int64_t(sat32(int64_t(w1) + t1)) + tf);
    const int32_t carr = sat32(int64_t(w_new) + t0);
    const int32_t aid = mul_word(sat32(int64_t(carr) - ch.c0), p.aid_ratio, 32);
    const int32_t k_new = sat32(int64_t(ch.k) + mul_word(dll, p.dll_k1, 32));
    const int32_t code = sat32(int64_t(sat32(int64_t(sat32(int64_t(ch.k0) + aid)) + k_new)) +
                               mul_word(dll, p.dll_k0, 32));

    // C/N0
    const bool good = !d.fe_fault && !d.parity && !d.reload;
    const bool faulted = d.fe_fault;
    const unsigned n = lock.cn0_log2;
    const uint64_t sm = ch.sum_mag + static_cast<uint64_t>(m);
    const uint64_t sp = ch.sum_pow + static_cast<uint64_t>(mul_wide(m, m, 8));
    const bool window_end = good && (ch.cn0_count + 1 >= (1u << n));
    uint32_t cn0_new = 0;
    if (window_end) {
      uint64_t u = sm >> n;
      if (u > 0x7FFFFFFFu) u = 0x7FFFFFFFu;
      const int64_t u2 = mul_wide(int64_t(u), int64_t(u), 8);
      int64_t v = int64_t(sp >> n) - u2;
      if (v <= 0) v = 1;
      const int64_t dl = int64_t(mitchell(uint64_t(u2))) - int64_t(mitchell(uint64_t(v)));
      const int32_t b = mul_word(dl, 771, 8);
      const int16_t offset = cfg[d.channel].e1 ? lock.cn0_offset_e1 : lock.cn0_offset;
      int64_t x = sat32(int64_t(b) + offset);
      if (x < 0) x = 0;
      if (x > 65535) x = 65535;
      cn0_new = static_cast<uint32_t>(x);
    }
    const uint32_t cn0_now = window_end ? cn0_new : ch.cn0;

    // STATE MACHINE
    const unsigned cur = ch.state;
    unsigned next = cur;
    unsigned count = ch.count;
    unsigned dumps = ch.state_dumps;
    bool episode = ch.episode;
    unsigned attempts = ch.attempts;
    bool post = false, rates = false, slip = false, ev_track = false, ev_loss = false;
    bool ev_lost = false, request = false, to_reacq = false, to_lost = false;
    const unsigned inc = (ch.count == 255) ? 255 : ch.count + 1;
    const unsigned dumps_inc = (ch.state_dumps == 65535) ? 65535 : ch.state_dumps + 1;
    const unsigned lock_target = lock.lock_dumps ? lock.lock_dumps : 1;
    const unsigned loss_target = lock.loss_dumps ? lock.loss_dumps : 1;
    const unsigned return_target = recover.return_dumps ? recover.return_dumps : 1;
    const unsigned window = recover.coast_window ? recover.coast_window : 1;
    const unsigned pullin_limit = recover.pullin_limit ? recover.pullin_limit : 1;
    const unsigned timeout = recover.reacq_timeout ? recover.reacq_timeout : 1;
    const bool pass = pli >= lock.lock_pli && uint32_t(m) >= lock.prompt_min;
    const bool fail = pli < lock.loss_pli || uint32_t(m) < lock.prompt_min;
    const bool strong = uint32_t(m) >= lock.prompt_min;
    if (cur == PULL_IN) {
      if (good) {
        post = rates = true;
        if (!pass) {
          count = 0;
        } else if (inc >= lock_target) {
          next = TRACK;
          count = 0;
          ev_track = true;
          episode = false;
        } else {
          count = inc;
        }
      } else if (faulted) {
        count = 0;
      }
      if (next == PULL_IN) {
        dumps = dumps_inc;
        to_reacq = ch.episode && dumps_inc >= pullin_limit;
        to_lost = !ch.episode && dumps_inc >= pullin_limit;
      }
    } else if (good && cur == TRACK) {
      post = true;
      const uint32_t mag = (pll < 0) ? uint32_t(-int64_t(pll)) : uint32_t(pll);
      slip = lock.slip_thr != 0 && mag > lock.slip_thr;
      if (!fail) {
        count = 0;
        rates = true;
      } else if (inc >= loss_target) {
        next = COAST;
        count = 0;
        ev_loss = true;
        episode = true;
        attempts = 0;
      } else {
        count = inc;
        rates = true;
      }
    } else if (cur == TRACK && faulted) {
      // a faulted dump pulls the channel in again
      next = PULL_IN;
      count = 0;
      post = true;
    } else if (cur == COAST) {
      dumps = dumps_inc;
      if (good) count = strong ? inc : 0;
      if (good && strong && inc >= return_target) {
        next = PULL_IN;
        count = 0;
        post = true;
      } else {
        to_reacq = dumps_inc >= window;
      }
    } else if (cur == REACQ) {
      dumps = dumps_inc;
      to_reacq = dumps_inc >= timeout;
    }
    if (to_reacq) {
      count = 0;
      post = true;
      rates = false;
      if (attempts < recover.reacq_attempts) {
        next = REACQ;
        request = true;
        attempts++;
      } else {
        next = LOST;
        ev_lost = true;
        episode = false;
      }
    }
    if (to_lost) {
      next = LOST;
      count = 0;
      post = true;
      rates = false;
      ev_lost = true;
    }
    if (to_reacq || next != cur) dumps = 0;

    // BUMP-JUMP
    unsigned bump_early = ch.bump_early, bump_late = ch.bump_late;
    bool step = false;
    int step16 = 0;
    if (next != cur) {
      bump_early = bump_late = 0;
    } else if (good && cur == TRACK && recover.bump_limit != 0) {
      const unsigned e2 = (rve > rp) ? std::min(bump_early + 1, 255u) : (bump_early ? bump_early - 1 : 0);
      const unsigned l2 = (rvl > rp) ? std::min(bump_late + 1, 255u) : (bump_late ? bump_late - 1 : 0);
      if (e2 >= recover.bump_limit || l2 >= recover.bump_limit) {
        step = true;
        step16 = (e2 >= l2) ? 8 : -8;
        bump_early = bump_late = 0;
      } else {
        bump_early = e2;
        bump_late = l2;
      }
    }

    // MEMORY FAULT AFTER A RELOAD
    const uint32_t start_sample = uint32_t(ch.prev_sample + 1);
    const bool reload_after = int32_t(start_sample - ch.reload_sample) > 16;
    const bool parity_fault = ch.armed && reload_after && d.parity;
    if (reload_after) ch.armed = false;

    // E1 LENGTHS
    // With a dump length that divides the code every epoch ends at chip 0.
    const ChanCfg &geometry = cfg[d.channel];
    const bool length_fault =
        geometry.e1 && (no_room(geometry) || (d.ph_chip < geometry.dump_chips && d.ph_chip != 0));
    const bool fault = parity_fault || length_fault;

    // RELOAD LIMIT
    // A dump that ends an epoch clears the count when neither it nor any dump since the last
    // epoch end carried a code fault.
    const bool code_fault = d.parity || d.reload;
    if (d.ph_chip < cfg[d.channel].dump_chips) {
      if (!ch.dirty && !code_fault) ch.reloads = 0;
      ch.dirty = false;
    } else if (code_fault) {
      ch.dirty = true;
    }
    if (fault) {
      next = ERROR;
      count = 0;
      dumps = 0;
      post = true;
      rates = slip = ev_track = ev_loss = ev_lost = request = false;
      episode = false;
      attempts = 0;
      bump_early = bump_late = 0;
      step = false;
      step16 = 0;
    }

    // SECONDARY SYNC
    const ChanCfg &cf = cfg[d.channel];
    const bool eligible = ((is_l1c(cf) && cf.sec_len >= 32) || (cf.e1 && cf.sec_len >= kShortestE1Table)) && !ch.sync;
    const bool ends_epoch = d.ph_chip < cf.dump_chips;
    bool ev_sync = false;
    if (fault) {
      clear_sync(ch);
    } else if (eligible && ends_epoch) {
      const bool found = ch.found;
      ch.found = false;
      if (found) {
        ch.sync = true;
        ch.invert = ch.found_invert;
        ch.shift = ch.found_shift;
        ch.sign_count = 0;
        ev_sync = true;
      } else if (good && cur == TRACK) {
        const unsigned index_next = (ch.sign_index + 1 == cf.sec_len) ? 0 : ch.sign_index + 1;
        const bool restart = ch.sign_count != 0 && d.ph_sec != index_next;
        const unsigned kept = restart ? 0 : ch.sign_count;
        const uint32_t sign = uint32_t(d.acc[2]) >> 31;
        ch.window = (sign << 31) | (ch.window >> 1);
        ch.sign_count = std::min(kept + 1, 32u);
        ch.sign_index = d.ph_sec;
        if (ch.sign_count == 32) {
          const Match mt = match_window(ch.window, table[d.channel], cf.sec_len, sync_limit);
          ch.found = mt.candidates == 1;
          ch.found_offset = mt.offset;
          ch.found_invert = mt.invert;
          ch.found_mismatches = mt.mismatches;
          ch.found_shift = (mt.offset + 32 + cf.sec_len - ch.sign_index) % cf.sec_len;
        }
      } else {
        ch.sign_count = 0;
      }
    }

    // OUTPUTS
    const uint64_t apply = d.sample + update_delay;
    if (post) {
      Update u;
      u.channel = d.channel;
      u.apply = apply;
      u.set_rates = rates;
      u.carr_rate = rates ? uint32_t(carr) : 0;
      u.code_rate = rates ? uint32_t(code) : 0;
      u.state = next;
      u.slip = slip;
      u.sync = ch.sync;
      u.invert = ch.invert;
      u.ph_sec = (ch.sync && !d.status_sync) ? ch.shift : 0;
      u.step = step;
      u.step16 = step16;
      updates[d.channel].push_back(u);
    }
    Record r;
    r.beat[0] = 0x02 | (uint64_t(d.channel) << 8) | (uint64_t(next) << 16) | (uint64_t(d.fe_fault || d.parity || d.reload) << 24) |
                (uint64_t(d.parity) << 25) | (uint64_t(d.saturated) << 26) | (uint64_t(d.status_sync) << 27) |
                (uint64_t(d.reload) << 28) | (uint64_t(d.fe_fault) << 29);
    r.beat[1] = d.sample;
    for (int arm = 0; arm < 6; arm++) {
      r.beat[2 + arm] = uint64_t(uint32_t(d.acc[arm])) | (uint64_t(uint32_t(d.acc[arm + 6])) << 32);
    }
    r.beat[8] = uint64_t(uint32_t(pll)) | (uint64_t(uint32_t(fll)) << 32);
    r.beat[9] = uint64_t(uint32_t(dll)) | (uint64_t(cn0_now) << 32) | (uint64_t(uint16_t(pli)) << 48);
    if (post && rates) r.beat[10] = uint64_t(uint32_t(carr)) | (uint64_t(uint32_t(code)) << 32);
    if (post) r.beat[11] = apply;
    records[d.channel].push_back(r);
    if (ev_track || ev_loss || ev_lost) {
      Event e;
      e.code = ev_track ? EV_TRACK : ev_lost ? EV_LOST : EV_LOSS_OF_LOCK;
      e.channel = d.channel;
      e.sample = d.sample;
      e.args[0] = ev_track ? cn0_now : ev_lost ? (ch.episode ? ch.attempts : 0) : uint32_t(int32_t(pli));
      e.args[1] = ev_track ? uint32_t(int32_t(pli)) : uint32_t(m);
      events[d.channel].push_back(e);
    }
    if (request) {
      Request q;
      q.channel = d.channel;
      q.sample = d.sample + 1;
      q.ph_carr = d.ph_carr;
      q.ph_code = d.ph_code;
      q.ph_chip = d.ph_chip;
      q.ph_frac = d.ph_frac;
      requests[d.channel].push_back(q);
      request_order.push_back(q);
    }
    if (slip) {
      Event e;
      e.code = EV_CYCLE_SLIP;
      e.channel = d.channel;
      e.sample = d.sample;
      e.args[0] = uint32_t(pll);
      events[d.channel].push_back(e);
    }
    if (ev_sync) {
      Event e;
      e.code = EV_SYNC;
      e.channel = d.channel;
      e.sample = d.sample;
      e.args[0] = ch.found_offset;
      e.args[1] = ch.found_invert;
      e.args[2] = ch.found_shift;
      e.args[3] = ch.found_mismatches;
      events[d.channel].push_back(e);
    }
    if (d.parity) {
      Event e;
      e.code = EV_PARITY;
      e.channel = d.channel;
      e.sample = d.sample;
      events[d.channel].push_back(e);
    }
    if (fault) {
      Event e;
      e.code = EV_CHAN_ERROR;
      e.channel = d.channel;
      e.sample = d.sample;
      e.args[0] = length_fault ? CAUSE_LENGTHS : CAUSE_PARITY;
      events[d.channel].push_back(e);
    }
    if (cur == TRACK && next != TRACK) leave(d.channel);
    if (fault) {
      mark[d.channel] = false;
      wait[d.channel] = false;
    }
    if (post) posted[d.channel].valid = false;
    if (ev_track) reached_track(d);
    if (next == TRACK) count_retries(d);

    // STATE UPDATE
    ch.load_pending = false;
    ch.prev_sample = d.sample;
    ch.prev_valid = good;
    ch.state = next;
    ch.count = count;
    ch.state_dumps = dumps;
    ch.episode = episode;
    ch.attempts = attempts;
    ch.bump_early = bump_early;
    ch.bump_late = bump_late;
    if (good) {
      ch.prev_angle = theta;
      if (window_end) {
        ch.cn0_count = 0;
        ch.sum_mag = 0;
        ch.sum_pow = 0;
        ch.cn0 = cn0_new;
      } else {
        ch.cn0_count++;
        ch.sum_mag = sm;
        ch.sum_pow = sp;
      }
    }
    if (post && rates) {
      ch.w = w_new;
      ch.k = k_new;
      if (p.third_order) ch.a = a_new;
    }
    return true;
  }
};

}  // namespace loop_model
