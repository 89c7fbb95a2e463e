// Unit testbench of the verification unit: signal generator, code memory and checks.
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <set>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "Vtb_verify.h"
#include "model.h"
#include "verilated.h"

using namespace verify_model;

namespace {

const unsigned CHANNELS = 4;
const unsigned LANE_CHANNELS = CHANNELS / 2;
const unsigned CODE_LEN = 1023;
const unsigned LOG2_POINTS = 10;
const unsigned POINTS = 1u << LOG2_POINTS;
const unsigned FRAME = 22;
const uint32_t CODE_RATE = 1u << 30;  // 4 samples per chip
const uint32_t DWELL = 4092;
const uint64_t TMBOC_MASK = 0x20000051ull;
const uint32_t HALF_BIN_WORD = 13120;
const uint32_t UPDATE_DELAY = 400;
const unsigned START_LEAD = 16;
const unsigned READ_DELAY = 3;
const uint32_t CM_TAPS = 0x04A93C65;
const uint32_t CM_INIT = 0x0123ABCD;
const uint32_t CL_TAPS = 0x05D1B2A7;
const uint32_t CL_INIT = 0x00F0E1D3;
const uint32_t CL_LEN = 75 * CODE_LEN;  // the CL code is 75 CM periods
const int PARTS = 4;
const uint64_t PART_START = 1u << 20;  // first sample of every part after the first
const int E1_CONFIRM_PART = 1;
const int E1_PARITY_PART = 4;
const int E1_REACQ_PART = 3;
const int FINE_PARITY_PART = 2;

// SIGNAL
struct Component {
  unsigned channel;
  s128 start_phase;  // 2^-32 chip at the reference sample
  uint64_t reference;
  double freq;  // cycles per sample
  double carrier_phase;
  double amplitude;
  std::vector<int> secondary;  // sign per code period from the reference, empty for none
  bool cm = false;  // CM at even composite chips, random CL chips at odd ones
  bool cl = false;  // CM at even composite chips, the CL sequence at odd ones
  bool e1 = false;  // E1C pilot with the exact CBOC weights
  uint32_t cl_shift = 0;  // added to the CL position, which is CM chips modulo CL_LEN otherwise
  uint64_t until = UINT64_MAX;  // first sample without the component
};

struct Event {
  unsigned code, channel, id, flags;
  uint64_t sample;
  uint32_t args[4];
  uint64_t shown;  // cycle in which the event first appeared
};

struct Load {
  uint64_t cycle;
  unsigned channel, kind;
  uint64_t apply;
  Phase phase;
  unsigned sec_index;
  uint32_t cl_state;
  uint32_t cl_count;
};

struct HandoverEnd {
  uint64_t cycle;
  unsigned target;
  bool loaded;
};

struct Response {
  uint64_t due;
  uint32_t pilot;
  bool ok;  // parity of the word
  unsigned channel, word;
};

// A read that returned a word with bad parity, or a reload request or report of a lane slot.
struct CodeNote {
  uint64_t cycle, sample;
  unsigned channel, word;
  bool ok;
};

class Bench {
 public:
  explicit Bench(uint32_t seed) : rng_(seed) {
    top_ = new Vtb_verify;
    settings_ = {CODE_LEN, LOG2_POINTS, TMBOC_MASK, HALF_BIN_WORD, UPDATE_DELAY,
                 CM_TAPS,  CM_INIT,     CL_TAPS,    CL_INIT,       CL_LEN};
    std::uniform_int_distribution<int> bit(0, 1);
    for (unsigned c = 0; c < CHANNELS; c++) {
      code_[c].resize(CODE_LEN);
      for (unsigned k = 0; k < CODE_LEN; k++) code_[c][k] = bit(rng_);
    }
    std::mt19937 cl_rng(seed + 1);
    uint32_t state = CM_INIT;
    cm_code_.resize(CODE_LEN);
    cl_code_.resize(CODE_LEN);
    for (unsigned k = 0; k < CODE_LEN; k++) {
      cm_code_[k] = state & 1;
      state = lfsr_next(state, CM_TAPS);
      cl_code_[k] = bit(cl_rng);
    }
    state = CL_INIT;
    cl_seq_.resize(CL_LEN);
    for (unsigned k = 0; k < CL_LEN; k++) {
      cl_seq_[k] = state & 1;
      state = lfsr_next(state, CL_TAPS);
    }
  }
  ~Bench() {
    top_->final();
    delete top_;
  }

  void check(bool ok, const std::string& what) {
    if (ok) {
      passed_++;
    } else {
      failed_++;
      std::printf("FAIL: %s\n", what.c_str());
    }
  }

  int passed() const { return passed_; }
  int failed() const { return failed_; }

  // CLOCK
  void reset(uint64_t first_sample = 0) {
    cycle_ = first_sample * FRAME;
    top_->i_rst_n = 0;
    top_->i_tmboc_mask = TMBOC_MASK;
    top_->i_update_delay = UPDATE_DELAY;
    top_->i_half_bin_word = HALF_BIN_WORD;
    top_->i_code_len = CODE_LEN;
    top_->i_cm_taps = CM_TAPS;
    top_->i_cm_init = CM_INIT;
    top_->i_cl_taps = CL_TAPS;
    top_->i_cl_init = CL_INIT;
    top_->i_cl_len = CL_LEN;
    top_->i_l2c = 0;
    top_->i_e1 = 0;
    top_->i_chan_state = 0;
    top_->i_event_ready = 1;
    for (int k = 0; k < 2 * int(FRAME); k++) clock();
    top_->i_rst_n = 1;
  }

  void clock() {
    unsigned cycle_in_frame = cycle_ % FRAME;
    uint64_t t = cycle_ / FRAME;
    Sample x = sample_at(t);
    top_->i_tick = cycle_in_frame == 0;
    top_->i_frame_cycle = cycle_in_frame;
    top_->i_time = t;
    top_->i_l1_i = x.i & 0x1F;
    top_->i_l1_q = x.q & 0x1F;
    top_->i_l1_bad = x.bad;
    top_->i_load_busy = (t < busy_until_) ? busy_mask_ : 0;

    unsigned ready = 0, rvalid = 0, read_ok = 3;
    for (unsigned lane = 0; lane < 2; lane++) {
      if (rng_() % 4 != 0) ready |= 1u << lane;
      if (!pending_[lane].empty() && pending_[lane].front().due <= cycle_) {
        const Response& r = pending_[lane].front();
        rvalid |= 1u << lane;
        set_pilot(lane, r.pilot);
        if (!r.ok) {
          read_ok &= ~(1u << lane);
          bad_reads_.push_back({cycle_, t, r.channel, r.word, false});
        }
      }
    }
    top_->i_cr_ready = ready;
    top_->i_cr_rvalid = rvalid;
    top_->i_cr_ok = read_ok;

    // reload reports
    unsigned done = 0, done_ok = 0, done_slot = 0;
    for (auto it = reloads_.begin(); it != reloads_.end(); ++it) {
      if (it->cycle == cycle_) {
        unsigned lane = it->channel / LANE_CHANNELS;
        done |= 1u << lane;
        if (it->ok) done_ok |= 1u << lane;
        done_slot |= (it->channel % LANE_CHANNELS) << (4 * lane);
        if (it->ok && reload_cures_) bad_words_[it->channel].clear();
        reports_.push_back({cycle_, t, it->channel, 0, it->ok});
        reloads_.erase(it);
        break;
      }
    }
    top_->i_reload_done = done;
    top_->i_reload_ok = done_ok;
    top_->i_reload_slot = done_slot;
    top_->i_event_ready = (rng_() % 3) != 0;

    top_->i_clk = 0;
    top_->eval();

    if (top_->o_event_valid && !event_shown_) {
      event_shown_ = true;
      shown_cycle_ = cycle_;
    }
    if (top_->o_hend_valid) {
      hends_.push_back({cycle_, top_->o_hend_target, top_->o_hend_loaded != 0});
    }
    for (unsigned lane = 0; lane < 2; lane++) {
      for (unsigned slot = 0; slot < 16; slot++) {
        if (!((top_->o_reload_raise >> (16 * lane + slot)) & 1)) continue;
        unsigned channel = lane * LANE_CHANNELS + slot;
        raises_.push_back({cycle_, t, channel, 0, top_->i_tick != 0});
        reloads_.push_back({cycle_ + reload_delay_, 0, channel, 0, reload_ok_});
      }
    }
    if (top_->o_event_valid && top_->i_event_ready) {
      event_shown_ = false;
      Event e;
      e.shown = shown_cycle_;
      e.code = top_->o_event_code;
      e.channel = top_->o_event_channel;
      e.id = top_->o_event_id;
      e.flags = top_->o_event_flags;
      e.sample = top_->o_event_sample;
      for (int a = 0; a < 4; a++) e.args[a] = top_->o_event_args[a];
      events_.push_back(e);
    }
    if (top_->o_load_valid) {
      Load l;
      l.cycle = cycle_;
      l.channel = top_->o_load_channel;
      l.kind = top_->o_load_kind;
      l.apply = top_->o_load_apply;
      l.phase.carr_cycles = static_cast<int32_t>(top_->o_load_carr_cycles);
      l.phase.carr_frac = top_->o_load_carr_frac;
      l.phase.carr_rate = top_->o_load_carr_rate;
      l.phase.epoch = top_->o_load_epoch;
      l.phase.chip = top_->o_load_chip;
      l.phase.code_frac = top_->o_load_code_frac;
      l.phase.code_rate = top_->o_load_code_rate;
      l.phase.chip_mod33 = top_->o_load_chip_mod33;
      l.sec_index = top_->o_load_sec_index;
      l.phase.cm_state = top_->o_load_cm_state;
      l.cl_state = top_->o_load_cl_state;
      l.cl_count = top_->o_load_cl_count;
      loads_.push_back(l);
    }
    for (unsigned lane = 0; lane < 2; lane++) {
      if (rvalid & (1u << lane)) pending_[lane].pop_front();
      if (((top_->o_cr_valid >> lane) & 1) && ((ready >> lane) & 1)) {
        unsigned slot = (top_->o_cr_slot >> (4 * lane)) & 0xF;
        unsigned word = (top_->o_cr_word >> (9 * lane)) & 0x1FF;
        unsigned channel = lane * LANE_CHANNELS + slot;
        if (channel >= CHANNELS) stray_reads_++;
        uint32_t pilot = 0;
        for (unsigned j = 0; j < 32; j++) {
          unsigned chip = 32 * word + j;
          if (channel < CHANNELS && chip < CODE_LEN && code_[channel][chip]) pilot |= 1u << j;
        }
        bool ok = true;
        if (channel < CHANNELS) {
          if (channel == corrupt_channel_ && corrupt_read_ >= 0 && corrupt_read_-- == 0) {
            bad_words_[channel].insert(word);
          }
          if (channel == corrupt_channel_ && corrupt_all_) bad_words_[channel].insert(word);
          if (channel == late_channel_ && word == late_word_ && t >= late_from_) {
            bad_words_[channel].insert(word);
            late_from_ = UINT64_MAX;
          }
          ok = bad_words_[channel].count(word) == 0;
        }
        pending_[lane].push_back({cycle_ + READ_DELAY, pilot, ok, channel, word});
        reads_++;
      }
    }
    if (top_->i_cand_valid && top_->o_cand_ready) cand_taken_ = true;

    top_->i_clk = 1;
    top_->eval();
    cycle_++;
    if (cand_taken_) {
      top_->i_cand_valid = 0;
      cand_taken_ = false;
    }
    top_->i_reg_valid = 0;
    top_->i_req_valid = 0;
    top_->i_abort_valid = 0;
    top_->i_rerun_valid = 0;
  }

  void run_samples(uint64_t count) {
    for (uint64_t k = 0; k < count * FRAME; k++) clock();
  }

  uint64_t now() const { return cycle_ / FRAME; }

  bool carries(unsigned channel) const {
    for (const Component& c : components_) {
      if (c.channel == channel) return true;
    }
    return false;
  }

  // SAMPLES
  Sample sample_at(uint64_t t) {
    while (samples_.size() <= t) samples_.push_back(generate(samples_.size()));
    return samples_[t];
  }

  Sample generate(uint64_t t) {
    double i = noise_(rng_) * sigma_;
    double q = noise_(rng_) * sigma_;
    for (const Component& c : components_) {
      if (t < c.reference || t >= c.until) continue;
      s128 total = c.start_phase + s128(CODE_RATE) * s128(t - c.reference);
      u128 chips = u128(total) >> 32;
      unsigned chip = static_cast<unsigned>(chips % CODE_LEN);
      uint32_t frac = static_cast<uint32_t>(u128(total));
      double r;
      if (c.e1) {
        // The pilot term of the signal: -c (a BOC(1,1) - b BOC(6,1)), a^2 = 10/11, b^2 = 1/11.
        double chip_sign = code_[c.channel][chip] ? -1.0 : 1.0;
        double sc_a = (frac < 0x80000000u) ? 1.0 : -1.0;
        double sc_b = ((((frac >> 16) * 12u) >> 16) % 2 == 0) ? 1.0 : -1.0;
        r = -chip_sign * (std::sqrt(10.0 / 11.0) * sc_a - std::sqrt(1.0 / 11.0) * sc_b);
      } else if (c.cm || c.cl) {
        unsigned composite = static_cast<unsigned>(chips % (2 * CODE_LEN));
        if (composite % 2 == 0) {
          r = cm_code_[composite / 2] ? -1 : 1;
        } else if (c.cl) {
          r = cl_seq_[static_cast<size_t>((chips / 2 + c.cl_shift) % CL_LEN)] ? -1 : 1;
        } else {
          r = cl_code_[composite / 2] ? -1 : 1;
        }
      } else {
        r = pilot_replica(settings_, code_[c.channel], chip, frac, chip % 33);
      }
      if (!c.secondary.empty()) {
        u128 start_chips = u128(c.start_phase) >> 32;
        u128 period = (chips - (start_chips - start_chips % CODE_LEN)) / CODE_LEN;
        r *= c.secondary[static_cast<size_t>(period % c.secondary.size())];
      }
      double phase = 2.0 * M_PI * (c.freq * double(t - c.reference)) + c.carrier_phase;
      i += c.amplitude * r * std::cos(phase);
      q += c.amplitude * r * std::sin(phase);
    }
    bool bad = t >= bad_from_ && t < bad_to_;
    if (bad) return {0, 0, true};
    return {quantize(i), quantize(q), false};
  }

  static int quantize(double v) {
    int level = 2 * static_cast<int>(std::floor(v / 2.0)) + 1;
    return std::max(-15, std::min(15, level));
  }

  // STIMULUS
  void add_component(const Component& c) { components_.push_back(c); }
  void set_sigma(double s) { sigma_ = s; }
  void set_bad(uint64_t from, uint64_t to) { bad_from_ = from; bad_to_ = to; }
  void set_busy(unsigned mask, uint64_t until) { busy_mask_ = mask; busy_until_ = until; }

