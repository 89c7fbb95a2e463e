// Unit testbench of the loop engine against the reference model.
#include <cmath>
#include <cstdio>
#include <algorithm>
#include <cstdlib>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "Vtb_loop.h"
#include "loop_model.h"
#include "verilated.h"

using namespace loop_model;

namespace {

#ifndef CHANNELS
#define CHANNELS 32
#endif

constexpr unsigned kChannels = CHANNELS;
constexpr unsigned kLaneChannels = kChannels / 2;

// Channels with a part in the tracking scenario.
constexpr unsigned kSlipChannel = 1;
constexpr unsigned kLossChannel = 2;
constexpr unsigned kFoldChannel = 3;
constexpr unsigned kLossChannel2 = kLaneChannels;
constexpr unsigned kBadChannel = kLaneChannels + 1;
constexpr unsigned kSaturatedChannel = kLaneChannels + 2;
constexpr unsigned kWeakChannel = kLaneChannels + 3;
constexpr unsigned kExtremeChannel = kChannels - 2;
constexpr unsigned kFrameCycles = 22;
constexpr uint32_t kUpdateDelay = 400;
constexpr uint64_t kLatencyTarget = 9000;
constexpr unsigned kCodeWords = 320;  // primary words of the default 10,230-chip build

struct Harness {
  Vtb_loop *top;
  Model model;
  uint64_t cycle = 0;
  uint64_t time = 1000;
  unsigned passed = 0, failed = 0;
  std::deque<Dump> fifo[2];
  std::deque<uint64_t> fifo_push[2];
  bool head_seen[2] = {false, false};
  uint64_t head_cycle[2] = {0, 0};
  std::deque<uint64_t> pending_head[32];
  std::deque<uint64_t> pending_push[32];
  uint64_t worst_head = 0;
  uint64_t worst_push = 0;
  uint64_t worst_head_all = 0;
  std::vector<Update> got_updates[32];
  std::vector<Record> got_records[32];
  std::vector<Event> got_events[32];
  std::vector<unsigned> record_order;
  std::vector<Request> got_requests[32];
  std::vector<unsigned> got_reruns;
  std::vector<Request> got_request_order;
  std::vector<unsigned> got_aborts;

  // Code-memory reads of the sync task. The read port grants every cycle, or only in one cycle
  // per frame as with 16 populated slots and busy neighbours.
  bool read_slow = false;
  bool table_tail_junk = false;  // bits past the end of a table read inverted, as if it went on
  bool read_due[2] = {false, false};
  unsigned read_slot[2] = {0, 0}, read_word[2] = {0, 0};
  uint64_t reads = 0, first_read = 0, last_read = 0;
  bool reload_pulse = false;

  // The lane's answer to each load it receives: applied or refused a few cycles after the post,
  // or held until the test reports it.
  enum LaneMode { kApply = 0, kRefuse = 1, kHold = 2 };
  unsigned lane_mode[32] = {};
  bool lane_load[32] = {};
  uint64_t lane_due[32] = {};
  bool lane_refuse[32] = {};
  unsigned applied_reports = 0, refused_reports = 0;

  // SETS APPLIED AT DUMP BOUNDARIES
  // The bench stands for the register block. A set applied at a channel's dump boundary keeps the
  // set it replaced for the engine until the engine releases it with the dump of that boundary.
  // The model runs every dump on the set in force during its integration.
  struct Prior {
    bool valid = false;
    uint64_t sample = 0;
    ChanCfg cfg;
    unsigned profile = 0;
  };
  struct Replaced {
    uint64_t boundary;
    ChanCfg cfg;
    unsigned profile;
  };
  struct DueSet {
    uint64_t cycle;
    unsigned channel;
    uint64_t boundary;
    ChanCfg cfg;
    unsigned profile;
  };
  Prior prior[32];
  std::vector<Replaced> replaced[32];
  std::vector<DueSet> due_sets;
  unsigned set_applies = 0, set_releases = 0;
  bool release_now = false;
  unsigned release_channel = 0;

  explicit Harness(Vtb_loop *t) : top(t) {}

  void check(bool ok, const std::string &what) {
    if (ok) {
      passed++;
    } else {
      failed++;
      std::printf("FAIL: %s\n", what.c_str());
    }
  }

  // A set applied at the boundary that ends the dump of the given sample, one cycle after the
  // dump can first be taken, as the register block applies it after the lane's boundary pulse.
  void apply_at_boundary(unsigned c, const ChanCfg &k, unsigned profile, uint64_t boundary) {
    due_sets.push_back(DueSet{cycle + 1, c, boundary, k, profile});
  }

  void drive_sets() {
    for (auto it = due_sets.begin(); it != due_sets.end();) {
      if (it->cycle > cycle) {
        ++it;
        continue;
      }
      const unsigned c = it->channel;
      check(!prior[c].valid, "the dump of the last boundary started before the next set applies");
      prior[c] = Prior{true, it->boundary, model.cfg[c], model.chan_profile[c]};
      replaced[c].push_back(Replaced{it->boundary, model.cfg[c], model.chan_profile[c]});
      set_config(c, it->cfg);
      model.chan_profile[c] = it->profile;
      top->i_profile[c] = it->profile;
      set_applies++;
      it = due_sets.erase(it);
    }
    for (unsigned c = 0; c < kChannels; c++) {
      const Prior &k = prior[c];
      top->i_prior_valid[c] = k.valid;
      top->i_prior_sample[c] = uint16_t(k.sample);
      top->i_prior_profile[c] = k.profile;
      top->i_prior_signal[c] = k.cfg.e1 ? 2 : k.cfg.l2c ? 1 : 0;
      top->i_prior_code_len[c] = k.cfg.code_len;
      top->i_prior_sec_len[c] = k.cfg.sec_len;
      top->i_prior_dump_chips[c] = k.cfg.dump_chips;
    }
  }

  void after_edge_sets() {
    if (!release_now || !top->i_rst_n) return;
    check(release_channel < kChannels && prior[release_channel].valid, "a release names a kept set");
    if (release_channel < kChannels) prior[release_channel].valid = false;
    set_releases++;
  }

  // The model's dump on the set of its integration: the set replaced at the first boundary at or
  // after the dump, or the applied set.
  bool model_dump(const Dump &d) {
    const unsigned c = d.channel;
    const ChanCfg applied_cfg = model.cfg[c];
    const unsigned applied_profile = model.chan_profile[c];
    for (const Replaced &r : replaced[c]) {
      if (d.sample <= r.boundary) {
        model.cfg[c] = r.cfg;
        model.chan_profile[c] = r.profile;
        break;
      }
    }
    const bool kept = model.dump(d);
    model.cfg[c] = applied_cfg;
    model.chan_profile[c] = applied_profile;
    return kept;
  }

  void drive_dumps() {
    for (int lane = 0; lane < 2; lane++) {
      const bool valid = !fifo[lane].empty();
      top->i_dump_valid[lane] = valid;
      if (valid) {
        const Dump &d = fifo[lane].front();
        top->i_dump_channel[lane] = d.channel;
        top->i_dump_sample[lane] = d.sample;
        for (int k = 0; k < 12; k++) top->i_dump_acc[lane][k] = uint32_t(d.acc[k]);
        top->i_dump_fe_fault[lane] = d.fe_fault;
        top->i_dump_parity[lane] = d.parity;
        top->i_dump_reload[lane] = d.reload;
        top->i_dump_saturated[lane] = d.saturated;
        top->i_dump_ph_carr[lane] = d.ph_carr;
        top->i_dump_ph_code[lane] = d.ph_code;
        top->i_dump_ph_chip[lane] = d.ph_chip;
        top->i_dump_ph_frac[lane] = d.ph_frac;
        top->i_dump_ph_sec[lane] = d.ph_sec;
        top->i_dump_sync[lane] = d.status_sync;
        top->i_dump_invert[lane] = d.status_invert;
        if (!head_seen[lane]) {
          head_seen[lane] = true;
          head_cycle[lane] = cycle;
        }
      }
    }
  }

  // Drives the read answers of this cycle and the grants, which depend on the requests.
  void drive_reads() {
    for (unsigned lane = 0; lane < 2; lane++) {
      top->i_cr_rvalid[lane] = read_due[lane];
      top->i_cr_pilot[lane] = 0;
      top->i_cr_data[lane] = 0;
      if (read_due[lane]) {
        const unsigned c = lane * kLaneChannels + read_slot[lane];
        const std::vector<uint8_t> &t = model.table[c];
        const int word = int(read_word[lane]) - int(kCodeWords);
        check(word >= 0 && word < 32, "a sync read stays in the secondary table");
        uint64_t bits = 0;
        for (unsigned b = 0; b < 64; b++) {
          const size_t index = size_t(word) * 64 + b;
          if (word >= 0 && index < t.size() && t[index]) bits |= uint64_t(1) << b;
          if (word >= 0 && index >= t.size() && table_tail_junk && !t.empty() && !t[index % t.size()]) {
            bits |= uint64_t(1) << b;
          }
        }
        top->i_cr_data[lane] = uint32_t(bits);
        top->i_cr_pilot[lane] = uint32_t(bits >> 32);
      }
    }
    top->eval();
    for (unsigned lane = 0; lane < 2; lane++) {
      top->i_cr_ready[lane] = top->o_cr_valid[lane] && (!read_slow || cycle % kFrameCycles == 3);
    }
    top->eval();
  }

  void after_edge_reads(const bool grant[2], const unsigned slot[2], const unsigned word[2]) {
    for (unsigned lane = 0; lane < 2; lane++) {
      read_due[lane] = grant[lane];
      read_slot[lane] = slot[lane];
      read_word[lane] = word[lane];
      if (grant[lane]) {
        if (reads == 0) first_read = cycle;
        last_read = cycle;
        reads++;
      }
    }
  }

  void clock() {
    top->i_clk = 0;
    top->eval();
    drive_reads();
    bool grant[2];
    unsigned slot[2], word[2];
    for (unsigned lane = 0; lane < 2; lane++) {
      grant[lane] = top->o_cr_valid[lane] && top->i_cr_ready[lane];
      slot[lane] = top->o_cr_slot[lane];
      word[lane] = top->o_cr_word[lane];
    }
    pop_now[0] = top->o_dump_pop[0];
    pop_now[1] = top->o_dump_pop[1];
    release_now = top->o_prior_release;
    release_channel = top->o_prior_channel;
    top->i_clk = 1;
    top->eval();
    after_edge_reads(grant, slot, word);
    after_edge_sets();
  }

  bool pop_now[2] = {false, false};

  // Drives the lane reports due in this cycle, at most one per lane.
  void drive_lane_reports() {
    bool used[2] = {top->i_load_refused[0] || top->i_load_applied[0] || top->i_upd_late[0],
                    top->i_load_refused[1] || top->i_load_applied[1] || top->i_upd_late[1]};
    for (unsigned c = 0; c < kChannels; c++) {
      const unsigned lane = c / kLaneChannels;
      if (!lane_load[c] || lane_due[c] > cycle || used[lane]) continue;
      used[lane] = true;
      lane_load[c] = false;
      top->i_late_slot[lane] = c % kLaneChannels;
      if (lane_refuse[c]) {
        top->i_load_refused[lane] = 1;
        model.late(lane, c % kLaneChannels, true, time, kLaneChannels);
      } else {
        top->i_load_applied[lane] = 1;
      }
    }
  }

  void step() {
    top->i_time = time;
    top->i_frame_cycle = cycle % kFrameCycles;
    drive_dumps();
    drive_sets();
    drive_lane_reports();
    clock();
    bool pop[2] = {pop_now[0], pop_now[1]};
    std::vector<unsigned> refused, applied;
    for (unsigned lane = 0; lane < 2; lane++) {
      const unsigned c = lane * kLaneChannels + top->i_late_slot[lane];
      if (top->i_load_refused[lane]) refused.push_back(c);
      if (top->i_load_applied[lane]) applied.push_back(c);
    }
    model.rerun_cycle(refused, kChannels);
    for (unsigned c : refused) {
      if (model.posted[c].valid) refused_reports++;
      model.refused(c);
    }
    cycle++;
    if (cycle % kFrameCycles == 0) time++;

    // A dump popped in this cycle runs before a load applied in this cycle, and the engine
    // evaluates it when it pops, as the model does here.
    for (int lane = 0; lane < 2; lane++) {
      if (pop[lane]) {
        const Dump &d = fifo[lane].front();
        if (model_dump(d)) {
          pending_head[d.channel].push_back(head_cycle[lane]);
          pending_push[d.channel].push_back(fifo_push[lane].front());
        }
        fifo[lane].pop_front();
        fifo_push[lane].pop_front();
        head_seen[lane] = false;
      }
    }
    for (unsigned c : applied) {
      if (model.posted[c].valid) applied_reports++;
      model.applied(c);
    }
    collect();
    top->i_cmd_valid = 0;
    top->i_vload_valid = 0;
    top->i_reg_valid = 0;
    top->i_hend_valid = 0;
    for (int lane = 0; lane < 2; lane++) {
      top->i_upd_late[lane] = 0;
      top->i_load_refused[lane] = 0;
      top->i_load_applied[lane] = 0;
      top->i_reload_done[lane] = 0;
    }
  }

  // Reports a held load of channel c as applied or refused in the next cycle.
  void lane_report(unsigned c, bool refuse) {
    lane_load[c] = true;
    lane_due[c] = cycle;
    lane_refuse[c] = refuse;
    step();
  }

  // End of a handover task in the verification unit.
  void handover_end(unsigned target, bool loaded) {
    top->i_hend_valid = 1;
    top->i_hend_target = target;
    top->i_hend_loaded = loaded;
    model.handover_end(target, loaded);
    step();
  }

