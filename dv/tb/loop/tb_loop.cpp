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

struct Harness {
  Vtb_loop *top;
  Model model;
  uint64_t cycle = 0;
  uint64_t time = 1000;
  unsigned passed = 0, failed = 0;
  std::deque<Dump> fifo[2];
  std::deque<uint64_t> fifo_push[2];
  std::deque<bool> fifo_kept[2];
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
  bool side_seen = false;

  explicit Harness(Vtb_loop *t) : top(t) {}

  void check(bool ok, const std::string &what) {
    if (ok) {
      passed++;
    } else {
      failed++;
      std::printf("FAIL: %s\n", what.c_str());
    }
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
        top->i_dump_bad[lane] = d.bad;
        top->i_dump_parity[lane] = d.parity;
        top->i_dump_saturated[lane] = d.saturated;
        top->i_dump_ph_carr[lane] = d.ph_carr;
        top->i_dump_ph_code[lane] = d.ph_code;
        top->i_dump_ph_chip[lane] = d.ph_chip;
        top->i_dump_ph_frac[lane] = d.ph_frac;
        if (!head_seen[lane]) {
          head_seen[lane] = true;
          head_cycle[lane] = cycle;
        }
      }
    }
  }

  void step() {
    top->i_time = time;
    top->i_frame_cycle = cycle % kFrameCycles;
    drive_dumps();
    top->i_clk = 0;
    top->eval();
    bool pop[2] = {bool(top->o_dump_pop[0]), bool(top->o_dump_pop[1])};
    top->i_clk = 1;
    top->eval();
    std::vector<unsigned> refused;
    for (unsigned lane = 0; lane < 2; lane++) {
      if (top->i_load_refused[lane]) refused.push_back(lane * kLaneChannels + top->i_late_slot[lane]);
    }
    model.rerun_cycle(refused, kChannels);
    cycle++;
    if (cycle % kFrameCycles == 0) time++;
    for (int lane = 0; lane < 2; lane++) {
      if (pop[lane]) {
        const Dump &d = fifo[lane].front();
        if (fifo_kept[lane].front()) {
          pending_head[d.channel].push_back(head_cycle[lane]);
          pending_push[d.channel].push_back(fifo_push[lane].front());
        }
        fifo[lane].pop_front();
        fifo_push[lane].pop_front();
        fifo_kept[lane].pop_front();
        head_seen[lane] = false;
      }
    }
    collect();
    top->i_cmd_valid = 0;
    top->i_vload_valid = 0;
    top->i_reg_valid = 0;
    for (int lane = 0; lane < 2; lane++) {
      top->i_upd_late[lane] = 0;
      top->i_load_refused[lane] = 0;
    }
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
      u.step = top->o_upd_step[lane];
      u.step16 = int8_t(top->o_upd_step16[lane]);
      got_updates[u.channel].push_back(u);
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
      q.sample = top->o_vreq_sample;
      q.ph_carr = top->o_vreq_carr;
      q.ph_code = top->o_vreq_code;
      q.ph_chip = top->o_vreq_chip;
      q.ph_frac = top->o_vreq_frac;
      check(top->o_vreq_kind == 2, "a request is a reacquisition");
      if (top->o_vreq_channel < kChannels) got_requests[top->o_vreq_channel].push_back(q);
      else check(false, "request channel in range");
    }
    if (top->o_vrerun_valid) got_reruns.push_back(top->o_vrerun_channel);
    if (top->o_side_valid) side_seen = true;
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
    top->i_clk = 0;
    top->eval();
    top->i_clk = 1;
    top->eval();
    model.rerun_cycle({}, kChannels);
    cycle++;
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

  void vload(unsigned channel, uint64_t apply, const Phase &ph, bool reacq = false) {
    top->i_vload_valid = 1;
    top->i_vload_channel = channel;
    top->i_vload_apply = apply;
    top->i_vload_kind = reacq ? 2 : 0;
    set_phase(ph);
    model.load(channel, apply, ph, reacq, true);
    step();
  }

  void push(Dump d) {
    const unsigned lane = d.channel / kLaneChannels;
    d.ph_carr = uint32_t(d.sample * 2654435761u) ^ d.channel;
    d.ph_code = 0x40000000u + uint32_t(d.sample);
    d.ph_chip = uint32_t(d.sample % 20460);
    d.ph_frac = uint32_t(d.sample * 40503u) << 8;
    fifo[lane].push_back(d);
    fifo_push[lane].push_back(cycle);
    fifo_kept[lane].push_back(model.dump(d));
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
         a.slip == b.slip && a.sync == b.sync && a.step == b.step && a.step16 == b.step16;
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
      ok = mq[i].sample == gq[i].sample && mq[i].ph_carr == gq[i].ph_carr && mq[i].ph_code == gq[i].ph_code &&
           mq[i].ph_chip == gq[i].ph_chip && mq[i].ph_frac == gq[i].ph_frac;
    }
    if (!ok) std::printf("  channel %u: %zu requests expected, %zu raised\n", c, mq.size(), gq.size());
    h.check(ok, std::string(phase_name) + ": requests of channel " + std::to_string(c));
    requests += mq.size();

    h.check(h.top->o_chan_state[c] == h.model.chan[c].state,
            std::string(phase_name) + ": state of channel " + std::to_string(c));
  }
  h.check(h.model.reruns == h.got_reruns, std::string(phase_name) + ": rerun pulses");
  std::printf("%s: %u updates, %u records, %u events, %u requests, %zu reruns compared\n", phase_name, updates,
              records, events, requests, h.got_reruns.size());
}