  // CODE FAULTS
  // The word of the channel's read number n from now on is stored with bad parity. With every
  // set, each word the channel reads is bad. A successful reload clears them when it cures.
  void corrupt_read(unsigned channel, int n) { corrupt_channel_ = channel; corrupt_read_ = n; }
  void corrupt_every_word(unsigned channel, bool every) {
    corrupt_channel_ = channel;
    corrupt_all_ = every;
  }
  // The word turns bad at the channel's first read of it issued at or after a sample.
  void corrupt_word_from(unsigned channel, unsigned word, uint64_t sample) {
    late_channel_ = channel;
    late_word_ = word;
    late_from_ = sample;
  }
  void set_reload(uint64_t delay, bool ok, bool cures) {
    reload_delay_ = delay;
    reload_ok_ = ok;
    reload_cures_ = cures;
  }
  void clear_code_faults() {
    corrupt_read_ = -1;
    corrupt_all_ = false;
    late_from_ = UINT64_MAX;
    for (auto& words : bad_words_) words.clear();
  }
  std::vector<CodeNote>& bad_reads() { return bad_reads_; }
  std::vector<CodeNote>& raises() { return raises_; }
  std::vector<CodeNote>& reports() { return reports_; }

  void submit(unsigned id, unsigned channel, unsigned signal, const Job& job, uint64_t start,
              const std::vector<Candidate>& cands, bool capture_bad = false, unsigned band = 0) {
    top_->i_job_id = id;
    top_->i_job_channel = channel;
    top_->i_job_band = band;
    top_->i_job_signal = signal;
    top_->i_job_half_bin = job.half_bin;
    top_->i_job_confirm = 1;
    top_->i_job_carr_word = job.carr_word;
    top_->i_job_code_rate = job.code_rate;
    top_->i_job_dwell = job.dwell;
    top_->i_job_step = job.step;
    top_->i_job_m = job.m;
    top_->i_job_n = job.n;
    top_->i_job_thr = job.threshold;
    top_->i_job_cl_chip = job.cl_chip;
    top_->i_res_start = start;
    top_->i_res_count = cands.size();
    top_->i_res_bad = capture_bad;
    uint64_t bins = 0;
    for (int w = 0; w < 4; w++) top_->i_res_points[w] = 0;
    for (size_t r = 0; r < cands.size(); r++) {
      top_->i_res_points[r / 2] |= uint32_t(cands[r].point & 0xFFFF) << (16 * (r % 2));
      bins |= uint64_t(uint8_t(cands[r].bin)) << (8 * r);
    }
    top_->i_res_bins = bins;
    top_->i_cand_valid = 1;
    for (int k = 0; k < 1000 && top_->i_cand_valid; k++) clock();
    check(!top_->i_cand_valid, "candidate list accepted");
  }

  void request(unsigned kind, unsigned channel, const Estimate& e = Estimate{}, bool step = true) {
    top_->i_req_valid = 1;
    top_->i_req_kind = kind;
    top_->i_req_channel = channel;
    top_->i_req_sample = e.sample;
    top_->i_req_carr_cycles = static_cast<uint32_t>(e.carr_cycles);
    top_->i_req_carr_frac = e.carr_frac;
    top_->i_req_carr_rate = e.carr_rate;
    top_->i_req_epoch = e.epoch;
    top_->i_req_chip = e.chip;
    top_->i_req_code_frac = e.code_frac;
    top_->i_req_code_rate = e.code_rate;
    top_->i_req_cl_state = e.cl_state;
    top_->i_req_cl_count = e.cl_count;
    if (step) clock();
  }

  void set_l2c(unsigned mask) { top_->i_l2c = mask; }
  void set_e1(unsigned mask) { top_->i_e1 = mask; }
  void set_chan_state(unsigned state) { top_->i_chan_state = state; }
  unsigned code_busy() const { return top_->o_code_busy; }

  void rerun(unsigned channel) {
    top_->i_rerun_valid = 1;
    top_->i_rerun_channel = channel;
    clock();
  }

  void abort_handover(unsigned channel) {
    top_->i_abort_valid = 1;
    top_->i_abort_channel = channel;
    clock();
  }

  bool reg_access(bool write, unsigned addr, uint32_t wdata, uint32_t* rdata) {
    top_->i_reg_valid = 1;
    top_->i_reg_write = write;
    top_->i_reg_addr = addr;
    top_->i_reg_wdata = wdata;
    clock();
    for (int k = 0; k < 8 && !top_->o_reg_ready; k++) clock();
    check(top_->o_reg_ready, "register response");
    if (rdata) *rdata = top_->o_reg_rdata;
    return !top_->o_reg_error;
  }

  uint32_t reg_read(unsigned addr) {
    uint32_t value = 0;
    check(reg_access(false, addr, 0, &value), "register read accepted");
    return value;
  }

  bool wait_events(size_t count, uint64_t max_samples) {
    for (uint64_t k = 0; k < max_samples * FRAME && events_.size() < count; k++) clock();
    return events_.size() >= count;
  }

  // Events of one code from a position in the log on.
  std::vector<Event> events_of(unsigned code, size_t from) const {
    std::vector<Event> found;
    for (size_t k = from; k < events_.size(); k++) {
      if (events_[k].code == code) found.push_back(events_[k]);
    }
    return found;
  }

  bool wait_code(unsigned code, size_t from, size_t count, uint64_t max_samples) {
    for (uint64_t k = 0; k < max_samples * FRAME && events_of(code, from).size() < count; k++) {
      clock();
    }
    return events_of(code, from).size() >= count;
  }

  // CHECKS AGAINST THE MODEL
  Outcome check_event(const std::string& name, const Event& e, unsigned channel, unsigned id,
                      unsigned rank, const Job& job, const Candidate& cand) {
    Outcome m = run_candidate(settings_, job, cand, code_[channel], e.sample,
                              [this](uint64_t t) { return sample_at(t); });
    check(e.code == 0x02, name + ": event code");
    check(e.channel == channel, name + ": event channel");
    check(e.id == id, name + ": event id");
    check((e.flags & 1) == unsigned(m.confirmed), name + ": confirmed flag");
    check(((e.flags >> 4) & 7) == rank, name + ": rank");
    check((e.flags & 6) == 0, name + ": no setting flags");
    unsigned bin_flags = (m.best_step < 0 ? 0x08u : 0u) | (m.best_step > 0 ? 0x80u : 0u);
    check((e.flags & 0x88) == bin_flags, name + ": strongest bin flags");
    check(aligned(nco_settings(settings_, job), job, cand, e.sample),
          name + ": first dwell starts a code period");
    uint32_t arg0 = m.dwells | (m.detections << 4) | (m.bad_dwells << 8) | (m.best << 12) |
                    ((cand.point & 0xFFFF) << 16);
    check(e.args[0] == arg0, name + ": argument 0 (dwells, detections, best cell, point)");
    check(e.args[1] == (m.detect_bits | (m.bad_bits << 16)), name + ": argument 1 (dwell bits)");
    check(e.args[2] == static_cast<uint32_t>(static_cast<int32_t>(m.best_i)), name + ": argument 2 (best I)");
    check(e.args[3] == static_cast<uint32_t>(static_cast<int32_t>(m.best_q)), name + ": argument 3 (best Q)");
    if (std::getenv("VERIFY_TB_VERBOSE")) {
      std::printf("%s: start %llu dwells %u detections %u best %u confirmed %d | hw flags %x args %08x %08x %08x\n", name.c_str(),
                  (unsigned long long)e.sample, m.dwells, m.detections, m.best, m.confirmed, e.flags, e.args[0], e.args[1], e.args[2]);
      std::printf("  model best I %lld Q %lld\n", (long long)m.best_i, (long long)m.best_q);
    }
    return m;
  }

  Outcome check_reacq(const std::string& name, const Event& e, unsigned channel,
                      const Estimate& est, const ReacqSettings& r, bool l2c = false,
                      bool e1 = false) {
    Search sr = reacq_search(settings_, est, r, l2c, e1);
    Outcome m = run_search(settings_, sr, code_[channel], e.sample,
                           [this](uint64_t t) { return sample_at(t); });
    check(e.code == 0x09, name + ": event code EV_REACQ_DONE");
    check(e.channel == channel, name + ": event channel");
    check(e.id == 0, name + ": event id");
    check((e.flags & 1) == unsigned(m.confirmed), name + ": found flag");
    check((e.flags & 0x76) == 0, name + ": no setting flags, rank 0");
    unsigned bin_flags = (m.best_step < 0 ? 0x08u : 0u) | (m.best_step > 0 ? 0x80u : 0u);
    check((e.flags & 0x88) == bin_flags, name + ": strongest bin flags");
    check(search_aligned(nco_settings(settings_, sr.job), sr, e.sample),
          name + ": first dwell starts a code period");
    // A found estimate is loaded from its fine dwell, whose start the load's
    // apply sample gives.
    if (m.confirmed) {
      const Load* load = nullptr;
      for (const Load& l : loads_) {
        if (l.channel == channel && l.kind == 2 && l.cycle <= e.shown) load = &l;
      }
      check(load != nullptr, name + ": load before the event");
      if (load) {
        uint64_t fine_start = load->apply - settings_.update_delay - sr.job.dwell + 1;
        uint64_t last_end = e.sample + uint64_t(m.dwells) * 3 * sr.job.dwell - 1;
        check(fine_start > last_end + START_LEAD, name + ": fine dwell after the last round");
        check(search_aligned(nco_settings(settings_, sr.job), sr, fine_start),
              name + ": fine dwell starts a code period");
        Outcome f = run_search(settings_, fine_search(sr, m), code_[channel], fine_start,
                               [this](uint64_t t) { return sample_at(t); });
        m.fine = true;
        m.fine_best = f.best;
        m.load_offset = f.load_offset;
        m.load_sample = f.load_sample;
        m.load = f.load;
      }
    }
    uint32_t arg0 = m.dwells | (m.detections << 4) | (m.bad_dwells << 8) | (m.best << 12) |
                    (m.fine_best << 16);
    check(e.args[0] == arg0, name + ": argument 0 (dwells, detections, best cell, fine cell)");
    check(e.args[1] == (m.detect_bits | (m.bad_bits << 16)), name + ": argument 1 (dwell bits)");
    check(e.args[2] == static_cast<uint32_t>(static_cast<int32_t>(m.best_i)), name + ": argument 2 (best I)");
    check(e.args[3] == static_cast<uint32_t>(static_cast<int32_t>(m.best_q)), name + ": argument 3 (best Q)");
    if (std::getenv("VERIFY_TB_VERBOSE")) {
      std::printf("%s: start %llu dwells %u detections %u best %u step %d found %d fine %u offset %d | hw flags %x args %08x %08x %08x %08x\n",
                  name.c_str(), (unsigned long long)e.sample, m.dwells, m.detections, m.best,
                  m.best_step, m.confirmed, m.fine_best, m.load_offset, e.flags, e.args[0],
                  e.args[1], e.args[2], e.args[3]);
    }
    return m;
  }

  // A CM stage of a handover, checked like a reacquisition round.
  Outcome check_handover_cm(const std::string& name, const Event& e, unsigned channel, unsigned h,
                            const Search& sr) {
    Outcome m = run_search(settings_, sr, code_[channel], e.sample,
                           [this](uint64_t t) { return sample_at(t); });
    check(e.code == 0x1B, name + ": event code EV_HANDOVER_CM");
    check(e.channel == channel && e.id == 0, name + ": event channel and id");
    check((e.flags & 1) == unsigned(m.confirmed), name + ": confirmed flag");
    check(((e.flags >> 4) & 7) == h && (e.flags & 6) == 0, name + ": candidate and no setting flags");
    unsigned bin_flags = (m.best_step < 0 ? 0x08u : 0u) | (m.best_step > 0 ? 0x80u : 0u);
    check((e.flags & 0x88) == bin_flags, name + ": strongest bin flags");
    check(search_aligned(nco_settings(settings_, sr.job), sr, e.sample),
          name + ": first dwell starts a code period");
    uint32_t arg0 = m.dwells | (m.detections << 4) | (m.bad_dwells << 8) | (m.best << 12);
    check(e.args[0] == arg0, name + ": argument 0");
    check(e.args[1] == (m.detect_bits | (m.bad_bits << 16)), name + ": argument 1");
    check(e.args[2] == static_cast<uint32_t>(static_cast<int32_t>(m.best_i)) &&
              e.args[3] == static_cast<uint32_t>(static_cast<int32_t>(m.best_q)),
          name + ": arguments 2 and 3");
    return m;
  }

  // A CL stage after the CM stage that confirmed with outcome cm_out at cm_start.
  ClOutcome check_cl(const std::string& name, const Event& e, unsigned code, unsigned channel,
                     unsigned id, unsigned rank, const Search& sr, const Outcome& cm_out,
                     uint64_t cm_start) {
    ClOutcome m = run_cl_stage(settings_, sr, cm_out, e.sample,
                               [this](uint64_t t) { return sample_at(t); });
    check(e.code == code, name + ": event code");
    check(e.channel == channel && e.id == id, name + ": event channel and id");
    check((e.flags & 1) == unsigned(m.found), name + ": found flag");
    check((e.flags & 0x8E) == 0 && ((e.flags >> 4) & 7) == rank, name + ": flags and rank");
    // The decision can come in the frame of the last sample, which is then the current sample.
    uint64_t cm_last = cm_start + uint64_t(cm_out.dwells) * 3 * sr.job.dwell - 1;
    check(e.sample >= cm_last + START_LEAD + 128, name + ": stage starts after the CM stage");
    uint32_t arg0 = m.sweeps | (m.detections << 4) | (m.bad_sweeps << 8) | (m.best << 12) |
                    (m.cand << 16);
    check(e.args[0] == arg0, name + ": argument 0 (sweeps, detections, cell, candidate)");
    check(e.args[1] == (m.detect_bits | (m.bad_bits << 16)), name + ": argument 1 (sweep bits)");
    check(e.args[2] == static_cast<uint32_t>(static_cast<int32_t>(m.best_i)) &&
              e.args[3] == static_cast<uint32_t>(static_cast<int32_t>(m.best_q)),
          name + ": arguments 2 and 3 (best I and Q)");
    if (std::getenv("VERIFY_TB_VERBOSE")) {
      std::printf("%s: start %llu sweeps %u detections %u cell %u cand %u found %d | hw %x %08x\n",
                  name.c_str(), (unsigned long long)e.sample, m.sweeps, m.detections, m.best,
                  m.cand, m.found, e.flags, e.args[0]);
    }
    return m;
  }

  // Every handover ends with one report, in the cycle its last event first
  // appears, and reports a load only after posting it.
  void check_handover_ends() {
    std::vector<const Event*> ends;
    for (const Event& e : events_) {
      bool last_cm = e.code == 0x1B && !(e.flags & 1) && ((e.flags >> 4) & 7) == 1;
      if (e.code == 0x07 || e.code == 0x08 || last_cm) ends.push_back(&e);
    }
    check(ends.size() == hends_.size(), "handover ends: one report per ended handover (" +
                                            std::to_string(ends.size()) + " ends, " +
                                            std::to_string(hends_.size()) + " reports)");
    size_t matched = 0;
    std::vector<bool> load_used(loads_.size(), false);
    for (const Event* e : ends) {
      const HandoverEnd* h = nullptr;
      for (const HandoverEnd& r : hends_) {
        if (r.cycle == e->shown) h = &r;
      }
      std::string name = "handover end of event " + std::to_string(e->code) + " ch" +
                         std::to_string(e->channel) + " at cycle " + std::to_string(e->shown);
      if (!h) {
        check(false, name + ": report with the event");
        continue;
      }
      matched++;
      bool loaded = e->code == 0x08 && (e->flags & 1);
      check(h->target == e->channel, name + ": report target");
      check(h->loaded == loaded, name + ": report loaded flag");
      if (!loaded) continue;
      bool found = false;
      for (size_t l = loads_.size(); l-- > 0;) {
        if (!load_used[l] && loads_[l].kind == 1 && loads_[l].channel == e->channel &&
            loads_[l].cycle < h->cycle) {
          load_used[l] = true;
          found = true;
          break;
        }
      }
      check(found, name + ": load posted before the report");
    }
    check(matched == hends_.size(), "handover ends: no report without an ending event");
  }