  void collect() {
    for (int lane = 0; lane < 2; lane++) {
      if (!top->o_upd_valid[lane]) continue;
      Update u;
      u.channel = lane * kLaneChannels + top->o_upd_slot[lane];
      u.apply = top->o_upd_apply[lane];
      u.set_rates = top->o_upd_set_rates[lane];
      u.carr_rate = top->o_upd_carr_rate[lane];
      u.code_rate = top->o_upd_code_rate[lane];
      u.load = top->o_upd_load[lane];
      u.ph_carr = top->o_upd_ph_carr[lane];
      u.ph_code = top->o_upd_ph_code[lane];
      u.ph_chip = top->o_upd_ph_chip[lane];
      u.ph_frac = top->o_upd_ph_frac[lane];
      u.ph_epoch = top->o_upd_ph_epoch[lane];
      u.ph_cfrac = top->o_upd_ph_cfrac[lane];
      u.state = top->o_upd_state[lane];
      u.slip = top->o_upd_slip[lane];
      u.sync = top->o_upd_sync[lane];
      u.invert = top->o_upd_invert[lane];
      u.ph_sec = top->o_upd_ph_sec[lane];
      u.step = top->o_upd_step[lane];
      u.step16 = int8_t(top->o_upd_step16[lane]);
      got_updates[u.channel].push_back(u);
      // The lane keeps one pending update per channel, so a later post replaces a load.
      lane_load[u.channel] = u.load && lane_mode[u.channel] != kHold;
      lane_due[u.channel] = cycle + 2;
      lane_refuse[u.channel] = lane_mode[u.channel] == kRefuse;
      if (!u.load && (u.state != IDLE || u.set_rates) && !pending_head[u.channel].empty()) {
        const uint64_t head = pending_head[u.channel].front();
        const uint64_t push = pending_push[u.channel].front();
        if (cycle - head > worst_head) worst_head = cycle - head;
        if (cycle - head > worst_head_all) worst_head_all = cycle - head;
        if (cycle - push > worst_push) worst_push = cycle - push;
      }
    }
    if (top->o_corr_valid) {
      Record r;
      for (int k = 0; k < 16; k++) r.beat[k] = top->o_corr_beat[k];
      const unsigned c = (r.beat[0] >> 8) & 0xFF;
      if (c < kChannels) {
        got_records[c].push_back(r);
        record_order.push_back(c);
        if (!pending_head[c].empty()) {
          pending_head[c].pop_front();
          pending_push[c].pop_front();
        }
      } else {
        check(false, "record channel in range");
      }
    }
    if (top->o_event_valid) {
      Event e;
      e.code = top->o_event_code;
      e.channel = top->o_event_channel;
      e.sample = top->o_event_sample;
      for (int k = 0; k < 4; k++) e.args[k] = top->o_event_args[k];
      if (e.channel < kChannels) got_events[e.channel].push_back(e);
      else check(false, "event channel in range");
    }
    if (top->o_vreq_valid) {
      Request q;
      q.kind = top->o_vreq_kind;
      q.channel = top->o_vreq_channel;
      q.sample = top->o_vreq_sample;
      q.ph_carr = top->o_vreq_carr;
      q.ph_code = top->o_vreq_code;
      q.ph_chip = top->o_vreq_chip;
      q.ph_frac = top->o_vreq_frac;
      check(q.kind == TASK_REACQ || q.kind == TASK_HANDOVER, "a request is a reacquisition or a handover");
      got_request_order.push_back(q);
      if (top->o_vreq_channel < kChannels) got_requests[top->o_vreq_channel].push_back(q);
      else check(false, "request channel in range");
    }
    if (top->o_vabort_valid) got_aborts.push_back(top->o_vabort_channel);
    if (top->o_vrerun_valid) got_reruns.push_back(top->o_vrerun_channel);
  }

  void run(unsigned cycles) {
    for (unsigned i = 0; i < cycles; i++) step();
  }

  void drain() {
    for (unsigned i = 0; i < 200000; i++) {
      if (fifo[0].empty() && fifo[1].empty()) break;
      step();
    }
    run(120);
    for (unsigned c = 0; c < kChannels; c++) check(pending_head[c].empty(), "every kept dump pushed a record");
  }

  // REGISTER BUS
  uint32_t reg_access(bool write, uint32_t addr, uint32_t data, uint32_t strb, bool &error) {
    top->i_reg_valid = 1;
    top->i_reg_write = write;
    top->i_reg_addr = addr;
    top->i_reg_wdata = data;
    top->i_reg_wstrb = strb;
    top->i_time = time;
    top->i_frame_cycle = cycle % kFrameCycles;
    drive_dumps();
    drive_sets();
    clock();
    model.rerun_cycle({}, kChannels);
    cycle++;
    for (int lane = 0; lane < 2; lane++) {
      if (pop_now[lane]) {
        const Dump &d = fifo[lane].front();
        if (model_dump(d)) {
          pending_head[d.channel].push_back(head_cycle[lane]);
          pending_push[d.channel].push_back(fifo_push[lane].front());
        }
        fifo[lane].pop_front();
        fifo_push[lane].pop_front();
        head_seen[lane] = false;
      }
    }
    collect();
    top->i_reg_valid = 0;
    top->i_clk = 0;
    top->eval();
    error = top->o_reg_error;
    const bool ready = top->o_reg_ready;
    const uint32_t rdata = top->o_reg_rdata;
    check(ready, "register response on the next cycle");
    step();
    return rdata;
  }

  void write(uint32_t addr, uint32_t data) {
    bool error;
    reg_access(true, addr, data, 0xF, error);
    check(!error, "write accepted");
  }

  uint32_t read(uint32_t addr) {
    bool error;
    uint32_t v = reg_access(false, addr, 0, 0, error);
    check(!error, "read accepted");
    return v;
  }

  void set_phase(const Phase &ph) {
    top->i_ph_carr = ph.carr_rate;
    top->i_ph_code = ph.code_rate;
    top->i_ph_chip = ph.chip;
    top->i_ph_frac = ph.code_frac;
    top->i_ph_epoch = ph.epoch;
    top->i_ph_cfrac = ph.carr_frac;
  }

  void command(unsigned channel, unsigned op, const Phase &ph) {
    top->i_cmd_valid = 1;
    top->i_cmd_channel = channel;
    top->i_cmd_op = op;
    top->i_cmd_stamp = time;
    set_phase(ph);
    if (op == 2) model.start(channel, time, ph);
    else model.stop(channel, time);
    step();
  }

  void vload(unsigned channel, uint64_t apply, const Phase &ph, bool reacq = false, unsigned kind = TASK_CONFIRM) {
    top->i_vload_valid = 1;
    top->i_vload_channel = channel;
    top->i_vload_apply = apply;
    top->i_vload_kind = reacq ? TASK_REACQ : kind;
    set_phase(ph);
    model.load(channel, apply, ph, reacq, true, kind);
    step();
  }

  void reload(unsigned channel, bool ok) {
    const unsigned lane = channel / kLaneChannels;
    top->i_reload_done[lane] = 1;
    top->i_reload_slot[lane] = channel % kLaneChannels;
    top->i_reload_ok[lane] = ok;
    model.reload_report(channel, ok, time);
    step();
  }

  void set_config(unsigned c, const ChanCfg &k) {
    model.cfg[c] = k;
    top->i_signal[c] = k.e1 ? 2 : k.l2c ? 1 : 0;
    top->i_code_len[c] = k.code_len;
    top->i_sec_len[c] = k.sec_len;
    top->i_dump_chips[c] = k.dump_chips;
    top->i_auto[c] = k.auto_handover;
    top->i_pair[c] = k.pair;
  }

  // The sync bits the lane would have applied at a sample: those of the last update posted for
  // an apply sample at or before it.
  void lane_status(Dump &d) {
    d.status_sync = false;
    d.status_invert = false;
    for (const Update &u : model.updates[d.channel]) {
      if (u.apply <= d.sample) {
        d.status_sync = u.sync;
        d.status_invert = u.invert;
      }
    }
  }

  // Pushes a dump with its phase fields as given, for the sync tests.
  void push_epoch(Dump d) {
    const unsigned lane = d.channel / kLaneChannels;
    lane_status(d);
    fifo[lane].push_back(d);
    fifo_push[lane].push_back(cycle);
  }

