#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vmls_fe_tb.h"
#include "model_frontend.h"
#include "verilated.h"

#ifndef SAMPLE_WIDTH
#error "SAMPLE_WIDTH must be defined"
#endif
#ifndef CHANNELS
#error "CHANNELS must be defined"
#endif

namespace {

constexpr int kBands = 2;
constexpr int kLanes = 2;
constexpr int kFrame = 22;
constexpr uint64_t kCoreHalf = 22;          // time units per core half period
constexpr uint64_t kCorePeriod = 2 * kCoreHalf;
constexpr uint64_t kSamplePeriod = kFrame * kCorePeriod;
constexpr int kPrime = 8;
constexpr int kLaneChannels = CHANNELS / kLanes;
constexpr uint8_t kEvFeSlip = 0x0E;
constexpr uint8_t kEvFeDown = 0x0F;
constexpr uint8_t kEvSnapDrop = 0x12;
constexpr int kStateIdle = 0;
constexpr int kStateTrack = 2;
constexpr size_t kSnapHalves = 2;
constexpr int kLevels = 1 << SAMPLE_WIDTH;
constexpr int kHistSelQ = 16;
constexpr int kHistSelSat = 32;
constexpr int kHistBins = 2 * kLevels + 1;

// Level of a raw code, from the interface specification.
int spec_level(unsigned code, int format) {
  const int width = SAMPLE_WIDTH;
  if (format == 0) return 2 * static_cast<int>(code) - ((1 << width) - 1);
  const int magnitude = static_cast<int>(code & ((1u << (width - 1)) - 1));
  const int level = 2 * magnitude + 1;
  return (code >> (width - 1)) ? -level : level;
}

struct Level {
  int i = 0;
  int q = 0;
  bool bad = true;
  bool operator==(const Level& other) const {
    return i == other.i && q == other.q && bad == other.bad;
  }
};

struct Driven {
  unsigned i;
  unsigned q;
  bool valid;
};

struct Delivered {
  Level level;
  uint64_t time;
};

struct Event {
  uint8_t code;
  uint64_t sample;
  uint32_t args[4];
};

struct SnapEntry {
  bool written = false;
  unsigned state = 0;
  unsigned flags = 0;
  uint32_t value = 0;
};

// Conditioning settings as the register block passes them on, applied in a chosen frame cycle.
enum SettingKind { kHistLen, kRelease, kBlank };

struct Setting {
  int band = 0;
  SettingKind kind = kHistLen;
  uint32_t value = 0;  // window length or blanking tail
  bool enable = false;
  int level = 0;
  unsigned frame = 0;
  uint64_t not_before = 0;
  uint64_t stamp = 0;  // T while the setting was written
  bool automatic = false;
};

struct Tick {
  uint64_t time;
  Level level;
  bool from_fifo;
  uint32_t missed;
  uint32_t blanked;
  uint32_t samples = 0;  // SAMPLES and GAPS as seen in the tick's first cycle
  uint32_t gaps = 0;
  bool primed = false;
  uint64_t decided = 0;  // core cycle of the last frame cycle that chose the sample
};

struct Capture {
  uint64_t start;
  std::vector<uint32_t> bins;
};

struct SnapExpect {
  uint32_t number;
  uint64_t time;
  std::vector<SnapEntry> entries;
  int next_channel;
};

// A driven sample, or one that the stall rule counts as missing.
struct StallSlot {
  Level level;
  bool missing = false;
};

struct StallResult {
  int stalls = 0;
  int missing = 0;
  int mismatches = 0;
  int unprimed = 0;  // ticks checked while the band was not primed
};

struct LostResult {
  int lost = 0;
  int missing = 0;  // bad samples of the stops before the lost one
  int mismatches = 0;
  int slips = 0;
  int unprimed = 0;  // bad ticks between the lost stop and the first pop after it
  bool flushed = false;
  uint32_t discarded = 0;
  uint64_t lost_time = 0;
  size_t resume_write = 0;
  int64_t tick_offset = 0;  // last stop: its first missing tick less the cycle of its 32nd count
  int64_t move_offset = 0;  // last stop: the move that ends it less that cycle
  uint64_t next_time = 0;   // T of the tick after the last one checked against the driven samples
};

// Samples that the stall rule counts missing for a still pointer between two moves `cycles` apart.
int missing_for_pause(uint64_t cycles) {
  if (cycles < 35) return 0;
  return static_cast<int>((cycles - 13) / 22);
}

int sign_extend(unsigned value, int bits) {
  const int shift = 32 - bits;
  return static_cast<int>(value << shift) >> shift;
}

class Bench {
 public:
  Bench(const std::string& name, uint32_t seed) : name_(name), rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->randReset(2);
    context_->randSeed(static_cast<int>(seed & 0x7fffffff));
    dut_ = std::make_unique<Vmls_fe_tb>(context_.get());
    for (int band = 0; band < kBands; band++) {
      // Sample edges never meet core edges: periods are multiples of a core half period.
      uint64_t phase = 1 + rng_() % (kSamplePeriod - 2);
      if (phase % kCoreHalf == 0) phase += 1;
      next_rise_[band] = phase;
      next_fall_[band] = phase + kSamplePeriod / 2;
      period_[band] = kSamplePeriod;
    }
    dut_->i_clk = 0;
    dut_->i_l1_clk = 0;
    dut_->i_l2_clk = 0;
    dut_->i_rst_n = 0;
    dut_->i_l1_rst_n = 0;
    dut_->i_l2_rst_n = 0;
    dut_->i_band_enable = 0;
    dut_->i_band_format = 0;
    dut_->i_snap_enable = 0;
    dut_->i_snap_epoch = 0;
    dut_->i_snap_period = 0;
    dut_->i_snap_wr_valid = 0;
    dut_->i_meas_ready = 0;
    dut_->i_event_ready = 0;
    dut_->i_hist_len = 0;
    dut_->i_hist_restart = 0;
    dut_->i_hist_release = 0;
    dut_->i_hist_sel = 0;
    dut_->i_blank_enable = 0;
    dut_->i_blank_level = 0;
    dut_->i_blank_hold = 0;
    dut_->eval();
  }

  ~Bench() { dut_->final(); }

  // STIMULUS KNOBS
  int enable = 3;
  int format = 0;
  double gap_rate = 0.05;
  double meas_ready_rate = 1.0;
  double snap_skip_rate = 0.0;
  double event_ready_rate = 0.5;
  bool weak_stream = false;  // small levels, with pulses at the largest level
  double pulse_rate = 0.0;
  bool core_rst = false;
  bool fe_rst[kBands] = {false, false};
  bool clock_run[kBands] = {true, true};

  uint64_t cycle = 0;
  int failures = 0;

  // OBSERVED
  std::vector<Driven> driven[kBands];
  std::vector<uint64_t> edge_times[kBands];  // rising edge of each driven sample
  std::vector<Delivered> fifo_samples[kBands];
  std::vector<Event> events;
  std::vector<uint64_t> slip_frames[kBands];
  bool saw_down[kBands] = {false, false};
  bool primed_now[kBands] = {false, false};
  uint64_t last_time = 0;
  uint64_t ticks = 0;
  uint64_t good_since_reset[kBands] = {0, 0};
  uint64_t bad_since_reset[kBands] = {0, 0};
  uint64_t sat_since_reset[kBands] = {0, 0};

  // CONDITIONING
  std::deque<Setting> setting_queue;
  std::vector<Setting> settings_applied;
  std::vector<Tick> tick_log[kBands];
  std::vector<Capture> captures[kBands];
  bool auto_release[kBands] = {false, false};
  uint64_t stable_checks = 0;

  // SNAPSHOT REFERENCE MODEL
  bool snap_model = false;
  uint64_t snap_epoch = 0;
  uint32_t snap_period = 0;
  std::deque<SnapExpect> snap_expect;
  uint32_t snap_dropped = 0;
  std::vector<uint64_t> snap_drop_times;
  uint64_t snap_checked = 0;
  uint64_t snap_kept = 0;
  uint64_t snap_overlaps = 0;  // kept while an earlier snapshot still owed records
  uint64_t snap_skipped = 0;
  uint64_t snap_header_only = 0;
  std::vector<uint32_t> record_numbers;

  void fail(const char* what, uint64_t a = 0, uint64_t b = 0) {
    if (failures < 10) {
      std::printf("  [%s] cycle %llu: %s (%llu, %llu)\n", name_.c_str(),
                  static_cast<unsigned long long>(cycle), what,
                  static_cast<unsigned long long>(a), static_cast<unsigned long long>(b));
    }
    failures++;
  }

  void check(bool ok, const char* what, uint64_t a = 0, uint64_t b = 0) {
    if (!ok) fail(what, a, b);
  }

  void run_cycles(uint64_t count) {
    const uint64_t stop = cycle + count;
    while (cycle < stop) step();
  }

  void run_samples(uint64_t count) { run_cycles(count * kFrame); }

  // Sets the sample clock period from the next edge on.
  void set_period(int band, uint64_t period) { period_[band] = period; }

  // Holds the sample clock for `delay` time units from its next edge. A
  // multiple of the sample period keeps the clock's phase. Other values must
  // keep the edges off the core edges.
  void delay_clock(int band, uint64_t delay) {
    next_rise_[band] += delay;
    next_fall_[band] += delay;
  }

  // Moves the sample clock's next edges by whole core cycles, earlier when `cycles` is negative.
  // The edges must stay ahead of the present time.
  void shift_clock(int band, int64_t cycles) {
    const int64_t shift = cycles * static_cast<int64_t>(kCorePeriod);
    next_rise_[band] = static_cast<uint64_t>(static_cast<int64_t>(next_rise_[band]) + shift);
    next_fall_[band] = static_cast<uint64_t>(static_cast<int64_t>(next_fall_[band]) + shift);
    check(next_rise_[band] > now_ && next_fall_[band] > now_, "clock shifted into the past", band);
  }

  void snapshot_config(uint64_t epoch, uint32_t period) {
    snap_model = true;
    snap_epoch = epoch;
    snap_period = period;
    dut_->i_snap_epoch = epoch;
    dut_->i_snap_period = period;
    run_cycles(1);
    dut_->i_snap_enable = 1;
  }

  uint64_t now_time() const { return dut_->o_time; }

  uint64_t next_rise(int band) const { return next_rise_[band]; }

  uint64_t gap_end(int band) const {
    return (static_cast<uint64_t>(dut_->o_gap_end[2 * band + 1]) << 32) | dut_->o_gap_end[2 * band];
  }

  // Core cycle of frame cycle 0 of T = 0, from the time base's own count.
  uint64_t frame_zero() const { return cycle - dut_->o_frame_cycle - kFrame * dut_->o_time; }

  // SAMPLES in frame cycle 16, after the discards of the frame and before its tick, with its T.
  uint32_t samples_mid_frame(int band, uint64_t& time) {
    while (frame_cycle() != 16) run_cycles(1);
    time = now_time();
    return static_cast<uint32_t>(dut_->o_sample_count >> (32 * band));
  }

  unsigned frame_cycle() const { return dut_->o_frame_cycle; }

  unsigned fill(int band) const { return (dut_->o_fill >> (5 * band)) & 0x1f; }

  // Largest fill over the next frame, which is the fill just after the band's arrival.
  unsigned peak_fill(int band) {
    unsigned peak = 0;
    for (int k = 0; k < kFrame; k++) {
      run_cycles(1);
      peak = std::max(peak, fill(band));
    }
    return peak;
  }

  // Places the band's first rising edge, before the clock has run.
  void set_phase(int band, uint64_t phase) {
    next_rise_[band] = phase;
    next_fall_[band] = phase + kSamplePeriod / 2;
  }