  void check_cl_load(const std::string& name, const Load& l, unsigned channel, const ClOutcome& m,
                     unsigned kind) {
    Outcome o;
    o.load_sample = m.load_sample;
    o.load = m.load;
    check_load(name, l, channel, o, kind);
  }

  void check_load(const std::string& name, const Load& l, unsigned channel, const Outcome& m,
                  unsigned kind = 0) {
    check(l.channel == channel, name + ": load channel");
    check(l.kind == kind, name + ": load kind");
    check(l.apply == m.load_sample, name + ": load apply sample");
    check(l.phase.carr_cycles == m.load.carr_cycles, name + ": carrier cycles");
    check(l.phase.carr_frac == m.load.carr_frac, name + ": carrier fraction");
    check(l.phase.carr_rate == m.load.carr_rate, name + ": carrier rate");
    check(l.phase.epoch == m.load.epoch, name + ": epoch");
    check(l.phase.chip == m.load.chip, name + ": chip");
    check(l.phase.code_frac == m.load.code_frac, name + ": code fraction");
    check(l.phase.code_rate == m.load.code_rate, name + ": code rate");
    check(l.phase.chip_mod33 == m.load.chip_mod33, name + ": chip modulo 33");
    check(l.sec_index == 0, name + ": secondary index");
    check(l.phase.cm_state == 0, name + ": no CM state");
    check(l.cl_state == 0, name + ": no CL state");
    check(l.cl_count == m.load.cl_count, name + ": CL count");
  }

  std::vector<Event>& events() { return events_; }
  std::vector<HandoverEnd>& hends() { return hends_; }
  uint64_t cycle() const { return cycle_; }
  std::vector<Load>& loads() { return loads_; }
  const Settings& settings() const { return settings_; }
  unsigned reads() const { return reads_; }
  const std::vector<uint8_t>& code(unsigned channel) const { return code_[channel]; }
  unsigned stray_reads() const { return stray_reads_; }

 private:
  Vtb_verify* top_;
  std::mt19937 rng_;
  std::normal_distribution<double> noise_{0.0, 1.0};
  Settings settings_;
  std::vector<uint8_t> code_[CHANNELS];
  std::vector<uint8_t> cm_code_;
  std::vector<uint8_t> cl_code_;
  std::vector<uint8_t> cl_seq_;
  std::vector<Component> components_;
  std::vector<Sample> samples_;
  std::deque<Response> pending_[2];
  unsigned corrupt_channel_ = 0;
  int corrupt_read_ = -1;
  bool corrupt_all_ = false;
  unsigned late_channel_ = 0;
  unsigned late_word_ = 0;
  uint64_t late_from_ = UINT64_MAX;
  std::set<unsigned> bad_words_[CHANNELS];
  uint64_t reload_delay_ = 300;
  bool reload_ok_ = true;
  bool reload_cures_ = true;
  std::vector<CodeNote> reloads_;  // reports still due, by cycle
  std::vector<CodeNote> bad_reads_;
  std::vector<CodeNote> raises_;
  std::vector<CodeNote> reports_;
  std::vector<Event> events_;
  std::vector<Load> loads_;
  std::vector<HandoverEnd> hends_;
  bool event_shown_ = false;
  uint64_t shown_cycle_ = 0;
  double sigma_ = 4.0;
  uint64_t bad_from_ = 0, bad_to_ = 0;
  unsigned busy_mask_ = 0;
  uint64_t busy_until_ = 0;
  uint64_t cycle_ = 0;
  bool cand_taken_ = false;
  unsigned reads_ = 0;
  unsigned stray_reads_ = 0;
  int passed_ = 0, failed_ = 0;

  void set_pilot(unsigned lane, uint32_t pilot) { top_->i_cr_pilot = (lane == 0) ? ((top_->i_cr_pilot & ~0xFFFFFFFFull) | pilot) : ((top_->i_cr_pilot & 0xFFFFFFFFull) | (uint64_t(pilot) << 32)); }
};

// An estimate of a component's phase at a sample, displaced in code by some sixteenths of a chip.
Estimate estimate_for(const Component& c, uint64_t sample, int sixteenths, uint32_t carr_rate) {
  s128 total = c.start_phase + s128(CODE_RATE) * s128(sample - c.reference) +
               s128(sixteenths) * (s128(1) << 28);
  u128 chips = u128(total) >> 32;
  Estimate e{};
  e.sample = sample;
  e.carr_cycles = -77;
  e.carr_frac = 0x9ABCDEF0u;
  e.carr_rate = carr_rate;
  e.epoch = static_cast<unsigned>((chips / CODE_LEN) & 0xFFFF);
  e.chip = static_cast<unsigned>(chips % CODE_LEN);
  e.code_frac = static_cast<uint32_t>(u128(total));
  e.code_rate = CODE_RATE;
  return e;
}

// The same for a CM and CL component, in composite chips, with the CL generator at the estimate.
Estimate estimate_for_cl(const Settings& s, const Component& c, uint64_t sample, int sixteenths,
                         uint32_t carr_rate) {
  Estimate e = estimate_for(c, sample, sixteenths, carr_rate);
  s128 total = c.start_phase + s128(CODE_RATE) * s128(sample - c.reference) +
               s128(sixteenths) * (s128(1) << 28);
  u128 chips = u128(total) >> 32;
  e.epoch = static_cast<unsigned>((chips / (2 * CODE_LEN)) & 0xFFFF);
  e.chip = static_cast<unsigned>(chips % (2 * CODE_LEN));
  cl_after(s, static_cast<uint64_t>(chips / 2), &e.cl_state, &e.cl_count);
  return e;
}

// An E1C job captures two code periods, so its bins are half as far apart.
Job make_e1c_job(unsigned m, unsigned n, unsigned threshold) {
  Job job{};
  job.carr_word = 0x01000000;
  job.code_rate = CODE_RATE;
  job.dwell = 2 * DWELL;
  job.step = ((uint64_t(POINTS) << 32) + job.dwell - 1) / job.dwell;
  job.m = m;
  job.n = n;
  job.threshold = threshold;
  job.signal = SIGNAL_E1C;
  return job;
}

Job make_job(unsigned m, unsigned n, unsigned threshold, bool half_bin = false) {
  Job job;
  job.carr_word = 0x01000000;  // about 0.0039 cycles per sample
  job.code_rate = CODE_RATE;
  job.dwell = DWELL;
  job.step = ((uint64_t(POINTS) << 32) + DWELL - 1) / DWELL;
  job.half_bin = half_bin;
  job.m = m;
  job.n = n;
  job.threshold = threshold;
  return job;
}

// A signal whose code phase at the capture start is the candidate's plus an offset.
Component signal_for(const Settings& s, unsigned channel, const Job& job, const Candidate& cand,
                     int sixteenths, double amplitude, int bin_step = 0) {
  Component c;
  c.channel = channel;
  c.reference = cand.capture_start;
  c.start_phase = code_total(nco_settings(s, job), job, cand, cand.capture_start, sixteenths);
  c.cm = job.signal == 1;
  c.cl = job.signal == 2;
  c.e1 = job.signal == SIGNAL_E1C;
  c.freq = double(static_cast<int32_t>(carrier_rate(s, job, cand, bin_step))) / 4294967296.0;
  c.carrier_phase = 0.7;
  c.amplitude = amplitude;
  return c;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);

  // PARTS
  // +part=N runs only the blocks of part N, from a reset of its own, and without it every block runs.
  // The later parts start at PART_START because some blocks place their captures up to 74 CM periods
  // before the current sample.
  const std::string part_arg = Verilated::commandArgsPlusMatch("part=");
  const int part = part_arg.empty() ? 0 : std::atoi(part_arg.c_str() + 6);
  if (!part_arg.empty() && (part < 1 || part > PARTS)) {
    std::printf("FAIL: %s names no part\n0 passed, 1 failed\n", part_arg.c_str());
    return 1;
  }
  auto runs = [part](int which) { return part == 0 || part == which; };

  Bench bench(12345);
  bench.reset(part > 1 ? PART_START : 0);
  const Settings& s = bench.settings();

  // REGISTERS
  if (runs(1)) {
    bench.check(bench.reg_read(0x000) == START_LEAD, "START_LEAD reset value");
    bench.check(bench.reg_access(true, 0x000, 24, nullptr), "START_LEAD write");
    bench.check(bench.reg_read(0x000) == 24, "START_LEAD read back");
    bench.check(bench.reg_access(true, 0x000, START_LEAD, nullptr), "START_LEAD restore");
    bench.check(!bench.reg_access(false, 0x050, 0, nullptr), "unmapped read errors");
    bench.check(!bench.reg_access(true, 0x0FC, 1, nullptr), "unmapped write errors");
    bench.check(bench.reg_access(true, 0x010, 7, nullptr), "read-only write accepted");
    bench.check(bench.reg_read(0x010) == 0, "read-only write ignored");
    bench.check(bench.reg_read(0x02C) == 163680, "REACQ_DWELL reset value");
    bench.check(bench.reg_read(0x030) == 13120, "REACQ_STEP reset value");
    bench.check(bench.reg_read(0x040) == 327360, "REACQ_DWELL_L2 reset value");
    bench.check(bench.reg_read(0x04C) == 65472, "REACQ_DWELL_E1 reset value");
    bench.check(bench.reg_access(true, 0x04C, 0x12345678u, nullptr), "REACQ_DWELL_E1 write");
    bench.check(bench.reg_read(0x04C) == 0x12345678u, "REACQ_DWELL_E1 read back");
    bench.check(bench.reg_read(0x02C) == 163680 && bench.reg_read(0x040) == 327360,
                "REACQ_DWELL_E1 write leaves the other dwells");
    bench.check(bench.reg_access(true, 0x04C, 65472, nullptr), "REACQ_DWELL_E1 restore");
    bench.check(bench.reg_read(0x034) == 0x8032, "REACQ_CTRL reset value");
    bench.check(bench.reg_read(0x038) == 0 && bench.reg_read(0x03C) == 0,
                "REACQ_FOUND and REACQ_FAILED reset values");
    bench.check(bench.reg_access(true, 0x034, 0xFFFF1234u, nullptr), "REACQ_CTRL write");
    bench.check(bench.reg_read(0x034) == 0x1234, "REACQ_CTRL keeps bits 15:0");
    bench.check(bench.reg_access(true, 0x038, 5, nullptr), "REACQ_FOUND write accepted");
    bench.check(bench.reg_read(0x038) == 0, "REACQ_FOUND write ignored");
  }

  // STRONG SIGNAL AND NOISE, TWO TASKS AT ONCE
  if (runs(1)) {
    bench.run_samples(200);
    Job job_a = make_job(3, 4, 0x80);
    Candidate cand_a{613, 3, 40};
    bench.add_component(signal_for(s, 2, job_a, cand_a, 1, 2.5));
    Job job_b = make_job(2, 3, 0x80);
    Candidate cand_b0{100, -2, 60};
    Candidate cand_b1{900, 5, 60};
    bench.submit(7, 2, 0, job_a, cand_a.capture_start, {cand_a});
    bench.submit(8, 1, 0, job_b, cand_b0.capture_start, {cand_b0, cand_b1});
    bool done = bench.wait_events(3, 70000);
    bench.check(done, "three events from two concurrent tasks");
    if (done) {
      const Event* ev_a = nullptr;
      std::vector<const Event*> ev_b;
      for (const Event& e : bench.events()) {
        if (e.id == 7) ev_a = &e;
        if (e.id == 8) ev_b.push_back(&e);
      }
      bench.check(ev_a != nullptr && ev_b.size() == 2, "event ids");
      if (ev_a && ev_b.size() == 2) {
        Outcome m = bench.check_event("strong", *ev_a, 2, 7, 0, job_a, cand_a);
        // At four samples per chip, cells closer than a sample often see the same replica.
        bench.check(m.confirmed && m.dwells == 3 && std::abs(int(m.best) - 5) <= 3, "strong: model confirms near +1/16 chip");
        bench.check(bench.loads().size() == 1, "strong: one state load");
        if (!bench.loads().empty()) bench.check_load("strong", bench.loads()[0], 2, m);
        Outcome n0 = bench.check_event("noise rank 0", *ev_b[0], 1, 8, 0, job_b, cand_b0);
        Outcome n1 = bench.check_event("noise rank 1", *ev_b[1], 1, 8, 1, job_b, cand_b1);
        bench.check(!n0.confirmed && !n1.confirmed, "noise: model rejects both");
        bench.check(ev_b[1]->sample >= ev_b[0]->sample + uint64_t(n0.dwells) * 3 * DWELL,
                    "noise: rank 1 starts after rank 0 ends");
      }
    }
  }

  // RERUN OF A CHANNEL'S LAST TASK
  if (runs(1)) {
    bench.check(bench.reg_read(0x024) == 0, "no rerun pending after reset");
    bench.rerun(3);
    bench.run_samples(1);
    bench.check(bench.reg_read(0x024) == 0, "rerun of a channel without a task is ignored");
    size_t events_before = bench.events().size();
    size_t loads_before = bench.loads().size();
    Job job = make_job(1, 1, 0x80);
    Candidate cand{613, 3, 40};
    bench.submit(20, 2, 0, job, cand.capture_start, {cand});
    bool done = bench.wait_events(events_before + 1, 20000);
    bench.check(done, "rerun: first run finished");
    uint64_t rerun_at = bench.now();
    bench.rerun(2);
    bench.run_samples(100);
    bench.rerun(2);
    bench.run_samples(1);
    bench.check((bench.reg_read(0x024) & 0x4) != 0, "rerun waits while the channel has a task");
    done = done && bench.wait_events(events_before + 3, 40000);
    bench.check(done, "rerun: two more runs finished");
    if (done) {
      for (size_t k = 0; k < 3; k++) {
        std::string name = "rerun " + std::to_string(k);
        const Event& e = bench.events()[events_before + k];
        Outcome m = bench.check_event(name, e, 2, 20, 0, job, cand);
        bench.check(m.confirmed, name + ": model confirms");
        if (bench.loads().size() > loads_before + k) {
          bench.check_load(name, bench.loads()[loads_before + k], 2, m);
        }
      }
      const Event& second = bench.events()[events_before + 1];
      const Event& third = bench.events()[events_before + 2];
      bench.check(second.sample >= rerun_at + START_LEAD, "rerun: fresh dwell after the pulse");
      bench.check(third.sample >= second.sample + 3 * DWELL, "rerun: second rerun after the first");
    }
    bench.check(bench.loads().size() == loads_before + 3, "rerun: one load per run");
    bench.check(bench.reg_read(0x024) == 0, "rerun flags clear");
    bench.check(bench.reg_read(0x028) == 2, "RERUNS count");
  }