  void push(Dump d) {
    const unsigned lane = d.channel / kLaneChannels;
    d.ph_carr = uint32_t(d.sample * 2654435761u) ^ d.channel;
    d.ph_code = 0x40000000u + uint32_t(d.sample);
    d.ph_chip = model.cfg[d.channel].e1 ? 0 : uint32_t(d.sample % 20460);
    d.ph_frac = uint32_t(d.sample * 40503u) << 8;
    fifo[lane].push_back(d);
    fifo_push[lane].push_back(cycle);
  }
};

// SIGNAL MODEL
struct Signal {
  double amp = 3000.0;
  double sigma = 150.0;
  double phase = 0.0;  // cycles
  double freq = 0.0;  // cycles per dump
  double code = 0.0;  // chips, replica lag
  bool flip = true;
};

double triangle(double x) { return std::max(0.0, 1.0 - std::fabs(x)); }

int32_t clip(double v) {
  const double limit = 134217727.0;
  if (v > limit) v = limit;
  if (v < -limit - 1) v = -limit - 1;
  return int32_t(std::lround(v));
}

Dump make_dump(unsigned channel, uint64_t sample, Signal &s, std::mt19937_64 &rng) {
  std::normal_distribution<double> noise(0.0, s.sigma);
  std::bernoulli_distribution coin(0.5);
  Dump d;
  d.channel = channel;
  d.sample = sample;
  const double sign = (s.flip && coin(rng)) ? -1.0 : 1.0;
  const double offsets[6] = {0.5, 0.25, 0.0, -0.25, -0.5, 0.0};
  for (int arm = 0; arm < 6; arm++) {
    const double r = sign * s.amp * triangle(s.code - offsets[arm]);
    d.acc[arm] = clip(r * std::cos(2 * M_PI * s.phase) + noise(rng));
    d.acc[arm + 6] = clip(r * std::sin(2 * M_PI * s.phase) + noise(rng));
  }
  s.phase += s.freq;
  return d;
}

template <typename T>
bool same_update(const T &a, const T &b) {
  return a.apply == b.apply && a.set_rates == b.set_rates && a.carr_rate == b.carr_rate &&
         a.code_rate == b.code_rate && a.load == b.load && a.ph_carr == b.ph_carr &&
         a.ph_code == b.ph_code && a.ph_chip == b.ph_chip && a.ph_frac == b.ph_frac &&
         a.ph_epoch == b.ph_epoch && a.ph_cfrac == b.ph_cfrac && a.state == b.state &&
         a.slip == b.slip && a.sync == b.sync && a.invert == b.invert && a.ph_sec == b.ph_sec &&
         a.step == b.step && a.step16 == b.step16;
}

bool same_record(const Record &a, const Record &b) {
  for (int k = 0; k < 16; k++) {
    if (a.beat[k] != b.beat[k]) return false;
  }
  return true;
}

bool same_event(const Event &a, const Event &b) {
  if (a.code != b.code || a.channel != b.channel || a.sample != b.sample) return false;
  for (int k = 0; k < 4; k++) {
    if (a.args[k] != b.args[k]) return false;
  }
  return true;
}

void compare_all(Harness &h, const char *phase_name) {
  unsigned records = 0, updates = 0, events = 0, requests = 0;
  for (unsigned c = 0; c < kChannels; c++) {
    auto &mu = h.model.updates[c];
    auto &gu = h.got_updates[c];
    bool ok = mu.size() == gu.size();
    for (size_t i = 0; ok && i < mu.size(); i++) {
      if (!same_update(mu[i], gu[i])) {
        ok = false;
        std::printf("  channel %u update %zu: apply %llu/%llu carr %08x/%08x code %08x/%08x state %u/%u "
                    "rates %d/%d load %d/%d slip %d/%d\n",
                    c, i, (unsigned long long)mu[i].apply, (unsigned long long)gu[i].apply, mu[i].carr_rate,
                    gu[i].carr_rate, mu[i].code_rate, gu[i].code_rate, mu[i].state, gu[i].state,
                    mu[i].set_rates, gu[i].set_rates, mu[i].load, gu[i].load, mu[i].slip, gu[i].slip);
      }
    }
    if (mu.size() != gu.size()) std::printf("  channel %u: %zu updates expected, %zu posted\n", c, mu.size(), gu.size());
    h.check(ok, std::string(phase_name) + ": updates of channel " + std::to_string(c));
    updates += mu.size();

    auto &mr = h.model.records[c];
    auto &gr = h.got_records[c];
    ok = mr.size() == gr.size();
    for (size_t i = 0; ok && i < mr.size(); i++) {
      if (!same_record(mr[i], gr[i])) {
        ok = false;
        for (int k = 0; k < 16; k++) {
          if (mr[i].beat[k] != gr[i].beat[k]) {
            std::printf("  channel %u record %zu beat %d: model %016llx rtl %016llx\n", c, i, k,
                        (unsigned long long)mr[i].beat[k], (unsigned long long)gr[i].beat[k]);
          }
        }
      }
    }
    if (mr.size() != gr.size()) std::printf("  channel %u: %zu records expected, %zu pushed\n", c, mr.size(), gr.size());
    h.check(ok, std::string(phase_name) + ": records of channel " + std::to_string(c));
    records += mr.size();

    auto &me = h.model.events[c];
    auto &ge = h.got_events[c];
    ok = me.size() == ge.size();
    for (size_t i = 0; ok && i < me.size(); i++) {
      if (!same_event(me[i], ge[i])) {
        ok = false;
        std::printf("  channel %u event %zu: code %02x/%02x sample %llu/%llu arg0 %08x/%08x\n", c, i, me[i].code,
                    ge[i].code, (unsigned long long)me[i].sample, (unsigned long long)ge[i].sample, me[i].args[0],
                    ge[i].args[0]);
      }
    }
    if (me.size() != ge.size()) std::printf("  channel %u: %zu events expected, %zu pushed\n", c, me.size(), ge.size());
    h.check(ok, std::string(phase_name) + ": events of channel " + std::to_string(c));
    events += me.size();

    auto &mq = h.model.requests[c];
    auto &gq = h.got_requests[c];
    ok = mq.size() == gq.size();
    for (size_t i = 0; ok && i < mq.size(); i++) {
      ok = mq[i].kind == gq[i].kind && mq[i].sample == gq[i].sample && mq[i].ph_carr == gq[i].ph_carr &&
           mq[i].ph_code == gq[i].ph_code && mq[i].ph_chip == gq[i].ph_chip && mq[i].ph_frac == gq[i].ph_frac;
    }
    if (!ok) std::printf("  channel %u: %zu requests expected, %zu raised\n", c, mq.size(), gq.size());
    h.check(ok, std::string(phase_name) + ": requests of channel " + std::to_string(c));
    requests += mq.size();

    h.check(h.top->o_chan_state[c] == h.model.chan[c].state,
            std::string(phase_name) + ": state of channel " + std::to_string(c));
  }
  h.check(h.model.reruns == h.got_reruns, std::string(phase_name) + ": rerun pulses");
  h.check(h.model.aborts == h.got_aborts, std::string(phase_name) + ": handover aborts");
  bool order = h.model.request_order.size() == h.got_request_order.size();
  for (size_t i = 0; order && i < h.got_request_order.size(); i++) {
    order = h.model.request_order[i].channel == h.got_request_order[i].channel &&
            h.model.request_order[i].kind == h.got_request_order[i].kind;
  }
  h.check(order, std::string(phase_name) + ": order of the requests");
  std::printf("%s: %u updates, %u records, %u events, %u requests, %zu reruns compared\n", phase_name, updates,
              records, events, requests, h.got_reruns.size());
}

void reset(Harness &h) {
  h.top->i_rst_n = 0;
  h.top->i_update_delay = kUpdateDelay;
  h.top->i_corr_ready = 1;
  h.top->i_event_ready = 1;
  for (unsigned lane = 0; lane < 2; lane++) {
    h.top->i_reload_done[lane] = 0;
    h.top->i_reload_slot[lane] = 0;
    h.top->i_reload_ok[lane] = 0;
    h.top->i_cr_ready[lane] = 0;
    h.top->i_cr_rvalid[lane] = 0;
    h.top->i_dump_ph_sec[lane] = 0;
    h.top->i_dump_sync[lane] = 0;
    h.top->i_dump_invert[lane] = 0;
  }
  for (unsigned c = 0; c < kChannels; c++) h.set_config(c, ChanCfg());
  h.run(5);
  h.top->i_rst_n = 1;
  h.run(2);
}

void test_registers(Harness &h) {
  h.check(h.read(0x80) == 26214, "LOCK_PLI reset");
  h.check(h.read(0x84) == 16384, "LOSS_PLI reset");
  h.check(h.read(0x8C) == 0x1414, "LOCK_COUNTS reset");
  h.check(h.read(0x90) == 5, "CN0_CTRL reset");
  h.check(h.read(0x1C) == 0, "ORDER reset");
  h.write(0x1C, 0xFFFFFFFF);
  h.check(h.read(0x1C) == 1, "ORDER keeps bit 0 only");
  h.write(0x1C, 0);
  h.write(0x44, 0x12345678);
  bool error;
  h.reg_access(true, 0x44, 0xAABBCCDD, 0x5, error);
  h.check(!error && h.read(0x44) == 0x12BB56DD, "byte strobes on a profile word");
  h.write(0x44, 0);
  h.reg_access(false, 0x100, 0, 0, error);
  h.check(error, "offset outside the window returns an error");
  h.reg_access(true, 0x98, 7, 0xF, error);
  h.check(!error && h.read(0x98) == 0, "read-only EVENT_DROPS ignores writes");
  h.check(h.read(0xA0) == 0x00050032, "COAST_CTRL reset");
  h.check(h.read(0xA4) == 100, "PULLIN_LIMIT reset");
  h.check(h.read(0xA8) == 0x000301F4, "REACQ_CTRL reset");
  h.check(h.read(0xAC) == 0, "RERUNS reset");
  h.write(0xA0, 0xFFFFFFFF);
  h.check(h.read(0xA0) == 0x00FFFFFF, "COAST_CTRL keeps bits 23:0");
  h.write(0xA4, 0xFFFFFFFF);
  h.check(h.read(0xA4) == 0x0000FFFF, "PULLIN_LIMIT keeps bits 15:0");
  h.write(0xA8, 0xFFFFFFFF);
  h.check(h.read(0xA8) == 0x00FFFFFF, "REACQ_CTRL keeps bits 23:0");
  h.write(0xA0, 0x00050032);
  h.write(0xA4, 100);
  h.write(0xA8, 0x000301F4);
  h.check(h.read(0xB0) == 0, "BUMP_CTRL reset");
  h.write(0xB0, 0xFFFFFFFF);
  h.check(h.read(0xB0) == 0xFF, "BUMP_CTRL keeps bits 7:0");
  h.write(0xB0, 0);
  h.check(h.read(0xB4) == 2, "SYNC_CTRL reset");
  h.write(0xB4, 0xFFFFFFFF);
  h.check(h.read(0xB4) == 0x3F, "SYNC_CTRL keeps bits 5:0");
  h.write(0xB4, 2);
  h.check(h.read(0xB8) == 50, "HANDOVER_RETRY reset");
  h.write(0xB8, 0xFFFFFFFF);
  h.check(h.read(0xB8) == 0xFFFF, "HANDOVER_RETRY keeps bits 15:0");
  h.write(0xB8, 50);
  h.check(h.read(0xBC) == 1019, "CN0_OFFSET_E1 reset");
  h.write(0xBC, 0xFFFFFFFF);
  h.check(h.read(0xBC) == 0xFFFF, "CN0_OFFSET_E1 keeps bits 15:0");
  h.write(0xBC, 1019);
  h.reg_access(true, 0xC0, 1, 0xF, error);
  h.check(error, "unmapped offset 0xC0 returns an error");
}

void configure(Harness &h) {
  // Profile 0: second order with FLL; 1: third order; 2: aiding only; 3: large gains for saturation.
  const int32_t gains[4][8] = {
      {1 << 22, 1 << 19, 0, 1 << 21, 1 << 20, 1 << 16, 2788867, 0},
      {3 << 21, 1 << 20, 1 << 16, 1 << 20, -(1 << 19), 1 << 15, 3579139, 1},
      {0, 0, 0, 0, 0, 0, 2788867, 0},
      {0x7FFFFFFF, 0x40000000, -0x7FFFFFFF, 0x7FFFFFFF, 0x7FFFFFFF, 0x7FFFFFFF, -0x7FFFFFFF, 1}};
  for (int p = 0; p < 4; p++) {
    for (int k = 0; k < 8; k++) h.write(0x20 * p + 4 * k, uint32_t(gains[p][k]));
    Profile &m = h.model.profile[p];
    m.pll_k0 = gains[p][0];
    m.pll_k1 = gains[p][1];
    m.pll_k2 = gains[p][2];
    m.fll_k = gains[p][3];
    m.dll_k0 = gains[p][4];
    m.dll_k1 = gains[p][5];
    m.aid_ratio = gains[p][6];
    m.third_order = gains[p][7] & 1;
  }
  h.write(0x80, 26214);
  h.write(0x84, 13107);
  h.write(0x88, 800);
  h.write(0x8C, (3u << 8) | 5u);
  h.write(0x90, (6909u << 16) | 2u);
  h.write(0x94, 0x0C000000);
  h.model.lock.lock_pli = 26214;
  h.model.lock.loss_pli = 13107;
  h.model.lock.prompt_min = 800;
  h.model.lock.lock_dumps = 5;
  h.model.lock.loss_dumps = 3;
  h.model.lock.cn0_log2 = 2;
  h.model.lock.cn0_offset = 6909;
  h.model.lock.slip_thr = 0x0C000000;
  for (unsigned c = 0; c < kChannels; c++) {
    h.model.chan_profile[c] = c % 4;
    h.top->i_profile[c] = c % 4;
  }
}

// An E1 channel of 1,023-chip codes with one dump per epoch.
ChanCfg e1_config(unsigned sec_len) {
  ChanCfg k;
  k.e1 = true;
  k.code_len = 1023;
  k.dump_chips = 1023;
  k.sec_len = sec_len;
  return k;
}

Phase start_phase(unsigned c) {
  Phase ph;
  ph.carr_rate = uint32_t(int32_t(1000000 * (int(c) - 16)));
  ph.code_rate = 0x40000000u + 37 * c;
  ph.chip = 100 + c;
  ph.code_frac = 0x1234567u * c;
  ph.epoch = c;
  ph.carr_frac = 0x9876543u * c;
  return ph;
}

void test_tracking(Harness &h, std::mt19937_64 &rng) {
  std::vector<unsigned> chans;
  for (unsigned c : {0u, 1u, 2u, 3u, 5u, kLossChannel2, kBadChannel, kSaturatedChannel, kWeakChannel,
                     kExtremeChannel}) {
    bool seen = false;
    for (unsigned x : chans) seen |= x == c;
    if (c < kChannels && !seen) chans.push_back(c);
  }
  Signal sig[32];
  for (unsigned c : chans) {
    h.command(c, 2, start_phase(c));
    sig[c].phase = 0.01 * c;
    sig[c].freq = (c % 3 == 0) ? 0.0005 : -0.0002 * c;
    sig[c].code = 0.05 - 0.01 * c;
  }
  sig[kFoldChannel].freq = 0.31;  // folds the FLL before sync
  if (kWeakChannel < kChannels) sig[kWeakChannel].amp = 200.0;  // too weak to pass the lock test
  h.run(30);
  const uint64_t base = h.time;
  const uint64_t period = 40;
  // The first dump of every channel ends before its load sample, so it is dropped.
  for (unsigned k = 0; k < 60; k++) {
    for (unsigned c : chans) {
      Signal &s = sig[c];
      uint64_t sample = base - 3 + kUpdateDelay + k * period + (c % 16);
      if (k == 0) sample = base + kUpdateDelay - 5;
      if (k == 25 && c == kSlipChannel) s.phase += 0.2;  // cycle slip in TRACK
      if (k >= 30 && k < 40 && (c == kLossChannel || c == kLossChannel2)) {
        s.amp = 40.0;  // blockage ends in loss of lock
      }
      Dump d = make_dump(c, sample, s, rng);
      // Bad dumps two apart meet every position of the C/N0 window.
      if ((k == 12 || k == 16) && c == kBadChannel) d.fe_fault = true;
      if ((k == 14 || k == 18) && c == kBadChannel) d.parity = true;
      if (k == 20 && c == kSaturatedChannel) d.saturated = true;
      if (k == 22 && c == kExtremeChannel) {
        for (int a = 0; a < 12; a++) d.acc[a] = 0;  // zero divisors
      }
      if (k == 23 && c == kExtremeChannel) {
        for (int a = 0; a < 12; a++) d.acc[a] = (a < 6) ? INT32_MIN : INT32_MAX;  // widest inputs
      }
      if (k == 24 && c == kExtremeChannel) {
        for (int a = 0; a < 12; a++) d.acc[a] = int32_t(rng());
      }
      h.push(d);
    }
    h.run(unsigned(period * kFrameCycles / 4));
  }
  h.drain();
  compare_all(h, "tracking");
  h.check(h.model.chan[0].state == TRACK, "channel 0 reached TRACK");
  h.check(h.model.chan[kLossChannel].state == COAST, "a blocked channel lost lock");
  if (kWeakChannel < kChannels) {
    h.check(h.model.chan[kWeakChannel].state == PULL_IN, "the weak channel stays in PULL_IN");
  }
  bool slip = false;
  for (auto &e : h.model.events[kSlipChannel]) slip |= e.code == EV_CYCLE_SLIP;
  h.check(slip, "a phase jump in TRACK flagged a cycle slip");
}

void test_commands(Harness &h, std::mt19937_64 &rng) {
  // Stop drops later dumps; a state load from verification is posted unchanged.
  h.command(5, 1, Phase());
  h.run(10);
  Signal s;
  h.push(make_dump(5, h.time + 10, s, rng));
  const unsigned loaded = std::min(9u, kChannels - 1);
  Phase ph = start_phase(loaded);
  const uint64_t apply = h.time + 350;
  h.vload(loaded, apply, ph);
  h.run(10);
  h.push(make_dump(loaded, apply - 2, s, rng));  // ends before the load sample
  h.push(make_dump(loaded, apply + 30, s, rng));  // straddles the load sample
  h.push(make_dump(loaded, apply + 70, s, rng));
  h.drain();

  // Commands pushed while a program runs: four fit, two are dropped.
  h.push(make_dump(0, h.time + 5, s, rng));
  h.run(3);
  for (unsigned c = kChannels - 6; c < kChannels; c++) {
    h.top->i_cmd_valid = 1;
    h.top->i_cmd_channel = c;
    h.top->i_cmd_op = 1;
    h.top->i_cmd_stamp = h.time;
    if (c < kChannels - 2) h.model.stop(c, h.time);
    h.step();
  }
  h.drain();
  h.check(h.read(0x9C) == 2, "CMD_DROPS counts the two commands past the queue");

  // Late reports from the lanes. Lane 0 wins the first grant, so lane 1's second report finds
  // its first still waiting and is dropped.
  h.top->i_upd_late[0] = 1;
  h.top->i_late_slot[0] = 3 % kLaneChannels;
  h.model.late(0, 3 % kLaneChannels, false, h.time, kLaneChannels);
  h.top->i_load_refused[1] = 1;
  h.top->i_late_slot[1] = 0;
  h.model.late(1, 0, true, h.time, kLaneChannels);
  h.step();
  h.top->i_upd_late[1] = 1;
  h.top->i_late_slot[1] = 1;
  h.step();
  h.run(5);
  h.check(h.read(0x98) == 1, "EVENT_DROPS counts a report that met a waiting one");
  h.top->i_upd_late[1] = 1;
  h.top->i_load_refused[1] = 1;
  h.top->i_late_slot[1] = kLaneChannels - 1;
  h.model.late(1, kLaneChannels - 1, true, h.time, kLaneChannels);
  h.step();
  h.run(5);
  h.check(h.read(0x98) == 2, "EVENT_DROPS counts the late update met by a refused load");
  compare_all(h, "commands");
}

uint64_t test_latency(Harness &h, std::mt19937_64 &rng, bool e1 = false) {
  if (e1) {
    for (unsigned c = 0; c < kChannels; c++) h.set_config(c, e1_config(0));
  }
  for (unsigned c = 0; c < kChannels; c++) h.command(c, 2, start_phase(c));
  h.run(20);
  const uint64_t sample = h.time + kUpdateDelay + 50;
  Signal s;
  // One dump each on the load boundary is dropped; the second burst is the one measured.
  for (unsigned c = 0; c < kChannels; c++) h.push(make_dump(c, sample - 100, s, rng));
  h.drain();
  h.worst_head = 0;
  h.worst_push = 0;
  h.record_order.clear();
  // The engine must not wait on the record rings, so the burst runs with both rings stalled.
  h.top->i_corr_ready = 0;
  h.top->i_event_ready = 0;
  for (unsigned c = 0; c < kChannels; c++) h.push(make_dump(c, sample, s, rng));
  h.drain();
  h.top->i_corr_ready = 1;
  h.top->i_event_ready = 1;
  bool order = h.record_order.size() == kChannels;
  for (unsigned i = 0; order && i < kChannels; i++) order = h.record_order[i] == i;
  h.check(order, "simultaneous dumps are served lane 0 first, then lane 1, in slot order");
  std::printf("latency%s: %u dumps on one sample, worst dump-to-update %llu cycles (target %llu), "
              "worst from FIFO head %llu, UPDATE_LATENCY %u\n",
              e1 ? " E1" : "", kChannels, (unsigned long long)h.worst_push, (unsigned long long)kLatencyTarget,
              (unsigned long long)h.worst_head, h.top->o_update_latency);
  h.check(h.worst_push <= kLatencyTarget, "worst dump-to-update within 9,000 cycles");
  h.check(h.worst_push <= 200 * kChannels, "every dump within 200 cycles");
  compare_all(h, e1 ? "latency E1" : "latency");
  if (e1) {
    for (unsigned c = 0; c < kChannels; c++) h.set_config(c, ChanCfg());
  }
  return h.worst_push;
}

// A lane 1 dump that reaches its FIFO head before lane 0's dump of the same sample waits for it.
void test_same_sample(Harness &h, std::mt19937_64 &rng) {
  const unsigned lane0 = 1;
  const unsigned lane1 = kLaneChannels;
  const unsigned last_head = kLaneChannels - 1 + 6;
  Signal s;
  h.run(unsigned(kUpdateDelay + 200) * kFrameCycles);
  auto run_to = [&h](unsigned frame_cycle) {
    while (h.cycle % kFrameCycles != frame_cycle) h.step();
  };

  // Lane 1 slot 0 reaches the head in frame cycle 6, lane 0 slot 1 in cycle 7.
  h.record_order.clear();
  run_to(6);
  h.push(make_dump(lane1, h.time, s, rng));
  h.step();
  h.push(make_dump(lane0, h.time, s, rng));
  h.drain();
  bool order = h.record_order.size() == 2 && h.record_order[0] == lane0 && h.record_order[1] == lane1;
  h.check(order, "lane 0 dump of a sample is served before lane 1 dump that reached its head first");

  // Alone, the lane 1 dump leaves once lane 0's last slot has passed its head cycle.
  h.record_order.clear();
  run_to(6);
  h.push(make_dump(lane1, h.time, s, rng));
  run_to(last_head);
  const bool held = !h.fifo[1].empty();
  h.step();
  const bool taken = h.fifo[1].empty();
  h.check(held && taken, "a lone lane 1 dump waits exactly until lane 0's last head cycle");
  h.drain();

  // A lane 1 dump of an earlier sample is not held.
  h.record_order.clear();
  run_to(2);
  h.push(make_dump(lane1, h.time - 1, s, rng));
  h.step();
  h.check(h.fifo[1].empty(), "a lane 1 dump of an earlier sample is taken at once");
  h.drain();
  h.check(h.record_order.size() == 1 && h.record_order[0] == lane1, "the earlier-sample dump pushed its record");
  compare_all(h, "same sample");
}

// Loss episodes: a return from COAST, an answered REACQ that locks, an answered REACQ whose
// pull-in fails and runs out of attempts, and a REACQ that is never answered.
void test_recovery(Harness &h, std::mt19937_64 &rng, bool e1 = false) {
  const unsigned chans[4] = {0, 1, kLaneChannels, kLaneChannels + 1};
  if (e1) {
    for (unsigned c : chans) h.set_config(c, e1_config(0));
  }
  enum { kReturn = 0, kAnswered = 1, kFailed = 2, kSilent = 3 };
  h.write(0xA0, (2u << 16) | 6u);
  h.write(0xA4, 8);
  h.write(0xA8, (2u << 16) | 4u);
  h.model.recover.return_dumps = 2;
  h.model.recover.coast_window = 6;
  h.model.recover.pullin_limit = 8;
  h.model.recover.reacq_timeout = 4;
  h.model.recover.reacq_attempts = 2;
  Signal sig[4];
  size_t events_before[4], asked[4];
  for (unsigned i = 0; i < 4; i++) {
    events_before[i] = h.model.events[chans[i]].size();
    asked[i] = h.model.requests[chans[i]].size();
    h.command(chans[i], 2, start_phase(chans[i]));
    sig[i].freq = 0.0005;
    sig[i].code = 0.02;
  }
  h.run(30);
  const uint64_t base = h.time + kUpdateDelay + 10;
  const uint64_t period = 40;
  unsigned answered[4] = {};
  for (unsigned r = 0; r < 34; r++) {
    for (unsigned i = 0; i < 4; i++) {
      bool strong = r < 10;
      if (i == kReturn) strong = r < 10 || r >= 14;
      if (i == kAnswered) strong = r < 10 || r >= 19;
      sig[i].amp = strong ? 3000.0 : 40.0;
      Dump d = make_dump(chans[i], base + r * period + i, sig[i], rng);
      if (i == kSilent && r == 15) d.fe_fault = true;  // a bad dump still counts toward the window
      h.push(d);
    }
    h.drain();
    for (unsigned i : {unsigned(kAnswered), unsigned(kFailed)}) {
      if (answered[i] == 0 && h.model.requests[chans[i]].size() > asked[i]) {
        h.vload(chans[i], h.time + 20, start_phase(chans[i]), true);
        answered[i]++;
      }
    }
  }
  h.drain();
  compare_all(h, e1 ? "recovery E1" : "recovery");
  h.check(h.model.chan[chans[kReturn]].state == TRACK, "a return from COAST locks again");
  h.check(h.model.requests[chans[kReturn]].size() == asked[kReturn], "a return raises no request");
  h.check(h.model.chan[chans[kAnswered]].state == TRACK, "an answered REACQ locks again");
  h.check(h.model.requests[chans[kAnswered]].size() == asked[kAnswered] + 1, "one request before the answer");
  h.check(h.model.chan[chans[kFailed]].state == LOST, "a failed pull-in ends in LOST");
  h.check(h.model.requests[chans[kFailed]].size() == asked[kFailed] + 2, "the failed pull-in raised a second request");
  h.check(h.model.chan[chans[kSilent]].state == LOST, "an unanswered REACQ ends in LOST");
  h.check(h.model.requests[chans[kSilent]].size() == asked[kSilent] + 2, "a time-out raised a second request");
  for (unsigned i = 0; i < 4; i++) {
    unsigned loss = 0, lost = 0;
    const auto &ev = h.model.events[chans[i]];
    for (size_t k = events_before[i]; k < ev.size(); k++) {
      loss += ev[k].code == EV_LOSS_OF_LOCK;
      lost += ev[k].code == EV_LOST;
    }
    h.check(loss == 1, "one EV_LOSS_OF_LOCK per episode");
    uint64_t opened = 0, closed = 0;
    for (size_t k = events_before[i]; k < ev.size(); k++) {
      if (ev[k].code == EV_LOSS_OF_LOCK) opened = ev[k].sample;
      if (ev[k].code == EV_LOST || (opened && ev[k].code == EV_TRACK)) closed = ev[k].sample;
    }
    unsigned dumps = 0;
    for (auto &rec : h.model.records[chans[i]]) dumps += rec.beat[1] > opened && rec.beat[1] <= closed;
    h.check(opened && closed && dumps <= 6 + 8 + 2 * (4 + 8), "an episode ends within its bound");
    h.check(lost == ((i == kFailed || i == kSilent) ? 1u : 0u), "one EV_LOST when attempts run out");
  }
  if (e1) {
    for (unsigned c : chans) h.set_config(c, ChanCfg());
  }
}

// Refused state loads: those from the verification unit come back as reruns, round robin.
void test_rerun(Harness &h) {
  const unsigned lc = kLaneChannels;
  for (unsigned c : {1u, 2u, 3u, lc, lc + 1}) h.lane_mode[c] = Harness::kHold;
  for (unsigned c : {1u, 2u, lc, lc + 1}) h.vload(c, h.time + 600, start_phase(c));
  h.command(3, 2, start_phase(3));
  h.run(5);
  auto refuse = [&](int slot0, int slot1) {
    const int slots[2] = {slot0, slot1};
    for (unsigned lane = 0; lane < 2; lane++) {
      if (slots[lane] < 0) continue;
      h.top->i_load_refused[lane] = 1;
      h.top->i_late_slot[lane] = unsigned(slots[lane]);
      h.model.late(lane, unsigned(slots[lane]), true, h.time, lc);
    }
    h.step();
  };
  const size_t before = h.got_reruns.size();
  refuse(1, 0);  // both lanes in one cycle
  refuse(2, -1);  // and the next cycle
  h.run(4);
  refuse(3, 1);  // a host start is not rerun
  refuse(1, -1);
  h.run(8);
  std::vector<unsigned> expected(h.model.reruns.begin() + before, h.model.reruns.end());
  const std::vector<unsigned> wanted = {1, 2, lc, lc + 1, 1};
  h.check(expected == wanted, "the model serves the reruns round robin");
  h.check(h.read(0xAC) == h.got_reruns.size(), "RERUNS counts the pulses");
  for (unsigned c : {1u, 2u, 3u, lc, lc + 1}) h.lane_mode[c] = Harness::kApply;
  compare_all(h, "rerun");
}

// Bump-jump: a replica half a chip late or early steps toward the stronger very early or very
// late arm; a centred one never steps.
void test_bump(Harness &h, std::mt19937_64 &rng) {
  const unsigned chans[3] = {2, 3, kLaneChannels + 2};
  const double offsets[3] = {0.4, -0.4, 0.0};
  h.write(0xB0, 3);
  h.model.recover.bump_limit = 3;
  Signal sig[3];
  for (unsigned i = 0; i < 3; i++) {
    h.command(chans[i], 2, start_phase(chans[i]));
    sig[i].freq = 0.0005;
    sig[i].code = offsets[i];
  }
  h.run(30);
  const uint64_t base = h.time + kUpdateDelay + 10;
  const uint64_t period = 40;
  for (unsigned r = 0; r < 24; r++) {
    for (unsigned i = 0; i < 3; i++) h.push(make_dump(chans[i], base + r * period + i, sig[i], rng));
    h.run(unsigned(period * kFrameCycles / 4));
  }
  h.drain();
  compare_all(h, "bump-jump");
  int steps[3] = {};
  bool mixed[3] = {};
  for (unsigned i = 0; i < 3; i++) {
    for (auto &u : h.model.updates[chans[i]]) {
      if (!u.step) continue;
      mixed[i] |= steps[i] != 0 && (steps[i] > 0) != (u.step16 > 0);
      steps[i] += u.step16;
    }
  }
  h.check(steps[0] > 0 && !mixed[0], "a late replica steps toward the very early arm");
  h.check(steps[1] < 0 && !mixed[1], "an early replica steps toward the very late arm");
  h.check(steps[2] == 0, "a centred replica does not step");
  h.write(0xB0, 0);
  h.model.recover.bump_limit = 0;
}

// SECONDARY SYNC
// Epoch dumps of one channel: the lane's secondary index runs from lane_start, the true one from
// true_start, and the prompt carries the true bit, inverted by the polarity and by injected errors.
struct SyncChannel {
  unsigned channel = 0;
  unsigned len = 0;
  unsigned lane_start = 0, true_start = 0;
  bool invert = false;
  std::vector<unsigned> errors;  // epochs whose sign is flipped
};

Dump epoch_dump(Harness &h, const SyncChannel &sc, unsigned k, uint64_t sample, std::mt19937_64 &rng) {
  std::normal_distribution<double> noise(0.0, 60.0);
  Dump d;
  d.channel = sc.channel;
  d.sample = sample;
  d.ph_chip = 0;
  d.ph_sec = (sc.lane_start + k + 1) % sc.len;
  d.ph_carr = 0x1000u + k;
  d.ph_code = 0x40000000u;
  d.ph_frac = k << 12;
  h.lane_status(d);
  bool negative = h.model.table[sc.channel][(sc.true_start + k) % sc.len] ^ sc.invert;
  for (unsigned e : sc.errors) negative ^= e == k;
  if (d.status_sync) negative = false;  // the lane wipes the code once it is synchronized
  const double offsets[6] = {0.5, 0.25, 0.0, -0.25, -0.5, 0.0};
  for (int arm = 0; arm < 6; arm++) {
    const double r = (negative ? -1.0 : 1.0) * 3000.0 * triangle(0.02 - offsets[arm]);
    d.acc[arm] = clip(r * std::cos(0.01) + noise(rng));
    d.acc[arm + 6] = clip(r * std::sin(0.01) + noise(rng));
  }
  return d;
}

std::vector<uint8_t> random_table(unsigned len, std::mt19937_64 &rng) {
  std::vector<uint8_t> t(len);
  for (auto &b : t) b = rng() & 1u;
  return t;
}

const Event *find_event(const std::vector<Event> &events, unsigned code, size_t from = 0) {
  for (size_t i = from; i < events.size(); i++) {
    if (events[i].code == code) return &events[i];
  }
  return nullptr;
}

// Five channels: normal and inverted polarity, a window that matches three offsets, and windows
// with errors at and one above the mismatch limit.
void test_sync(Harness &h, std::mt19937_64 &rng) {
  const unsigned lc = kLaneChannels;
  enum { kNormal = 0, kInverted = 1, kRepeated = 2, kAtLimit = 3, kAboveLimit = 4 };
  SyncChannel sc[5];
  sc[kNormal] = {1, 100, 7, 58, false, {}};
  sc[kInverted] = {lc + 1, 2047, 2000, 13, true, {}};
  sc[kRepeated] = {2, 96, 0, 5, false, {}};
  sc[kAtLimit] = {lc + 2, 64, 30, 61, false, {}};
  sc[kAboveLimit] = {3, 1800, 1799, 0, true, {}};
  size_t events_before[5];
  for (unsigned i = 0; i < 5; i++) {
    h.command(sc[i].channel, 1, Phase());
    ChanCfg k;
    k.sec_len = sc[i].len;
    k.dump_chips = 1023;
    h.set_config(sc[i].channel, k);
    h.model.table[sc[i].channel] = random_table(sc[i].len, rng);
  }
  // A table of period 32 matches every window at three offsets.
  for (unsigned b = 32; b < 96; b++) h.model.table[sc[kRepeated].channel][b] = h.model.table[sc[kRepeated].channel][b % 32];
  h.model.sync_limit = 2;
  h.write(0xB4, 2);
  h.run(30);
  for (unsigned i = 0; i < 5; i++) {
    events_before[i] = h.model.events[sc[i].channel].size();
    h.command(sc[i].channel, 2, start_phase(sc[i].channel));
  }
  h.run(30);

  // Five dumps pull in, the next 32 fill the window and the one after takes the result.
  const unsigned pull_in = 5;
  for (unsigned e : {pull_in + 4, pull_in + 20}) sc[kAtLimit].errors.push_back(e);
  for (unsigned e : {pull_in + 28, pull_in + 30, pull_in + 31}) sc[kAboveLimit].errors.push_back(e);
  h.read_slow = true;
  const uint64_t base = h.time + kUpdateDelay + 10;
  const uint64_t period = 300;
  std::vector<uint64_t> samples;
  for (unsigned k = 0; k < pull_in + 36; k++) {
    samples.push_back(base + k * period);
    for (unsigned i = 0; i < 5; i++) h.push_epoch(epoch_dump(h, sc[i], k, base + k * period + i, rng));
    h.drain();
    h.run(unsigned(period * kFrameCycles / 2));
  }
  h.read_slow = false;
  compare_all(h, "sync");

  for (unsigned i = 0; i < 5; i++) {
    const auto &ev = h.model.events[sc[i].channel];
    const Event *track = find_event(ev, EV_TRACK, events_before[i]);
    const Event *sync = find_event(ev, EV_SYNC, events_before[i]);
    const bool expect = i == kNormal || i == kInverted || i == kAtLimit;
    h.check(track != nullptr, "sync channel " + std::to_string(i) + " reached TRACK");
    h.check((sync != nullptr) == expect, "sync channel " + std::to_string(i) + (expect ? " synchronized" : " did not synchronize"));
    if (!sync || !track) continue;
    // The first sign comes from the dump after EV_TRACK, so the 32nd is 32 dumps after it.
    unsigned k_track = 0;
    while (k_track < samples.size() && samples[k_track] + i != track->sample) k_track++;
    const unsigned k_last = k_track + 32;
    const unsigned len = sc[i].len;
    const unsigned offset = (sc[i].true_start + k_last - 31) % len;
    const unsigned shift = (sc[i].true_start + len - sc[i].lane_start) % len;
    h.check(sync->sample == samples[k_last + 1] + i, "EV_SYNC comes with the dump after the window");
    h.check(sync->args[0] == offset, "EV_SYNC offset of the oldest sign");
    h.check(sync->args[1] == uint32_t(sc[i].invert), "EV_SYNC polarity");
    h.check(sync->args[2] == shift, "EV_SYNC shift from the lane's index to the table's");
    h.check(sync->args[3] == (i == kAtLimit ? 2u : 0u), "EV_SYNC mismatch count");
  }
  for (unsigned i = 0; i < 5; i++) {
    bool carried = false, later = true;
    for (auto &u : h.model.updates[sc[i].channel]) {
      if (u.sync && u.ph_sec != 0) carried = true;
    }
    (void)later;
    const bool expect = i == kNormal || i == kInverted || i == kAtLimit;
    h.check(carried == expect, "the sync shift reaches the lane through the updates");
  }
}

// Every channel completes its window on the same dump sample. The updates must still land within
// 9,000 cycles, and every match must end before the next epoch.
void test_sync_burst(Harness &h, std::mt19937_64 &rng) {
  std::vector<SyncChannel> sc(kChannels);
  for (unsigned c = 0; c < kChannels; c++) {
    h.command(c, 1, Phase());
    sc[c] = {c, 2047, (c * 97) % 2047, (c * 331 + 5) % 2047, (c % 3) == 1, {}};
    ChanCfg k;
    k.sec_len = 2047;
    k.dump_chips = 1023;
    h.set_config(c, k);
    h.model.table[c] = random_table(2047, rng);
  }
  h.run(30);
  size_t events_before[32];
  for (unsigned c = 0; c < kChannels; c++) {
    events_before[c] = h.model.events[c].size();
    h.command(c, 2, start_phase(c));
  }
  h.run(30);
  h.read_slow = true;
  const uint64_t base = h.time + kUpdateDelay + 10;
  uint64_t sample = base;
  uint64_t worst = 0;
  uint64_t match_cycles = 0;
  const unsigned dumps = 5 + 32 + 2;
  for (unsigned k = 0; k < dumps; k++) {
    h.worst_push = 0;
    h.reads = 0;
    const uint64_t start = h.cycle;
    for (unsigned c = 0; c < kChannels; c++) h.push_epoch(epoch_dump(h, sc[c], k, sample, rng));
    h.drain();
    // The last epochs are long, so the matches of every channel fit in one.
    const bool long_epoch = k + 4 >= dumps;
    h.run(unsigned((long_epoch ? 2000 : 120) * kFrameCycles));
    if (h.reads) match_cycles = std::max(match_cycles, h.last_read + 1 - start);
    worst = std::max(worst, h.worst_push);
    sample += long_epoch ? 2000 : 120;
  }
  h.read_slow = false;
  compare_all(h, "sync burst");
  unsigned synced = 0;
  for (unsigned c = 0; c < kChannels; c++) synced += find_event(h.model.events[c], EV_SYNC, events_before[c]) != nullptr;
  std::printf("sync burst: %u channels, worst dump-to-update %llu cycles (target %llu), all matches in %llu cycles "
              "(%llu samples) with one read grant per frame\n",
              synced, (unsigned long long)worst, (unsigned long long)kLatencyTarget,
              (unsigned long long)match_cycles, (unsigned long long)(match_cycles / kFrameCycles));
  h.check(synced == kChannels, "every channel synchronized on the same dump");
  h.check(worst <= kLatencyTarget, "updates within 9,000 cycles while every channel syncs");
  h.check(match_cycles > 0 && match_cycles < 2000 * kFrameCycles, "every match ends within the epoch");
  for (unsigned c = 0; c < kChannels; c++) h.set_config(c, ChanCfg());
}

// HANDOVER
// An L1C channel with four L2C partners: one IDLE that is loaded, one IDLE that is never
// answered, one started (so not IDLE or LOST), and one without automatic handover.
void test_handover(Harness &h, std::mt19937_64 &rng) {
  const unsigned lc = kLaneChannels;
  const unsigned pilot = 1, loaded = lc + 1, busy = 2, waiting = lc + 2, manual = 3;
  for (unsigned c : {pilot, loaded, busy, waiting, manual}) h.command(c, 1, Phase());
  for (unsigned c : {loaded, busy, waiting, manual}) {
    ChanCfg k;
    k.l2c = true;
    k.auto_handover = c != manual;
    k.pair = pilot;
    h.set_config(c, k);
  }
  h.set_config(pilot, ChanCfg());
  h.run(30);
  h.command(pilot, 2, start_phase(pilot));
  h.command(busy, 2, start_phase(busy));
  h.run(30);
  const size_t aborts_before = h.model.aborts.size();
  size_t before[32];
  for (unsigned c = 0; c < kChannels; c++) before[c] = h.model.requests[c].size();
  auto asked = [&](unsigned c) { return h.model.requests[c].size() - before[c]; };
  const size_t drops_before = h.model.drops;
  const uint32_t reg_drops_before = h.read(0x9C);
  Signal s;
  s.freq = 0.0005;
  s.code = 0.02;
  uint64_t sample = h.time + kUpdateDelay + 10;
  auto feed = [&](unsigned n, double amp) {
    for (unsigned k = 0; k < n; k++) {
      s.amp = amp;
      h.push(make_dump(pilot, sample, s, rng));
      sample += 40;
      h.drain();
    }
  };

  // TRACK asks for the two IDLE partners, in channel order.
  feed(6, 3000.0);
  h.check(h.model.chan[pilot].state == TRACK, "the L1C channel reached TRACK");
  h.check(asked(loaded) == 1 && asked(waiting) == 1, "a request for each IDLE partner");
  h.check(asked(busy) == 0 && asked(manual) == 0, "no request for a busy partner or one without automatic handover");

  // One partner is loaded, then the L1C channel loses lock: only the other is aborted, and its
  // late load is dropped.
  h.handover_end(loaded, true);
  h.vload(loaded, h.time + 300, start_phase(loaded), false, TASK_HANDOVER);
  feed(4, 40.0);
  h.check(h.model.chan[pilot].state == COAST, "the L1C channel lost lock");
  h.handover_end(waiting, false);
  h.vload(waiting, h.time + 300, start_phase(waiting), false, TASK_HANDOVER);
  h.run(10);
  h.check(h.model.chan[waiting].state == IDLE, "a load that crossed its abort is dropped");
  h.check(h.read(0x9C) == reg_drops_before + uint32_t(h.model.drops - drops_before), "CMD_DROPS counts the dropped load");

  // Back in TRACK the waiting partner is asked again; a stop of the L1C channel aborts it.
  feed(10, 3000.0);
  h.check(h.model.chan[pilot].state == TRACK, "the L1C channel is back in TRACK");
  h.check(asked(waiting) == 2, "the aborted partner is asked again");
  h.check(asked(loaded) == 1, "the loaded partner is not asked again");
  h.command(pilot, 1, Phase());
  h.run(10);
  h.handover_end(waiting, false);
  const std::vector<unsigned> expected(h.model.aborts.begin() + aborts_before, h.model.aborts.end());
  h.check(expected == std::vector<unsigned>({waiting, waiting}), "one abort at the loss and one at the stop");
  compare_all(h, "handover");
  for (unsigned c : {pilot, loaded, busy, waiting, manual}) {
    h.command(c, 1, Phase());
    h.set_config(c, ChanCfg());
  }
  h.run(10);
}

// ERROR
// A failed reload, a parity error that persists after a reload, a parity error from before a
// reload, and reports that are ignored.
void test_errors(Harness &h, std::mt19937_64 &rng) {
  const unsigned lc = kLaneChannels;
  const unsigned failed = 1, persistent = lc + 1, cured = 2, idle = lc + 2;
  for (unsigned c : {failed, persistent, cured, idle}) h.command(c, 1, Phase());
  h.run(10);
  const uint32_t drops_before = h.read(0x9C);
  const size_t model_drops = h.model.drops;
  for (unsigned c : {failed, persistent, cured}) h.command(c, 2, start_phase(c));
  h.run(unsigned(kUpdateDelay + 20) * kFrameCycles);
  Signal s;
  s.freq = 0.0005;
  s.code = 0.02;
  auto dump = [&](unsigned c, uint64_t sample, bool parity) {
    Dump d = make_dump(c, sample, s, rng);
    d.parity = parity;
    h.push(d);
    h.drain();
  };

  // A failed reload: ERROR at once, its dumps are dropped, start and loads are refused.
  dump(failed, h.time - 5, false);
  h.reload(failed, false);
  h.run(5);
  h.check(h.model.chan[failed].state == ERROR, "a failed reload enters ERROR");
  dump(failed, h.time + 5, false);
  h.command(failed, 2, start_phase(failed));
  h.vload(failed, h.time + 300, start_phase(failed), true);
  h.run(5);
  h.check(h.model.chan[failed].state == ERROR, "only a stop leaves ERROR");
  h.command(failed, 1, Phase());
  h.run(5);
  h.check(h.model.chan[failed].state == IDLE, "a stop takes the channel to IDLE");

  // A parity error in an integration that began before the reload sample is not persistent; the
  // next one is.
  // The second parity dump below begins 5 samples after the report, inside the guard.
  dump(persistent, h.time - 5, false);
  dump(cured, h.time - 5, false);
  const uint64_t reported = h.time;
  h.reload(persistent, true);
  h.reload(cured, true);
  h.run(3);
  dump(persistent, reported + 2, true);
  h.check(h.model.chan[persistent].state != ERROR, "a parity error from before the reload is not persistent");
  dump(persistent, reported + 40, true);
  h.check(h.model.chan[persistent].state != ERROR, "a parity error just after the reload is not persistent");
  dump(cured, reported + 40, false);
  dump(cured, reported + 60, false);
  dump(persistent, reported + 80, true);
  h.check(h.model.chan[persistent].state == ERROR, "a parity error after the reload enters ERROR");
  dump(cured, reported + 100, true);
  h.check(h.model.chan[cured].state != ERROR, "a clean dump after the reload ends the check");

  // Reports for an IDLE channel and for one in ERROR are ignored.
  h.reload(idle, false);
  h.reload(persistent, false);
  h.run(5);
  h.check(h.model.chan[idle].state == IDLE, "a report for an IDLE channel is ignored");
  h.check(h.read(0x9C) == drops_before + uint32_t(h.model.drops - model_drops), "CMD_DROPS counts the refused start and load");
  compare_all(h, "errors");
  unsigned causes = 0;
  for (unsigned c : {failed, persistent}) {
    for (auto &e : h.model.events[c]) causes += e.code == EV_CHAN_ERROR ? e.args[0] : 0;
  }
  h.check(causes == CAUSE_RELOAD_FAIL + CAUSE_PARITY, "one EV_CHAN_ERROR of each cause");
  for (unsigned c : {failed, persistent, cured, idle}) h.command(c, 1, Phase());
  h.run(10);
}

// RELOAD LIMIT
// A word that every reload leaves bad, with reload-flagged dumps in every epoch, enters ERROR with
// cause 3 at its ninth report. A clean epoch and a restart each clear the count.
void test_reload_limit(Harness &h, std::mt19937_64 &rng) {
  const unsigned lc = kLaneChannels;
  const unsigned stuck = 1, cleaned = lc + 1, restarted = 2;
  const unsigned all[3] = {stuck, cleaned, restarted};
  constexpr unsigned kEpochChips = 40;
  for (unsigned c : all) {
    h.command(c, 1, Phase());
    ChanCfg k;
    k.dump_chips = kEpochChips;
    h.set_config(c, k);
  }
  h.run(10);
  for (unsigned c : all) h.command(c, 2, start_phase(c));
  h.run(unsigned(kUpdateDelay + 20) * kFrameCycles);
  Signal s;
  s.freq = 0.0005;
  s.code = 0.02;
  uint64_t at = h.time;
  auto dump = [&](unsigned c, bool epoch_end, bool reload) {
    Dump d = make_dump(c, at, s, rng);
    d.reload = reload;
    d.ph_chip = epoch_end ? 10 : 100;
    h.push_epoch(d);
    h.drain();
    at += 10;
  };
  auto reload = [&](unsigned c) {
    h.reload(c, true);
    h.run(3);
  };
  auto error_cause = [&](unsigned c) {
    unsigned cause = 0;
    for (auto &e : h.model.events[c]) cause = e.code == EV_CHAN_ERROR ? e.args[0] : cause;
    return cause;
  };

  // Eight reloads, each followed by a flagged epoch.
  for (unsigned k = 0; k < kReloadLimit; k++) {
    for (unsigned c : all) {
      reload(c);
      dump(c, false, true);
      dump(c, true, true);
    }
  }
  for (unsigned c : all) h.check(h.model.chan[c].state != ERROR, "eight reloads keep the channel out of ERROR");

  // The ninth report of the stuck word enters ERROR at its own sample.
  const uint64_t ninth = h.time;
  const size_t events_before = h.model.events[stuck].size();
  reload(stuck);
  h.check(h.model.chan[stuck].state == ERROR && error_cause(stuck) == CAUSE_RELOAD_LIMIT,
          "the ninth reload enters ERROR with cause 3");
  const Event *entry = find_event(h.model.events[stuck], EV_CHAN_ERROR, events_before);
  h.check(entry != nullptr && entry->sample == ninth, "the cause 3 entry takes the report's sample");

  // A flagged dump that ends an epoch keeps the count, a clean epoch clears it.
  dump(cleaned, false, false);
  dump(cleaned, true, true);
  reload(cleaned);
  h.check(h.model.chan[cleaned].state == ERROR && error_cause(cleaned) == CAUSE_RELOAD_LIMIT,
          "an epoch that ends on a flagged dump keeps the count");
  h.command(cleaned, 1, Phase());
  h.run(5);
  h.command(cleaned, 2, start_phase(cleaned));
  h.run(unsigned(kUpdateDelay + 20) * kFrameCycles);
  at = std::max(at, h.time);
  for (unsigned k = 0; k < kReloadLimit; k++) {
    reload(cleaned);
    dump(cleaned, false, true);
  }
  dump(cleaned, true, false);
  dump(cleaned, false, false);
  dump(cleaned, true, false);
  reload(cleaned);
  h.check(h.model.chan[cleaned].state != ERROR, "a whole clean epoch clears the count");

  // A stop and a start clear the count.
  h.command(restarted, 1, Phase());
  h.run(5);
  h.command(restarted, 2, start_phase(restarted));
  h.run(unsigned(kUpdateDelay + 20) * kFrameCycles);
  at = std::max(at, h.time);
  reload(restarted);
  h.check(h.model.chan[restarted].state != ERROR, "a restart clears the count");
  compare_all(h, "reload limit");
  for (unsigned c : all) h.command(c, 1, Phase());
  h.run(10);
}

// STATE LOADS
// Every kind of load refused once by the lane and then applied by its re-run, dumps dropped while
// a load is posted, refusals that recur through a whole REACQ stay, code-fault dumps in TRACK and
// a pull-in that runs out of its limit outside a loss episode.
void test_loads(Harness &h, std::mt19937_64 &rng) {
  const unsigned lc = kLaneChannels;
  const unsigned confirm = 1, host = 2, pilot = 3, target = lc + 1, reacq = lc + 2, held = lc + 3;
  const unsigned all[6] = {confirm, host, pilot, target, reacq, held};
  h.write(0xA0, (2u << 16) | 6u);
  h.write(0xA4, 8);
  h.write(0xA8, (2u << 16) | 4u);
  h.model.recover.return_dumps = 2;
  h.model.recover.coast_window = 6;
  h.model.recover.pullin_limit = 8;
  h.model.recover.reacq_timeout = 4;
  h.model.recover.reacq_attempts = 2;
  for (unsigned c : all) h.command(c, 1, Phase());
  ChanCfg k;
  k.l2c = true;
  k.auto_handover = true;
  k.pair = pilot;
  h.set_config(target, k);
  h.run(30);
  const size_t reruns_before = h.model.reruns.size();
  const size_t target_before = h.model.requests[target].size();
  const unsigned refused_before = h.refused_reports;
  Signal sig[32];
  for (unsigned c : all) {
    sig[c].freq = 0.0005;
    sig[c].code = 0.02;
  }
  uint64_t sample = h.time + kUpdateDelay + 10;
  auto feed = [&](std::initializer_list<unsigned> chans, unsigned n, double amp) {
    for (unsigned r = 0; r < n; r++) {
      for (unsigned c : chans) {
        sig[c].amp = amp;
        h.push(make_dump(c, sample + c, sig[c], rng));
      }
      sample += 40;
      h.drain();
    }
  };

  // Refused confirmation load and host start: both channels stay IDLE, and only the
  // confirmation is sent back for a rerun.
  h.lane_mode[confirm] = Harness::kRefuse;
  h.lane_mode[host] = Harness::kRefuse;
  h.vload(confirm, h.time + 300, start_phase(confirm));
  h.command(host, 2, start_phase(host));
  h.run(20);
  h.check(h.model.chan[confirm].state == IDLE && h.model.chan[host].state == IDLE,
          "a refused confirmation load and a refused start leave the channels IDLE");
  h.check(h.model.reruns.size() == reruns_before + 1 && h.model.reruns.back() == confirm,
          "the refused confirmation load is sent back for a rerun");
  h.lane_mode[confirm] = Harness::kApply;
  h.lane_mode[host] = Harness::kApply;
  h.vload(confirm, h.time + 300, start_phase(confirm));
  h.command(host, 2, start_phase(host));
  h.command(pilot, 2, start_phase(pilot));
  h.run(20);
  h.check(h.model.chan[confirm].state == PULL_IN && h.model.chan[host].state == PULL_IN,
          "the re-run load and the second start are applied");
  feed({confirm, host, pilot}, 7, 3000.0);
  h.check(h.model.chan[confirm].state == TRACK, "the re-run confirmation load reaches TRACK");
  h.check(h.model.chan[pilot].state == TRACK, "the L1C channel reaches TRACK");
  h.check(h.model.requests[target].size() == target_before + 1, "the L2C target is asked for");

  // Refused handover load: the target stays IDLE with its mark, and the re-run's load applies.
  h.lane_mode[target] = Harness::kRefuse;
  h.handover_end(target, true);
  h.vload(target, h.time + 300, start_phase(target), false, TASK_HANDOVER);
  h.run(20);
  h.check(h.model.chan[target].state == IDLE && h.model.mark[target], "a refused handover load leaves the target IDLE and marked");
  h.check(h.model.flight[target], "the re-run of the handover load is in flight");
  h.lane_mode[target] = Harness::kApply;
  h.handover_end(target, true);
  h.vload(target, h.time + 300, start_phase(target), false, TASK_HANDOVER);
  h.run(20);
  h.check(h.model.chan[target].state == PULL_IN, "the re-run handover load is applied");
  feed({target, pilot}, 6, 3000.0);
  h.check(h.model.chan[target].state == TRACK, "the handed-over channel reaches TRACK");

  // Dumps of a tracking channel are dropped while a start of it is posted.
  h.lane_mode[held] = Harness::kApply;
  h.command(held, 2, start_phase(held));
  h.run(10);
  feed({held}, 7, 3000.0);
  h.check(h.model.chan[held].state == TRACK, "the held channel tracks");
  h.lane_mode[held] = Harness::kHold;
  const size_t held_records = h.model.records[held].size();
  h.command(held, 2, start_phase(held));
  feed({held}, 2, 3000.0);
  h.check(h.model.records[held].size() == held_records && h.model.chan[held].state == TRACK,
          "dumps are dropped while a load is posted and the channel keeps TRACK");
  h.lane_report(held, false);
  h.run(10);
  h.check(h.model.chan[held].state == PULL_IN, "the applied report takes the channel to PULL_IN");
  h.lane_mode[held] = Harness::kApply;

  // Code-fault dumps in TRACK: a pending reload and a parity-marked read keep the state.
  {
    Dump d = make_dump(held, sample + held, sig[held], rng);
    feed({held}, 6, 3000.0);
    h.check(h.model.chan[held].state == TRACK, "the held channel tracks again");
    d = make_dump(held, sample + held, sig[held], rng);
    d.reload = true;
    h.push(d);
    sample += 40;
    d = make_dump(held, sample + held, sig[held], rng);
    d.parity = true;
    h.push(d);
    sample += 40;
    h.drain();
    h.check(h.model.chan[held].state == TRACK, "reload and parity dumps keep the channel in TRACK");
    const Record &r = h.model.records[held][h.model.records[held].size() - 2];
    h.check(((r.beat[0] >> 28) & 1) == 1 && ((r.beat[0] >> 24) & 1) == 1 && ((r.beat[0] >> 29) & 1) == 0,
            "the reload flag is in the correlator record");
  }

  // A front-end fault in a dump that also holds a code fault still takes the channel to PULL_IN.
  for (int cause = 0; cause < 2; cause++) {
    feed({held}, 6, 3000.0);
    h.check(h.model.chan[held].state == TRACK, "the held channel tracks before the mixed fault");
    Dump d = make_dump(held, sample + held, sig[held], rng);
    d.fe_fault = true;
    d.reload = (cause == 0);
    d.parity = (cause == 1);
    h.push(d);
    sample += 40;
    h.drain();
    h.check(h.model.chan[held].state == PULL_IN, "a front-end fault with a code fault leaves TRACK for PULL_IN");
    const Record &r = h.model.records[held].back();
    h.check(((r.beat[0] >> 29) & 1) == 1 && ((r.beat[0] >> 24) & 1) == 1 && ((r.beat[0] >> 16) & 7) == PULL_IN,
            "the mixed dump's record shows the front-end fault and PULL_IN");
  }

  // A reacquisition load refused again and again: the REACQ time-out runs on and the episode
  // ends in LOST within its bound.
  h.command(reacq, 2, start_phase(reacq));
  h.run(10);
  feed({reacq}, 7, 3000.0);
  h.check(h.model.chan[reacq].state == TRACK, "the reacquired channel tracks");
  h.lane_mode[reacq] = Harness::kRefuse;
  const size_t requests_before = h.model.requests[reacq].size();
  unsigned refusals = 0, dumps = 0;
  while (h.model.chan[reacq].state != LOST && dumps < 60) {
    feed({reacq}, 1, 40.0);
    dumps++;
    if (h.model.chan[reacq].state == REACQ) {
      h.vload(reacq, h.time + 300, start_phase(reacq), true);
      h.run(10);
      refusals++;
    }
  }
  h.check(h.model.chan[reacq].state == LOST, "repeated refusals end in LOST");
  h.check(dumps <= 3 + 6 + 2 * 4, "the episode ends within its bound through the refusals");
  h.check(refusals >= 4, "a reacquisition load was refused at least four times");
  h.check(h.model.requests[reacq].size() == requests_before + 2, "one request per attempt");
  h.lane_mode[reacq] = Harness::kApply;

  // A reacquisition load that finds its channel outside REACQ is dropped and counted.
  const size_t late_drops = h.model.drops;
  const uint32_t late_reg = h.read(0x9C);
  h.vload(reacq, h.time + 300, start_phase(reacq), true);
  h.run(10);
  h.check(h.model.drops == late_drops + 1 && h.model.chan[reacq].state == LOST,
          "a reacquisition load after the episode ended in LOST is dropped");
  h.check(h.read(0x9C) == late_reg + 1, "CMD_DROPS counts the late reacquisition load");

  // A pull-in outside an episode that never locks gives up at its limit.
  h.command(reacq, 2, start_phase(reacq));
  h.run(10);
  feed({reacq}, 10, 200.0);
  h.check(h.model.chan[reacq].state == LOST, "a pull-in outside an episode ends in LOST at its limit");
  bool lost_event = false;
  for (auto &e : h.model.events[reacq]) lost_event |= e.code == EV_LOST && e.args[0] == 0;
  h.check(lost_event, "EV_LOST with no request after a failed pull-in");

  h.check(h.refused_reports - refused_before >= 7, "the lane refused loads of every kind");
  compare_all(h, "loads");
  for (unsigned c : all) {
    h.command(c, 1, Phase());
    h.set_config(c, ChanCfg());
  }
  h.run(10);
}

// Handover retries: two failed tasks retried at the interval, a success, no request while one is
// in flight, and a waiting retry dropped when the L1C channel loses lock.
void test_retry(Harness &h, std::mt19937_64 &rng) {
  const unsigned lc = kLaneChannels;
  const unsigned pilot = 2, target = lc + 2, second = lc + 3;
  h.write(0xB8, 3);
  h.model.recover.handover_retry = 3;
  for (unsigned c : {pilot, target, second}) h.command(c, 1, Phase());
  ChanCfg k;
  k.l2c = true;
  k.auto_handover = true;
  k.pair = pilot;
  h.set_config(target, k);
  h.set_config(second, k);
  h.run(30);
  Signal s;
  s.freq = 0.0005;
  s.code = 0.02;
  uint64_t sample = h.time + kUpdateDelay + 10;
  auto feed = [&](unsigned n, double amp) {
    for (unsigned r = 0; r < n; r++) {
      s.amp = amp;
      h.push(make_dump(pilot, sample, s, rng));
      sample += 40;
      h.drain();
    }
  };
  const size_t before = h.model.requests[target].size();
  auto asked = [&]() { return h.model.requests[target].size() - before; };
  h.command(pilot, 2, start_phase(pilot));
  h.run(10);
  feed(6, 3000.0);
  h.check(h.model.chan[pilot].state == TRACK && asked() == 1, "TRACK asks for the target");
  feed(5, 3000.0);
  h.check(asked() == 1, "no second request while one is in flight");

  h.handover_end(target, false);
  feed(2, 3000.0);
  h.check(asked() == 1, "no retry before the interval");
  feed(1, 3000.0);
  h.check(asked() == 2, "a retry at the interval after a failure");
  h.handover_end(target, false);
  feed(3, 3000.0);
  h.check(asked() == 3, "a second retry after the second failure");
  h.handover_end(target, true);
  h.vload(target, h.time + 300, start_phase(target), false, TASK_HANDOVER);
  h.run(10);
  h.check(h.model.chan[target].state == PULL_IN, "the third handover loads the target");
  feed(6, 3000.0);
  h.check(asked() == 3, "no retry after a success");

  // The second target fails while the L1C channel tracks, then the L1C channel loses lock.
  const size_t second_before = h.model.requests[second].size();
  h.handover_end(second, false);
  feed(3, 40.0);
  h.check(h.model.chan[pilot].state == COAST, "the L1C channel lost lock");
  h.check(h.model.requests[second].size() == second_before, "the waiting retry is dropped at the loss");
  feed(6, 3000.0);
  h.check(h.model.requests[second].size() == second_before, "no request from a dropped wait during the return");
  feed(1, 3000.0);
  h.check(h.model.chan[pilot].state == TRACK && h.model.requests[second].size() == second_before + 1,
          "the next entry into TRACK asks afresh");
  compare_all(h, "retry");
  for (unsigned c : {pilot, target, second}) {
    h.command(c, 1, Phase());
    h.set_config(c, ChanCfg());
  }
  h.write(0xB8, 50);
  h.model.recover.handover_retry = 50;
  h.run(10);
}

void test_checker(Harness &h) {
  // The comparison must catch a one-bit difference.
  for (unsigned c = 0; c < kChannels; c++) {
    if (h.got_records[c].empty()) continue;
    Record r = h.got_records[c][0];
    r.beat[9] ^= 1;
    h.check(!same_record(r, h.model.records[c][0]), "checker detects a flipped discriminator bit");
    Update u = h.got_updates[c].back();
    u.code_rate ^= 0x100;
    h.check(!same_update(u, h.model.updates[c].back()), "checker detects a changed code rate");
    return;
  }
  h.check(false, "checker self-test found a record");
}

}  // namespace