 private:
  std::string name_;
  std::mt19937 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vmls_fe_tb> dut_;
  uint64_t now_ = 0;
  uint64_t next_core_ = kCorePeriod;
  uint64_t next_rise_[kBands];
  uint64_t next_fall_[kBands];
  uint64_t period_[kBands];
  bool clock_high_[kBands] = {false, false};
  Driven pending_[kBands];
  bool primed_at_last_[kBands] = {false, false};
  bool down_at_last_[kBands] = {false, false};
  bool enabled_at_last_[kBands] = {false, false};
  bool prev_bad_[kBands] = {true, true};
  uint64_t gap_end_[kBands] = {0, 0};
  bool snap_frame_ = false;
  std::vector<std::pair<int, int>> lane_plan_;  // per lane: next channel offset, start cycle
  SnapExpect* collecting_ = nullptr;

  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }

  void set_sample_inputs(int band) {
    const unsigned mask = (1u << SAMPLE_WIDTH) - 1;
    Driven value{static_cast<unsigned>(rng_() & mask), static_cast<unsigned>(rng_() & mask),
                 uniform() >= gap_rate};
    if (weak_stream) {
      // Offset-binary codes of the two or four smallest levels, and now and then the largest.
      const unsigned half = 1u << (SAMPLE_WIDTH - 1);
      const unsigned spread = SAMPLE_WIDTH == 2 ? 2 : 4;
      value.i = half - spread / 2 + static_cast<unsigned>(rng_() % spread);
      value.q = half - spread / 2 + static_cast<unsigned>(rng_() % spread);
      if (uniform() < pulse_rate) {
        const unsigned peak = (rng_() & 1) ? mask : 0;
        if (rng_() & 1) {
          value.i = peak;
        } else {
          value.q = peak;
        }
      }
    }
    if (band == 0) {
      dut_->i_l1_valid = value.valid;
      dut_->i_l1_i = value.i;
      dut_->i_l1_q = value.q;
      dut_->i_l1_rst_n = !fe_rst[0];
    } else {
      dut_->i_l2_valid = value.valid;
      dut_->i_l2_i = value.i;
      dut_->i_l2_q = value.q;
      dut_->i_l2_rst_n = !fe_rst[1];
    }
    pending_[band] = value;
  }

  void step() {
    // Process every sample-clock edge that falls inside this core period.
    const uint64_t core_rise = next_core_;
    const uint64_t core_fall = core_rise + kCoreHalf;
    sample_edges_until(core_rise);
    now_ = core_rise;
    dut_->i_clk = 1;
    dut_->eval();
    cycle++;
    sample_edges_until(core_fall);
    now_ = core_fall;
    dut_->i_clk = 0;
    dut_->eval();
    observe_and_drive();
    dut_->eval();
    next_core_ += kCorePeriod;
  }

  void sample_edges_until(uint64_t limit) {
    for (;;) {
      int band = -1;
      uint64_t when = limit;
      for (int b = 0; b < kBands; b++) {
        // A stopped clock still ends its high phase, so it comes back with a rising edge.
        if (!clock_run[b] && !clock_high_[b]) continue;
        const uint64_t edge = clock_run[b] ? std::min(next_rise_[b], next_fall_[b]) : next_fall_[b];
        if (edge < when) {
          when = edge;
          band = b;
        }
      }
      if (band < 0) return;
      now_ = when;
      if (next_rise_[band] == when) {
        (band == 0 ? dut_->i_l1_clk : dut_->i_l2_clk) = 1;
        clock_high_[band] = true;
        dut_->eval();
        driven[band].push_back(pending_[band]);
        edge_times[band].push_back(when);
        next_rise_[band] = when + period_[band];
        // A period set since the last falling edge also places the coming one, so that a much
        // shorter period cannot bring two rising edges without a falling one.
        next_fall_[band] = when + period_[band] / 2;
      } else {
        (band == 0 ? dut_->i_l1_clk : dut_->i_l2_clk) = 0;
        clock_high_[band] = false;
        set_sample_inputs(band);
        dut_->eval();
        next_fall_[band] = next_rise_[band] + period_[band] / 2;
      }
    }
  }

 public:
  // A stopped clock resumes a whole number of periods later, keeping its phase.
  void stop_clock(int band) { clock_run[band] = false; }
  void start_clock(int band) {
    clock_run[band] = true;
    while (next_rise_[band] <= now_) next_rise_[band] += period_[band];
    next_fall_[band] = next_rise_[band] - period_[band] / 2;
    while (next_fall_[band] <= now_) next_fall_[band] += period_[band];
  }

 private:
  Level band_level(int band) const {
    const uint32_t bits = dut_->o_sample >> (11 * band);
    return Level{sign_extend(bits & 0x1f, 5), sign_extend((bits >> 5) & 0x1f, 5),
                 ((bits >> 10) & 1) != 0};
  }

  Level expect_level(const Driven& value, int band) const {
    if (!value.valid) return Level{0, 0, true};
    const int fmt = (format >> band) & 1;
    return Level{spec_level(value.i, fmt), spec_level(value.q, fmt), false};
  }

  bool saturated(const Level& level) const {
    const int top = (1 << SAMPLE_WIDTH) - 1;
    return level.i == top || level.i == -top || level.q == top || level.q == -top;
  }

  // Inputs for the coming rising edge are applied first, so that the cycle
  // observed here is the one those inputs belong to.
  void observe_and_drive() {
    dut_->i_rst_n = !core_rst;
    dut_->i_band_enable = enable;
    dut_->i_band_format = format;
    dut_->i_hist_restart = 0;
    dut_->i_hist_release = 0;
    if (!core_rst) apply_setting();
    dut_->eval();
    const bool in_reset = core_rst;
    const unsigned frame = dut_->o_frame_cycle;
    if (!in_reset) watch_histograms();

    if (!in_reset) {
      for (int band = 0; band < kBands; band++) {
        if ((dut_->o_down >> band) & 1) saw_down[band] = true;
        primed_now[band] = (dut_->o_primed >> band) & 1;
      }
      if (dut_->o_tick) on_tick();
      check(dut_->o_snap == snap_frame_, "snapshot flag changed inside the frame");
      if (frame == kFrame - 1) {
        for (int band = 0; band < kBands; band++) {
          primed_at_last_[band] = (dut_->o_primed >> band) & 1;
          down_at_last_[band] = (dut_->o_down >> band) & 1;
          enabled_at_last_[band] = (dut_->i_band_enable >> band) & 1;
        }
        if (snap_model) model_snapshot_decision();
      }
      lane_writes(frame);

      // Handshakes complete at the next rising edge.
      const bool meas_ready = uniform() < meas_ready_rate;
      if (dut_->o_meas_valid && meas_ready) take_record();
      dut_->i_meas_ready = meas_ready;
      const bool event_ready = uniform() < event_ready_rate;
      if (dut_->o_event_valid && event_ready) {
        Event event{};
        event.code = dut_->o_event_code;
        event.sample = dut_->o_event_sample;
        for (int arg = 0; arg < 4; arg++) event.args[arg] = dut_->o_event_args[arg];
        check(dut_->o_event_head == 0xFF0000u, "event channel, id or flags", dut_->o_event_head);
        events.push_back(event);
      }
      dut_->i_event_ready = event_ready;
    }
  }

  void on_tick() {
    const uint64_t time = dut_->o_time;
    if (ticks > 0 && !first_tick_after_reset_) {
      check(time == last_time + 1, "time did not step by one", time, last_time);
    }
    if (first_tick_after_reset_) {
      check(time == 0, "first tick after reset is not T = 0", time);
      first_tick_after_reset_ = false;
    }
    last_time = time;
    ticks++;
    snap_frame_ = dut_->o_snap;

    for (int band = 0; band < kBands; band++) {
      const Level level = band_level(band);
      const bool slip = (dut_->o_band_slip >> band) & 1;
      if (slip) slip_frames[band].push_back(time);
      const bool from_fifo = primed_at_last_[band] && !down_at_last_[band] &&
                             enabled_at_last_[band] && !slip;
      if (!from_fifo) check(level.bad && level.i == 0 && level.q == 0,
                            "sample outside a primed band is not a bad zero", band, time);
      if (level.bad) check(level.i == 0 && level.q == 0, "bad sample with a level", band);
      tick_log[band].push_back(Tick{time, level, from_fifo, hist_missed(band), blanked(band),
                                    half(dut_->o_sample_count, band), half(dut_->o_gap_count, band),
                                    primed_now[band]});
      tick_log[band].back().decided = cycle - 1;
      if (from_fifo) {
        fifo_samples[band].push_back(Delivered{level, time});
        if (level.bad) {
          bad_since_reset[band]++;
        } else {
          good_since_reset[band]++;
          if (saturated(level)) sat_since_reset[band]++;
        }
      }

      // Gap end reference
      if (!level.bad && prev_bad_[band]) gap_end_[band] = time;
      prev_bad_[band] = level.bad;
      const uint64_t gap_end = (static_cast<uint64_t>(dut_->o_gap_end[2 * band + 1]) << 32) |
                               dut_->o_gap_end[2 * band];
      check(gap_end == gap_end_[band], "GAP_END differs from the model", gap_end, gap_end_[band]);
    }

    if (snap_model) {
      const bool expected = !snap_expect.empty() && snap_expect.back().time == time &&
                            collecting_ == &snap_expect.back();
      check(snap_frame_ == expected, "snapshot frame differs from the model", time, expected);
      lane_plan_.clear();
      if (snap_frame_ && collecting_ != nullptr) {
        for (int lane = 0; lane < kLanes; lane++) lane_plan_.push_back({0, 1 + 2 * lane});
      }
    }
  }

  bool first_tick_after_reset_ = true;

 public:
  void core_reset_pulse(uint64_t length) {
    core_rst = true;
    run_cycles(length);
    core_rst = false;
    first_tick_after_reset_ = true;
    for (int band = 0; band < kBands; band++) {
      prev_bad_[band] = true;
      gap_end_[band] = 0;
      good_since_reset[band] = 0;
      bad_since_reset[band] = 0;
      sat_since_reset[band] = 0;
      primed_at_last_[band] = false;
      tick_log[band].clear();
      captures[band].clear();
    }
  }

  // CONDITIONING STIMULUS
  void schedule(const Setting& setting) { setting_queue.push_back(setting); }

  // Runs until every setting but the automatic releases has been applied.
  void run_settings() {
    auto waiting = [&] {
      for (const Setting& setting : setting_queue) {
        if (!setting.automatic) return true;
      }
      return false;
    };
    for (int guard = 0; waiting() && guard < 200 * kFrame; guard++) run_cycles(1);
    check(!waiting(), "setting never applied");
  }

  uint32_t hist_missed(int band) const { return (dut_->o_hist_missed >> (8 * band)) & 0xff; }
  uint32_t blanked(int band) const { return static_cast<uint32_t>(dut_->o_blanked_count >> (32 * band)); }
  bool hist_ready(int band) const { return (dut_->o_hist_ready >> band) & 1; }

  uint64_t hist_start(int band) const {
    return (static_cast<uint64_t>(dut_->o_hist_start[2 * band + 1]) << 32) | dut_->o_hist_start[2 * band];
  }

  // Every bin of the held set, read through the selection as the host would.
  std::vector<uint32_t> read_bins(int band) {
    std::vector<uint32_t> bins;
    const uint16_t saved = dut_->i_hist_sel;
    for (int level = 0; level < kLevels; level++) bins.push_back(read_bin(band, level));
    for (int level = 0; level < kLevels; level++) bins.push_back(read_bin(band, kHistSelQ + level));
    bins.push_back(read_bin(band, kHistSelSat));
    check(read_bin(band, kHistSelSat + 1) == 0, "unused selection reads 0", band);
    if (kLevels < kHistSelQ) check(read_bin(band, kLevels) == 0, "bin above the levels reads 0", band);
    dut_->i_hist_sel = saved;
    dut_->eval();
    return bins;
  }

 private:
  uint32_t read_bin(int band, int select) {
    const uint16_t others = dut_->i_hist_sel & ~(0x3f << (6 * band));
    dut_->i_hist_sel = static_cast<uint16_t>(others | (select << (6 * band)));
    dut_->eval();
    return static_cast<uint32_t>(dut_->o_hist_data >> (24 * band)) & 0xffffff;
  }

  void apply_setting() {
    if (setting_queue.empty()) return;
    Setting& setting = setting_queue.front();
    if (dut_->o_frame_cycle != setting.frame || dut_->o_time < setting.not_before) return;
    const int band = setting.band;
    setting.stamp = dut_->o_time;
    if (setting.kind == kHistLen) {
      dut_->i_hist_len = (dut_->i_hist_len & ~(0xffffffull << (24 * band))) |
                         (static_cast<uint64_t>(setting.value) << (24 * band));
      dut_->i_hist_restart = 1u << band;
    } else if (setting.kind == kRelease) {
      dut_->i_hist_release = 1u << band;
    } else {
      dut_->i_blank_enable = (dut_->i_blank_enable & ~(1u << band)) | (setting.enable << band);
      dut_->i_blank_level = static_cast<uint16_t>((dut_->i_blank_level & ~(0x1f << (5 * band))) |
                                                  (setting.level << (5 * band)));
      dut_->i_blank_hold = (dut_->i_blank_hold & ~(0xffffu << (16 * band))) | (setting.value << (16 * band));
    }
    settings_applied.push_back(setting);
    setting_queue.pop_front();
  }

  // A new held set is read in the cycle after it was loaded. While READY stays high the held
  // set must not change, so every tick compares it with the last one read.
  void watch_histograms() {
    for (int band = 0; band < kBands; band++) {
      if ((dut_->o_hist_loaded >> band) & 1) {
        captures[band].push_back(Capture{hist_start(band), read_bins(band)});
        if (auto_release[band]) {
          Setting release;
          release.band = band;
          release.kind = kRelease;
          release.frame = static_cast<unsigned>(rng_() % kFrame);
          release.not_before = dut_->o_time + 1 + rng_() % 4;
          release.automatic = true;
          schedule(release);
        }
      } else if (dut_->o_tick && hist_ready(band) && !captures[band].empty()) {
        check(read_bins(band) == captures[band].back().bins, "held set changed while READY", band);
        check(hist_start(band) == captures[band].back().start, "held start changed", band);
        stable_checks++;
      }
    }
  }

 public:
  static uint32_t half(uint64_t pair, int band) {
    return static_cast<uint32_t>(pair >> (32 * band));
  }

  void check_counts(int band) {
    check(half(dut_->o_sample_count, band) == good_since_reset[band], "good sample count", band,
          half(dut_->o_sample_count, band));
    check(half(dut_->o_gap_count, band) == bad_since_reset[band], "gap count", band,
          half(dut_->o_gap_count, band));
    check(half(dut_->o_sat_count, band) == sat_since_reset[band], "saturation count", band,
          half(dut_->o_sat_count, band));
  }

  uint32_t slip_count(int band) const { return half(dut_->o_slip_count, band); }
  uint32_t snap_drops() const { return dut_->o_snap_drops; }

  // Number of breaks in the delivered stream against the driven stream, or -1
  // when a delivered sample is not found after the previous one.
  int breaks(int band) {
    std::vector<Level> expected;
    expected.reserve(driven[band].size());
    for (const Driven& value : driven[band]) expected.push_back(expect_level(value, band));
    const std::vector<Delivered>& got = fifo_samples[band];
    size_t position = 0;
    int count = -1;
    for (size_t index = 0; index < got.size();) {
      if (count >= 0 && position < expected.size() && expected[position] == got[index].level) {
        position++;
        index++;
        continue;
      }
      const size_t window = std::min<size_t>(6, got.size() - index);
      bool found = false;
      for (size_t start = position; start + window <= expected.size(); start++) {
        bool same = true;
        for (size_t k = 0; k < window && same; k++) {
          same = expected[start + k] == got[index + k].level;
        }
        if (same) {
          position = start;
          found = true;
          break;
        }
      }
      if (!found) {
        if (std::getenv("FE_DEBUG")) {
          std::printf("  position %zu index %zu\n", position, index);
          for (size_t k = index > 3 ? index - 3 : 0; k < index + 16 && k < got.size(); k++) {
            std::printf("  got T%llu %d %d %d\n", static_cast<unsigned long long>(got[k].time),
                        got[k].level.i, got[k].level.q, got[k].level.bad);
          }
          for (size_t k = position > 12 ? position - 12 : 0; k < position + 30 && k < expected.size(); k++) {
            std::printf("  exp %zu %d %d %d\n", k, expected[k].i, expected[k].q, expected[k].bad);
          }
        }
        fail("delivered sample not in the driven stream", band, got[index].time);
        return -1;
      }
      count++;
    }
    return count;
  }

  // Sample time at which the band delivered driven sample `index`, found by
  // lining the delivered stream up with the driven one. Only meaningful for a
  // stream without breaks. Returns false when the sample was not delivered.
  bool delivered_time(int band, size_t index, uint64_t& time) {
    const std::vector<Delivered>& got = fifo_samples[band];
    const size_t window = std::min<size_t>(6, got.size());
    if (window == 0) return false;
    for (size_t start = 0; start + window <= driven[band].size(); start++) {
      bool same = true;
      for (size_t k = 0; k < window && same; k++) {
        same = expect_level(driven[band][start + k], band) == got[k].level;
      }
      if (!same) continue;
      if (index < start || index - start >= got.size()) return false;
      time = got[index - start].time;
      return true;
    }
    return false;
  }

  // Raw levels by sample time: driven samples lined up with the delivered stream, bad samples
  // where the band delivered none. The first six delivered samples must be unconditioned, and
  // the stream must have no break.
  bool raw_stream(int band, std::map<uint64_t, Level>& raw) {
    std::vector<const Tick*> delivered;
    for (const Tick& tick : tick_log[band]) {
      if (tick.from_fifo) delivered.push_back(&tick);
    }
    const size_t window = std::min<size_t>(6, delivered.size());
    if (window == 0) return false;
    for (size_t start = 0; start + window <= driven[band].size(); start++) {
      bool same = true;
      for (size_t k = 0; k < window && same; k++) {
        same = expect_level(driven[band][start + k], band) == delivered[k]->level;
      }
      if (!same) continue;
      size_t next = start;
      for (const Tick& tick : tick_log[band]) {
        if (!tick.from_fifo) {
          raw[tick.time] = Level{0, 0, true};
        } else if (next < driven[band].size()) {
          raw[tick.time] = expect_level(driven[band][next++], band);
        } else {
          return false;
        }
      }
      return true;
    }
    return false;
  }

  int count_events(uint8_t code, int band = -1, int kind = -1) const {
    int total = 0;
    for (const Event& event : events) {
      if (event.code != code) continue;
      if (band >= 0 && static_cast<int>(event.args[0]) != band) continue;
      if (kind >= 0 && static_cast<int>(event.args[1]) != kind) continue;
      total++;
    }
    return total;
  }

  // Runs until the band has driven `count` more samples.
  void run_edges(int band, size_t count) {
    const size_t target = driven[band].size() + count;
    while (driven[band].size() < target) step();
  }

  // Ticks delivered from `from_time` on against the stall rule, with slips, events and counts.
  StallResult check_stall_stream(int band, uint64_t from_time) {
    StallResult result;
    std::vector<StallSlot> slots;
    for (size_t index = 0; index < driven[band].size(); index++) {
      if (index > 0) {
        // A write is seen from the first core edge after its sample edge.
        const uint64_t pause = edge_times[band][index] / kCorePeriod -
                               edge_times[band][index - 1] / kCorePeriod;
        for (int k = 0; k < missing_for_pause(pause); k++) slots.push_back(StallSlot{Level{}, true});
      }
      slots.push_back(StallSlot{expect_level(driven[band][index], band), false});
    }

    const std::vector<Tick>& log = tick_log[band];
    size_t first = 0;
    while (first < log.size() && log[first].time < from_time) first++;
    constexpr size_t kWindow = 12;
    size_t position = slots.size();
    for (size_t start = 0; first + kWindow <= log.size() && start + kWindow <= slots.size(); start++) {
      bool same = true;
      for (size_t k = 0; k < kWindow && same; k++) {
        same = !slots[start + k].missing && slots[start + k].level == log[first + k].level;
      }
      if (same) {
        position = start;
        break;
      }
    }
    if (position == slots.size()) {
      fail("stream could not be lined up with the stall rule", band, from_time);
      return result;
    }

    std::vector<uint64_t> expected_slips;
    uint32_t good = 0;
    uint32_t bad = 0;
    size_t last = 0;
    for (size_t k = 0; first + k < log.size() && position + k < slots.size(); k++) {
      const StallSlot& slot = slots[position + k];
      const Tick& tick = log[first + k];
      if (!(slot.level == tick.level)) {
        if (result.mismatches == 0) {
          fail("delivered sample differs from the stall rule", band, tick.time);
        }
        result.mismatches++;
      }
      if (slot.missing) {
        result.missing++;
        if (!slots[position + k - 1].missing) expected_slips.push_back(tick.time);
      } else if (k > 0) {
        (slot.level.bad ? bad : good)++;
      }
      if (!tick.primed) result.unprimed++;
      last = first + k;
    }
    result.stalls = static_cast<int>(expected_slips.size());
    check(log[last].samples - log[first].samples == good, "SAMPLES against the stall rule", band, good);
    check(log[last].gaps - log[first].gaps == bad, "GAPS against the stall rule", band, bad);

    std::vector<uint64_t> seen_slips;
    for (uint64_t time : slip_frames[band]) {
      if (time >= from_time) seen_slips.push_back(time);
    }
    check(seen_slips == expected_slips, "slip frames against the stall rule", seen_slips.size(),
          expected_slips.size());
    int slip_events = 0;
    for (const Event& event : events) {
      if (event.code != kEvFeSlip || static_cast<int>(event.args[0]) != band || event.sample < from_time) continue;
      bool listed = false;
      for (uint64_t time : expected_slips) listed = listed || time == event.sample;
      check(listed && event.args[1] == 0, "stall slip event", event.sample, event.args[1]);
      slip_events++;
    }
    check(slip_events == result.stalls, "stall slip events", slip_events, result.stalls);
    return result;
  }

  // Core cycle in which the read side first sees driven sample `index` in the fill.
  uint64_t seen_cycle(int band, size_t index) const { return edge_times[band][index] / kCorePeriod + 2; }

  // Last frame cycle of the tick that would deliver the first missing sample of a stop after the
  // newest driven sample. The stall rule's slots are lined up with the ticks from `from_time` on,
  // and every tick from the last one on delivers the next slot. Returns 0 without a line-up.
  uint64_t first_missing_tick(int band, uint64_t from_time) {
    std::vector<StallSlot> slots;
    for (size_t index = 0; index < driven[band].size(); index++) {
      if (index > 0) {
        const uint64_t pause = seen_cycle(band, index) - seen_cycle(band, index - 1);
        for (int k = 0; k < missing_for_pause(pause); k++) slots.push_back(StallSlot{Level{}, true});
      }
      slots.push_back(StallSlot{expect_level(driven[band][index], band), false});
    }
    const std::vector<Tick>& log = tick_log[band];
    size_t first = 0;
    while (first < log.size() && log[first].time < from_time) first++;
    constexpr size_t kWindow = 12;
    for (size_t start = 0; first + kWindow <= log.size() && start + kWindow <= slots.size(); start++) {
      bool same = true;
      for (size_t k = 0; k < kWindow && same; k++) {
        same = !slots[start + k].missing && slots[start + k].level == log[first + k].level;
      }
      if (!same) continue;
      const size_t next = start + (log.size() - first);
      if (next > slots.size()) return 0;
      return log.back().decided + kFrame * (slots.size() - next + 1);
    }
    return 0;
  }

  // Ticks from `from_time` on against the stall rule with lost stops. A stop whose 32nd count,
  // 716 cycles after the move before it, comes before the tick of its first missing sample is an
  // underflow there. If the entry that ends the stop is in the FIFO by then, that entry and every
  // later one are discarded, one a cycle outside the last frame cycle, until the fill is 0. The
  // band then primes on 8 new entries. The stream must have no stop after the lost one.
  LostResult check_lost_stream(int band, uint64_t from_time, bool dead_end = false) {
    LostResult result;
    struct Slot {
      Level level;
      bool missing;
      size_t write;  // the driven sample, or the last one before the stop
    };
    std::vector<Slot> slots;
    for (size_t index = 0; index < driven[band].size(); index++) {
      if (index > 0) {
        const uint64_t pause = seen_cycle(band, index) - seen_cycle(band, index - 1);
        for (int k = 0; k < missing_for_pause(pause); k++) slots.push_back(Slot{Level{}, true, index - 1});
      }
      slots.push_back(Slot{expect_level(driven[band][index], band), false, index});
    }

    const std::vector<Tick>& log = tick_log[band];
    size_t first = 0;
    while (first < log.size() && log[first].time < from_time) first++;
    constexpr size_t kWindow = 12;
    size_t position = slots.size();
    for (size_t start = 0; first + kWindow <= log.size() && start + kWindow <= slots.size(); start++) {
      bool same = true;
      for (size_t k = 0; k < kWindow && same; k++) {
        same = !slots[start + k].missing && slots[start + k].level == log[first + k].level;
      }
      if (same) {
        position = start;
        break;
      }
    }
    if (position == slots.size()) {
      fail("stream could not be lined up with the stall rule", band, from_time);
      return result;
    }

    // Expected ticks: the stall rule up to a lost stop, then bad samples up to the first pop.
    std::vector<uint64_t> expected_slips;
    uint32_t good = 0;
    size_t tick = first;
    size_t slot = position;
    size_t resume = 0;  // driven sample delivered first after the lost stop
    for (; tick < log.size() && slot < slots.size(); tick++, slot++) {
      const Slot& here = slots[slot];
      const bool stop_starts = here.missing && !slots[slot - 1].missing;
      if (stop_starts) {
        const size_t before = here.write;
        const uint64_t count_32 = seen_cycle(band, before) + 716;
        const bool ends_later = before + 1 >= driven[band].size() || seen_cycle(band, before + 1) > count_32;
        result.tick_offset = static_cast<int64_t>(log[tick].decided) - static_cast<int64_t>(count_32);
        result.move_offset = before + 1 < driven[band].size()
                                 ? static_cast<int64_t>(seen_cycle(band, before + 1)) - static_cast<int64_t>(count_32)
                                 : INT64_MAX;
        if (ends_later && count_32 < log[tick].decided) {
          result.lost++;
          result.lost_time = log[tick].time;
          expected_slips.push_back(log[tick].time);
          resume = before + 1;
          break;
        }
        expected_slips.push_back(log[tick].time);
      }
      if (!(here.level == log[tick].level)) {
        if (result.mismatches == 0 && std::getenv("FE_DEBUG")) {
          for (size_t k = tick > 40 ? tick - 40 : 0; k < tick + 5 && k < log.size(); k++) {
            const Slot& other = slots[slot + k - tick];
            std::printf("  T%llu got %d %d %d exp %d %d %d write %zu\n", static_cast<unsigned long long>(log[k].time),
                        log[k].level.i, log[k].level.q, log[k].level.bad, other.level.i, other.level.q,
                        other.level.bad, other.write);
          }
        }
        if (result.mismatches == 0) fail("delivered sample differs from the stall rule", band, log[tick].time);
        result.mismatches++;
      }
      if (here.missing) {
        result.missing++;
      } else if (tick > first) {
        good++;
      }
    }

    result.next_time = tick < log.size() ? log[tick].time : 0;
    // The slips of a clock that stops for good after the last driven sample are left to the caller.
    const uint64_t to_time = dead_end && result.next_time != 0 ? result.next_time : UINT64_MAX;
    uint32_t discarded = 0;
    if (result.lost > 0 && resume < driven[band].size()) {
      const uint64_t decided = log[tick].decided;
      check(log[tick].level.bad && !log[tick].from_fifo, "lost stop delivered a sample", band, log[tick].time);
      uint64_t prime_from = decided + 1;
      if (seen_cycle(band, resume) <= decided) {
        // Discards from the cycle after the tick, counted against the fill as the core sees it.
        result.flushed = true;
        size_t next = resume;
        for (uint64_t cycle_now = decided + 1;; cycle_now++) {
          size_t seen = next;
          while (seen < driven[band].size() && seen_cycle(band, seen) <= cycle_now) seen++;
          if (seen == next) {
            prime_from = cycle_now + 1;
            break;
          }
          if ((cycle_now - decided) % kFrame != 0) {
            next++;
            discarded++;
          }
        }
        resume = next;
      }
      if (resume + 7 >= driven[band].size()) {
        fail("too few samples after the lost stop", band, resume);
        return result;
      }
      const uint64_t primed = std::max(prime_from, seen_cycle(band, resume + 7)) + 1;
      result.resume_write = resume;
      for (tick++; tick < log.size() && log[tick].decided < primed; tick++) {
        check(log[tick].level.bad && !log[tick].from_fifo, "sample before the band primed again", band,
              log[tick].time);
        result.unprimed++;
      }
      for (size_t write = resume; tick < log.size() && write < driven[band].size(); tick++, write++) {
        if (!(expect_level(driven[band][write], band) == log[tick].level)) {
          if (result.mismatches == 0) fail("sample after priming again", band, log[tick].time);
          result.mismatches++;
        }
        good++;
      }
    }
    const size_t last = std::min(tick, log.size()) - 1;
    result.discarded = discarded;
    check(log[last].samples - log[first].samples == good + discarded, "SAMPLES against the lost stop",
          log[last].samples - log[first].samples, good + discarded);

    std::vector<uint64_t> seen_slips;
    for (uint64_t time : slip_frames[band]) {
      if (time >= from_time && time < to_time) seen_slips.push_back(time);
    }
    check(seen_slips == expected_slips, "slip frames against the lost stop", seen_slips.size(),
          expected_slips.size());
    int slip_events = 0;
    for (const Event& event : events) {
      if (event.code != kEvFeSlip || static_cast<int>(event.args[0]) != band || event.sample < from_time ||
          event.sample >= to_time) continue;
      bool listed = false;
      for (uint64_t time : expected_slips) listed = listed || time == event.sample;
      check(listed && event.args[1] == 0, "stall or lost stop slip event", event.sample, event.args[1]);
      slip_events++;
    }
    result.slips = slip_events;
    check(slip_events == static_cast<int>(expected_slips.size()), "slip events against the lost stop",
          slip_events, expected_slips.size());
    return result;
  }

  // Sample times between a driven sample's edge and its tick, from a run of delivered samples
  // lined up with the driven stream.
  bool latency(int band, size_t delivered_index, double& value) {
    const std::vector<Delivered>& got = fifo_samples[band];
    constexpr size_t kWindow = 12;
    if (delivered_index + kWindow > got.size()) return false;
    for (size_t start = 0; start + kWindow <= driven[band].size(); start++) {
      bool same = true;
      for (size_t k = 0; k < kWindow && same; k++) {
        same = expect_level(driven[band][start + k], band) == got[delivered_index + k].level;
      }
      if (!same) continue;
      value = static_cast<double>(got[delivered_index].time) -
              static_cast<double>(edge_times[band][start]) / static_cast<double>(kSamplePeriod);
      return true;
    }
    return false;
  }

  // Every slip event names a frame in which the band's slip flag was high.
  void check_slip_events() {
    for (const Event& event : events) {
      if (event.code != kEvFeSlip) continue;
      const int band = event.args[0];
      bool found = false;
      for (uint64_t time : slip_frames[band]) found = found || time == event.sample;
      check(found, "slip event sample is not a slip frame", band, event.sample);
    }
  }

 private:
  // SNAPSHOT MODEL
  void model_snapshot_decision() {
    const uint64_t next_time = dut_->o_time + 1;
    if (next_time < snap_epoch) return;
    const uint64_t offset = next_time - snap_epoch;
    const bool is_snap = snap_period == 0 ? offset == 0 : offset % snap_period == 0;
    if (!is_snap) return;
    const uint32_t number = snap_period == 0 ? 0 : static_cast<uint32_t>(offset / snap_period);
    // One half collects while the other drains. A snapshot is dropped only
    // when both halves still owe records at the last cycle of the frame.
    if (snap_expect.size() >= kSnapHalves) {
      snap_dropped++;
      snap_drop_times.push_back(next_time);
      collecting_ = nullptr;
      return;
    }
    if (!snap_expect.empty()) snap_overlaps++;
    snap_expect.push_back(SnapExpect{number, next_time, std::vector<SnapEntry>(CHANNELS), 0});
    collecting_ = &snap_expect.back();
    snap_kept++;
  }

  void lane_writes(unsigned frame) {
    unsigned valid = 0;
    unsigned channels = 0;
    unsigned states = 0;
    unsigned flags = 0;
    uint64_t values = 0;
    if (snap_frame_ && collecting_ != nullptr) {
      for (int lane = 0; lane < static_cast<int>(lane_plan_.size()); lane++) {
        auto& plan = lane_plan_[lane];
        if (static_cast<int>(frame) + 1 < plan.second || plan.first >= kLaneChannels) continue;
        // A lane may leave cycles out, as long as it finishes inside the frame.
        const int spare = (kFrame - 1 - static_cast<int>(frame)) - (kLaneChannels - plan.first);
        if (spare > 0 && uniform() < 0.2) continue;
        const int channel = lane * kLaneChannels + plan.first;
        // A lane may also leave a channel out altogether.
        if (uniform() < snap_skip_rate) {
          plan.first++;
          snap_skipped++;
          continue;
        }
        SnapEntry entry;
        entry.written = true;
        entry.state = rng_() % 7;
        if (uniform() < 0.5) entry.state = kStateTrack;
        entry.flags = rng_() & 0x1f;
        if (uniform() < 0.5) entry.flags &= 0x3;
        entry.value = rng_();
        collecting_->entries[channel] = entry;
        valid |= 1u << lane;
        channels |= static_cast<unsigned>(channel) << (5 * lane);
        states |= entry.state << (3 * lane);
        flags |= entry.flags << (5 * lane);
        values |= static_cast<uint64_t>(entry.value) << (32 * lane);
        plan.first++;
      }
    }
    dut_->i_snap_wr_valid = valid;
    dut_->i_snap_channel = channels;
    dut_->i_snap_state = states;
    dut_->i_snap_flags = flags;
    dut_->i_snap_value = values;
  }

  void take_record() {
    std::vector<uint64_t> beats(8);
    for (int beat = 0; beat < 8; beat++) {
      beats[beat] = (static_cast<uint64_t>(dut_->o_meas[2 * beat + 1]) << 32) |
                    dut_->o_meas[2 * beat];
    }
    if (snap_expect.empty()) {
      fail("measurement record without a snapshot");
      return;
    }
    SnapExpect& snap = snap_expect.front();
    const int channel = snap.next_channel;
    const SnapEntry& entry = snap.entries[channel];
    record_numbers.push_back(snap.number);
    uint64_t beat0 = 0x01 | (static_cast<uint64_t>(channel) << 8) |
                     (static_cast<uint64_t>(snap.number) << 32);
    uint64_t beat2 = 0;
    uint64_t beat3 = 0;
    uint64_t beat4 = 0;
    // A channel left out by its lane, or an IDLE one, gives the header only.
    if (entry.written && entry.state != kStateIdle) {
      const uint32_t value = entry.value;
      const bool valid =
          entry.state == kStateTrack && !(entry.flags & 0x4) && !(entry.flags & 0x10);
      beat0 |= (static_cast<uint64_t>(entry.state) << 16) |
               (static_cast<uint64_t>(valid) << 24) |
               (static_cast<uint64_t>((entry.flags >> 3) & 1) << 25) |
               (static_cast<uint64_t>((entry.flags >> 1) & 1) << 26) |
               (static_cast<uint64_t>(entry.flags & 1) << 27);
      beat2 = (value >> 16) | (static_cast<uint64_t>((value >> 16) & 0x3fff) << 16) |
              (static_cast<uint64_t>((value ^ 0x5a5a) & 0xffff) << 32);
      beat3 = (value & 0xffff) | (static_cast<uint64_t>(value ^ 0xdead0000u) << 16);
      beat4 = static_cast<uint64_t>(value + 7) | (static_cast<uint64_t>(~value) << 32);
    } else {
      snap_header_only++;
    }
    check(beats[0] == beat0, "record beat 0", beats[0], beat0);
    check(beats[1] == snap.time, "record beat 1 (sample)", beats[1], snap.time);
    check(beats[2] == beat2, "record beat 2 (code phase)", beats[2], beat2);
    check(beats[3] == beat3, "record beat 3 (carrier phase)", beats[3], beat3);
    check(beats[4] == beat4, "record beat 4 (rates)", beats[4], beat4);
    check(beats[5] == 0 && beats[6] == 0 && beats[7] == 0, "record beats 5-7 not zero");
    snap_checked++;
    if (++snap.next_channel == CHANNELS) {
      if (collecting_ == &snap) collecting_ = nullptr;
      snap_expect.pop_front();
    }
  }
};

}  // namespace