  // SECOND CANDIDATE, HALF BIN, REQUEST FLAGS WHILE BUSY
  if (runs(1)) {
    size_t events_before = bench.events().size();
    size_t loads_before = bench.loads().size();
    Job job = make_job(2, 2, 0x60, true);
    uint64_t start = bench.now() - 3000;
    Candidate wrong{300, -4, start};
    Candidate right{777, -4, start};
    bench.add_component(signal_for(s, 0, job, right, -2, 2.5));
    bench.submit(9, 0, 0, job, start, {wrong, right});
    bench.run_samples(50);

    bench.request(2, 0);  // reacquisition
    bench.run_samples(1);
    bench.check((bench.reg_read(0x008) & 1) == 1, "reacquisition pending while the channel is busy");
    bench.check((bench.reg_read(0x00C) & 1) == 0, "pending request is a reacquisition");
    bench.request(1, 0);  // handover replaces it
    bench.request(2, 0);  // reacquisition does not replace a handover
    bench.check((bench.reg_read(0x00C) & 1) == 1, "handover replaces the reacquisition");
    bench.abort_handover(0);
    bench.check((bench.reg_read(0x008) & 1) == 0, "abort clears the handover");
    bench.request(2, 0);
    uint32_t served_before = bench.reg_read(0x020);
    bench.request(2, 3);  // idle channel, served at once
    bench.run_samples(1);
    bench.check((bench.reg_read(0x008) & 0x8) == 0, "idle channel request served");
    bench.check(bench.reg_read(0x020) == served_before + 1, "served count");
    bench.check((bench.reg_read(0x008) & 1) == 1, "busy channel request held");

    // The zero estimate has no code rate, so its reacquisition ends at once.
    std::vector<Event> reacq = bench.events_of(0x09, events_before);
    bench.check(reacq.size() == 1 && reacq[0].channel == 3 && reacq[0].flags == 0x04 &&
                    reacq[0].sample == 0 && reacq[0].args[0] == 0,
                "idle channel request ends with a bad setting");
    bool done = bench.wait_code(0x02, events_before, 2, 60000);
    bench.check(done, "two events for two ranks");
    if (done) {
      std::vector<Event> ranks = bench.events_of(0x02, events_before);
      Outcome m0 = bench.check_event("rank 0 wrong", ranks[0], 0, 9, 0, job, wrong);
      Outcome m1 = bench.check_event("rank 1 right", ranks[1], 0, 9, 1, job, right);
      bench.check(!m0.confirmed && m1.confirmed && std::abs(int(m1.best) - 2) <= 3, "model: rank 0 rejected, rank 1 near -2/16");
      bench.check(bench.loads().size() == loads_before + 1, "one load for rank 1");
      if (bench.loads().size() == loads_before + 1) bench.check_load("rank 1", bench.loads().back(), 0, m1);
    }
    bench.run_samples(2);
    bench.check((bench.reg_read(0x008) & 1) == 0, "held request served after the task");
    reacq = bench.events_of(0x09, events_before);
    bench.check(reacq.size() == 2 && reacq.back().channel == 0 && reacq.back().flags == 0x04,
                "held request ran after the task");
    bench.check(bench.reg_read(0x03C) == 2, "REACQ_FAILED counts tasks without a load");
  }

  // BAD SAMPLES AND A CODE LOAD IN PROGRESS
  if (runs(1)) {
    size_t events_before = bench.events().size();
    size_t loads_before = bench.loads().size();
    Job job = make_job(2, 4, 0x80);
    uint64_t start = bench.now() - 5000;
    Candidate cand{55, 0, start};
    bench.add_component(signal_for(s, 3, job, cand, 0, 2.5));
    uint64_t release = bench.now() + 300;
    bench.set_busy(1u << 3, release);
    bench.set_bad(release + 5000, release + 5010);
    bench.submit(10, 3, 0, job, start, {cand});
    bool done = bench.wait_events(events_before + 1, 60000);
    bench.check(done, "bad-sample task finished");
    if (done) {
      const Event& e = bench.events()[events_before];
      bench.check(e.sample >= release + START_LEAD, "first dwell waits for the code load");
      Outcome m = bench.check_event("bad samples", e, 3, 10, 0, job, cand);
      bench.check(m.confirmed && m.bad_dwells == 1 && (m.bad_bits & 1) && m.dwells == 3,
                  "model: first dwell bad and not counted");
      if (bench.loads().size() == loads_before + 1) bench.check_load("bad samples", bench.loads().back(), 3, m);
      else bench.check(false, "bad samples: one load");
    }
  }

  // THRESHOLD NEAR THE NOISE FLOOR
  if (runs(1)) {
    size_t events_before = bench.events().size();
    Job job = make_job(3, 5, 0x38);
    uint64_t start = bench.now() - 2000;
    Candidate cand{421, 1, start};
    bench.add_component(signal_for(s, 1, job, cand, 0, 0.12));
    bench.submit(13, 1, 0, job, start, {cand});
    bool done = bench.wait_events(events_before + 1, 70000);
    bench.check(done, "marginal task finished");
    if (done) {
      Outcome m = bench.check_event("marginal", bench.events()[events_before], 1, 13, 0, job, cand);
      bench.check(m.detect_bits != 0 && m.dwells > m.detections, "marginal: model sees both outcomes");
    }
  }

  // CARRIER ONE BIN ABOVE THE CANDIDATE, SECONDARY CODE FLIPS
  if (runs(2)) {
    size_t events_before = bench.events().size();
    size_t loads_before = bench.loads().size();
    Job job = make_job(2, 3, 0x80);
    uint64_t start = bench.now() - 1500;
    Candidate cand{250, 2, start};
    Component c = signal_for(s, 0, job, cand, 0, 2.5, 1);
    c.secondary = {1, -1, -1, 1, -1, 1, 1, -1, -1, -1, 1, 1, -1};
    bench.add_component(c);
    bench.submit(14, 0, 0, job, start, {cand});
    bool done = bench.wait_events(events_before + 1, 50000);
    bench.check(done, "neighbour bin task finished");
    if (done) {
      const Event& e = bench.events()[events_before];
      Outcome m = bench.check_event("neighbour bin", e, 0, 14, 0, job, cand);
      bench.check(m.confirmed && m.best_step == 1, "neighbour bin: model confirms at bin m+1");
      bench.check(bench.loads().size() == loads_before + 1, "neighbour bin: one load");
      if (bench.loads().size() == loads_before + 1) {
        bench.check_load("neighbour bin", bench.loads().back(), 0, m);
        bench.check(bench.loads().back().phase.carr_rate == carrier_rate(s, job, cand, 1),
                    "neighbour bin: load carries the m+1 carrier");
      }
    }
  }

  // CL CANDIDATE SEVERAL PERIODS AFTER ITS CAPTURE
  if (runs(2)) {
    size_t events_before = bench.events().size();
    size_t loads_before = bench.loads().size();
    Job job = make_job(2, 3, 0x80);
    job.signal = 2;
    job.dwell = 2 * DWELL;
    job.step = ((uint64_t(POINTS) << 32) + job.dwell - 1) / job.dwell;
    uint64_t start = bench.now() - 3 * job.dwell - 700;
    Candidate cand{150, 1, start};
    bench.add_component(signal_for(s, 3, job, cand, -3, 2.5, 0));
    bench.submit(16, 3, 2, job, start, {cand}, false, 1);
    bool done = bench.wait_events(events_before + 1, 80000);
    bench.check(done, "CL task finished");
    if (done) {
      Outcome m = bench.check_event("CL", bench.events()[events_before], 3, 16, 0, job, cand);
      bench.check(m.confirmed && m.best_step == 0 && (m.best == 3 || m.best == 4),
                  "CL: model confirms at bin m near -3/16 chip");
      bench.check(bench.loads().size() == loads_before + 1, "CL: one load");
      if (bench.loads().size() == loads_before + 1) {
        bench.check_load("CL", bench.loads().back(), 3, m);
        bench.check(bench.loads().back().cl_count != 0, "CL: count past the capture period");
      }
    }
  }

  // REACQUISITION AROUND AN ESTIMATE, NOISE, L2C AND HANDOVER REQUESTS
  if (runs(2)) {
    size_t events_before = bench.events().size();
    size_t loads_before = bench.loads().size();
    uint32_t found_before = bench.reg_read(0x038);
    uint32_t failed_before = bench.reg_read(0x03C);
    ReacqSettings r{DWELL, 2 * DWELL, 0x80000, 2, 3, 0x80};

    // Channel 2 carries the signal of the first test, which is added here when
    // part 2 runs alone. The estimate lies 10/16 chip behind it and one step
    // above its carrier.
    Job job_a = make_job(3, 4, 0x80);
    Candidate cand_a{613, 3, 40};
    Component signal = signal_for(s, 2, job_a, cand_a, 1, 2.5);
    if (!bench.carries(2)) bench.add_component(signal);
    uint32_t true_rate = carrier_rate(s, job_a, cand_a, 0);
    Estimate near = estimate_for(signal, bench.now() - 700, -10, true_rate + r.step);
    // Channel 3 has no L1C signal 300 chips away from its own.
    Job job_3 = make_job(2, 4, 0x80);
    Component other = signal_for(s, 3, job_3, Candidate{55, 0, 0}, 0, 2.5);
    Estimate far = estimate_for(other, bench.now() - 50, 300 * 16, job_3.carr_word);

    // With M > N_d in REACQ_CTRL the handover runs no dwell.
    bench.check(bench.reg_access(true, 0x034, 0x1234, nullptr), "REACQ_CTRL write");
    bench.request(1, 0, near);
    bench.run_samples(1);
    std::vector<Event> handover = bench.events_of(0x08, events_before);
    bench.check(handover.size() == 1 && handover[0].channel == 0 && handover[0].flags == 0x04 &&
                    handover[0].sample == near.sample && handover[0].args[0] == 0,
                "handover with a bad setting ends at once");

    bench.check(bench.reg_access(true, 0x02C, r.dwell, nullptr), "REACQ_DWELL write");
    bench.check(bench.reg_access(true, 0x030, r.step, nullptr), "REACQ_STEP write");
    bench.check(bench.reg_access(true, 0x034, r.m | (r.n << 4) | (r.threshold << 8), nullptr),
                "REACQ_CTRL write");
    bench.check(bench.reg_read(0x030) == r.step, "REACQ_STEP read back");
    uint64_t asked = bench.now();
    bench.request(2, 2, near);
    bench.request(2, 3, far);
    bool done = bench.wait_code(0x09, events_before, 2, 60000);
    bench.check(done, "two reacquisition events");
    if (done) {
      std::vector<Event> ev = bench.events_of(0x09, events_before);
      const Event* hit = nullptr;
      const Event* miss = nullptr;
      for (const Event& e : ev) {
        if (e.channel == 2) hit = &e;
        if (e.channel == 3) miss = &e;
      }
      bench.check(hit && miss, "one event per channel");
      if (hit) {
        Outcome m = bench.check_reacq("reacq hit", *hit, 2, near, r);
        bench.check(m.confirmed && m.best_step == -1 && m.best >= 6,
                    "reacq hit: model finds it one step below, about +10/16 chip");
        // The signal lies midway between two quarter-chip cells. At four
        // samples a chip the correlation is flat over a quarter chip, so the
        // fine cell can only be placed within one sample of the signal.
        bench.check(m.fine && std::abs(m.load_offset - 10) < 4,
                    "reacq hit: fine dwell loads within one sample of +10/16 (offset " +
                        std::to_string(m.load_offset) + ")");
        bench.check(hit->sample >= asked + START_LEAD, "reacq hit: dwells after the request");
        bool one = bench.loads().size() == loads_before + 1;
        bench.check(one, "reacq: one load");
        if (one) bench.check_load("reacq hit", bench.loads().back(), 2, m, 2);
      }
      if (miss) {
        Outcome m = bench.check_reacq("reacq miss", *miss, 3, far, r);
        bench.check(!m.confirmed && m.dwells >= 2, "reacq miss: model fails after its rounds");
      }
    }
    bench.check(bench.reg_read(0x038) == found_before + 1, "REACQ_FOUND count");
    bench.check(bench.reg_read(0x03C) == failed_before + 1, "REACQ_FAILED count");

    // A refused reacquisition load repeats the reacquisition with the same estimate.
    size_t rerun_events = bench.events().size();
    size_t rerun_loads = bench.loads().size();
    uint32_t reruns_before = bench.reg_read(0x028);
    uint32_t served_before = bench.reg_read(0x020);
    uint64_t pulsed = bench.now();
    bench.rerun(2);
    bench.check(bench.reg_read(0x028) == reruns_before + 1, "reacq rerun: RERUNS counts the pulse");
    done = bench.wait_code(0x09, rerun_events, 1, 60000);
    bench.check(done, "reacq rerun: reacquisition repeated");
    bench.check(bench.events_of(0x02, rerun_events).empty(), "reacq rerun: no confirmation runs");
    if (done) {
      Event e = bench.events_of(0x09, rerun_events)[0];
      Outcome m = bench.check_reacq("reacq rerun", e, 2, near, r);
      bench.check(m.confirmed, "reacq rerun: model finds it again");
      bench.check(e.sample >= pulsed + START_LEAD, "reacq rerun: fresh dwells after the pulse");
      bool one = bench.loads().size() == rerun_loads + 1;
      bench.check(one, "reacq rerun: one load");
      if (one) bench.check_load("reacq rerun", bench.loads().back(), 2, m, 2);
    }
    bench.check(bench.reg_read(0x020) == served_before + 1, "reacq rerun: SERVED counts it");
  }

  // CL REACQUISITION OF AN L2C CHANNEL
  if (runs(2)) {
    size_t events_before = bench.events().size();
    size_t loads_before = bench.loads().size();
    // One round of three dwells. A second CL signal starts with the CL count
    // at 50, so the generator runs from the estimate's own state through the
    // first dwell, which holds the signal. The estimate lies 6/16 composite
    // chip ahead of it and one step above its carrier.
    ReacqSettings r{DWELL, 2 * DWELL, 0x80000, 1, 1, 0x80};
    bench.check(bench.reg_access(true, 0x034, r.m | (r.n << 4) | (r.threshold << 8), nullptr),
                "REACQ_CTRL write");
    const uint32_t true_rate = 0x00F00000;
    Component fresh;
    fresh.channel = 3;
    fresh.cl = true;
    fresh.reference = bench.now();
    fresh.start_phase = (s128(2 * (5 * CL_LEN + 50) + 1) << 32) + 0x40000000;
    fresh.freq = double(true_rate) / 4294967296.0;
    fresh.carrier_phase = 2.1;
    fresh.amplitude = 2.5;
    bench.add_component(fresh);
    Estimate est = estimate_for_cl(s, fresh, fresh.reference, 6, true_rate + r.step);
    bench.check(est.cl_count == 50, "reacq CL: estimate CL count");
    bench.check(bench.reg_access(true, 0x040, r.dwell_l2, nullptr), "REACQ_DWELL_L2 write");
    bench.check(bench.reg_read(0x040) == r.dwell_l2, "REACQ_DWELL_L2 read back");
    bench.set_l2c(0x8);
    uint64_t asked = bench.now();
    bench.request(2, 3, est);
    bool done = bench.wait_code(0x09, events_before, 1, 80000);
    bench.set_l2c(0);
    bench.check(done, "CL reacquisition finished");
    if (done) {
      Event e = bench.events_of(0x09, events_before)[0];
      Outcome m = bench.check_reacq("reacq CL", e, 3, est, r, true);
      bench.check(m.confirmed && m.best_step == -1 && (m.best == 3 || m.best == 4),
                  "reacq CL: model finds it one step below, about -6/16 chip");
      bench.check(m.fine && std::abs(m.load_offset + 6) < 4,
                  "reacq CL: fine dwell loads within one sample of -6/16 (offset " +
                      std::to_string(m.load_offset) + ")");
      bench.check(e.sample >= asked + START_LEAD, "reacq CL: dwells after the request");
      bool one = bench.loads().size() == loads_before + 1;
      bench.check(one, "reacq CL: one load");
      if (one) {
        bench.check_load("reacq CL", bench.loads().back(), 3, m, 2);
        bench.check(bench.loads().back().cl_count != 0, "reacq CL: CL count past zero");
      }
    }
  }