// GALILEO E1
// 25-bit E1C secondary code of the scenarios, first bit first.
const char kE1Secondary[] = "0101111010100011000110110";

std::vector<uint8_t> e1_table(unsigned len = 25) {
  std::vector<uint8_t> t;
  for (unsigned b = 0; b < len; b++) t.push_back(uint8_t(kE1Secondary[b] - '0'));
  return t;
}

// Sign window of a table read circularly from an offset, inverted at polarity 1.
uint32_t circular_window(const std::vector<uint8_t> &t, unsigned offset, bool invert) {
  uint32_t w = 0;
  for (unsigned i = 0; i < 32; i++) w |= uint32_t(t[(offset + i) % t.size()] ^ invert) << i;
  return w;
}

struct SyncCase {
  SyncChannel sc;
  ChanCfg cfg;
  std::vector<uint8_t> table;
  bool expect = false;
  unsigned mismatches = 0;
};

// Runs the channels from a start through pull-in and enough epochs to fill the window.
void run_sync_cases(Harness &h, std::vector<SyncCase> &cases, unsigned epochs, std::mt19937_64 &rng,
                    const char *name) {
  std::vector<size_t> events_before(cases.size()), updates_before(cases.size());
  for (auto &k : cases) h.command(k.sc.channel, 1, Phase());
  for (auto &k : cases) {
    h.set_config(k.sc.channel, k.cfg);
    h.model.table[k.sc.channel] = k.table;
  }
  h.run(30);
  for (size_t i = 0; i < cases.size(); i++) {
    events_before[i] = h.model.events[cases[i].sc.channel].size();
    updates_before[i] = h.model.updates[cases[i].sc.channel].size();
    h.command(cases[i].sc.channel, 2, start_phase(cases[i].sc.channel));
  }
  h.run(30);
  h.read_slow = true;
  h.table_tail_junk = true;
  const uint64_t base = h.time + kUpdateDelay + 10;
  const uint64_t period = 300;
  std::vector<uint64_t> samples;
  for (unsigned k = 0; k < epochs; k++) {
    samples.push_back(base + k * period);
    for (size_t i = 0; i < cases.size(); i++) h.push_epoch(epoch_dump(h, cases[i].sc, k, base + k * period + i, rng));
    h.drain();
    h.run(unsigned(period * kFrameCycles / 2));
  }
  h.read_slow = false;
  h.table_tail_junk = false;
  compare_all(h, name);

  for (size_t i = 0; i < cases.size(); i++) {
    const SyncChannel &sc = cases[i].sc;
    const auto &ev = h.model.events[sc.channel];
    const Event *track = find_event(ev, EV_TRACK, events_before[i]);
    const Event *sync = find_event(ev, EV_SYNC, events_before[i]);
    const std::string label = std::string(name) + " channel " + std::to_string(sc.channel);
    h.check(track != nullptr, label + " reached TRACK");
    h.check((sync != nullptr) == cases[i].expect, label + (cases[i].expect ? " synchronized" : " did not synchronize"));
    const std::vector<Update> updates(h.model.updates[sc.channel].begin() + long(updates_before[i]),
                                      h.model.updates[sc.channel].end());
    bool carried = false;
    for (auto &u : updates) carried |= u.sync;
    h.check(carried == cases[i].expect, label + ": sync bit in the updates");
    if (!sync || !track) continue;
    unsigned k_track = 0;
    while (k_track < samples.size() && samples[k_track] + i != track->sample) k_track++;
    const unsigned k_last = k_track + 32;
    const unsigned len = sc.len;
    const unsigned offset = (sc.true_start + k_last - 31) % len;
    const unsigned shift = (sc.true_start + len - sc.lane_start) % len;
    std::printf("%s: offset %u, polarity %u, shift %u, mismatches %u\n", label.c_str(), sync->args[0],
                sync->args[1], sync->args[2], sync->args[3]);
    h.check(sync->sample == samples[k_last + 1] + i, label + ": EV_SYNC with the dump after the window");
    h.check(sync->args[0] == offset, label + ": EV_SYNC offset");
    h.check(sync->args[1] == uint32_t(sc.invert), label + ": EV_SYNC polarity");
    h.check(sync->args[2] == shift, label + ": EV_SYNC shift");
    h.check(sync->args[3] == cases[i].mismatches, label + ": EV_SYNC mismatch count");
    bool shifted = false;
    for (auto &u : updates) {
      if (u.sync && u.ph_sec != 0) {
        shifted = true;
        h.check(u.ph_sec == shift && u.invert == sc.invert, label + ": shift and polarity posted to the lane");
      }
    }
    h.check(shifted || shift == 0, label + ": the shift reaches the lane");
  }
  for (auto &k : cases) {
    h.command(k.sc.channel, 1, Phase());
    h.set_config(k.sc.channel, ChanCfg());
  }
  h.run(30);
}