void reset(Harness &h) {
  h.top->i_rst_n = 0;
  h.top->i_update_delay = kUpdateDelay;
  h.top->i_corr_ready = 1;
  h.top->i_event_ready = 1;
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
  h.reg_access(true, 0xB4, 1, 0xF, error);
  h.check(error, "unmapped offset 0xB4 returns an error");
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
  // The first dump of every channel ends before its load sample and is still kept, because the
  // first dump after a load is taken to begin at the load sample.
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
      if ((k == 12 || k == 16) && c == kBadChannel) d.bad = true;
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

void test_latency(Harness &h, std::mt19937_64 &rng) {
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
  std::printf("latency: %u dumps on one sample, worst dump-to-update %llu cycles (target %llu), "
              "worst from FIFO head %llu, UPDATE_LATENCY %u\n",
              kChannels, (unsigned long long)h.worst_push, (unsigned long long)kLatencyTarget,
              (unsigned long long)h.worst_head, h.top->o_update_latency);
  h.check(h.worst_push <= kLatencyTarget, "worst dump-to-update within 9,000 cycles");
  h.check(h.worst_push <= 200 * kChannels, "every dump within 200 cycles");
  compare_all(h, "latency");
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
void test_recovery(Harness &h, std::mt19937_64 &rng) {
  const unsigned chans[4] = {0, 1, kLaneChannels, kLaneChannels + 1};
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
  size_t events_before[4];
  for (unsigned i = 0; i < 4; i++) {
    events_before[i] = h.model.events[chans[i]].size();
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
      if (i == kSilent && r == 15) d.bad = true;  // a bad dump still counts toward the window
      h.push(d);
    }
    h.drain();
    for (unsigned i : {unsigned(kAnswered), unsigned(kFailed)}) {
      if (answered[i] == 0 && !h.model.requests[chans[i]].empty()) {
        h.vload(chans[i], h.time + 20, start_phase(chans[i]), true);
        answered[i]++;
      }
    }
  }
  h.drain();
  compare_all(h, "recovery");
  h.check(h.model.chan[chans[kReturn]].state == TRACK, "a return from COAST locks again");
  h.check(h.model.requests[chans[kReturn]].empty(), "a return raises no request");
  h.check(h.model.chan[chans[kAnswered]].state == TRACK, "an answered REACQ locks again");
  h.check(h.model.requests[chans[kAnswered]].size() == 1, "one request before the answer");
  h.check(h.model.chan[chans[kFailed]].state == LOST, "a failed pull-in ends in LOST");
  h.check(h.model.requests[chans[kFailed]].size() == 2, "the failed pull-in raised a second request");
  h.check(h.model.chan[chans[kSilent]].state == LOST, "an unanswered REACQ ends in LOST");
  h.check(h.model.requests[chans[kSilent]].size() == 2, "a time-out raised a second request");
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
}

// Refused state loads: those from the verification unit come back as reruns, round robin.
void test_rerun(Harness &h) {
  const unsigned lc = kLaneChannels;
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
  test_latency(h, rng);
  h.check(top->o_update_latency == h.worst_head_all, "UPDATE_LATENCY matches after the burst");
  test_same_sample(h, rng);
  test_recovery(h, rng);
  test_rerun(h);
  test_bump(h, rng);
  h.check(!h.side_seen, "secondary reads and aborts stay tied off");
  for (unsigned code : {EV_TRACK, EV_LOSS_OF_LOCK, EV_LOST, EV_CYCLE_SLIP, EV_LOAD_LATE, EV_UPDATE_LATE}) {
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