  // CL STAGE AFTER CM JOBS, REQUESTS QUEUED BEHIND THEM
  // Three CM jobs carry the true CL code with the capture in CL periods 20, 37
  // and 74, and a fourth carries random CL chips. Channel 1 then takes a
  // handover that replaced a pending reacquisition, channel 2 a handover that
  // is stopped in its CL stage, and channel 3 a handover that is cleared
  // while pending.
  if (runs(3)) {
    size_t events_before = bench.events().size();
    size_t loads_before = bench.loads().size();
    ReacqSettings r{DWELL, 2 * DWELL, 0x80000, 1, 1, 0x80};
    const uint32_t if_l1 = 0x02000000;
    const uint32_t if_l2 = 0x01800000;
    bench.check(bench.reg_access(true, 0x034, r.m | (r.n << 4) | (r.threshold << 8), nullptr),
                "REACQ_CTRL write");
    bench.check(bench.reg_access(true, 0x02C, r.dwell, nullptr), "REACQ_DWELL write");
    bench.check(bench.reg_access(true, 0x030, r.step, nullptr), "REACQ_STEP write");
    bench.check(bench.reg_access(true, 0x040, r.dwell_l2, nullptr), "REACQ_DWELL_L2 write");
    bench.check(bench.reg_access(true, 0x044, if_l1, nullptr), "HO_IF_L1 write");
    bench.check(bench.reg_access(true, 0x048, if_l2, nullptr), "HO_IF_L2 write");
    bench.check(bench.reg_read(0x044) == if_l1 && bench.reg_read(0x048) == if_l2,
                "IF words read back");

    Job job = make_job(1, 1, 0x80);
    job.signal = 1;
    job.dwell = 2 * DWELL;
    job.step = ((uint64_t(POINTS) << 32) + job.dwell - 1) / job.dwell;
    uint64_t start = bench.now() - 2500;
    struct Case {
      unsigned channel;
      unsigned point;
      int bin;
      int sixteenths;
      int period;  // CL period of the capture, or -1 for random CL chips
    };
    const Case cases[4] = {{0, 100, 2, 3, 20}, {1, 350, -1, -4, 37}, {2, 620, 0, 0, 74},
                           {3, 880, 1, 5, -1}};
    Component comps[4];
    for (int k = 0; k < 4; k++) {
      Candidate cand{cases[k].point, cases[k].bin, start};
      Component c = signal_for(s, cases[k].channel, job, cand, cases[k].sixteenths, 2.5, 0);
      c.cm = cases[k].period < 0;
      c.cl = cases[k].period >= 0;
      if (cases[k].period > 0) c.start_phase += (s128(2 * CODE_LEN) * cases[k].period) << 32;
      comps[k] = c;
      bench.add_component(c);
    }
    for (int k = 0; k < 4; k++) {
      bench.submit(30 + k, cases[k].channel, 1, job, start,
                   {Candidate{cases[k].point, cases[k].bin, start}}, false, 1);
    }
    bench.run_samples(2);
    bench.check((bench.code_busy() & 0xF) == 0xF, "code busy while the tasks run");

    // The L2 signal of the handovers sits in CL period 5 at composite chip
    // 1500, so its CM period started one L1C epoch before the estimate's.
    uint32_t l1_rate = if_l1 + 0x00100000;
    uint32_t l2_rate = handover_rate(l1_rate, if_l1, if_l2);
    Component l2;
    l2.channel = 1;
    l2.cl = true;
    l2.reference = bench.now();
    l2.start_phase = (s128(2 * CODE_LEN * 5 + 1500) << 32) + 0x30000000;
    l2.freq = double(static_cast<int32_t>(l2_rate)) / 4294967296.0;
    l2.carrier_phase = 1.3;
    l2.amplitude = 2.5;
    bench.add_component(l2);
    Estimate est{};
    est.sample = l2.reference + 200;
    s128 est_total = l2.start_phase + s128(CODE_RATE) * 200;
    est.chip = static_cast<unsigned>((u128(est_total) >> 32) % CODE_LEN);
    est.code_frac = static_cast<uint32_t>(u128(est_total));
    est.carr_rate = l1_rate;
    est.code_rate = CODE_RATE;
    est.epoch = 9;
    est.carr_cycles = 123;
    est.carr_frac = 0x11111111;
    bench.check(handover_rate(l1_rate, if_l1, if_l2) == l2_rate, "handover rate");

    // A reacquisition of channel 1 waits behind its job, and a handover replaces it.
    Estimate other = estimate_for(comps[1], bench.now() - 10, 0, 0x01000000);
    bench.request(2, 1, other);
    bench.request(1, 1, est);
    bench.check((bench.reg_read(0x008) & 0x2) && (bench.reg_read(0x00C) & 0x2),
                "handover replaces the pending reacquisition");
    bench.check((bench.code_busy() & 0x2) != 0, "code busy while a request is pending");

    // A pending handover of channel 3 is cleared by an abort.
    size_t abort_from = bench.events().size();
    bench.request(1, 3, est);
    bench.run_samples(3);
    bench.abort_handover(3);
    bench.run_samples(3);
    std::vector<Event> pending = bench.events_of(0x07, abort_from);
    bench.check(pending.size() == 1 && pending[0].channel == 3 && pending[0].sample == 0 &&
                    pending[0].args[0] == 0,
                "abort of a pending handover reported");
    bench.check((bench.reg_read(0x008) & 0x8) == 0, "pending handover cleared");

    bool done = bench.wait_code(0x1A, events_before, 4, 200000);
    bench.check(done, "four CL stages ended");
    uint64_t phase_two = bench.now();
    // Channel 2 takes the same handover once its job has ended.
    if (done) bench.request(1, 2, est);
    size_t handover_from = bench.events().size();
    if (done) {
      std::vector<Event> confirms = bench.events_of(0x02, events_before);
      std::vector<Event> stages = bench.events_of(0x1A, events_before);
      for (int k = 0; k < 4; k++) {
        unsigned ch = cases[k].channel;
        std::string name = "CL stage ch" + std::to_string(ch);
        const Event* e_cm = nullptr;
        const Event* e_cl = nullptr;
        for (const Event& e : confirms) if (e.channel == ch) e_cm = &e;
        for (const Event& e : stages) if (e.channel == ch) e_cl = &e;
        bench.check(e_cm && e_cl, name + ": CM and CL events");
        if (!e_cm || !e_cl) continue;
        Candidate cand{cases[k].point, cases[k].bin, start};
        Outcome m = bench.check_event(name + " CM", *e_cm, ch, 30 + k, 0, job, cand);
        bench.check(m.confirmed, name + ": model confirms the CM candidate");
        Search sr = confirm_search(s, job, cand);
        ClOutcome mc = bench.check_cl(name, *e_cl, 0x1A, ch, 30 + k, 0, sr, m, e_cm->sample);
        std::vector<const Load*> mine;
        for (size_t l = loads_before; l < bench.loads().size(); l++) {
          if (bench.loads()[l].channel == ch) mine.push_back(&bench.loads()[l]);
        }
        if (cases[k].period < 0) {
          bench.check(!mc.found && mine.empty(), name + ": random CL finds nothing, no load");
          continue;
        }
        // The true candidate is the CL period of the signal at the stage start.
        s128 at_start = comps[k].start_phase + s128(CODE_RATE) * s128(e_cl->sample - start);
        unsigned true_cand = static_cast<unsigned>(((u128(at_start) >> 33) % CL_LEN) / CODE_LEN);
        bench.check(mc.found && mc.cand == true_cand, name + ": model finds the true CL period");
        bench.check(mine.size() == 1, name + ": one load");
        if (mine.size() == 1) {
          bench.check_cl_load(name, *mine[0], ch, mc, 0);
          s128 at_load = comps[k].start_phase + s128(CODE_RATE) * s128(mc.load_sample - start);
          int64_t truth = static_cast<int64_t>((u128(at_load) >> 33) % CL_LEN);
          bench.check(std::abs(int64_t(mine[0]->cl_count) - truth) <= 1,
                      name + ": CL count matches the signal");
        }
      }
    }

    // Channel 1 runs the handover, channel 2 runs it and is stopped in its CL stage.
    done = bench.wait_code(0x1B, handover_from, 4, 120000);
    bench.check(done, "both handovers reached their CL stage");
    if (done) {
      bench.run_samples(20000);
      bench.abort_handover(2);
    }
    done = done && bench.wait_code(0x08, handover_from, 1, 150000) &&
           bench.wait_code(0x07, handover_from, 1, 1000);
    bench.check(done, "handover finished and abort reported");
    bench.run_samples(200);
    if (done) {
      for (unsigned ch = 1; ch <= 2; ch++) {
        std::string name = "handover ch" + std::to_string(ch);
        std::vector<Event> cm;
        for (const Event& e : bench.events_of(0x1B, handover_from)) {
          if (e.channel == ch) cm.push_back(e);
        }
        bench.check(cm.size() == 2, name + ": two CM candidates");
        if (cm.size() != 2) continue;
        Search sr0 = handover_search(s, est, r, if_l1, if_l2, 0);
        Search sr1 = handover_search(s, est, r, if_l1, if_l2, 1);
        Outcome m0 = bench.check_handover_cm(name + " h0", cm[0], ch, 0, sr0);
        Outcome m1 = bench.check_handover_cm(name + " h1", cm[1], ch, 1, sr1);
        bench.check(!m0.confirmed && m1.confirmed, name + ": model rejects h0, confirms h1");
        std::vector<const Load*> mine;
        for (size_t l = loads_before; l < bench.loads().size(); l++) {
          if (bench.loads()[l].channel == ch && bench.loads()[l].kind == 1) {
            mine.push_back(&bench.loads()[l]);
          }
        }
        if (ch == 1) {
          std::vector<Event> fin = bench.events_of(0x08, handover_from);
          bench.check(fin.size() == 1 && fin[0].channel == 1, name + ": one EV_HANDOVER_DONE");
          if (fin.size() != 1) continue;
          ClOutcome mc = bench.check_cl(name, fin[0], 0x08, 1, 0, 1, sr1, m1, cm[1].sample);
          s128 at_start = l2.start_phase + s128(CODE_RATE) * s128(fin[0].sample - l2.reference);
          unsigned true_cand = static_cast<unsigned>(((u128(at_start) >> 33) % CL_LEN) / CODE_LEN);
          bench.check(mc.found && mc.cand == true_cand, name + ": model finds the true CL period");
          bench.check(mine.size() == 1, name + ": one handover load");
          if (mine.size() == 1) bench.check_cl_load(name, *mine[0], 1, mc, 1);
        } else {
          std::vector<Event> ab = bench.events_of(0x07, handover_from);
          bench.check(ab.size() == 1 && ab[0].channel == 2 && ab[0].sample == est.sample &&
                          ab[0].args[0] == 1 && ab[0].flags == 0,
                      name + ": abort of the running task reported");
          bench.check(mine.empty(), name + ": no load after the abort");
          bench.check((bench.code_busy() & 0x4) == 0, name + ": channel released");
        }
      }
      bench.check(bench.events_of(0x09, events_before).empty(),
                  "replaced reacquisition never ran");
    }
    bench.check(bench.now() > phase_two, "handovers ran after the CL stages");
    bench.check(bench.code_busy() == 0, "no code busy once every task has ended");

    // A handover whose target has left IDLE runs no dwell, and neither does one
    // repeated after its refused load. The repeat runs once the target is IDLE.
    bench.set_chan_state(1);
    size_t target_from = bench.events().size();
    bench.request(1, 2, est);
    done = bench.wait_code(0x07, target_from, 1, 100);
    std::vector<Event> refused = bench.events_of(0x07, target_from);
    bench.check(done && refused[0].channel == 2 && refused[0].args[0] == 2 &&
                    refused[0].sample == est.sample && bench.events_of(0x1B, target_from).empty(),
                "handover of a busy target ends at once");
    size_t repeat_from = bench.events().size();
    bench.rerun(1);
    done = bench.wait_code(0x07, repeat_from, 1, 100);
    std::vector<Event> busy = bench.events_of(0x07, repeat_from);
    bench.check(done && busy[0].channel == 1 && busy[0].args[0] == 2 &&
                    bench.events_of(0x1B, repeat_from).empty(),
                "repeated handover of a busy target ends at once");
    bench.set_chan_state(0);
    repeat_from = bench.events().size();
    bench.rerun(1);
    done = bench.wait_code(0x1B, repeat_from, 1, 40000);
    bench.check(done, "repeated handover runs its CM stage");
    if (done) {
      Event e = bench.events_of(0x1B, repeat_from)[0];
      Outcome m0 = bench.check_handover_cm("repeated h0", e, 1, 0,
                                           handover_search(s, est, r, if_l1, if_l2, 0));
      bench.check(!m0.confirmed && e.sample > est.sample, "repeated h0: fresh dwells, rejected");
      bench.abort_handover(1);
      done = bench.wait_code(0x07, repeat_from, 1, 1000);
      std::vector<Event> ab = bench.events_of(0x07, repeat_from);
      bench.check(done && ab[0].channel == 1 && ab[0].args[0] == 1,
                  "repeated handover stopped by an abort");
    }
    bench.set_chan_state(0);
    bench.run_samples(200);
  }