// The 25-bit table read circularly: both polarities at the mismatch limit of 5, one error above it,
// an L1C channel and an E1 channel whose tables are too short to be matched, and at a limit of 6 a
// window that lies midway between two offsets.
void test_e1_sync(Harness &h, std::mt19937_64 &rng) {
  const unsigned lc = kLaneChannels;
  const unsigned pull_in = 5;
  const std::vector<uint8_t> code = e1_table();

  // Minimum distance between the windows of two offsets or polarities, counted here from the code.
  unsigned distance = 32, pair_a = 0, pair_b = 0;
  bool pair_invert = false;
  for (unsigned a = 0; a < 25; a++) {
    for (unsigned b = 0; b < 25; b++) {
      for (bool inv : {false, true}) {
        if (a == b && !inv) continue;
        const unsigned d = unsigned(__builtin_popcount(circular_window(code, a, false) ^ circular_window(code, b, inv)));
        if (d < distance) {
          distance = d;
          pair_a = a;
          pair_b = b;
          pair_invert = inv;
        }
      }
    }
  }
  std::printf("e1 sync: 25-bit table, minimum distance %u in a 32-sign window, unique up to %u mismatches\n",
              distance, (distance - 1) / 2);
  h.check(distance == 12, "the 25-bit code has a minimum distance of 12 in the window");

  std::vector<SyncCase> cases(5);
  cases[0].sc = {1, 25, 13, 19, false, {}};
  cases[1].sc = {lc + 1, 25, 7, 16, true, {}};
  cases[2].sc = {2, 25, 0, 11, false, {}};
  cases[3].sc = {lc + 2, 25, 4, 9, false, {}};
  cases[4].sc = {3, 24, 5, 2, false, {}};
  for (unsigned e : {2u, 9u, 15u, 20u, 25u}) {
    cases[0].sc.errors.push_back(pull_in + e);
    cases[1].sc.errors.push_back(pull_in + e);
  }
  for (unsigned e : {10u, 13u, 17u, 20u, 25u, 30u}) cases[2].sc.errors.push_back(pull_in + e);
  for (unsigned i = 0; i < 5; i++) {
    cases[i].cfg = e1_config(cases[i].sc.len);
    cases[i].table = e1_table(cases[i].sc.len);
  }
  cases[3].cfg = ChanCfg();
  cases[3].cfg.sec_len = 25;
  cases[3].cfg.dump_chips = 1023;
  cases[0].expect = cases[1].expect = true;
  cases[0].mismatches = cases[1].mismatches = 5;
  h.model.sync_limit = 5;
  h.write(0xB4, 5);
  run_sync_cases(h, cases, pull_in + 36, rng, "e1 sync at the limit");

  // The signs differ from the windows of two candidates in six places each. The run stops after
  // the first window, because later windows leave that midpoint.
  std::vector<SyncCase> midway(2);
  midway[0].sc = {1, 25, 12, (pair_a + 25 - pull_in % 25) % 25, false, {}};
  const uint32_t diff = circular_window(code, pair_a, false) ^ circular_window(code, pair_b, pair_invert);
  unsigned flipped = 0;
  for (unsigned i = 0; i < 32 && flipped < distance / 2; i++) {
    if ((diff >> i) & 1u) {
      midway[0].sc.errors.push_back(pull_in + i);
      flipped++;
    }
  }
  midway[1].sc = {lc + 1, 25, 3, 21, true, {}};
  midway[1].expect = true;
  for (auto &k : midway) {
    k.cfg = e1_config(25);
    k.table = code;
  }
  h.model.sync_limit = 6;
  h.write(0xB4, 6);
  run_sync_cases(h, midway, pull_in + 33, rng, "e1 sync not unique");
  h.model.sync_limit = 2;
  h.write(0xB4, 2);
}