// SCENARIOS
namespace {

using Scenario = int (*)(uint32_t seed);

// CONDITIONING REFERENCE
// Windows, hand-over and blanking as the front-end notes state them: a setting written while T
// is current applies from sample T + 1.
struct HistResult {
  std::vector<Capture> loaded;
  std::map<uint64_t, uint32_t> missed;  // after the window ending at this sample
  int windows = 0;
};

HistResult model_histogram(const Bench& bench, int band, const std::map<uint64_t, Level>& raw) {
  HistResult result;
  std::vector<const Setting*> restarts;
  std::vector<uint64_t> releases;
  for (const Setting& setting : bench.settings_applied) {
    if (setting.band != band) continue;
    if (setting.kind == kHistLen) restarts.push_back(&setting);
    if (setting.kind == kRelease) releases.push_back(setting.stamp);
  }
  if (raw.empty()) return result;
  const uint64_t last = raw.rbegin()->first;
  bool ready = false;
  size_t next_release = 0;
  for (size_t r = 0; r < restarts.size(); r++) {
    const uint64_t length = restarts[r]->value;
    const uint64_t first = restarts[r]->stamp + 1;
    const uint64_t stop = r + 1 < restarts.size() ? restarts[r + 1]->stamp + 1 : last + 1;
    uint32_t missed = 0;
    result.missed[first] = 0;
    if (length == 0) continue;
    for (uint64_t start = first; start + length <= stop; start += length) {
      const uint64_t end = start + length - 1;
      while (next_release < releases.size() && releases[next_release] < end) {
        ready = false;
        next_release++;
      }
      std::vector<uint32_t> bins(kHistBins, 0);
      for (uint64_t time = start; time <= end; time++) {
        const auto found = raw.find(time);
        if (found == raw.end() || found->second.bad) continue;
        const Level& level = found->second;
        bins[(level.i + kLevels - 1) / 2]++;
        bins[kLevels + (level.q + kLevels - 1) / 2]++;
        if (std::abs(level.i) == kLevels - 1 || std::abs(level.q) == kLevels - 1) bins[2 * kLevels]++;
      }
      result.windows++;
      if (!ready) {
        result.loaded.push_back(Capture{start, bins});
        ready = true;
      } else {
        missed = (missed + 1) & 0xff;
      }
      result.missed[end] = missed;
    }
  }
  return result;
}

void check_histogram(Bench& bench, int band, const std::map<uint64_t, Level>& raw, int min_loads) {
  const HistResult model = model_histogram(bench, band, raw);
  const std::vector<Capture>& got = bench.captures[band];
  bench.check(static_cast<int>(model.loaded.size()) >= min_loads, "too few windows loaded", band,
              model.loaded.size());
  bench.check(got.size() == model.loaded.size(), "number of held sets", got.size(), model.loaded.size());
  for (size_t k = 0; k < got.size() && k < model.loaded.size(); k++) {
    bench.check(got[k].start == model.loaded[k].start, "window start", got[k].start,
                model.loaded[k].start);
    for (int bin = 0; bin < kHistBins; bin++) {
      bench.check(got[k].bins[bin] == model.loaded[k].bins[bin], "histogram bin", bin,
                  got[k].bins[bin]);
    }
  }
  // MISSED at every tick counts the windows ended up to that sample.
  for (const Tick& tick : bench.tick_log[band]) {
    auto found = model.missed.upper_bound(tick.time);
    if (found == model.missed.begin()) continue;
    --found;
    bench.check(tick.missed == found->second, "MISSED at a tick", tick.time, tick.missed);
  }
}

struct BlankResult {
  int mismatches = 0;
  uint64_t blanked = 0;
  int pulses = 0;
  int across = 0;  // blanking that runs over a window start
};

BlankResult check_blanking(Bench& bench, int band, const std::map<uint64_t, Level>& raw,
                           uint64_t window_first, uint64_t window_length) {
  BlankResult result;
  std::vector<const Setting*> changes;
  for (const Setting& setting : bench.settings_applied) {
    if (setting.band == band && setting.kind == kBlank) changes.push_back(&setting);
  }
  size_t next = 0;
  Setting current;
  uint32_t tail = 0;
  bool previous_blanked = false;
  for (const Tick& tick : bench.tick_log[band]) {
    while (next < changes.size() && changes[next]->stamp < tick.time) current = *changes[next++];
    const Level level = raw.at(tick.time);
    const int magnitude = std::max(std::abs(level.i), std::abs(level.q));
    const bool pulse = current.enable && !level.bad && magnitude >= current.level;
    const bool blank = pulse || (current.enable && !level.bad && tail > 0);
    Level expected = level;
    if (blank) expected = Level{0, 0, false};
    if (!current.enable) {
      tail = 0;
    } else if (pulse) {
      tail = current.value;
      result.pulses++;
    } else if (tail > 0) {
      tail--;
    }
    if (blank) result.blanked++;
    if (blank && previous_blanked && window_length > 0 && tick.time > window_first &&
        (tick.time - window_first) % window_length == 0) {
      result.across++;
    }
    previous_blanked = blank;
    if (!(tick.level == expected)) {
      if (result.mismatches == 0) {
        bench.fail("blanked stream differs from the model", tick.time,
                   static_cast<uint64_t>(tick.level.i + 100));
      }
      result.mismatches++;
    }
    bench.check(tick.blanked == static_cast<uint32_t>(result.blanked), "BLANKED count at a tick",
                tick.time, tick.blanked);
  }
  return result;
}

// Brings every domain out of reset and enables the bands.
void start(Bench& bench, int enable, int format) {
  bench.core_rst = true;
  bench.fe_rst[0] = true;
  bench.fe_rst[1] = true;
  bench.run_cycles(3 * kFrame);
  bench.fe_rst[0] = false;
  bench.fe_rst[1] = false;
  bench.run_cycles(2 * kFrame);
  bench.enable = enable;
  bench.format = format;
  bench.core_reset_pulse(0);
}

int finish(Bench& bench) { return bench.failures; }

int clean_stream(uint32_t seed, int format) {
  Bench bench("stream format " + std::to_string(format), seed);
  start(bench, 3, format);
  bench.run_samples(3000);
  for (int band = 0; band < kBands; band++) {
    bench.check(bench.breaks(band) == 0, "stream has a break", band);
    bench.check(bench.fifo_samples[band].size() > 2900, "too few samples delivered", band,
                bench.fifo_samples[band].size());
    bench.check(bench.slip_count(band) == 0, "slip in a clean stream", band);
    bench.check_counts(band);
  }
  bench.check(bench.events.empty(), "event in a clean stream", bench.events.size());
  bench.check(!bench.saw_down[0] && !bench.saw_down[1], "band down after the core reset");
  return finish(bench);
}

int stream_mixed(uint32_t seed) { return clean_stream(seed, 1); }
int stream_sign_magnitude(uint32_t seed) { return clean_stream(seed, 3); }
int stream_offset_binary(uint32_t seed) { return clean_stream(seed, 0); }

// Runs until the core sees a write of band 0 into an empty FIFO, and returns the frame cycle of
// that move, or -1 when none comes within `limit` cycles.
int wait_for_lone_write(Bench& bench, uint64_t limit) {
  unsigned last = bench.fill(0);
  for (uint64_t k = 0; k < limit; k++) {
    bench.run_cycles(1);
    const unsigned now = bench.fill(0);
    if (last == 0 && now == 1) return static_cast<int>(bench.frame_cycle());
    last = now;
  }
  return -1;
}

// A slow clock drains the FIFO until a write arrives into it empty, and 22 cycles a sample then keep
// one entry after each write. The writes are moved until the core sees one `lead` cycles before a
// tick, and the clock stops after it. The next tick pops that entry, and the one after finds the
// FIFO empty `lead` + 22 cycles after the last move. The watch counts the first missing sample in
// cycle 34 after that move, so a lead of 12 or less is an underflow (at 12 the tick meets the count
// in its own cycle and sees the count before it), and a longer one takes its bad sample from the
// count. Either way the stop raises one slip, at the first missing sample.
int stop_at_fill_one(uint32_t seed, int lead) {
  const bool underflows = lead <= 12;
  Bench bench("stop " + std::to_string(lead) + " cycles before a tick at a fill of one", seed);
  bench.gap_rate = 0.0;
  start(bench, 3, 2);
  bench.run_samples(400);
  const uint64_t from_time = bench.now_time() - 40;
  bench.set_period(0, 26 * kCorePeriod);
  int frame = wait_for_lone_write(bench, 400 * kFrame);
  // The new period starts one edge later.
  bench.set_period(0, kSamplePeriod);
  frame = wait_for_lone_write(bench, 2 * kFrame);
  frame = wait_for_lone_write(bench, 2 * kFrame);
  const int target = kFrame - 1 - lead;
  bench.check(frame >= 0, "no write into an empty FIFO");
  if (frame >= 0) bench.shift_clock(0, target - frame);
  frame = wait_for_lone_write(bench, 2 * kFrame);
  bench.check(frame == target, "lone write at the chosen frame cycle", frame, target);
  bench.stop_clock(0);
  bench.check(bench.slip_count(0) == 0, "slip while the slow clock drained the FIFO", bench.slip_count(0));
  const size_t last_before_stop = bench.driven[0].size() - 1;
  bench.run_samples(40);
  bench.check(bench.primed_now[0] != underflows, underflows ? "band still primed after the underflow"
                                                             : "band unprimed by a counted stop");
  bench.set_period(0, kSamplePeriod);
  bench.start_clock(0);
  bench.run_samples(400);
  bench.check(bench.primed_now[0], "band did not prime again");
  bench.check(bench.slip_count(0) == 1, "one slip for the stop", bench.slip_count(0));
  bench.check(bench.slip_count(1) == 0, "other band slipped", bench.slip_count(1));
  bench.check(bench.count_events(kEvFeSlip, 0, 0) == 1, "underflow or stall slip event");
  bench.check(bench.slip_frames[0].size() == 1, "slip flag frames", bench.slip_frames[0].size());
  bench.check_slip_events();
  bench.check(bench.breaks(1) == 0, "other band has a break");
  bench.check_counts(1);

  // Every sample written before the stop is delivered first, and the slip is the tick right
  // after the last of them.
  uint64_t last_time = 0;
  const bool found = bench.delivered_time(0, last_before_stop, last_time);
  bench.check(found, "last sample before the stop not delivered", last_before_stop);
  if (found && !bench.slip_frames[0].empty()) {
    bench.check(bench.slip_frames[0][0] == last_time + 1, "slip frame at the first missing sample",
                bench.slip_frames[0][0], last_time + 1);
  }
  if (underflows) {
    // A stopped clock writes nothing, so nothing is lost, and the band comes back 8 entries deep.
    bench.check(bench.breaks(0) == 0, "stream has a break");
    bench.check_counts(0);
    const unsigned after = bench.peak_fill(0);
    bench.check(after >= 8 && after <= 9, "fill after priming again", after);
  } else {
    const StallResult result = bench.check_stall_stream(0, from_time);
    bench.check(result.stalls == 1 && result.missing >= 39 && result.missing <= 41, "stop counted",
                result.stalls, result.missing);
    bench.check(result.unprimed == 0, "band left primed", result.unprimed);
  }
  return finish(bench);
}

int underflow(uint32_t seed) { return stop_at_fill_one(seed, 5 + static_cast<int>(seed % 7)); }
int stop_fill_one_counted(uint32_t seed) { return stop_at_fill_one(seed, 14 + static_cast<int>(seed % 7)); }
int stop_tie_underflow(uint32_t seed) { return stop_at_fill_one(seed, 12); }
int stop_tie_counted(uint32_t seed) { return stop_at_fill_one(seed, 13); }

int overflow(uint32_t seed) {
  Bench bench("overflow", seed);
  start(bench, 3, 1);
  bench.run_samples(300);
  bench.set_period(1, kSamplePeriod - 4 * kCorePeriod);
  bench.run_samples(150);
  bench.set_period(1, kSamplePeriod);
  bench.run_samples(300);
  const int slips = bench.count_events(kEvFeSlip, 1, 1);

  bench.check(slips >= 1, "no overflow slip", slips);
  bench.check(bench.count_events(kEvFeSlip, 1, 0) == 0, "underflow during overflow test");
  bench.check(static_cast<int>(bench.slip_count(1)) == slips, "slip count against events",
              bench.slip_count(1), slips);
  // Each overflow loses the incoming sample and, at the tick, the oldest
  // entries above the priming level, so it can leave two breaks.
  const int breaks = bench.breaks(1);
  bench.check(breaks >= slips && breaks <= 2 * slips, "breaks against overflow slips", breaks, slips);
  bench.check(bench.breaks(0) == 0, "other band has a break");
  bench.check(bench.slip_count(0) == 0, "other band slipped");
  bench.check(bench.primed_now[1], "band not primed after the overflow");
  bench.check_slip_events();
  return finish(bench);
}

// With the event output stalled, each source keeps its first event and a
// further one from the same source is dropped and counted.
int event_hold(uint32_t seed) {
  Bench bench("event hold", seed);
  start(bench, 3, 0);
  bench.run_samples(300);
  bench.event_ready_rate = 0.0;
  for (int round = 0; round < 3; round++) {
    bench.stop_clock(0);
    if (round == 0) bench.stop_clock(1);
    bench.run_samples(40);
    bench.start_clock(0);
    if (round == 0) bench.start_clock(1);
    bench.run_samples(300);
  }
  bench.check(bench.events.empty(), "event taken while the output was stalled");
  bench.check(bench.slip_count(0) == 3 && bench.slip_count(1) == 1, "slip counts",
              bench.slip_count(0), bench.slip_count(1));
  bench.event_ready_rate = 1.0;
  bench.run_cycles(50);
  bench.check(bench.events.size() == 3, "events after the stall", bench.events.size());
  bench.check(bench.count_events(kEvFeSlip, 0, 0) == 2, "first-band events kept");
  bench.check(bench.count_events(kEvFeSlip, 1, 0) == 1, "second-band event kept");
  if (bench.events.size() == 3) {
    bench.check(bench.events[0].args[0] == 0 && bench.events[0].args[3] == 0,
                "event held in the output", bench.events[0].args[3]);
    bench.check(bench.events[1].args[0] == 0 && bench.events[1].args[3] == 1,
                "second event and its drop count", bench.events[1].args[3]);
    bench.check(bench.events[2].args[0] == 1 && bench.events[2].args[3] == 1,
                "third event and its drop count", bench.events[2].args[3]);
    bench.check(bench.events[1].sample < bench.slip_frames[0].back(),
                "kept event is not the first one", bench.events[1].sample);
  }
  bench.check_slip_events();
  return finish(bench);
}

int fe_reset(uint32_t seed) {
  Bench bench("front-end reset", seed);
  start(bench, 3, 0);
  bench.run_samples(300);
  bench.saw_down[0] = false;
  bench.saw_down[1] = false;
  bench.fe_rst[0] = true;
  bench.run_cycles(3 * kFrame + seed % kFrame);
  bench.fe_rst[0] = false;
  bench.run_samples(400);
  bench.check(bench.saw_down[0], "band never reported down");
  bench.check(!bench.saw_down[1], "other band reported down");
  bench.check(bench.count_events(kEvFeDown, 0) == 1, "down event", bench.count_events(kEvFeDown, 0));
  bench.check(bench.count_events(kEvFeDown, 1) == 0, "down event for the other band");
  bench.check(bench.breaks(0) == 1, "stream after the band reset");
  bench.check(bench.breaks(1) == 0, "other band has a break");
  bench.check(bench.slip_count(0) == 0 && bench.slip_count(1) == 0, "slip on a band reset");
  bench.check(bench.primed_now[0], "band not primed after its reset");
  bench.check_counts(1);
  return finish(bench);
}

int core_reset(uint32_t seed) {
  Bench bench("core reset", seed);
  start(bench, 3, 2);
  bench.run_samples(300);
  bench.core_reset_pulse(1 + seed % 5);
  bench.run_samples(300);
  bench.core_reset_pulse(40 + seed % 300);
  bench.run_samples(300);
  for (int band = 0; band < kBands; band++) {
    const int breaks = bench.breaks(band);
    bench.check(breaks == 2, "breaks across two core resets", band, breaks);
    bench.check(bench.slip_count(band) == 0, "slip after a core reset", band);
    bench.check(bench.primed_now[band], "band not primed after the core reset", band);
    bench.check_counts(band);
  }
  bench.check(bench.count_events(kEvFeDown) == 0, "down event on a core reset");
  bench.check(!bench.saw_down[0] && !bench.saw_down[1], "band down after a core reset");
  return finish(bench);
}

int enable_late(uint32_t seed) {
  Bench bench("late enable", seed);
  start(bench, 1, 0);
  bench.run_samples(200);
  bench.check(bench.fifo_samples[1].empty(), "disabled band delivered samples");
  bench.enable = 3;
  bench.run_samples(300);
  bench.check(bench.primed_now[1], "band not primed after enable");
  bench.check(bench.breaks(1) == 0, "stream after enable");
  bench.enable = 1;
  bench.run_samples(100);
  bench.enable = 3;
  bench.run_samples(300);
  bench.check(bench.breaks(1) == 1, "stream after disable and enable");
  bench.check(bench.breaks(0) == 0, "other band has a break");
  bench.check(bench.slip_count(1) == 0, "slip on enable");
  bench.check(bench.events.empty(), "event on enable");
  return finish(bench);
}

int gaps(uint32_t seed) {
  Bench bench("gaps", seed);
  bench.gap_rate = 0.3;
  start(bench, 3, 1);
  bench.run_samples(1500);
  for (int band = 0; band < kBands; band++) {
    bench.check(bench.breaks(band) == 0, "stream has a break", band);
    bench.check_counts(band);
  }
  return finish(bench);
}

int snapshots(uint32_t seed) {
  Bench bench("snapshots", seed);
  bench.meas_ready_rate = 0.6;
  bench.snap_skip_rate = 0.15;
  start(bench, 3, 0);
  bench.run_samples(20);
  bench.snapshot_config(bench.now_time() + 37, 25);
  bench.run_samples(600);
  bench.check(bench.snap_kept >= 20, "too few snapshots", bench.snap_kept);
  bench.check(bench.snap_dropped == 0, "model dropped a snapshot", bench.snap_dropped);
  bench.check(bench.snap_drops() == 0, "snapshot dropped", bench.snap_drops());
  bench.check(bench.snap_expect.size() <= 1, "snapshots without records", bench.snap_expect.size());
  bench.check(bench.snap_checked >= CHANNELS * (bench.snap_kept - 1), "records missing",
              bench.snap_checked);
  bench.check(bench.snap_skipped > 0, "no channel left out", bench.snap_skipped);
  bench.check(bench.snap_header_only > bench.snap_skipped, "too few header-only records",
              bench.snap_header_only, bench.snap_skipped);
  return finish(bench);
}

int snapshot_drops(uint32_t seed) {
  Bench bench("snapshot drops", seed);
  bench.meas_ready_rate = 0.05;
  start(bench, 3, 0);
  bench.run_samples(10);
  bench.snapshot_config(bench.now_time() + 5, 2);
  bench.run_samples(400);
  bench.check(bench.snap_dropped > 10, "model dropped too few", bench.snap_dropped);
  bench.check(bench.snap_drops() == bench.snap_dropped, "SNAP_DROPS against the model",
              bench.snap_drops(), bench.snap_dropped);
  size_t matched = 0;
  for (const Event& event : bench.events) {
    if (event.code != kEvSnapDrop) continue;
    bool found = false;
    for (uint64_t time : bench.snap_drop_times) found = found || time == event.sample;
    const uint64_t number = (event.sample - bench.snap_epoch) / bench.snap_period;
    bench.check(event.args[0] == number, "drop event snapshot number", event.args[0], number);
    bench.check(found, "drop event at a sample the model kept", event.sample);
    matched++;
  }
  // Drop events may themselves be dropped while one is pending.
  bench.check(matched >= 1 && matched <= bench.snap_drop_times.size(), "drop events", matched);
  bench.check(bench.snap_overlaps > 0, "second half never used", bench.snap_overlaps);
  return finish(bench);
}

// Snapshot 1 arrives while snapshot 0 drains and is kept; snapshot 2 finds
// both halves owing records and is dropped.
int snapshot_overlap(uint32_t seed) {
  Bench bench("snapshot overlap", seed);
  bench.meas_ready_rate = 1.0;
  start(bench, 3, 0);
  bench.run_samples(10);
  const uint32_t period = 3;
  const uint64_t epoch = bench.now_time() + 5;
  bench.snapshot_config(epoch, period);

  // Stall the ring part-way through snapshot 0.
  for (int guard = 0; guard < 400 && bench.snap_checked < 2; guard++) bench.run_cycles(1);
  bench.check(bench.snap_checked == 2, "snapshot 0 did not start draining", bench.snap_checked);
  bench.meas_ready_rate = 0.0;
  while (bench.now_time() < epoch + 2 * period + 1) bench.run_cycles(1);
  bench.check(bench.snap_kept == 2, "snapshots kept before the third", bench.snap_kept);
  bench.check(bench.snap_overlaps == 1, "snapshot 1 not taken during the drain",
              bench.snap_overlaps);
  bench.check(bench.snap_dropped == 1, "snapshot 2 not dropped", bench.snap_dropped);
  if (!bench.snap_drop_times.empty()) {
    bench.check(bench.snap_drop_times[0] == epoch + 2 * period, "first drop sample",
                bench.snap_drop_times[0], epoch + 2 * period);
  }
  bench.check(bench.snap_drops() == 1, "SNAP_DROPS after the third snapshot", bench.snap_drops());

  // Both kept snapshots leave in order, and the schedule then runs free.
  bench.meas_ready_rate = 1.0;
  bench.run_samples(40);
  bench.check(bench.record_numbers.size() >= 2 * CHANNELS, "records of snapshots 0 and 1",
              bench.record_numbers.size());
  for (size_t index = 0; index < bench.record_numbers.size() && index < 2 * CHANNELS; index++) {
    const uint32_t number = index < CHANNELS ? 0 : 1;
    bench.check(bench.record_numbers[index] == number, "record order", index,
                bench.record_numbers[index]);
  }
  if (bench.record_numbers.size() > 2 * CHANNELS) {
    bench.check(bench.record_numbers[2 * CHANNELS] > 2, "snapshot after the drop",
                bench.record_numbers[2 * CHANNELS]);
  }
  bench.check(bench.snap_drops() == bench.snap_dropped, "SNAP_DROPS against the model",
              bench.snap_drops(), bench.snap_dropped);
  int drop_events = 0;
  for (const Event& event : bench.events) {
    if (event.code != kEvSnapDrop) continue;
    if (drop_events == 0) {
      bench.check(event.args[0] == 2 && event.sample == epoch + 2 * period,
                  "first drop event", event.args[0], event.sample);
    }
    drop_events++;
  }
  bench.check(drop_events >= 1, "no drop event");
  bench.check(bench.snap_expect.size() <= 1, "snapshots without records", bench.snap_expect.size());
  return finish(bench);
}


// A window starts exactly at the sample after the HIST_LEN write and the next one N samples later,
// a rewrite in the last frame cycle restarts at once, and a prompt release takes every window.
int hist_windows(uint32_t seed) {
  Bench bench("histogram windows", seed);
  bench.gap_rate = 0.1;
  start(bench, 3, 1);
  bench.run_samples(30);
  for (int band = 0; band < kBands; band++) bench.auto_release[band] = true;
  Setting setting;
  setting.kind = kHistLen;
  for (int band = 0; band < kBands; band++) {
    setting.band = band;
    setting.value = 37 + 4 * band;
    setting.frame = band == 0 ? kFrame - 1 : 0;
    bench.schedule(setting);
  }
  bench.run_settings();
  bench.run_samples(400);
  setting.band = 0;
  setting.value = 1;
  setting.frame = kFrame - 1;
  bench.schedule(setting);
  bench.run_settings();
  bench.run_samples(20);
  setting.value = 50;
  setting.frame = 7;
  bench.schedule(setting);
  bench.run_settings();
  bench.run_samples(300);
  for (int band = 0; band < kBands; band++) {
    std::map<uint64_t, Level> raw;
    bench.check(bench.raw_stream(band, raw), "stream could not be lined up", band);
    bench.check(bench.slip_count(band) == 0, "slip in the histogram run", band);
    check_histogram(bench, band, raw, 10);
    const Setting* first = nullptr;
    for (const Setting& applied : bench.settings_applied) {
      if (first == nullptr && applied.band == band && applied.kind == kHistLen) first = &applied;
    }
    if (first != nullptr && bench.captures[band].size() >= 2) {
      bench.check(bench.captures[band][0].start == first->stamp + 1, "first window start", band,
                  bench.captures[band][0].start);
      bench.check(bench.captures[band][1].start == first->stamp + 1 + first->value,
                  "second window start", band, bench.captures[band][1].start);
    }
  }
  return finish(bench);
}

// The held set stays while READY is high; windows ending then are missed and counted, and a
// release in the last frame cycle before a window end lets that window in.
int hist_double_buffer(uint32_t seed) {
  Bench bench("histogram double buffer", seed);
  bench.gap_rate = 0.05;
  start(bench, 3, 0);
  bench.run_samples(20);
  Setting setting;
  setting.kind = kHistLen;
  setting.band = 1;
  setting.value = 20;
  setting.frame = 3;
  bench.schedule(setting);
  bench.run_settings();
  const uint64_t first = bench.settings_applied.back().stamp + 1;
  bench.run_samples(200);
  bench.check(bench.captures[1].size() == 1, "one held set without a release", bench.captures[1].size());
  // Release in the last frame cycle of the frame before the last sample of window 11.
  Setting release;
  release.band = 1;
  release.kind = kRelease;
  release.frame = kFrame - 1;
  release.not_before = first + 11 * 20 + 18;
  bench.schedule(release);
  bench.run_settings();
  bench.check(bench.settings_applied.back().stamp == release.not_before, "release stamp",
              bench.settings_applied.back().stamp, release.not_before);
  bench.run_samples(60);
  release.frame = 5;
  release.not_before = bench.now_time();
  bench.schedule(release);
  bench.run_settings();
  bench.run_samples(60);
  std::map<uint64_t, Level> raw;
  bench.check(bench.raw_stream(1, raw), "stream could not be lined up");
  check_histogram(bench, 1, raw, 3);
  bench.check(bench.captures[1].size() >= 2 && bench.captures[1][1].start == first + 11 * 20,
              "release in the last frame cycle takes the window ending on that edge",
              bench.captures[1].size() >= 2 ? bench.captures[1][1].start : 0, first + 11 * 20);
  bench.check(bench.stable_checks > 100, "held set watched too little", bench.stable_checks);
  bench.check(bench.captures[0].empty(), "histogram of a band never started");
  return finish(bench);
}

// Pulses at the largest level are zeroed with their tail, inside and across histogram windows,
// while the histogram still counts the raw levels.
int blank_pulses(uint32_t seed) {
  Bench bench("blanking", seed);
  bench.gap_rate = 0.03;
  start(bench, 3, 0);
  bench.run_samples(30);
  bench.weak_stream = true;
  bench.pulse_rate = 0.03;
  const uint32_t length = 64;
  Setting setting;
  for (int band = 0; band < kBands; band++) {
    bench.auto_release[band] = true;
    setting.band = band;
    setting.kind = kHistLen;
    setting.value = length;
    setting.frame = 2;
    bench.schedule(setting);
    setting.kind = kBlank;
    setting.enable = true;
    setting.level = kLevels - 1;
    setting.value = 10 + 3 * band;
    setting.frame = kFrame - 1;
    bench.schedule(setting);
  }
  bench.run_settings();
  bench.run_samples(900);
  // Change the tail in the last frame cycle, then switch blanking off and on again mid-pulse.
  setting.band = 0;
  setting.value = 2;
  bench.schedule(setting);
  bench.run_settings();
  bench.run_samples(300);
  setting.enable = false;
  setting.frame = 11;
  bench.schedule(setting);
  bench.run_settings();
  bench.run_samples(100);
  setting.enable = true;
  setting.value = 12;
  setting.level = kLevels - 3;
  setting.frame = 0;
  bench.schedule(setting);
  bench.run_settings();
  bench.run_samples(300);
  for (int band = 0; band < kBands; band++) {
    std::map<uint64_t, Level> raw;
    bench.check(bench.raw_stream(band, raw), "stream could not be lined up", band);
    bench.check(bench.slip_count(band) == 0, "slip in the blanking run", band);
    uint64_t window_first = 0;
    for (const Setting& applied : bench.settings_applied) {
      if (applied.band == band && applied.kind == kHistLen) window_first = applied.stamp + 1;
    }
    const BlankResult blank = check_blanking(bench, band, raw, window_first, length);
    bench.check(blank.mismatches == 0, "blanked samples differ", band, blank.mismatches);
    bench.check(blank.pulses >= 20, "too few pulses", band, blank.pulses);
    bench.check(blank.across >= 1, "no blanking across a window start", band, blank.across);
    check_histogram(bench, band, raw, 15);
  }
  return finish(bench);
}

// A disabled band whose sample domain is reset is not down. Enabled while its domain is still
// in reset, it goes down once and recovers when the reset ends.
int disabled_band_reset(uint32_t seed) {
  Bench bench("disabled band reset", seed);
  start(bench, 3, 0);
  bench.run_samples(200);
  bench.enable = 1;
  bench.run_samples(20);
  bench.saw_down[0] = false;
  bench.saw_down[1] = false;
  bench.fe_rst[1] = true;
  bench.run_samples(30);
  bench.fe_rst[1] = false;
  bench.run_samples(30);
  bench.check(!bench.saw_down[1], "disabled band reported down");
  bench.check(bench.count_events(kEvFeDown, 1) == 0, "down event for a disabled band");
  bench.enable = 3;
  bench.run_samples(100);
  bench.check(bench.primed_now[1], "band not primed after it was enabled again");
  bench.check(!bench.saw_down[1], "band down after it was enabled again");

  bench.enable = 1;
  bench.run_samples(10);
  bench.fe_rst[1] = true;
  bench.run_samples(10);
  bench.check(!bench.saw_down[1], "disabled band down during its reset");
  bench.enable = 3;
  bench.run_samples(10);
  bench.check(bench.saw_down[1], "band enabled during its reset is not down");
  bench.fe_rst[1] = false;
  bench.run_samples(100);
  bench.check(bench.count_events(kEvFeDown, 1) == 1, "one down event once enabled",
              bench.count_events(kEvFeDown, 1));
  bench.check(bench.primed_now[1], "band not primed after its reset ended");
  bench.check(!bench.saw_down[0] && bench.count_events(kEvFeDown, 0) == 0, "other band down");
  bench.check(bench.breaks(0) == 0, "other band has a break");
  return finish(bench);
}


// STALLS
// Stops of whole sample periods keep the clock's phase and are counted exactly, and the band stays
// primed. A stop longer than the fill takes its last bad samples from the watch's count at the
// empty ticks.
int stall_stops(uint32_t seed, const std::vector<int>& lengths) {
  Bench bench("stall", seed);
  bench.gap_rate = 0.0;
  start(bench, 3, 0);
  bench.run_samples(300);
  // The line-up window of 12 ticks must end before the first stop reaches the output.
  const uint64_t from_time = bench.now_time() - 40;
  int total = 0;
  for (int length : lengths) {
    bench.run_cycles(seed % kFrame);
    bench.delay_clock(0, static_cast<uint64_t>(length) * kSamplePeriod);
    bench.run_samples(length + 60 + seed % 7);
    total += length;
  }
  bench.run_samples(100);
  const StallResult result = bench.check_stall_stream(0, from_time);
  bench.check(result.stalls == static_cast<int>(lengths.size()), "stalls", result.stalls, lengths.size());
  bench.check(result.missing == total, "missing samples", result.missing, total);
  bench.check(bench.slip_count(0) == lengths.size(), "SLIPS", bench.slip_count(0), lengths.size());
  bench.check(result.unprimed == 0, "band left primed in a stop", result.unprimed);
  bench.check(bench.breaks(1) == 0 && bench.slip_count(1) == 0, "other band disturbed");
  bench.check_slip_events();
  return finish(bench);
}

int stall_short(uint32_t seed) { return stall_stops(seed, {1, 2, 7}); }
int stall_long(uint32_t seed) { return stall_stops(seed, {8, 20, 40}); }

// A clock that stops for good leaves the band primed, with one slip at the first missing sample
// and a bad sample at every tick from then on.
int dead_clock(uint32_t seed) {
  Bench bench("dead clock", seed);
  bench.gap_rate = 0.0;
  start(bench, 3, 0);
  bench.run_samples(300);
  bench.run_cycles(seed % kFrame);
  bench.stop_clock(0);
  const size_t last_before_stop = bench.driven[0].size() - 1;
  bench.run_samples(200);
  bench.check(bench.primed_now[0], "band unprimed by a dead clock");
  bench.check(bench.slip_count(0) == 1, "one slip for a dead clock", bench.slip_count(0));
  bench.check(bench.count_events(kEvFeSlip, 0, 0) == 1, "one stall slip event");
  bench.check_slip_events();
  uint64_t last_time = 0;
  const bool found = bench.delivered_time(0, last_before_stop, last_time);
  bench.check(found, "last sample before the stop not delivered", last_before_stop);
  int stray = 0;
  for (const Tick& tick : bench.tick_log[0]) {
    if (tick.time <= last_time) continue;
    if (!tick.level.bad || !tick.primed) stray++;
  }
  bench.check(stray == 0, "good or unprimed sample after a dead clock", stray);
  bench.check(!bench.slip_frames[0].empty() && bench.slip_frames[0][0] == last_time + 1,
              "slip at the first missing sample", last_time + 1);
  bench.check(bench.breaks(1) == 0 && bench.slip_count(1) == 0, "other band disturbed");
  return finish(bench);
}

// Three stops one and two samples apart are all in the FIFO at once.
int stall_close(uint32_t seed) {
  Bench bench("close stalls", seed);
  bench.gap_rate = 0.0;
  start(bench, 3, 1);
  bench.run_samples(300);
  // The line-up window of 12 ticks must end before the first stop reaches the output.
  const uint64_t from_time = bench.now_time() - 40;
  bench.delay_clock(0, kSamplePeriod);
  bench.run_edges(0, 3);
  bench.delay_clock(0, 2 * kSamplePeriod);
  bench.run_edges(0, 2);
  bench.delay_clock(0, kSamplePeriod);
  bench.run_samples(100);
  const StallResult result = bench.check_stall_stream(0, from_time);
  bench.check(result.stalls == 3 && result.missing == 4, "close stalls", result.stalls, result.missing);
  bench.check(result.unprimed == 0, "band left primed", result.unprimed);
  return finish(bench);
}

// Stops that end off the clock's phase are rounded to whole samples at one and a half periods.
int stall_fraction(uint32_t seed) {
  Bench bench("stall fraction", seed);
  bench.gap_rate = 0.0;
  start(bench, 3, 0);
  bench.run_samples(300);
  // The line-up window of 12 ticks must end before the first stop reaches the output.
  const uint64_t from_time = bench.now_time() - 40;
  // Pauses of about 1.3, 2.05 and 2.75 sample periods from one write to the next
  const uint64_t delays[] = {kSamplePeriod * 3 / 10, kSamplePeriod + kCorePeriod, kSamplePeriod * 7 / 4};
  for (uint64_t delay : delays) {
    // Whole core half periods keep the sample edges off the core edges.
    bench.delay_clock(0, delay / kCoreHalf * kCoreHalf);
    bench.run_samples(80);
  }
  const StallResult result = bench.check_stall_stream(0, from_time);
  bench.check(result.stalls == 2 && result.missing == 3, "rounded stalls", result.stalls, result.missing);
  return finish(bench);
}

// At 21 core cycles a sample the FIFO fills and drops samples. Those are overflow slips only, and
// no bad sample is put in the stream.
int overrun_21(uint32_t seed) {
  Bench bench("overrun at 21", seed);
  bench.gap_rate = 0.0;
  start(bench, 3, 0);
  bench.run_samples(300);
  // The line-up window of 12 ticks must end before the first stop reaches the output.
  const uint64_t from_time = bench.now_time() - 40;
  bench.set_period(1, 21 * kCorePeriod);
  bench.run_samples(700);
  bench.set_period(1, kSamplePeriod);
  bench.run_samples(300);
  const int overflows = bench.count_events(kEvFeSlip, 1, 1);
  bench.check(overflows >= 2, "overflow slips at 21 cycles", overflows);
  bench.check(bench.count_events(kEvFeSlip, 1, 0) == 0, "underflow or stall slip at 21 cycles");
  bench.check(static_cast<int>(bench.slip_count(1)) == overflows, "SLIPS against overflow events",
              bench.slip_count(1), overflows);
  int stray = 0;
  for (const Tick& tick : bench.tick_log[1]) {
    if (tick.time < from_time || !tick.level.bad) continue;
    bool slip = false;
    for (uint64_t time : bench.slip_frames[1]) slip = slip || time == tick.time;
    if (!slip) stray++;
  }
  bench.check(stray == 0, "bad samples outside overflow slips", stray);
  const int breaks = bench.breaks(1);
  bench.check(breaks >= overflows && breaks <= 2 * overflows, "breaks against overflow slips", breaks, overflows);
  bench.check(bench.primed_now[1], "band not primed after the overrun");
  bench.check(bench.breaks(0) == 0 && bench.slip_count(0) == 0, "other band disturbed");
  bench.check_slip_events();
  return finish(bench);
}

void check_down_time(Bench& bench, int band);

// A reset of a running sample domain in mid-stream is a band down, not a stall, and the band
// returns with the latency it primed to before.
int sample_reset_stream(uint32_t seed) {
  Bench bench("sample-domain reset", seed);
  bench.gap_rate = 0.0;
  start(bench, 3, 0);
  bench.run_samples(300);
  const size_t before = bench.fifo_samples[0].size() - 20;
  bench.run_cycles(seed % kFrame);
  bench.fe_rst[0] = true;
  bench.run_samples(1000);
  bench.fe_rst[0] = false;
  bench.run_samples(300);
  bench.check(bench.slip_count(0) == 0 && bench.count_events(kEvFeSlip, 0) == 0, "slip on a band reset");
  bench.check(bench.count_events(kEvFeDown, 0) == 1, "down event", bench.count_events(kEvFeDown, 0));
  bench.check(bench.breaks(0) == 1, "stream after the band reset");
  check_down_time(bench, 0);
  double early = 0.0;
  double late = 0.0;
  const bool found = bench.latency(0, before, early) && bench.latency(0, bench.fifo_samples[0].size() - 30, late);
  bench.check(found, "latency not found");
  if (found) {
    bench.check(late - early < 1.5 && early - late < 1.5, "latency after the band reset",
                static_cast<uint64_t>(late * 100), static_cast<uint64_t>(early * 100));
  }
  bench.check(bench.breaks(1) == 0 && bench.slip_count(1) == 0, "other band disturbed");
  return finish(bench);
}

// Enabling a band at any frame cycle raises no slip.
int enable_no_slip(uint32_t seed) {
  Bench bench("enable without slip", seed);
  bench.gap_rate = 0.0;
  start(bench, 1, 0);
  bench.run_samples(50);
  for (int round = 0; round < 6; round++) {
    bench.run_cycles((seed + 5 * round) % kFrame);
    bench.enable = 3;
    bench.run_samples(60 + round);
    bench.enable = 1;
    bench.run_samples(20);
  }
  bench.check(bench.slip_count(1) == 0, "slip on enable", bench.slip_count(1));
  bench.check(bench.events.empty(), "event on enable", bench.events.size());
  bench.check(bench.slip_frames[1].empty(), "slip flag on enable", bench.slip_frames[1].size());
  bench.check(bench.breaks(0) == 0, "other band has a break");
  return finish(bench);
}

// A stop while the band primes is no stall, because the watch arms only once the band is primed.
int stop_while_priming(uint32_t seed) {
  Bench bench("stop while priming", seed);
  bench.gap_rate = 0.0;
  start(bench, 1, 0);
  bench.run_samples(50);
  bench.run_cycles(seed % kFrame);
  bench.enable = 3;
  bench.run_samples(5);
  bench.delay_clock(1, 3 * kSamplePeriod);
  bench.run_samples(200);
  bench.check(bench.slip_count(1) == 0 && bench.slip_frames[1].empty(), "slip for a stop while priming");
  bench.check(bench.events.empty(), "event for a stop while priming", bench.events.size());
  bench.check(bench.breaks(1) == 0, "stream after a stop while priming");
  int bad = 0;
  for (const Delivered& delivered : bench.fifo_samples[1]) bad += delivered.level.bad ? 1 : 0;
  bench.check(bad == 0, "bad sample put in while priming", bad);
  bench.check(bench.primed_now[1], "band not primed");
  return finish(bench);
}

// Runs the band at 21 core cycles a sample until its fill reaches `target`, then at 22 again, so
// the fill stays above the priming level.
unsigned fill_to(Bench& bench, int band, unsigned target) {
  bench.set_period(band, 21 * kCorePeriod);
  for (int guard = 0; bench.peak_fill(band) < target && guard < 600; guard++) {
  }
  bench.set_period(band, kSamplePeriod);
  bench.run_samples(40);
  return bench.peak_fill(band);
}

// A stop after the clock has run fast. Every stop is filled in at the true T of its missing samples
// whatever the fill, and the fill comes back to its value before the stop. A stop longer than the
// fill takes the bad samples that the FIFO cannot cover from the watch's count.
int stall_after_fast(uint32_t seed, int length) {
  Bench bench("stall after a fast clock", seed);
  bench.gap_rate = 0.0;
  start(bench, 3, 0);
  bench.run_samples(300);
  // The line-up window of 12 ticks must end before the first stop reaches the output.
  const uint64_t from_time = bench.now_time() - 40;
  const unsigned before = fill_to(bench, 0, 12);
  bench.check(before >= 12 && before <= 13, "fill before the stop", before);
  bench.check(bench.slip_count(0) == 0, "slip while the clock ran fast", bench.slip_count(0));
  bench.run_cycles(seed % kFrame);
  const size_t last_before_stop = bench.driven[0].size() - 1;
  double early = 0.0;
  const bool found_early = bench.latency(0, bench.fifo_samples[0].size() - 12, early);
  bench.delay_clock(0, static_cast<uint64_t>(length) * kSamplePeriod);
  bench.run_samples(length + 100);
  const unsigned after = bench.peak_fill(0);
  bench.check(bench.slip_count(0) == 1, "one slip for the stop", bench.slip_count(0));
  bench.check(bench.count_events(kEvFeSlip, 0, 0) == 1, "one stall slip event");
  bench.check(bench.count_events(kEvFeSlip, 0, 1) == 0, "overflow slip for a stop");
  bench.check_slip_events();
  const StallResult result = bench.check_stall_stream(0, from_time);
  bench.check(result.stalls == 1 && result.missing == length, "stop filled in above the priming level",
              result.stalls, result.missing);
  bench.check(result.unprimed == 0, "band left primed", result.unprimed);
  bench.check(after == before, "fill after the stop", after, before);
  uint64_t last_time = 0;
  const bool found = bench.delivered_time(0, last_before_stop, last_time);
  bench.check(found && !bench.slip_frames[0].empty() && bench.slip_frames[0][0] == last_time + 1,
              "slip at the first missing sample", last_time + 1);
  // The latency of the driven samples is the same after the stop as before it.
  double late = 0.0;
  const bool found_late = bench.latency(0, bench.fifo_samples[0].size() - 30, late);
  bench.check(found_early && found_late, "latency not found");
  bench.check(late - early < 0.5 && early - late < 0.5, "later samples at their true T",
              static_cast<uint64_t>(late * 100), static_cast<uint64_t>(early * 100));
  bench.check(bench.breaks(1) == 0 && bench.slip_count(1) == 0, "other band disturbed");
  return finish(bench);
}

int stall_fast_1(uint32_t seed) { return stall_after_fast(seed, 1); }
int stall_fast_8(uint32_t seed) { return stall_after_fast(seed, 8); }
int stall_fast_20(uint32_t seed) { return stall_after_fast(seed, 20); }
int stall_fast_40(uint32_t seed) { return stall_after_fast(seed, 40); }

// A stop of 8 whole periods at the priming fill ends just as the FIFO runs empty, so depending on
// the clock's phase the first sample after it is seen just before or just after the tick of the
// first missing sample. Every phase of the frame gives one slip and the same stream.
int stall_eight_phases(uint32_t seed) {
  int failures = 0;
  for (int step = 0; step < kFrame; step++) {
    Bench bench("stop of 8 at phase " + std::to_string(step), seed + static_cast<uint32_t>(step));
    bench.set_phase(0, static_cast<uint64_t>(step) * kCorePeriod + 5 + (seed & 1) * kCoreHalf);
    bench.gap_rate = 0.0;
    start(bench, 1, 0);
    bench.run_samples(200);
    const uint64_t from_time = bench.now_time() - 40;
    bench.delay_clock(0, 8 * kSamplePeriod);
    bench.run_samples(100);
    const StallResult result = bench.check_stall_stream(0, from_time);
    bench.check(result.stalls == 1 && result.missing == 8, "stop of 8", result.stalls, result.missing);
    bench.check(bench.slip_count(0) == 1, "SLIPS for one stop", bench.slip_count(0));
    bench.check(bench.count_events(kEvFeSlip, 0) == 1, "one slip event for one stop", bench.count_events(kEvFeSlip, 0));
    bench.check_slip_events();
    failures += finish(bench);
  }
  return failures;
}

// At 21 core cycles a sample the FIFO runs full and the write side drops a sample every 22 or so.
// The pointer then stands still for 41 cycles around each drop, so only the drop keeps the watch
// from counting a missing sample there. Once the band is back at 22 a stop is filled in as usual.
int drop_on_full(uint32_t seed) {
  Bench bench("drop on a full FIFO", seed);
  bench.gap_rate = 0.0;
  start(bench, 3, 0);
  bench.run_samples(300);
  const uint64_t from_time = bench.now_time() - 40;
  bench.set_period(0, 21 * kCorePeriod);
  bench.run_samples(400);
  const int overflows = bench.count_events(kEvFeSlip, 0, 1);
  bench.check(overflows >= 2, "overflow slips at 21 cycles", overflows);
  bench.check(bench.count_events(kEvFeSlip, 0, 0) == 0, "stall slip on a full FIFO");
  int stray = 0;
  for (const Tick& tick : bench.tick_log[0]) {
    if (tick.time < from_time || !tick.level.bad) continue;
    bool slip = false;
    for (uint64_t time : bench.slip_frames[0]) slip = slip || time == tick.time;
    if (!slip) stray++;
  }
  bench.check(stray == 0, "bad samples outside overflow slips", stray);
  bench.check(static_cast<int>(bench.slip_count(0)) == overflows, "SLIPS against overflow events");
  bench.check_slip_events();
  return finish(bench);
}

// Three stops of 30 samples, each followed by a burst at 5 core cycles a sample until the fill is 14,
// leave the FIFO owing more ticks than the stall count holds. The fourth stop then passes 31 before
// the tick of its first missing sample. A long one is still going at that tick and underflows, and
// a shorter one ends first, so its entry and those behind it are discarded before the band primes.
int lost_stop(uint32_t seed, int length, bool flushed) {
  Bench bench("lost stop of " + std::to_string(length), seed);
  bench.gap_rate = 0.0;
  start(bench, 3, 0);
  bench.run_samples(300);
  // The line-up window of 12 ticks must end before the first stop reaches the output.
  const uint64_t from_time = bench.now_time() - 40;
  bench.run_cycles(seed % kFrame);
  bench.set_period(0, 5 * kCorePeriod);
  for (int round = 0; round < 3; round++) {
    bench.delay_clock(0, 30 * kSamplePeriod);
    bench.run_edges(0, 1);
    for (int guard = 0; bench.fill(0) < 14 && guard < 100 * kFrame; guard++) bench.run_cycles(1);
  }
  bench.set_period(0, kSamplePeriod);
  bench.delay_clock(0, static_cast<uint64_t>(length) * kSamplePeriod);
  bench.run_samples(length + 250);

  const LostResult result = bench.check_lost_stream(0, from_time);
  bench.check(result.lost == 1, "lost stops", result.lost);
  bench.check(result.flushed == flushed, flushed ? "lost stop not discarded" : "lost stop discarded",
              result.flushed, result.discarded);
  bench.check(result.missing >= 84 && result.missing <= 90, "missing samples of the first three stops",
              result.missing);
  bench.check(result.mismatches == 0, "stream against the lost stop", result.mismatches);
  bench.check(result.unprimed >= 7, "re-primed on 8 entries", result.unprimed);
  bench.check(bench.slip_count(0) == 4, "SLIPS", bench.slip_count(0));
  bench.check(bench.count_events(kEvFeSlip, 0, 0) == 4, "underflow or stall slip events",
              bench.count_events(kEvFeSlip, 0, 0));
  bench.check(bench.count_events(kEvFeSlip, 0, 1) == 0, "overflow slip in the bursts");
  bench.check(bench.primed_now[0], "band not primed after the lost stop");
  bench.check_slip_events();
  bench.check(bench.breaks(1) == 0 && bench.slip_count(1) == 0, "other band disturbed");
  if (std::getenv("FE_DEBUG")) {
    std::printf("  lost at T%llu, flushed %d, discarded %u, unprimed %d, missing %d\n",
                static_cast<unsigned long long>(result.lost_time), result.flushed, result.discarded,
                result.unprimed, result.missing);
  }
  return finish(bench);
}

int lost_stop_underflow(uint32_t seed) { return lost_stop(seed, 80, false); }
int lost_stop_discarded(uint32_t seed) { return lost_stop(seed, 34, true); }

// LOST STOP AT THE TICK
// Stops of 30 samples, each followed by a burst at 5 core cycles a sample, raise the ticks that
// the FIFO owes to 32. A few writes at 26 cycles a sample and one final pause then place the last
// move before the stop `tick` + 716 cycles before the tick of its first missing sample. The 32nd
// count comes 716 cycles after that move. The stop is lost only when no tick takes from the
// count in its cycle and the move that ends the stop comes after it.
// With `move` at kStillGoing the clock stops for good. Otherwise the stop ends `move` + 716
// cycles after the last move. A stop that is not lost leaves an entry that carries 31 missing
// samples, and at 22 cycles a sample the FIFO would overflow behind it, so the clock stops for
// good after that entry. That last stop owes the same ticks, and its first missing tick comes
// before its own 32nd count, so it is not lost. A lost stop's entry is discarded and the band
// primes again on a running clock.
constexpr int kStillGoing = 1000;
constexpr int64_t kCount32 = 716;

int lost_tie(uint32_t seed, int tick, int move) {
  const bool still_going = move == kStillGoing;
  const bool lost = tick > 0 && move > 0;
  const bool flushed = lost && !still_going && move <= tick;
  const bool dead = !flushed;
  Bench bench("tick at 32nd count + " + std::to_string(tick) + ", move at " +
                  (still_going ? std::string("none") : "32nd count + " + std::to_string(move)),
              seed);
  bench.gap_rate = 0.0;
  start(bench, 3, 0);
  bench.run_samples(300);
  const uint64_t from_time = bench.now_time() - 40;
  bench.run_cycles(seed % kFrame);

  const int64_t target = kCount32 + tick;
  constexpr uint64_t kBurst = 5;
  auto owed = [&]() {
    const uint64_t due = bench.first_missing_tick(0, from_time);
    return static_cast<int64_t>(due) - static_cast<int64_t>(bench.seen_cycle(0, bench.driven[0].size() - 1));
  };
  auto next_pause = [&](uint64_t cycles) {
    bench.shift_clock(0, static_cast<int64_t>(cycles) - static_cast<int64_t>(kBurst));
    bench.run_edges(0, 1);
  };

  // BUILD-UP
  // The burst ends one entry short of 14, because the newest write is not yet in the fill, and a
  // FIFO that the write side still judges full would drop the first writes after the next stop.
  bench.set_period(0, kBurst * kCorePeriod);
  int rounds = 0;
  int64_t cycles = 0;
  for (; rounds < 5 && cycles < target + 10; rounds++) {
    bench.delay_clock(0, 30 * kSamplePeriod);
    bench.run_edges(0, 1);
    cycles = owed();
    while (bench.fill(0) < 13 && cycles < target + 10) {
      bench.run_edges(0, 1);
      cycles = owed();
    }
  }
  bench.check(cycles >= target + 10, "owed ticks after the bursts", static_cast<uint64_t>(cycles),
              static_cast<uint64_t>(target));

  // APPROACH
  for (int guard = 0; cycles > target + 12 && guard < 40; guard++) {
    next_pause(26);
    cycles = owed();
  }
  const int64_t last_pause = cycles + kFrame - target;
  bench.check(last_pause >= 1 && last_pause <= 34, "last pause before the stop", static_cast<uint64_t>(last_pause));
  next_pause(static_cast<uint64_t>(last_pause));
  cycles = owed();
  bench.check(cycles == target, "last move before the stop", static_cast<uint64_t>(cycles), static_cast<uint64_t>(target));
  bench.check(bench.slip_count(0) == static_cast<uint32_t>(rounds), "SLIPS before the last stop", bench.slip_count(0));
  const size_t last_before_stop = bench.driven[0].size() - 1;
  const uint64_t count_32 = bench.seen_cycle(0, last_before_stop) + kCount32;

  // STOP
  uint32_t stops = static_cast<uint32_t>(rounds) + 1;
  if (still_going) {
    bench.stop_clock(0);
  } else {
    bench.shift_clock(0, kCount32 + move - static_cast<int64_t>(kBurst));
    bench.set_period(0, kSamplePeriod);
    bench.run_edges(0, 1);
    if (dead) {
      bench.stop_clock(0);
      stops++;
    }
  }
  bench.run_samples(dead ? 120 : 250);

  const LostResult result = bench.check_lost_stream(0, from_time, dead);
  const uint64_t dead_time = result.next_time;
  if (!still_going) {
    bench.check(result.tick_offset == tick, "first missing tick against the 32nd count",
                static_cast<uint64_t>(result.tick_offset), static_cast<uint64_t>(tick));
    bench.check(result.move_offset == move, "move that ends the stop against the 32nd count",
                static_cast<uint64_t>(result.move_offset), static_cast<uint64_t>(move));
  }
  bench.check(result.lost == (lost && !still_going ? 1 : 0), "stops lost before the last write", result.lost);
  bench.check(result.flushed == flushed, flushed ? "lost stop not discarded" : "lost stop discarded",
              result.flushed, result.discarded);
  bench.check(result.mismatches == 0, "stream against the stall rule", result.mismatches);
  if (flushed) bench.check(result.unprimed >= 7, "re-primed on 8 entries", result.unprimed);
  if (!flushed) bench.check(result.unprimed == 0, "band left primed up to the last write", result.unprimed);

  // A dead clock leaves the band primed and delivering bad samples, or unprimed after a lost count.
  if (dead) {
    const Tick* due = nullptr;
    int stray = 0;
    for (const Tick& entry : bench.tick_log[0]) {
      if (entry.time == dead_time) due = &entry;
      if (entry.time > dead_time && (!entry.level.bad || entry.primed == lost)) stray++;
    }
    // An underflow unprimes the band from the cycle after its tick.
    bench.check(dead_time != 0 && due != nullptr && due->level.bad && due->primed == !lost, "tick after the last write",
                dead_time);
    if (still_going && due != nullptr) {
      const int64_t offset = static_cast<int64_t>(due->decided) - static_cast<int64_t>(count_32);
      bench.check(offset == tick, "first missing tick against the 32nd count", static_cast<uint64_t>(offset),
                  static_cast<uint64_t>(tick));
    }
    bench.check(stray == 0, lost ? "good or primed sample after a lost count" : "good or unprimed sample after a dead clock",
                stray);
    bench.check(!bench.slip_frames[0].empty() && bench.slip_frames[0].back() == dead_time,
                "last slip at the first missing sample", dead_time);
    bench.check(bench.primed_now[0] == !lost, lost ? "band primed after a lost count" : "band unprimed by a dead clock");
  } else {
    bench.check(bench.primed_now[0], "band not primed at the end");
  }
  bench.check(bench.slip_count(0) == stops, "SLIPS", bench.slip_count(0), stops);
  bench.check(bench.count_events(kEvFeSlip, 0, 0) == static_cast<int>(stops), "underflow or stall slip events",
              bench.count_events(kEvFeSlip, 0, 0));
  bench.check(bench.count_events(kEvFeSlip, 0, 1) == 0, "overflow slip");
  bench.check_slip_events();
  bench.check(bench.breaks(1) == 0 && bench.slip_count(1) == 0, "other band disturbed");
  if (std::getenv("FE_DEBUG")) {
    std::printf("  %d rounds, tick %lld, move %lld, lost %d, flushed %d, discarded %u, unprimed %d, missing %d\n",
                rounds, static_cast<long long>(result.tick_offset), static_cast<long long>(result.move_offset),
                result.lost, result.flushed, result.discarded, result.unprimed, result.missing);
  }
  return finish(bench);
}

int lost_tie_tick_before(uint32_t seed) { return lost_tie(seed, -1, kStillGoing); }
int lost_tie_tick_same(uint32_t seed) { return lost_tie(seed, 0, kStillGoing); }
int lost_tie_tick_after(uint32_t seed) { return lost_tie(seed, 1, kStillGoing); }
int lost_tie_move_before(uint32_t seed) { return lost_tie(seed, 6, -1); }
int lost_tie_move_same(uint32_t seed) { return lost_tie(seed, 6, 0); }
int lost_tie_move_after(uint32_t seed) { return lost_tie(seed, 6, 1); }
int lost_tie_move_at_tick(uint32_t seed) { return lost_tie(seed, 1, 1); }

// FULL FIFO BEFORE A STOP
// Writes from driven sample `first` on, then the planned edges, for the model. Half cycles are
// used there, with core edge e at 2e, and a sample edge falls between two core edges.
std::vector<mls::FifoWrite> model_writes(const Bench& bench, int band, size_t first, const std::vector<uint64_t>& planned) {
  std::vector<mls::FifoWrite> writes;
  auto add = [&](uint64_t edge) {
    writes.push_back(mls::FifoWrite{2 * (edge / kCorePeriod) + 1, static_cast<int64_t>(writes.size())});
  };
  for (size_t index = first; index < bench.edge_times[band].size(); index++) add(bench.edge_times[band][index]);
  for (uint64_t edge : planned) add(edge);
  return writes;
}

// A burst at 5 core cycles a sample fills the FIFO and the clock stops for `length` sample periods
// after it, so the pause from the last write to the next is 22 (`length` + 1) cycles. The first two writes after the stop judge the fill by the reads made before it, so both are
// dropped when the write side saw the FIFO full at the last two writes of the burst. The burst
// length is chosen on the model's run of the planned edges. The stop raises its stall slip at the
// T of its first missing sample and an overflow slip for each drop, and the stream, the slips,
// SLIPS, SAMPLES and GAP_END are the model's.
int full_stop_double(uint32_t seed, uint64_t length) {
  constexpr uint64_t kBurst = 5;
  constexpr unsigned kDrops = 2;
  Bench bench("two drops after a stop of " + std::to_string(length), seed);
  bench.gap_rate = 0.0;
  start(bench, 3, 0);
  bench.run_samples(300);
  bench.run_cycles(seed % kFrame);
  uint64_t time_before = 0;
  const uint32_t samples_before = bench.samples_mid_frame(0, time_before);

  // The first entry written after the reset is the first one delivered.
  size_t first = bench.driven[0].size();
  for (size_t start_index = 0; start_index + 6 <= bench.driven[0].size() && bench.fifo_samples[0].size() >= 6;
       start_index++) {
    bool same = true;
    for (size_t k = 0; k < 6 && same; k++) {
      same = bench.fifo_samples[0][k].level == Level{spec_level(bench.driven[0][start_index + k].i, 0),
                                                     spec_level(bench.driven[0][start_index + k].q, 0), false};
    }
    if (same) {
      first = start_index;
      break;
    }
  }
  bench.check(first < bench.driven[0].size(), "first delivered sample not found");
  const uint64_t frame_zero = bench.frame_zero();

  // PLAN
  auto planned_edges = [&](uint64_t burst) {
    std::vector<uint64_t> edges;
    uint64_t edge = bench.next_rise(0);
    for (uint64_t k = 0; k < burst; k++, edge += kBurst * kCorePeriod) edges.push_back(edge);
    edge += (length + 1) * kSamplePeriod - kBurst * kCorePeriod;
    for (int k = 0; k < 200; k++, edge += kSamplePeriod) edges.push_back(edge);
    return edges;
  };
  auto horizon = [&](const std::vector<mls::FifoWrite>& writes) {
    return (writes.back().half / 2 - frame_zero) / kFrame - 2;
  };
  uint64_t burst = 0;
  for (uint64_t trial = 4; trial < 40 && burst == 0; trial++) {
    const std::vector<mls::FifoWrite> writes = model_writes(bench, 0, first, planned_edges(trial));
    const mls::FifoRun run = mls::fifo_run(writes, frame_zero, horizon(writes));
    const int64_t resumed = static_cast<int64_t>(bench.driven[0].size() - first + trial);
    unsigned after = 0;
    for (int64_t index : run.dropped_indices) after += index >= resumed;
    bool leading = true;
    for (unsigned k = 0; k < kDrops; k++) {
      leading = leading && std::find(run.dropped_indices.begin(), run.dropped_indices.end(), resumed + k) !=
                               run.dropped_indices.end();
    }
    if (leading && after == kDrops) burst = trial;
  }
  bench.check(burst != 0, "a burst after which the first two writes of the stop are dropped");
  const std::vector<uint64_t> plan = planned_edges(burst);
  const size_t planned_from = bench.driven[0].size();

  // BURST AND STOP
  bench.set_period(0, kBurst * kCorePeriod);
  bench.run_edges(0, burst);
  bench.shift_clock(0, static_cast<int64_t>(kFrame * (length + 1) - kBurst));
  bench.set_period(0, kSamplePeriod);
  bench.run_samples(length + 200);
  uint64_t time_after = 0;
  const uint32_t samples_after = bench.samples_mid_frame(0, time_after);
  bool as_planned = bench.edge_times[0].size() >= planned_from + plan.size();
  for (size_t k = 0; as_planned && k < plan.size(); k++) as_planned = bench.edge_times[0][planned_from + k] == plan[k];
  bench.check(as_planned, "sample edges as planned");

  // MODEL
  const std::vector<mls::FifoWrite> writes = model_writes(bench, 0, first, {});
  const uint64_t last_time = time_after;
  const mls::FifoRun model = mls::fifo_run(writes, frame_zero, last_time + 2);
  const int64_t resumed = static_cast<int64_t>(planned_from - first + burst);
  unsigned dropped_after = 0;
  while (std::find(model.dropped_indices.begin(), model.dropped_indices.end(), resumed + dropped_after) !=
         model.dropped_indices.end()) {
    dropped_after++;
  }
  bench.check(dropped_after == kDrops, "writes dropped after the stop", dropped_after, kDrops);
  bench.check(model.first_pop == bench.fifo_samples[0].front().time, "the model's first pop at the design's",
              model.first_pop, bench.fifo_samples[0].front().time);

  // The model's slips as stated: an overflow slip at the tick that handles each drop, and one stall
  // slip at the T after the last sample before the stop.
  uint64_t last_before = 0;
  for (uint64_t time = 0; time <= last_time; time++) {
    if (model.delivered[time] >= 0 && model.delivered[time] < resumed) last_before = time;
  }
  std::vector<uint64_t> stalls;
  for (const mls::SlipRecord& slip : model.slips) {
    if (slip.kind == 0) stalls.push_back(slip.time);
  }
  bench.check(stalls.size() == 1 && stalls.front() == last_before + 1, "the model's stall slip at the first missing sample",
              stalls.empty() ? 0 : stalls.front(), last_before + 1);
  for (unsigned k = 0; k < kDrops; k++) {
    const uint64_t seen = writes[static_cast<size_t>(resumed) + k].half / 2 + 3;
    const uint64_t handled = (seen - frame_zero) / kFrame + 1;
    bool found = false;
    for (const mls::SlipRecord& slip : model.slips) found = found || (slip.kind == 1 && slip.time == handled);
    bench.check(found, "the model's overflow slip for a drop after the stop", k, handled);
  }

  // DESIGN AGAINST THE MODEL
  int mismatches = 0;
  uint64_t gap_end = 0;
  bool previous_bad = true;
  for (const Tick& tick : bench.tick_log[0]) {
    if (tick.time > last_time) break;
    const int64_t index = model.delivered[tick.time];
    Level expected;
    if (index >= 0) {
      const Driven& value = bench.driven[0][first + static_cast<size_t>(index)];
      expected = Level{spec_level(value.i, 0), spec_level(value.q, 0), false};
    }
    if (!(expected == tick.level)) {
      if (mismatches == 0) bench.check(false, "delivered sample differs from the model", tick.time, index);
      mismatches++;
    }
    if (!expected.bad && previous_bad) gap_end = tick.time;
    previous_bad = expected.bad;
  }
  bench.check(mismatches == 0, "samples that differ from the model", mismatches);
  std::vector<std::pair<uint64_t, unsigned>> seen_slips;
  for (const Event& event : bench.events) {
    if (event.code == kEvFeSlip && event.args[0] == 0 && event.sample <= last_time) {
      seen_slips.emplace_back(event.sample, event.args[1]);
    }
  }
  std::vector<std::pair<uint64_t, unsigned>> model_slips;
  for (const mls::SlipRecord& slip : model.slips) model_slips.emplace_back(slip.time, slip.kind);
  bench.check(seen_slips == model_slips, "EV_FE_SLIP against the model's slips", seen_slips.size(), model_slips.size());
  bench.check(bench.slip_count(0) == model.slips.size(), "SLIPS against the model", bench.slip_count(0), model.slips.size());
  uint64_t frame_slips = 0;
  for (uint64_t time : bench.slip_frames[0]) frame_slips += time <= last_time;
  bench.check(frame_slips == model.slips.size(), "slip frames against the model", frame_slips, model.slips.size());
  bench.check(bench.gap_end(0) == gap_end, "GAP_END against the model", bench.gap_end(0), gap_end);
  auto reads_to = [&](uint64_t time) {
    const uint64_t edge = frame_zero + kFrame * time + 12;
    return static_cast<uint64_t>(std::upper_bound(model.reads.begin(), model.reads.end(), edge) - model.reads.begin());
  };
  const uint64_t expected_samples = reads_to(time_after) - reads_to(time_before);
  bench.check(samples_after - samples_before == expected_samples, "SAMPLES against the model's entries read",
              samples_after - samples_before, expected_samples);
  bench.check(bench.primed_now[0], "band not primed at the end");
  bench.check(bench.breaks(1) == 0 && bench.slip_count(1) == 0, "other band disturbed");
  if (std::getenv("FE_DEBUG")) {
    std::printf("  burst %llu, %llu dropped, %llu discarded, %zu slips, last before the stop T%llu, SAMPLES +%u\n",
                static_cast<unsigned long long>(burst), static_cast<unsigned long long>(model.dropped),
                static_cast<unsigned long long>(model.discarded), model.slips.size(),
                static_cast<unsigned long long>(last_before), samples_after - samples_before);
  }
  return finish(bench);
}

int full_stop_double_1(uint32_t seed) { return full_stop_double(seed, 1); }
int full_stop_double_24(uint32_t seed) { return full_stop_double(seed, 24); }

// EV_FE_DOWN carries the T of the band's first bad sample.
void check_down_time(Bench& bench, int band) {
  for (const Event& event : bench.events) {
    if (event.code != kEvFeDown || static_cast<int>(event.args[0]) != band) continue;
    const Tick* at = nullptr;
    const Tick* before = nullptr;
    for (const Tick& tick : bench.tick_log[band]) {
      if (tick.time == event.sample) at = &tick;
      if (tick.time + 1 == event.sample) before = &tick;
    }
    bench.check(at != nullptr && at->level.bad, "EV_FE_DOWN sample is bad", event.sample);
    bench.check(before != nullptr && before->from_fifo && !before->level.bad,
                "sample before EV_FE_DOWN is a good one", event.sample);
  }
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  struct Entry {
    const char* name;
    Scenario run;
  } scenarios[] = {
      {"stream_offset_binary", stream_offset_binary},
      {"stream_sign_magnitude", stream_sign_magnitude},
      {"stream_mixed_formats", stream_mixed},
      {"gaps", gaps},
      {"underflow", underflow},
      {"overflow", overflow},
      {"event_hold", event_hold},
      {"fe_reset", fe_reset},
      {"core_reset", core_reset},
      {"enable_late", enable_late},
      {"snapshots", snapshots},
      {"snapshot_drops", snapshot_drops},
      {"snapshot_overlap", snapshot_overlap},
      {"hist_windows", hist_windows},
      {"hist_double_buffer", hist_double_buffer},
      {"blank_pulses", blank_pulses},
      {"disabled_band_reset", disabled_band_reset},
      {"stall_short", stall_short},
      {"stall_long", stall_long},
      {"stall_close", stall_close},
      {"stall_fraction", stall_fraction},
      {"overrun_21", overrun_21},
      {"sample_reset_stream", sample_reset_stream},
      {"enable_no_slip", enable_no_slip},
      {"stop_while_priming", stop_while_priming},
      {"stall_fast_1", stall_fast_1},
      {"stall_fast_8", stall_fast_8},
      {"stall_fast_20", stall_fast_20},
      {"stall_eight_phases", stall_eight_phases},
      {"drop_on_full", drop_on_full},
      {"stall_fast_40", stall_fast_40},
      {"stop_fill_one_counted", stop_fill_one_counted},
      {"dead_clock", dead_clock},
      {"stop_tie_underflow", stop_tie_underflow},
      {"stop_tie_counted", stop_tie_counted},
      {"lost_stop_underflow", lost_stop_underflow},
      {"lost_stop_discarded", lost_stop_discarded},
      {"lost_tie_tick_before", lost_tie_tick_before},
      {"lost_tie_tick_same", lost_tie_tick_same},
      {"lost_tie_tick_after", lost_tie_tick_after},
      {"lost_tie_move_before", lost_tie_move_before},
      {"lost_tie_move_same", lost_tie_move_same},
      {"lost_tie_move_after", lost_tie_move_after},
      {"lost_tie_move_at_tick", lost_tie_move_at_tick},
      {"full_stop_double_1", full_stop_double_1},
      {"full_stop_double_24", full_stop_double_24},
  };
  const uint32_t base_seed = argc > 1 ? static_cast<uint32_t>(std::strtoul(argv[1], nullptr, 0)) : 1;
  int passed = 0;
  int failed = 0;
  // A second argument runs only the scenario of that name, with the seed it has in the full list.
  const char* only = argc > 2 ? argv[2] : nullptr;
  uint32_t position = 0;
  for (const Entry& entry : scenarios) {
    const uint32_t seed = base_seed * 7919u + position++ * 104729u;
    if (only != nullptr && std::string(only) != entry.name) continue;
    const int failures = entry.run(seed);
    std::printf("%s w%d c%d %s\n", failures ? "FAIL" : "PASS", SAMPLE_WIDTH, CHANNELS, entry.name);
    (failures ? failed : passed)++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