  // CL JOB AND CL REACQUISITION NEAR THE END OF THE CL CODE
  // Both first dwells start in the last CM period of the CL code. A lead of
  // 228 samples covers every start step, so no start is missed wherever the
  // CL position lies.
  if (runs(4)) {
    const unsigned lead = 228;
    const uint64_t period = 2 * DWELL;  // samples in a CM period
    bench.check(bench.reg_access(true, 0x000, lead, nullptr), "START_LEAD write");
    bench.check(bench.code_busy() == 0, "CL tail: every channel free");
    size_t events_before = bench.events().size();
    size_t loads_before = bench.loads().size();
    Job job = make_job(1, 2, 0x80);
    job.signal = 2;
    job.dwell = 2 * DWELL;
    job.step = ((uint64_t(POINTS) << 32) + job.dwell - 1) / job.dwell;
    uint64_t submitted = bench.now();
    uint64_t first = submitted + lead + 40;
    uint64_t start = first - 74 * period;
    Candidate cand{0, 0, start};
    bench.add_component(signal_for(s, 0, job, cand, 2, 2.5, 0));
    bench.submit(41, 0, 2, job, start, {cand}, false, 1);
    bool done = bench.wait_events(events_before + 1, 40000);
    bench.check(done, "CL tail job finished");
    if (done) {
      const Event& e = bench.events()[events_before];
      bench.check(e.sample == first, "CL tail job: first dwell in the first period after the lead (T_0 " +
                                         std::to_string(e.sample) + ", expected " +
                                         std::to_string(first) + ")");
      bench.check(e.sample < submitted + lead + period, "CL tail job: start within one period of T_m");
      Outcome m = bench.check_event("CL tail job", e, 0, 41, 0, job, cand);
      bench.check(m.confirmed, "CL tail job: model confirms");
      bool one = bench.loads().size() == loads_before + 1;
      bench.check(one, "CL tail job: one load");
      if (one) bench.check_load("CL tail job", bench.loads().back(), 0, m);
    }

    // The estimate's CL state is garbage, which the unit must not use.
    events_before = bench.events().size();
    loads_before = bench.loads().size();
    ReacqSettings r{DWELL, 2 * DWELL, 0x80000, 1, 1, 0x80};
    bench.check(bench.reg_access(true, 0x034, r.m | (r.n << 4) | (r.threshold << 8), nullptr),
                "REACQ_CTRL write");
    bench.check(bench.reg_access(true, 0x02C, r.dwell, nullptr), "REACQ_DWELL write");
    bench.check(bench.reg_access(true, 0x030, r.step, nullptr), "REACQ_STEP write");
    bench.check(bench.reg_access(true, 0x040, r.dwell_l2, nullptr), "REACQ_DWELL_L2 write");
    const uint32_t true_rate = 0x00E00000;
    Component tail;
    tail.channel = 2;
    tail.cl = true;
    tail.reference = bench.now();
    tail.start_phase = (s128(2 * (8 * uint64_t(CL_LEN) - CODE_LEN - 200) + 1) << 32) + 0x20000000;
    tail.freq = double(true_rate) / 4294967296.0;
    tail.carrier_phase = 0.4;
    tail.amplitude = 2.5;
    bench.add_component(tail);
    Estimate est = estimate_for_cl(s, tail, tail.reference + 1, -5, true_rate);
    bench.check(est.cl_count == CL_LEN - CODE_LEN - 200, "CL tail reacq: estimate CL count");
    est.cl_state = 0xDEADBEEF;
    bench.set_l2c(0x4);
    uint64_t asked = bench.now();
    bench.request(2, 2, est);
    done = bench.wait_code(0x09, events_before, 1, 60000);
    bench.set_l2c(0);
    bench.check(done, "CL tail reacq finished");
    if (done) {
      Event e = bench.events_of(0x09, events_before)[0];
      Search sr = reacq_search(s, est, r, true);
      uint64_t expected = asked + lead;
      while (!search_aligned(nco_settings(s, sr.job), sr, expected)) expected++;
      bench.check(e.sample == expected, "CL tail reacq: first dwell in the first period after the lead");
      Outcome m = bench.check_reacq("CL tail reacq", e, 2, est, r, true);
      bench.check(m.confirmed, "CL tail reacq: model finds it");
      bool one = bench.loads().size() == loads_before + 1;
      bench.check(one, "CL tail reacq: one load");
      if (one) bench.check_load("CL tail reacq", bench.loads().back(), 2, m, 2);
    }
    bench.check(bench.reg_access(true, 0x000, START_LEAD, nullptr), "START_LEAD restore");

    // With a lead of one sample a period start two samples after the
    // submission is missed, and the generator is placed again for the next one.
    const unsigned short_lead = 1;
    bench.check(bench.reg_access(true, 0x000, short_lead, nullptr), "START_LEAD write");
    events_before = bench.events().size();
    loads_before = bench.loads().size();
    submitted = bench.now();
    first = submitted + 3;
    start = first - 74 * period;
    Candidate missed{0, 0, start};
    bench.add_component(signal_for(s, 1, job, missed, -2, 2.5, 0));
    bench.submit(42, 1, 2, job, start, {missed}, false, 1);
    done = bench.wait_events(events_before + 1, 50000);
    bench.check(done, "CL missed start: job finished");
    if (done) {
      const Event& e = bench.events()[events_before];
      bench.check(e.sample == first + period, "CL missed start: first dwell one period later (T_0 " +
                                                  std::to_string(e.sample) + ", first period start " +
                                                  std::to_string(first) + ")");
      bench.check(e.sample < submitted + 2 * period + 2 * short_lead + 2,
                  "CL missed start: start within the bound of one missed start");
      Outcome m = bench.check_event("CL missed start", e, 1, 42, 0, job, missed);
      bench.check(m.confirmed, "CL missed start: model confirms");
      bool one = bench.loads().size() == loads_before + 1;
      bench.check(one, "CL missed start: one load");
      if (one) bench.check_load("CL missed start", bench.loads().back(), 1, m);
    }
    bench.check(bench.reg_access(true, 0x000, START_LEAD, nullptr), "START_LEAD restore");
  }

  // END OF EVERY KIND OF HANDOVER
  // Channel 0 finds no CM signal, channel 3 finds CM but no CL, and channel 2
  // finds both but its target leaves IDLE before the load. Channel 1 is
  // aborted at every cycle from its request to its first task cycle.
  if (runs(4)) {
    size_t events_before = bench.events().size();
    size_t loads_before = bench.loads().size();
    ReacqSettings r{DWELL, 2 * DWELL, 0x80000, 1, 1, 0x80};
    const uint32_t if_l1 = 0x02000000;
    const uint32_t if_l2 = 0x01800000;
    bench.check(bench.reg_access(true, 0x034, r.m | (r.n << 4) | (r.threshold << 8), nullptr),
                "REACQ_CTRL write");
    bench.check(bench.reg_access(true, 0x040, r.dwell_l2, nullptr), "REACQ_DWELL_L2 write");
    bench.check(bench.reg_access(true, 0x044, if_l1, nullptr), "HO_IF_L1 write");
    bench.check(bench.reg_access(true, 0x048, if_l2, nullptr), "HO_IF_L2 write");
    uint32_t l1_rate = if_l1 - 0x00080000;
    uint32_t l2_rate = handover_rate(l1_rate, if_l1, if_l2);

    // Aborts from the request cycle to the first task cycle.
    Estimate quiet{};
    quiet.sample = bench.now();
    quiet.chip = 17;
    quiet.carr_rate = l1_rate;
    quiet.code_rate = CODE_RATE;
    for (unsigned delay = 0; delay <= 4; delay++) {
      size_t from = bench.events().size();
      size_t hends_from = bench.hends().size();
      bench.request(1, 1, quiet, delay > 0);
      for (unsigned k = 1; k < delay; k++) bench.clock();
      bench.abort_handover(1);
      bool ended = bench.wait_code(0x07, from, 1, 200);
      bench.run_samples(5);
      std::vector<Event> ab = bench.events_of(0x07, from);
      std::string name = "abort " + std::to_string(delay) + " cycles after the request";
      bench.check(ended && ab.size() == 1 && ab[0].channel == 1, name + ": one abort event");
      if (ab.size() == 1) {
        unsigned want = delay == 0 ? 0u : 1u;
        bench.check(ab[0].args[0] == want, name + ": pending or stopped as specified");
      }
      bench.check(bench.events_of(0x1B, from).empty(), name + ": no CM dwells");
      bench.check(bench.hends().size() == hends_from + 1, name + ": one end report");
      bench.check((bench.code_busy() & 0x2) == 0, name + ": channel released");
    }

    Component cm_only;
    cm_only.channel = 3;
    cm_only.cm = true;
    cm_only.reference = bench.now();
    cm_only.start_phase = (s128(2 * CODE_LEN * 3 + 700) << 32) + 0x50000000;
    cm_only.freq = double(static_cast<int32_t>(l2_rate)) / 4294967296.0;
    cm_only.carrier_phase = 0.9;
    cm_only.amplitude = 2.5;
    bench.add_component(cm_only);
    Component full;
    full.channel = 2;
    full.cl = true;
    full.reference = bench.now();
    full.start_phase = (s128(2 * CODE_LEN * 11 + CODE_LEN + 200) << 32) + 0x10000000;
    full.freq = cm_only.freq;
    full.carrier_phase = 2.6;
    full.amplitude = 2.5;
    bench.add_component(full);

    // The estimates lie 100 samples after the components start, with the CM
    // period of channel 3 starting at the L1C epoch of the estimate and that
    // of channel 2 one epoch before it.
    auto handover_estimate = [&](const Component& c, int chips_off) {
      Estimate e{};
      e.sample = c.reference + 100;
      s128 total = c.start_phase + s128(CODE_RATE) * 100 + (s128(chips_off) << 32);
      e.chip = static_cast<unsigned>((u128(total) >> 32) % CODE_LEN);
      e.code_frac = static_cast<uint32_t>(u128(total));
      e.carr_rate = l1_rate;
      e.code_rate = CODE_RATE;
      e.epoch = 3;
      return e;
    };
    Estimate est_none = handover_estimate(cm_only, 400);
    Estimate est_cm = handover_estimate(cm_only, 0);
    Estimate est_full = handover_estimate(full, 0);
    bench.run_samples(120);
    size_t main_from = bench.events().size();
    bench.request(1, 0, est_none);
    bench.request(1, 3, est_cm);
    bench.request(1, 2, est_full);

    bool confirmed = false;
    for (int k = 0; k < 80000 && !confirmed; k++) {
      bench.run_samples(1);
      for (const Event& e : bench.events_of(0x1B, main_from)) {
        if (e.channel == 2 && (e.flags & 1)) confirmed = true;
      }
    }
    bench.check(confirmed, "target lost: CM stage confirms");
    bench.set_chan_state(1);
    bool done = bench.wait_code(0x07, main_from, 1, 150000);
    bench.set_chan_state(0);
    done = done && bench.wait_code(0x08, main_from, 1, 150000);
    bench.check(done, "handovers ended");
    bench.run_samples(200);
    if (done) {
      std::vector<Event> cm[4];
      for (const Event& e : bench.events_of(0x1B, main_from)) cm[e.channel].push_back(e);
      Search none0 = handover_search(s, est_none, r, if_l1, if_l2, 0);
      Search none1 = handover_search(s, est_none, r, if_l1, if_l2, 1);
      bench.check(cm[0].size() == 2, "no CM: two candidates");
      if (cm[0].size() == 2) {
        Outcome m0 = bench.check_handover_cm("no CM h0", cm[0][0], 0, 0, none0);
        Outcome m1 = bench.check_handover_cm("no CM h1", cm[0][1], 0, 1, none1);
        bench.check(!m0.confirmed && !m1.confirmed, "no CM: model rejects both");
      }
      Search cm0 = handover_search(s, est_cm, r, if_l1, if_l2, 0);
      bench.check(cm[3].size() == 1, "no CL: one CM candidate");
      std::vector<Event> fin = bench.events_of(0x08, main_from);
      bench.check(fin.size() == 1 && fin[0].channel == 3, "no CL: one EV_HANDOVER_DONE");
      if (cm[3].size() == 1 && fin.size() == 1) {
        Outcome m0 = bench.check_handover_cm("no CL h0", cm[3][0], 3, 0, cm0);
        bench.check(m0.confirmed, "no CL: model confirms h0");
        ClOutcome mc = bench.check_cl("no CL", fin[0], 0x08, 3, 0, 0, cm0, m0, cm[3][0].sample);
        bench.check(!mc.found && !(fin[0].flags & 1), "no CL: model finds no CL phase");
      }
      Search full0 = handover_search(s, est_full, r, if_l1, if_l2, 0);
      Search full1 = handover_search(s, est_full, r, if_l1, if_l2, 1);
      bench.check(cm[2].size() == 2, "target lost: two candidates");
      if (cm[2].size() == 2) {
        Outcome m0 = bench.check_handover_cm("target lost h0", cm[2][0], 2, 0, full0);
        Outcome m1 = bench.check_handover_cm("target lost h1", cm[2][1], 2, 1, full1);
        bench.check(!m0.confirmed && m1.confirmed, "target lost: model rejects h0, confirms h1");
      }
      std::vector<Event> lost;
      for (const Event& e : bench.events_of(0x07, main_from)) {
        if (e.channel == 2) lost.push_back(e);
      }
      bench.check(lost.size() == 1 && lost[0].args[0] == 2 && lost[0].sample == est_full.sample,
                  "target lost: abort at the load");
      bench.check(bench.loads().size() == loads_before, "no handover loads");
    }
    bench.check(bench.code_busy() == 0, "handover ends: every channel free");
  }

  // CL JOBS WHOSE REPLICA STARTS AT A NONZERO CL CHIP
  // Channel 0's replica starts 30 chips before the end of the CL code and its
  // candidate lies in the upper half of the points, so the signal lags the
  // replica's start and its capture period is the one before. The first dwell
  // starts in the next period, where the generator sits at the replica's
  // start. Channel 1's candidate lies in the lower half, ahead of a replica
  // start 300 chips before the end, and its generator wraps past the end.
  if (runs(4)) {
    const unsigned lead = 228;
    const uint64_t period = 2 * DWELL;
    bench.check(bench.reg_access(true, 0x000, lead, nullptr), "START_LEAD write");
    bench.check(bench.code_busy() == 0, "CL chip: every channel free");
    size_t events_before = bench.events().size();
    size_t loads_before = bench.loads().size();
    Job late = make_job(1, 2, 0x80);
    late.signal = 2;
    late.dwell = 2 * DWELL;
    late.step = ((uint64_t(POINTS) << 32) + late.dwell - 1) / late.dwell;
    late.cl_chip = CL_LEN - 30;
    Job early = late;
    early.cl_chip = CL_LEN - 300;
    const unsigned late_point = 3 * POINTS / 4 + 9;
    const uint64_t to_period = (uint64_t(POINTS - late_point) * period) / POINTS;
    uint64_t now = bench.now();
    Candidate late_cand{late_point, 0, now + lead + 100 - to_period};
    Candidate early_cand{200, 0, now - 2 * period - 900};
    Component late_signal = signal_for(s, 0, late, late_cand, 2, 2.5, 0);
    Component early_signal = signal_for(s, 1, early, early_cand, -2, 2.5, 0);
    // The replica's first odd chip carries cl_chip, and a lag of the upper
    // half puts the signal one period before the replica's first chip.
    late_signal.cl_shift = late.cl_chip + CL_LEN - CODE_LEN;
    early_signal.cl_shift = early.cl_chip;
    late_signal.until = now + 8 * period;
    early_signal.until = now + 8 * period;
    bench.add_component(late_signal);
    bench.add_component(early_signal);
    bench.submit(43, 0, 2, late, late_cand.capture_start, {late_cand}, false, 1);
    bench.submit(44, 1, 2, early, early_cand.capture_start, {early_cand}, false, 1);
    bool done = bench.wait_events(events_before + 2, 60000);
    bench.check(done, "CL chip: both jobs finished");
    auto truth = [&](const Component& c, const Load& l) {
      u128 chips = u128(c.start_phase + s128(CODE_RATE) * s128(l.apply - c.reference)) >> 32;
      return static_cast<uint32_t>((chips / 2 + c.cl_shift) % CL_LEN);
    };
    struct Case {
      const char* name;
      unsigned channel, id;
      const Job& job;
      const Candidate& cand;
      const Component& signal;
    } cases[] = {{"CL chip late", 0, 43, late, late_cand, late_signal},
                 {"CL chip early", 1, 44, early, early_cand, early_signal}};
    for (const Case& c : cases) {
      if (!done) break;
      const Event* e = nullptr;
      for (size_t k = events_before; k < bench.events().size(); k++) {
        if (bench.events()[k].channel == c.channel) e = &bench.events()[k];
      }
      bench.check(e != nullptr, std::string(c.name) + ": event");
      if (e == nullptr) continue;
      Outcome m = bench.check_event(c.name, *e, c.channel, c.id, 0, c.job, c.cand);
      bench.check(m.confirmed, std::string(c.name) + ": model confirms");
      const Load* l = nullptr;
      for (size_t k = loads_before; k < bench.loads().size(); k++) {
        if (bench.loads()[k].channel == c.channel) l = &bench.loads()[k];
      }
      bench.check(l != nullptr, std::string(c.name) + ": load");
      if (l == nullptr) continue;
      bench.check_load(c.name, *l, c.channel, m);
      uint32_t true_count = truth(c.signal, *l);
      uint32_t distance = (l->cl_count + CL_LEN - true_count) % CL_LEN;
      bench.check(distance <= 1 || distance == CL_LEN - 1,
                  std::string(c.name) + ": CL count " + std::to_string(l->cl_count) + " at the signal's " +
                      std::to_string(true_count));
    }
    if (done) {
      const Event* e = nullptr;
      for (size_t k = events_before; k < bench.events().size(); k++) {
        if (bench.events()[k].channel == 0) e = &bench.events()[k];
      }
      if (e != nullptr) {
        bench.check(e->sample < late_cand.capture_start + to_period + period,
                    "CL chip late: first dwell in the period after the capture's");
      }
    }
    bench.check(bench.reg_access(true, 0x000, START_LEAD, nullptr), "START_LEAD restore");
  }