// An E1 and an L1C channel on the same dumps read C/N0 with their own offsets.
void test_e1_cn0(Harness &h, std::mt19937_64 &rng) {
  const unsigned l1c = 0, e1 = kLaneChannels;
  const int16_t offset_e1 = 4349;
  for (unsigned c : {l1c, e1}) h.command(c, 1, Phase());
  h.set_config(e1, e1_config(0));
  h.write(0xBC, uint32_t(uint16_t(offset_e1)));
  h.model.lock.cn0_offset_e1 = offset_e1;
  h.run(10);
  for (unsigned c : {l1c, e1}) h.command(c, 2, start_phase(c));
  h.run(30);
  Signal s;
  s.freq = 0.0005;
  s.code = 0.02;
  uint64_t sample = h.time + kUpdateDelay + 10;
  for (unsigned k = 0; k < 16; k++) {
    Dump d = make_dump(l1c, sample, s, rng);
    h.push(d);
    d.channel = e1;
    h.push(d);
    h.drain();
    sample += 40;
  }
  compare_all(h, "e1 cn0");
  unsigned compared = 0;
  bool apart = true;
  const auto &a = h.got_records[l1c];
  const auto &b = h.got_records[e1];
  for (size_t i = a.size() - 16, j = b.size() - 16; i < a.size() && j < b.size(); i++, j++) {
    const int cn0_l1c = int((a[i].beat[9] >> 32) & 0xFFFF);
    const int cn0_e1 = int((b[j].beat[9] >> 32) & 0xFFFF);
    if (cn0_l1c == 0 || cn0_e1 == 0 || cn0_l1c == 65535 || cn0_e1 == 65535) continue;
    compared++;
    apart &= cn0_e1 - cn0_l1c == int(offset_e1) - int(h.model.lock.cn0_offset);
  }
  h.check(compared >= 8, "C/N0 read on both channels");
  h.check(apart, "the E1 reading differs from the L1C one by the difference of the offsets");
  for (unsigned c : {l1c, e1}) {
    h.command(c, 1, Phase());
    h.set_config(c, ChanCfg());
  }
  h.write(0xBC, 1019);
  h.model.lock.cn0_offset_e1 = 1019;
  h.run(10);
}

// L2C channels paired with an E1 and an L2C channel, and an E1 channel with automatic handover
// paired with an L1C channel, are never asked for. An L2C channel paired with the L1C channel is.
void test_e1_handover(Harness &h, std::mt19937_64 &rng) {
  const unsigned lc = kLaneChannels;
  const unsigned e1 = 1, l2c = 2, pilot = 3;
  const unsigned after_e1 = lc + 1, after_l2c = lc + 2, e1_target = lc + 3, control = lc;
  const unsigned all[7] = {e1, l2c, pilot, after_e1, after_l2c, e1_target, control};
  for (unsigned c : all) h.command(c, 1, Phase());
  ChanCfg k;
  h.set_config(e1, e1_config(0));
  k.l2c = true;
  h.set_config(l2c, k);
  h.set_config(pilot, ChanCfg());
  k.auto_handover = true;
  k.pair = e1;
  h.set_config(after_e1, k);
  k.pair = l2c;
  h.set_config(after_l2c, k);
  k.pair = pilot;
  h.set_config(control, k);
  ChanCfg t = e1_config(0);
  t.auto_handover = true;
  t.pair = pilot;
  h.set_config(e1_target, t);
  h.run(10);
  size_t before[32];
  for (unsigned c = 0; c < kChannels; c++) before[c] = h.model.requests[c].size();
  for (unsigned c : {e1, l2c, pilot}) h.command(c, 2, start_phase(c));
  h.run(30);
  Signal s;
  s.freq = 0.0005;
  s.code = 0.02;
  uint64_t sample = h.time + kUpdateDelay + 10;
  for (unsigned n = 0; n < 8; n++) {
    for (unsigned c : {e1, l2c, pilot}) h.push(make_dump(c, sample + c, s, rng));
    h.drain();
    sample += 40;
  }
  compare_all(h, "e1 handover");
  for (unsigned c : {e1, l2c, pilot}) h.check(h.model.chan[c].state == TRACK, "paired channel reached TRACK");
  for (unsigned c : {after_e1, after_l2c, e1_target}) {
    h.check(h.got_requests[c].size() == before[c], "no handover request for channel " + std::to_string(c));
  }
  h.check(h.got_requests[control].size() == before[control] + 1, "the L2C partner of the L1C channel is asked");

  // The partner's handover fails, and its retry wait runs out while its pair tracks as an E1
  // channel. Only the first dump back as an L1C channel asks again.
  h.write(0xB8, 3);
  h.model.recover.handover_retry = 3;
  h.handover_end(control, false);
  h.run(10);
  h.set_config(pilot, e1_config(0));
  for (unsigned n = 0; n < 5; n++) {
    h.push(make_dump(pilot, sample + pilot, s, rng));
    h.drain();
    sample += 40;
  }
  h.check(h.model.chan[pilot].state == TRACK, "the pair tracks as an E1 channel");
  h.check(h.got_requests[control].size() == before[control] + 1, "no retry while the pair is an E1 channel");
  h.set_config(pilot, ChanCfg());
  h.push(make_dump(pilot, sample + pilot, s, rng));
  h.drain();
  h.check(h.got_requests[control].size() == before[control] + 2, "the retry follows the pair's first L1C dump");
  h.handover_end(control, false);
  h.write(0xB8, 50);
  h.model.recover.handover_retry = 50;
  h.run(10);
  for (unsigned c : all) {
    h.command(c, 1, Phase());
    h.set_config(c, ChanCfg());
  }
  h.run(10);
  compare_all(h, "e1 handover end");
}