  // CODE PARITY OF PILOT READS
  if (runs(4)) {
    struct Case {
      const char* name;
      int corrupt_read;  // read of the channel that finds the bad word, -1 for every read
      bool reload_ok;
      bool cures;
    };
    const Case cases[] = {
        {"parity cured", 5, true, true},
        {"parity reload failed", 0, false, false},
        {"parity not cured", -1, true, false},
    };
    const unsigned channel = 3;
    unsigned id = 40;
    for (const Case& c : cases) {
      std::string name = c.name;
      bench.run_samples(50);
      size_t events_before = bench.events().size();
      size_t loads_before = bench.loads().size();
      size_t bad_before = bench.bad_reads().size();
      size_t raises_before = bench.raises().size();
      size_t reports_before = bench.reports().size();
      Job job = make_job(1, 1, 0x80);
      Candidate cand0{613, 3, bench.now()};
      Candidate cand1{200, -1, cand0.capture_start};
      Component signal = signal_for(s, channel, job, cand0, 1, 2.5);
      signal.until = cand0.capture_start + 60000;
      bench.add_component(signal);
      bench.set_reload(300, c.reload_ok, c.cures);
      if (c.corrupt_read >= 0) {
        bench.corrupt_read(channel, c.corrupt_read);
      } else {
        bench.corrupt_every_word(channel, true);
      }
      bench.submit(id, channel, 0, job, cand0.capture_start, {cand0, cand1});
      bool done = bench.wait_code(0x02, events_before, 1, 60000);
      bench.run_samples(200);
      bench.check(done, name + ": candidate event");
      bench.clear_code_faults();

      std::vector<Event> parity = bench.events_of(0x0A, events_before);
      std::vector<Event> confirms = bench.events_of(0x02, events_before);
      size_t bad_reads = bench.bad_reads().size() - bad_before;
      size_t raises = bench.raises().size() - raises_before;
      size_t reports = bench.reports().size() - reports_before;
      bool cured = c.reload_ok && c.cures;
      bench.check(bad_reads == (cured || !c.reload_ok ? 1u : 2u), name + ": bad reads seen");
      bench.check(parity.size() == bad_reads, name + ": one EV_PARITY per bad read");
      for (size_t k = 0; k < parity.size() && k < bad_reads; k++) {
        const CodeNote& bad = bench.bad_reads()[bad_before + k];
        const Event& e = parity[k];
        bench.check(e.channel == channel && e.id == 0 && e.flags == 0,
                    name + ": EV_PARITY channel, id and flags");
        bench.check(e.sample == bad.sample, name + ": EV_PARITY sample of the bad read");
        bench.check(e.args[0] == 1 && e.args[1] == bad.word && e.args[2] == 0 && e.args[3] == 0,
                    name + ": EV_PARITY arguments (verification read, word)");
      }
      bench.check(raises == 1 && reports == 1, name + ": one reload per task");
      if (raises == 1 && bad_reads >= 1) {
        const CodeNote& raise = bench.raises()[raises_before];
        const CodeNote& bad = bench.bad_reads()[bad_before];
        bench.check(raise.ok && raise.channel == channel, name + ": request raised at a tick");
        bench.check(raise.sample == bad.sample + 1, name + ": request from the sample after the read");
      }
      bench.check(confirms.size() == 1, name + ": one candidate event");
      if (confirms.empty()) continue;
      const Event& e = confirms[0];
      bool parity_first = true;
      for (const Event& p : parity) parity_first = parity_first && p.shown < e.shown;
      bench.check(parity_first, name + ": EV_PARITY ahead of the candidate event");
      if (cured) {
        Outcome m = bench.check_event(name, e, channel, id, 0, job, cand0);
        bench.check(m.confirmed, name + ": model confirms the retried candidate");
        if (reports == 1) {
          const CodeNote& report = bench.reports()[reports_before];
          uint64_t after_report = (report.cycle + 1) / FRAME;
          bench.check(e.sample >= after_report + START_LEAD, name + ": retry starts after the report");
        }
        bench.check(bench.loads().size() == loads_before + 1, name + ": one state load");
        if (bench.loads().size() > loads_before) {
          bench.check_load(name, bench.loads()[loads_before], channel, m);
        }
      } else {
        bench.check(e.channel == channel && e.id == id && e.flags == 0,
                    name + ": code fault event, candidate not confirmed, rank 0");
        bench.check(e.sample == cand0.capture_start, name + ": code fault sample is T_c");
        bench.check(e.args[0] == ((1u << 15) | (cand0.point << 16)) && e.args[1] == 0 &&
                        e.args[2] == 0 && e.args[3] == 0,
                    name + ": code fault arguments");
        bench.check(bench.loads().size() == loads_before, name + ": no state load");
      }
      bench.check((bench.code_busy() & (1u << channel)) == 0, name + ": channel code released");
      id++;
    }
    bench.set_reload(300, true, true);
  }

  // E1C CONFIRMATION AT CODE POINTS NEAR 0, N/4 AND N/2 - 1
  // An E1C capture holds two code periods over the points, so point p lies
  // 2 p CODE_LEN / N chips into the code, modulo CODE_LEN. Each channel
  // carries an E1C signal at its candidate, and each load is also checked
  // against the signal itself.
  if (runs(E1_CONFIRM_PART)) {
    Job probe = make_e1c_job(1, 1, 0x80);
    bench.check(point_phase(s, probe, 3) == (s128(6138) << 22), "E1C point 3 is 6138/1024 chip");
    bench.check(point_phase(s, probe, POINTS / 4) == (s128(CODE_LEN) << 31),
                "E1C point N/4 is 511.5 chips");
    bench.check(point_phase(s, probe, POINTS / 2 - 1) == (s128(1021) << 32) + (s128(2) << 22),
                "E1C point N/2 - 1 is 1021 + 2/1024 chips");
    bench.check(point_phase(s, probe, POINTS / 2 + 3) == point_phase(s, probe, 3),
                "E1C point N/2 + 3 wraps onto point 3");

    size_t events_before = bench.events().size();
    size_t loads_before = bench.loads().size();
    struct Case {
      unsigned channel;
      unsigned point;
      int bin;
      int offset;  // sixteenths of a chip from the candidate
    };
    const Case cases[] = {{0, 3, 2, 1}, {1, POINTS / 4, -1, -2}, {2, POINTS / 2 - 1, 0, 0}};
    Job job = make_e1c_job(2, 3, 0x80);
    uint64_t start = bench.now() - job.dwell - 500;
    std::vector<Component> signals;
    for (const Case& c : cases) {
      Candidate cand{c.point, c.bin, start};
      signals.push_back(signal_for(s, c.channel, job, cand, c.offset, 2.0));
      bench.add_component(signals.back());
    }
    for (const Case& c : cases) {
      bench.submit(60 + c.channel, c.channel, SIGNAL_E1C, job, start,
                   {Candidate{c.point, c.bin, start}});
    }
    bool done = bench.wait_code(0x02, events_before, 3, 60000);
    bench.check(done, "E1C: three candidate events");
    std::vector<Event> confirms = bench.events_of(0x02, events_before);
    if (done) {
      for (size_t k = 0; k < 3; k++) {
        const Case& c = cases[k];
        std::string name = "E1C point " + std::to_string(c.point);
        const Event* e = nullptr;
        for (const Event& ev : confirms) {
          if (ev.id == 60 + c.channel) e = &ev;
        }
        const Load* load = nullptr;
        for (size_t l = loads_before; l < bench.loads().size(); l++) {
          if (bench.loads()[l].channel == c.channel) load = &bench.loads()[l];
        }
        bench.check(e != nullptr && load != nullptr, name + ": event and load");
        if (!e || !load) continue;
        Candidate cand{c.point, c.bin, start};
        Outcome m = bench.check_event(name, *e, c.channel, 60 + c.channel, 0, job, cand);
        bench.check(m.confirmed && m.dwells == 2, name + ": model confirms in two rounds");
        bench.check(e->sample + uint64_t(m.dwells) * 3 * DWELL - 1 + UPDATE_DELAY == load->apply,
                    name + ": dwells of one E1C period");
        bench.check_load(name, *load, c.channel, m);
        s128 truth = signals[k].start_phase + s128(CODE_RATE) * s128(load->apply - start);
        s128 period = s128(CODE_LEN) << 32;
        s128 loaded = (s128(load->phase.chip) << 32) + load->phase.code_frac;
        s128 error = ((loaded - truth % period) % period + period + period / 2) % period - period / 2;
        bench.check(error <= (s128(1) << 30) && error >= -(s128(1) << 30),
                    name + ": loaded code phase within a quarter chip of the signal");
      }
    }
  }

  // E1 THRESHOLD SCALED BY THE REPLICA'S ENERGY
  // With t = 5.0 an E1C task compares against 12.5, which a threshold of 2.0
  // scales to. The signal lies between the two, so the model's outcome shows
  // that the scaling decides it.
  if (runs(E1_CONFIRM_PART)) {
    size_t events_before = bench.events().size();
    Job job = make_e1c_job(2, 4, 0x50);
    Job unscaled = job;
    unscaled.threshold = 0x20;
    bench.check(scaled_threshold(job) == 0x50 * 5 / 2 && scaled_threshold(unscaled) == 0x50,
                "E1 threshold: 5.0 scales to 12.5 and 2.0 to 5.0");
    uint64_t start = bench.now() - job.dwell - 200;
    Candidate cand{700, 1, start};
    bench.add_component(signal_for(s, 3, job, cand, 0, 0.16));
    bench.submit(64, 3, SIGNAL_E1C, job, start, {cand});
    bool done = bench.wait_code(0x02, events_before, 1, 80000);
    bench.check(done, "E1 threshold: task finished");
    if (done) {
      Event e = bench.events_of(0x02, events_before)[0];
      Outcome m = bench.check_event("E1 threshold", e, 3, 64, 0, job, cand);
      Outcome plain = run_candidate(s, unscaled, cand, bench.code(3), e.sample,
                                    [&bench](uint64_t t) { return bench.sample_at(t); });
      bench.check(plain.detect_bits != m.detect_bits || plain.confirmed != m.confirmed,
                  "E1 threshold: the unscaled threshold gives another outcome (" +
                      std::to_string(m.detect_bits) + " against " +
                      std::to_string(plain.detect_bits) + ")");
    }
  }

  // BAD E1 CODE WORD
  // A bad word read for an E1C candidate ends the attempt, reloads the code
  // once and tests the candidate again.
  if (runs(E1_PARITY_PART)) {
    const unsigned channel = 2;
    bench.run_samples(50);
    size_t events_before = bench.events().size();
    size_t loads_before = bench.loads().size();
    size_t bad_before = bench.bad_reads().size();
    size_t raises_before = bench.raises().size();
    Job job = make_e1c_job(1, 2, 0x80);
    Candidate cand{150, -2, bench.now()};
    Component signal = signal_for(s, channel, job, cand, -1, 2.0);
    signal.until = cand.capture_start + 90000;
    bench.add_component(signal);
    bench.set_reload(300, true, true);
    bench.corrupt_read(channel, 4);
    bench.submit(70, channel, SIGNAL_E1C, job, cand.capture_start, {cand});
    bool done = bench.wait_code(0x02, events_before, 1, 80000);
    bench.run_samples(200);
    bench.clear_code_faults();
    bench.check(done, "E1 parity: candidate event");
    std::vector<Event> parity = bench.events_of(0x0A, events_before);
    bool one_bad = bench.bad_reads().size() == bad_before + 1;
    bench.check(one_bad && parity.size() == 1, "E1 parity: one bad read and one EV_PARITY");
    if (one_bad && parity.size() == 1) {
      const CodeNote& bad = bench.bad_reads()[bad_before];
      bench.check(parity[0].channel == channel && parity[0].sample == bad.sample &&
                      parity[0].args[0] == 1 && parity[0].args[1] == bad.word,
                  "E1 parity: EV_PARITY channel, sample and word");
      bench.check(bench.raises().size() == raises_before + 1 &&
                      bench.raises()[raises_before].sample == bad.sample + 1,
                  "E1 parity: one reload request from the sample after the read");
    }
    if (done) {
      Event e = bench.events_of(0x02, events_before)[0];
      Outcome m = bench.check_event("E1 parity", e, channel, 70, 0, job, cand);
      bench.check(m.confirmed, "E1 parity: model confirms the retried candidate");
      bench.check(!parity.empty() && parity[0].shown < e.shown, "E1 parity: EV_PARITY first");
      bench.check(bench.loads().size() == loads_before + 1, "E1 parity: one state load");
      if (bench.loads().size() == loads_before + 1) {
        bench.check_load("E1 parity", bench.loads().back(), channel, m);
      }
    }
    bench.check((bench.code_busy() & (1u << channel)) == 0, "E1 parity: channel code released");
  }