// E1 starts and loads that the build cannot hold are dropped, and a dump length that does not
// divide the code takes the channel to ERROR at the first epoch it ends.
void test_e1_lengths(Harness &h, std::mt19937_64 &rng) {
  const unsigned lc = kLaneChannels;
  const unsigned too_long = 1, no_dump = 2, long_dump = 3, l1c_long = lc + 1, odd_dump = lc + 2, divisor = lc + 3;
  const unsigned all[6] = {too_long, no_dump, long_dump, l1c_long, odd_dump, divisor};
  for (unsigned c : all) h.command(c, 1, Phase());
  ChanCfg k = e1_config(0);
  k.code_len = kCodeChips + 1;
  h.set_config(too_long, k);
  k = e1_config(0);
  k.dump_chips = 0;
  h.set_config(no_dump, k);
  k.dump_chips = 1024;
  h.set_config(long_dump, k);
  k = ChanCfg();
  k.code_len = kCodeChips + 1;
  k.dump_chips = 1023;
  h.set_config(l1c_long, k);
  k = e1_config(0);
  k.dump_chips = 1000;
  h.set_config(odd_dump, k);
  k.dump_chips = 341;
  h.set_config(divisor, k);
  h.run(10);
  const uint32_t drops_before = h.read(0x9C);
  for (unsigned c : all) h.command(c, 2, start_phase(c));
  h.run(30);
  h.vload(too_long, h.time + 600, start_phase(too_long));
  h.vload(no_dump, h.time + 600, start_phase(no_dump), false, TASK_CONFIRM);
  h.run(30);
  h.check(h.read(0x9C) == drops_before + 5, "three starts and two loads dropped");
  h.check(h.model.drops >= 5, "the model drops them too");
  for (unsigned c : {too_long, no_dump, long_dump}) {
    h.check(h.top->o_chan_state[c] == IDLE, "a dropped E1 start leaves the channel IDLE");
  }

  // Dumps every 1,000 chips of a 1,023-chip code end the first epoch at chip 977.
  Signal s;
  s.code = 0.02;
  uint64_t sample = h.time + kUpdateDelay + 10;
  const unsigned odd_chips[3] = {1000, 977, 954};
  const unsigned divisor_chips[3] = {341, 682, 0};
  for (unsigned n = 0; n < 3; n++) {
    for (unsigned c : {odd_dump, divisor, l1c_long}) {
      Dump d = make_dump(c, sample + c, s, rng);
      d.ph_chip = c == odd_dump ? odd_chips[n] : c == divisor ? divisor_chips[n] : 5 + n;
      h.push_epoch(d);
    }
    h.drain();
    sample += 40;
  }
  compare_all(h, "e1 lengths");
  h.check(h.top->o_chan_state[odd_dump] == ERROR, "a dump length that does not divide the code ends in ERROR");
  const Event *error = find_event(h.got_events[odd_dump], EV_CHAN_ERROR);
  h.check(error && error->args[0] == 4 && error->sample == sample - 80 + odd_dump,
          "EV_CHAN_ERROR with cause 4 at the dump that ends the epoch");
  h.check(h.top->o_chan_state[divisor] == PULL_IN, "a dump length that divides the code runs on");
  h.check(h.top->o_chan_state[l1c_long] == PULL_IN, "an L1C start is not checked");
  for (unsigned c : all) {
    h.command(c, 1, Phase());
    h.set_config(c, ChanCfg());
  }
  h.run(10);
  compare_all(h, "e1 lengths end");
}

// SETS APPLIED AT A DUMP BOUNDARY
// L1C channels at both ends of both lanes take another loop profile, two E1 channels a dump of the
// whole code in place of a third of it, and one E1 channel a dump longer than its code, each at
// the boundary of one of their dumps. The dump of that boundary runs on the set it was integrated
// with, whether it meets an idle engine or waits behind the dumps of every channel.
void test_set_apply(Harness &h, std::mt19937_64 &rng, bool busy) {
  const unsigned lc = kLaneChannels;
  const std::vector<unsigned> profiled = {0, lc - 1, lc, kChannels - 1};
  const std::vector<unsigned> lengthened = {1, lc + 1};
  const unsigned overlong = 2;
  std::vector<unsigned> chans;
  for (unsigned c = 0; c < kChannels; c++) {
    bool target = c == overlong;
    for (unsigned x : profiled) target |= x == c;
    for (unsigned x : lengthened) target |= x == c;
    if (target || busy) chans.push_back(c);
  }
  for (unsigned c : chans) h.command(c, 1, Phase());
  h.run(10);
  const size_t events_before = h.got_events[overlong].size();

  ChanCfg third = e1_config(0);
  third.dump_chips = 341;
  ChanCfg whole = e1_config(0);
  ChanCfg beyond = e1_config(0);
  beyond.dump_chips = 1100;
  auto kind = [&](unsigned c) {
    if (c == overlong) return 2;
    for (unsigned x : lengthened) {
      if (x == c) return 1;
    }
    return 0;
  };
  for (unsigned c : chans) {
    h.set_config(c, kind(c) == 1 ? third : kind(c) == 2 ? whole : ChanCfg());
    h.model.chan_profile[c] = 0;
    h.top->i_profile[c] = 0;
  }
  h.run(2);
  for (unsigned c : chans) h.command(c, 2, start_phase(c));
  h.run(30);

  // E1 chips at the end of each dump. The lengthened channels end the boundary's dump at chip 341
  // and the overlong channel ends its first longer dump 77 chips past the epoch.
  const unsigned rounds = 14, boundary_round = 9;
  auto chip_of = [&](unsigned c, unsigned k) -> unsigned {
    if (kind(c) == 1) return k <= boundary_round ? ((k + 1) * 341) % 1023 : 0;
    return k <= boundary_round ? 0 : (77 * (k - boundary_round)) % 1023;
  };
  Signal sig[32];
  for (unsigned c : chans) {
    sig[c].phase = 0.002 * (c % 8);
    sig[c].freq = 0.0004;
    sig[c].code = 0.04;
    sig[c].flip = false;
  }
  const uint64_t base = h.time + kUpdateDelay + 20;
  const uint64_t period = 120;
  uint64_t boundary_sample = 0;
  for (unsigned k = 0; k < rounds; k++) {
    const uint64_t sample = base + k * period;
    if (k == boundary_round) boundary_sample = sample;
    for (unsigned c : chans) {
      Dump d = make_dump(c, sample + (busy ? 0 : c), sig[c], rng);
      if (kind(c) == 0) {
        h.push(d);
      } else {
        d.ph_chip = chip_of(c, k);
        h.push_epoch(d);
      }
      bool profiled_channel = false;
      for (unsigned x : profiled) profiled_channel |= x == c;
      if (k == boundary_round && profiled_channel) h.apply_at_boundary(c, ChanCfg(), 1, d.sample);
      if (k == boundary_round && kind(c) == 1) h.apply_at_boundary(c, whole, h.model.chan_profile[c], d.sample);
      if (k == boundary_round && kind(c) == 2) h.apply_at_boundary(c, beyond, h.model.chan_profile[c], d.sample);
      if (!busy) h.run(120);
    }
    h.run(busy ? 2000 : 100);
  }
  h.drain();
  const char *name = busy ? "set apply, busy engine" : "set apply, idle engine";
  compare_all(h, name);
  h.check(h.set_applies == h.set_releases, std::string(name) + ": every kept set released by its boundary's dump");
  h.check(h.due_sets.empty(), std::string(name) + ": every set applied");
  for (unsigned c : lengthened) {
    h.check(h.top->o_chan_state[c] != ERROR, std::string(name) + ": a longer dump that divides the code runs on");
  }
  for (unsigned c : profiled) {
    h.check(h.model.chan[c].state == PULL_IN || h.model.chan[c].state == TRACK,
            std::string(name) + ": channel " + std::to_string(c) + " posts rates through its boundary");
  }
  const Event *error = find_event(h.got_events[overlong], EV_CHAN_ERROR, events_before);
  h.check(error && error->args[0] == 4 && error->sample == boundary_sample + period + (busy ? 0 : overlong),
          std::string(name) + ": a dump longer than the code ends in ERROR at the first dump after its boundary");
  for (unsigned c : chans) {
    h.command(c, 1, Phase());
    h.set_config(c, ChanCfg());
    h.model.chan_profile[c] = c % 4;
    h.top->i_profile[c] = c % 4;
  }
  h.run(10);
  compare_all(h, (std::string(name) + " end").c_str());
}

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  auto *top = new Vtb_loop;
  Harness h(top);
  std::mt19937_64 rng(20261220);
  h.model.update_delay = kUpdateDelay;
  h.model.rerun_last = kChannels - 1;
  reset(h);
  test_registers(h);
  configure(h);
  test_tracking(h, rng);
  test_commands(h, rng);
  h.check(top->o_update_latency == h.worst_head_all, "UPDATE_LATENCY matches the worst head-to-update time");
  const uint64_t l1c_worst = test_latency(h, rng);
  h.check(top->o_update_latency == h.worst_head_all, "UPDATE_LATENCY matches after the burst");
  const uint64_t e1_worst = test_latency(h, rng, true);
  h.check(e1_worst <= l1c_worst, "E1 dumps take no more cycles than L1C dumps");
  test_same_sample(h, rng);
  test_recovery(h, rng);
  test_recovery(h, rng, true);
  test_rerun(h);
  test_bump(h, rng);
  test_sync(h, rng);
  test_sync_burst(h, rng);
  test_handover(h, rng);
  test_errors(h, rng);
  test_reload_limit(h, rng);
  test_loads(h, rng);
  test_retry(h, rng);
  test_e1_sync(h, rng);
  test_e1_cn0(h, rng);
  test_e1_handover(h, rng);
  test_e1_lengths(h, rng);
  test_set_apply(h, rng, false);
  test_set_apply(h, rng, true);
  for (unsigned code : {EV_TRACK, EV_LOSS_OF_LOCK, EV_LOST, EV_CYCLE_SLIP, EV_LOAD_LATE, EV_UPDATE_LATE, EV_SYNC,
                        EV_CHAN_ERROR}) {
    bool seen = false;
    for (unsigned c = 0; c < kChannels; c++) {
      for (auto &e : h.got_events[c]) seen |= e.code == code;
    }
    h.check(seen, "event code " + std::to_string(code) + " was exercised");
  }
  test_checker(h);
  top->final();
  delete top;
  std::printf("%u passed, %u failed\n", h.passed, h.failed);
  return h.failed ? 1 : 0;
}