  // L1C AND E1 CHANNELS IN REACQUISITION TOGETHER, E1 ON NOISE, NO E1 HANDOVER
  // Channel 0 is L1C and channels 1 and 3 are E1. Each task takes the dwell
  // of its own signal, set apart here: two code periods for L1C and one for E1.
  if (runs(E1_REACQ_PART)) {
    size_t events_before = bench.events().size();
    size_t loads_before = bench.loads().size();
    ReacqSettings r{2 * DWELL, 2 * DWELL, 0x80000, 2, 3, 0x80};
    r.dwell_e1 = DWELL;
    bench.check(bench.reg_access(true, 0x02C, r.dwell, nullptr), "REACQ_DWELL write");
    bench.check(bench.reg_access(true, 0x04C, r.dwell_e1, nullptr), "REACQ_DWELL_E1 write");
    bench.check(bench.reg_access(true, 0x030, r.step, nullptr), "REACQ_STEP write");
    bench.check(bench.reg_access(true, 0x034, r.m | (r.n << 4) | (r.threshold << 8), nullptr),
                "REACQ_CTRL write");
    const uint32_t rate = 0x00C00000;
    Component l1c;
    l1c.channel = 0;
    l1c.reference = bench.now();
    l1c.start_phase = (s128(410) << 32) + 0x20000000;
    l1c.freq = double(rate) / 4294967296.0;
    l1c.carrier_phase = 1.3;
    l1c.amplitude = 2.5;
    Component e1 = l1c;
    e1.channel = 1;
    e1.e1 = true;
    e1.start_phase = (s128(77) << 32) + 0xC0000000u;
    e1.carrier_phase = -0.4;
    e1.amplitude = 2.0;
    bench.add_component(l1c);
    bench.add_component(e1);
    bench.run_samples(300);
    Estimate near_l1c = estimate_for(l1c, bench.now() - 100, 6, rate - r.step);
    Estimate near_e1 = estimate_for(e1, bench.now() - 100, -5, rate + r.step);
    Estimate far_e1 = estimate_for(e1, bench.now() - 100, 400 * 16, rate);
    bench.set_e1(0xA);
    bench.request(2, 0, near_l1c);
    bench.request(2, 1, near_e1);
    bench.request(2, 3, far_e1);
    bool done = bench.wait_code(0x09, events_before, 3, 120000);
    bench.check(done, "E1 reacq: three reacquisition events");
    std::vector<Event> ev = bench.events_of(0x09, events_before);
    const Event* hit_l1c = nullptr;
    const Event* hit_e1 = nullptr;
    const Event* miss_e1 = nullptr;
    for (const Event& e : ev) {
      if (e.channel == 0) hit_l1c = &e;
      if (e.channel == 1) hit_e1 = &e;
      if (e.channel == 3) miss_e1 = &e;
    }
    bench.check(hit_l1c && hit_e1 && miss_e1, "E1 reacq: one event per channel");
    if (hit_l1c && hit_e1 && miss_e1) {
      Outcome a = bench.check_reacq("E1 reacq L1C", *hit_l1c, 0, near_l1c, r);
      Outcome b = bench.check_reacq("E1 reacq E1", *hit_e1, 1, near_e1, r, false, true);
      Outcome c = bench.check_reacq("E1 reacq noise", *miss_e1, 3, far_e1, r, false, true);
      bench.check(a.confirmed && b.confirmed && !c.confirmed,
                  "E1 reacq: model finds the L1C and the E1 signal and not the noise");
      uint64_t l1c_end = hit_l1c->sample + uint64_t(a.dwells) * 3 * r.dwell;
      uint64_t e1_end = hit_e1->sample + uint64_t(b.dwells) * 3 * r.dwell_e1;
      bench.check(hit_e1->sample < l1c_end && hit_l1c->sample < e1_end,
                  "E1 reacq: the L1C and E1 dwells overlap in time");
      for (size_t k = loads_before; k < bench.loads().size(); k++) {
        const Load& l = bench.loads()[k];
        if (l.channel == 0) bench.check_load("E1 reacq L1C", l, 0, a, 2);
        if (l.channel == 1) bench.check_load("E1 reacq E1", l, 1, b, 2);
        bench.check(l.channel != 3, "E1 reacq noise: no load");
      }
      bench.check(bench.loads().size() == loads_before + 2, "E1 reacq: two loads");
    }

    // A handover that names an E1 channel runs no dwell.
    size_t handover_before = bench.events().size();
    bench.request(1, 1, near_e1);
    bench.run_samples(2);
    std::vector<Event> handover = bench.events_of(0x08, handover_before);
    bench.check(handover.size() == 1 && handover[0].channel == 1 && handover[0].flags == 0x04 &&
                    handover[0].sample == near_e1.sample && handover[0].args[0] == 0,
                "E1 handover ends with a bad setting and no dwell");
    bench.check(bench.events_of(0x1B, handover_before).empty(), "E1 handover: no CM stage");

    // On noise alone at t = 5.0 an E1 search compares against 12.5. A search
    // against 5.0 itself, which a threshold of 2.0 scales to, would load.
    size_t noise_before = bench.events().size();
    ReacqSettings low = r;
    low.threshold = 0x50;
    ReacqSettings unscaled = low;
    unscaled.threshold = 0x20;
    bench.check(bench.reg_access(true, 0x034, low.m | (low.n << 4) | (low.threshold << 8), nullptr),
                "REACQ_CTRL write");
    bench.request(2, 3, far_e1);
    done = bench.wait_code(0x09, noise_before, 1, 60000);
    bench.check(done, "E1 reacq noise at 5.0: finished");
    if (done) {
      Event e = bench.events_of(0x09, noise_before)[0];
      Outcome m = bench.check_reacq("E1 reacq noise at 5.0", e, 3, far_e1, low, false, true);
      Outcome plain = run_search(s, reacq_search(s, far_e1, unscaled, false, true), bench.code(3),
                                 e.sample, [&bench](uint64_t t) { return bench.sample_at(t); });
      bench.check(!m.confirmed && plain.confirmed,
                  "E1 reacq noise at 5.0: rejected, and found against the unscaled threshold");
    }
    bench.check(bench.reg_access(true, 0x034, r.m | (r.n << 4) | (r.threshold << 8), nullptr),
                "REACQ_CTRL restore");
    bench.set_e1(0);
    bench.check(bench.reg_access(true, 0x02C, DWELL, nullptr), "REACQ_DWELL restore");
    bench.check(bench.reg_access(true, 0x04C, 65472, nullptr), "REACQ_DWELL_E1 restore");
  }

  // BAD WORD IN THE FINE DWELL OF A REACQUISITION
  // Word 15 holds chips 480 to 511, which every dwell reads near its middle. The word turns bad
  // once the round of a found estimate has ended, so the fine dwell is the first to read it.
  if (runs(FINE_PARITY_PART)) {
    struct Case {
      const char* name;
      bool e1;
      bool reload_ok;
      bool cures;
    };
    const Case cases[] = {
        {"fine parity cured", false, true, true},
        {"fine parity not cured", false, true, false},
        {"fine parity reload failed", false, false, false},
        {"E1 fine parity cured", true, true, true},
        {"E1 fine parity not cured", true, true, false},
    };
    const unsigned channel = 2;
    const unsigned word = 15;
    const uint64_t slack = 100;  // samples from T_m to the first period start
    const uint32_t rate = 0x00D00000;
    ReacqSettings r{DWELL, 2 * DWELL, 0x80000, 1, 1, 0x80};
    r.dwell_e1 = DWELL;
    const uint32_t dwell_before = bench.reg_read(0x02C);
    const uint32_t dwell_e1_before = bench.reg_read(0x04C);
    const uint32_t step_before = bench.reg_read(0x030);
    const uint32_t ctrl_before = bench.reg_read(0x034);
    bench.check(bench.reg_access(true, 0x02C, r.dwell, nullptr), "REACQ_DWELL write");
    bench.check(bench.reg_access(true, 0x04C, r.dwell_e1, nullptr), "REACQ_DWELL_E1 write");
    bench.check(bench.reg_access(true, 0x030, r.step, nullptr), "REACQ_STEP write");
    bench.check(bench.reg_access(true, 0x034, r.m | (r.n << 4) | (r.threshold << 8), nullptr),
                "REACQ_CTRL write");
    auto samples = [&bench](uint64_t t) { return bench.sample_at(t); };

    for (const Case& c : cases) {
      std::string name = c.name;
      bench.run_samples(50);
      size_t events_before = bench.events().size();
      size_t loads_before = bench.loads().size();
      size_t bad_before = bench.bad_reads().size();
      size_t raises_before = bench.raises().size();
      size_t reports_before = bench.reports().size();
      uint32_t found_before = bench.reg_read(0x038);
      uint32_t failed_before = bench.reg_read(0x03C);

      Component signal;
      signal.channel = channel;
      signal.e1 = c.e1;
      signal.reference = bench.now();
      signal.start_phase = (s128(300) << 32) + 0x60000000;
      signal.freq = double(rate) / 4294967296.0;
      signal.carrier_phase = 0.9;
      signal.amplitude = c.e1 ? 2.0 : 2.5;
      signal.until = signal.reference + 16 * DWELL;
      bench.add_component(signal);
      Estimate est = estimate_for(signal, bench.now(), 6, rate + r.step);
      Search sr = reacq_search(s, est, r, false, c.e1);
      const uint64_t dwell = sr.job.dwell;

      // The request leaves T_m well ahead of a period start, so the first dwell starts there.
      uint64_t t0 = next_start(s, sr, bench.now() + START_LEAD + slack);
      bench.run_samples(t0 - START_LEAD - slack - bench.now());
      Outcome first = run_search(s, sr, bench.code(channel), t0, samples);
      bench.check(first.confirmed, name + ": model finds the estimate in the first attempt");
      uint64_t fine_t = fine_dwell_start(s, sr, first, t0, START_LEAD);
      bench.corrupt_word_from(channel, word, t0 + uint64_t(first.dwells) * 3 * dwell);
      bench.set_reload(300, c.reload_ok, c.cures);
      bench.set_e1(c.e1 ? 1u << channel : 0u);
      bench.request(2, channel, est);
      bool done = bench.wait_code(0x09, events_before, 1, 80000);
      bench.run_samples(200);
      bench.clear_code_faults();
      bench.set_e1(0);
      bench.check(done, name + ": EV_REACQ_DONE");

      // Parity events and the reload
      ParityOutcome expect = parity_rule(c.reload_ok, c.cures);
      std::vector<Event> parity = bench.events_of(0x0A, events_before);
      size_t bad_reads = bench.bad_reads().size() - bad_before;
      size_t raises = bench.raises().size() - raises_before;
      size_t reports = bench.reports().size() - reports_before;
      bench.check(bad_reads == expect.parity_events && parity.size() == expect.parity_events,
                  name + ": bad reads and EV_PARITY events (" + std::to_string(bad_reads) +
                      " and " + std::to_string(parity.size()) + ", expected " +
                      std::to_string(expect.parity_events) + ")");
      for (size_t k = 0; k < parity.size() && k < bad_reads; k++) {
        const CodeNote& bad = bench.bad_reads()[bad_before + k];
        const Event& p = parity[k];
        bench.check(bad.channel == channel && bad.word == word, name + ": bad read of the word");
        bench.check(p.channel == channel && p.id == 0 && p.flags == 0 && p.sample == bad.sample,
                    name + ": EV_PARITY channel, id, flags and sample");
        bench.check(p.args[0] == 1 && p.args[1] == word && p.args[2] == 0 && p.args[3] == 0,
                    name + ": EV_PARITY arguments (verification read, word)");
      }
      bench.check(raises == expect.reloads && reports == expect.reloads,
                  name + ": one reload request and one report");
      if (bad_reads >= 1) {
        const CodeNote& bad = bench.bad_reads()[bad_before];
        bench.check(bad.sample >= fine_t && bad.sample < fine_t + dwell,
                    name + ": first bad read in the fine dwell (sample " +
                        std::to_string(bad.sample) + ", fine dwell from " + std::to_string(fine_t) +
                        ")");
        if (raises >= 1) {
          const CodeNote& raise = bench.raises()[raises_before];
          bench.check(raise.ok && raise.channel == channel && raise.sample == bad.sample + 1,
                      name + ": request raised at the tick after the bad read");
        }
      }
      if (!done) continue;
      uint64_t report_cycle = UINT64_MAX;
      if (reports >= 1) {
        const CodeNote& report = bench.reports()[reports_before];
        bench.check(report.ok == c.reload_ok, name + ": report status");
        report_cycle = report.cycle;
      }

      // The attempt that read the bad word makes no load.
      for (size_t k = loads_before; k < bench.loads().size(); k++) {
        bench.check(bench.loads()[k].cycle > report_cycle, name + ": no load before the report");
      }

      // Outcome of the task
      const Event e = bench.events_of(0x09, events_before)[0];
      bool parity_first = true;
      for (const Event& p : parity) parity_first = parity_first && p.shown < e.shown;
      bench.check(parity_first, name + ": EV_PARITY ahead of EV_REACQ_DONE");
      uint64_t retry_t0 =
          reports >= 1 ? next_start(s, sr, (report_cycle + 1) / FRAME + START_LEAD) : 0;
      if (!expect.code_fault) {
        Outcome m = bench.check_reacq(name, e, channel, est, r, false, c.e1);
        bench.check(m.confirmed && m.fine, name + ": model finds the estimate again");
        bench.check(e.sample == retry_t0,
                    name + ": retry starts at the first period after the lead");
        bool one = bench.loads().size() == loads_before + 1;
        bench.check(one, name + ": one load");
        if (one) bench.check_load(name, bench.loads().back(), channel, m, 2);
        bench.check(bench.reg_read(0x038) == found_before + 1 &&
                        bench.reg_read(0x03C) == failed_before,
                    name + ": REACQ_FOUND counts the retry");
      } else {
        uint64_t fault_t0 = expect.fault_in_retry ? retry_t0 : t0;
        bench.check(e.channel == channel && e.id == 0 && e.flags == 0,
                    name + ": code fault event, nothing found");
        bench.check(e.sample == fault_t0, name + ": code fault sample is the T_0 of the attempt (" +
                                              std::to_string(e.sample) + ", expected " +
                                              std::to_string(fault_t0) + ")");
        bench.check(e.args[0] == (1u << 15) && e.args[1] == 0 && e.args[2] == 0 && e.args[3] == 0,
                    name + ": code fault arguments");
        if (expect.fault_in_retry && bad_reads >= 2) {
          const CodeNote& again = bench.bad_reads()[bad_before + 1];
          bench.check(again.sample >= retry_t0 && again.sample < retry_t0 + dwell,
                      name + ": second bad read in the first dwell of the retry");
        }
        bench.check(bench.loads().size() == loads_before, name + ": no load");
        bench.check(bench.reg_read(0x038) == found_before &&
                        bench.reg_read(0x03C) == failed_before + 1,
                    name + ": REACQ_FAILED counts the code fault");
      }
      bench.check((bench.code_busy() & (1u << channel)) == 0, name + ": channel code released");
    }

    bench.set_reload(300, true, true);
    bench.check(bench.reg_access(true, 0x02C, dwell_before, nullptr) &&
                    bench.reg_access(true, 0x04C, dwell_e1_before, nullptr) &&
                    bench.reg_access(true, 0x030, step_before, nullptr) &&
                    bench.reg_access(true, 0x034, ctrl_before, nullptr),
                "fine parity: reacquisition settings restored");
  }

  // UNSUPPORTED SIGNAL AND SKIPPED RESULT
  // The job queue refuses an E1C job on L2, and the unit reports one that reaches it.
  if (runs(4)) {
    size_t events_before = bench.events().size();
    Job job = make_job(1, 1, 0x80);
    bench.submit(11, 1, SIGNAL_E1C, job, 1234, {Candidate{5, 0, 1234}}, false, 1);
    bool done = bench.wait_events(events_before + 1, 100);
    bench.check(done, "E1C job on L2 answered");
    if (done) {
      const Event& e = bench.events()[events_before];
      bench.check(e.code == 0x02 && (e.flags & 0x2) && !(e.flags & 1) && e.sample == 1234 &&
                      (e.args[0] & 0xF) == 0,
                  "E1C job on L2 reported unsupported without dwells");
    }
    uint32_t skipped = bench.reg_read(0x01C);
    bench.submit(12, 1, 0, job, 1234, {Candidate{5, 0, 1234}}, true);
    bench.run_samples(5);
    bench.check(bench.reg_read(0x01C) == skipped + 1, "bad capture skipped");
    bench.check(bench.events().size() == events_before + 1, "no event for a skipped result");
  }

  // COUNTERS
  // Every part ends with these checks on its own events.
  {
    unsigned confirmed = 0, rejected = 0, bad = 0;
    for (const Event& e : bench.events()) {
      if (e.code != 0x02 || (e.flags & 6)) continue;
      if (e.flags & 1) {
        confirmed++;
      } else if (!(e.args[0] & (1u << 15))) {
        rejected++;
      }
      bad += (e.args[0] >> 8) & 0xF;
    }
    bench.check(bench.reg_read(0x010) == confirmed, "CONFIRMED count");
    bench.check(bench.reg_read(0x014) == rejected, "REJECTED count");
    bench.check(bench.reg_read(0x018) == bad, "BAD_DWELLS count");
    bench.check((bench.reg_read(0x004) & 0xFF) == 0, "all groups idle");
    // Part 3 runs only CM and CL tasks, which never read the code memory.
    if (part != 3) bench.check(bench.reads() > 0, "code memory was read");
    bench.check(bench.stray_reads() == 0, "code reads address populated slots only");
    bench.check_handover_ends();
  }

  std::printf("%d passed, %d failed\n", bench.passed(), bench.failed());
  return bench.failed() == 0 ? 0 : 1;
}
