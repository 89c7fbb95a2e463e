#include <verilated.h>

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vtb_host.h"
#include "mls_gnss_regs.h"

namespace {

// BIT FIELDS
uint64_t get_bits(const uint32_t* words, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    value |= uint64_t((words[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return value;
}

void set_bits(uint32_t* words, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1u) {
      words[bit / 32] |= mask;
    } else {
      words[bit / 32] &= ~mask;
    }
  }
}

// Packed-struct layout: fields in declaration order, first field highest.
struct Layout {
  std::map<std::string, std::pair<int, int>> fields;  // name -> (lsb, width)
  int total = 0;
  Layout(std::initializer_list<std::pair<const char*, int>> list) {
    for (auto& f : list) total += f.second;
    int msb = total;
    for (auto& f : list) {
      msb -= f.second;
      fields[f.first] = {msb, f.second};
    }
  }
  int lsb(const std::string& name) const { return fields.at(name).first; }
  int width(const std::string& name) const { return fields.at(name).second; }
};

const Layout kEvent({{"code", 8}, {"channel", 8}, {"id", 8}, {"flags", 8}, {"sample", 64},
                     {"args", 128}});
const Layout kAcq({{"id", 8}, {"channel", 5}, {"start", 64}, {"capture_bad", 1}, {"aborted", 1},
                   {"pass_floor", 1}, {"pass_second", 1}, {"count", 4}, {"floor_sum", 64},
                   {"floor_exponent", 8}, {"saturated", 32}, {"cands", 512}});
const Layout kJob({{"id", 8}, {"channel", 5}, {"band", 1}, {"signal_type", 2}, {"half_bin", 1},
                   {"half_bin_word", 32}, {"reuse_capture", 1}, {"confirm", 1}, {"cap_shift", 3}, {"carr_word", 32},
                   {"code_rate", 32}, {"dwell", 32}, {"step", 40}, {"bin_count", 9},
                   {"bin_first", 8}, {"thr_floor", 16}, {"thr_second", 16}, {"window", 16},
                   {"confirm_m", 4}, {"confirm_n", 4}, {"confirm_thr", 8}, {"cl_chip", 20}});
const Layout kCfg({{"signal_type", 2}, {"band", 1}, {"arm_s1", 4}, {"arm_s2", 5}, {"profile", 2},
                   {"auto_handover", 1}, {"pair", 5}, {"code_len", 15}, {"dump_chips", 15},
                   {"sec_len", 11}, {"cm_taps", 32}, {"cm_init", 32}, {"cl_taps", 32},
                   {"cl_init", 32}, {"cl_len", 20}});
const Layout kCmd({{"channel", 5}, {"op", 2}, {"stamp", 64}, {"carr_cycles", 32},
                   {"carr_frac", 32}, {"carr_rate", 32}, {"epoch", 16}, {"chip", 15},
                   {"code_frac", 32}, {"code_rate", 32}, {"chip_mod33", 6}, {"sec_index", 11},
                   {"cm_state", 32}, {"cl_state", 32}, {"cl_count", 20}});
const Layout kFeCfg({{"hist_len", 24}, {"hist_restart", 1}, {"hist_release", 1}, {"hist_sel", 6},
                     {"blank_enable", 1}, {"blank_level", 5}, {"blank_hold", 16}});

#ifndef TB_CHANNELS
#define TB_CHANNELS 4
#endif
constexpr int kChannels = TB_CHANNELS;
static_assert(kChannels >= 4 && kChannels <= 10, "the bench drives channel states as one word");
constexpr int kLaneChannels = kChannels / 2;
constexpr int kCodeWords = (1023 + 31) / 32;
constexpr int kSecWords = 32;
constexpr int kRingBase = 0x300;
constexpr int kRecEvent = 3;
constexpr int kIrqStatus = 0x020;
constexpr int kErrStatus = 0x028;
constexpr uint32_t kIrqEventWritten = 1u << 0;
constexpr uint32_t kErrParity = 1u << 3;
constexpr uint32_t kErrLoadLate = 1u << 5;
constexpr int kEvConfirm = 0x02;
constexpr int kEvLoadLate = 0x05;
constexpr int kEvReacqDone = 0x09;
constexpr int kEvParity = 0x0A;

// register offsets of the DMA window, as documented
constexpr int kRingCtrl = 0x08;
constexpr int kRingStatus = 0x0C;
constexpr int kRingRd = 0x10;
constexpr int kRingWr = 0x14;
constexpr int kRingIssue = 0x18;
constexpr int kRingDrops = 0x1C;
constexpr int kLoadAddrLo = 0x360;
constexpr int kLoadAddrHi = 0x364;
constexpr int kLoadWords = 0x368;
constexpr int kLoadCmd = 0x36C;
constexpr int kLoadStatus = 0x370;

// The software header must agree with the offsets this bench drives.
static_assert(MLS_REG_RING(2) + MLS_RING_CTRL == kRingBase + 0x40 + kRingCtrl, "ring layout");
static_assert(MLS_RING_STATUS == kRingStatus && MLS_RING_RD_INDEX == kRingRd, "ring registers");
static_assert(MLS_RING_WR_INDEX == kRingWr && MLS_RING_ISSUE_INDEX == kRingIssue, "ring indices");
static_assert(MLS_RING_DROPS == kRingDrops, "ring drops");
static_assert(MLS_REG_LOAD_ADDR_LO == kLoadAddrLo && MLS_REG_LOAD_ADDR_HI == kLoadAddrHi, "load");
static_assert(MLS_REG_LOAD_WORDS == kLoadWords && MLS_REG_LOAD_CMD == kLoadCmd, "load command");
static_assert(MLS_REG_LOAD_STATUS == kLoadStatus, "load status");
static_assert(MLS_REC_EVENT == kRecEvent, "event record type");
static_assert(MLS_REG_IRQ_STATUS == kIrqStatus && MLS_REG_ERR_STATUS == kErrStatus, "status");
static_assert(MLS_IRQ_EVENT_WRITTEN == kIrqEventWritten, "event written bit");
static_assert(MLS_ERR_PARITY == kErrParity && MLS_ERR_LOAD_LATE == kErrLoadLate, "error bits");
static_assert(MLS_EV_CONFIRM == kEvConfirm && MLS_EV_PARITY == kEvParity, "event codes");
static_assert(MLS_EV_LOAD_LATE == kEvLoadLate && MLS_EV_REACQ_DONE == kEvReacqDone, "more codes");

struct WriteBurst {
  uint64_t addr;
  int len;
  int id;
  int beats = 0;
  std::vector<uint64_t> data;
};

struct ReadBurst {
  uint64_t addr;
  int len;
  int beat = 0;
};

struct Response {
  uint64_t due;
  int id;
  int resp;
};

struct CodeWrite {
  int lane;
  int slot;
  int word;
  uint64_t data;
  bool corrupt;
};

struct Pending {
  std::vector<uint32_t> bits;
};

// Channel set fields as the channel window table lays them out.
struct ChannelSet {
  uint32_t words[9];
};

constexpr int kSetWords = 9;
constexpr uint32_t kSetMask[kSetWords] = {0xFFFFF,    0x7FFF,     0x7FFF,     0x7FF,  0xFFFFFFFF,
                                          0xFFFFFFFF, 0xFFFFFFFF, 0xFFFFFFFF, 0xFFFFF};
constexpr uint32_t kSignalBits = (1u << 0) | (1u << 19);

bool same_set(const ChannelSet& a, const ChannelSet& b) {
  for (int w = 0; w < kSetWords; w++) {
    if (a.words[w] != b.words[w]) return false;
  }
  return true;
}

// Signal bits, CODE_LEN, SEC_LEN and CM_TAPS to CL_LEN.
bool code_differs(const ChannelSet& a, const ChannelSet& b) {
  if ((a.words[0] ^ b.words[0]) & kSignalBits) return true;
  for (int w : {1, 3, 4, 5, 6, 7, 8}) {
    if (a.words[w] != b.words[w]) return true;
  }
  return false;
}

// CODE CHANGE HITS
enum CodeCheck {
  kPulseAtShow,
  kQuietNewSet,
  kFieldAlone,
  kNonCodeFields,
  kSameValues,
  kAtBoundary,
  kAtStop,
  kTwoChannels,
  kQuietInReset,
  kQuietAfterReset,
  kCodeChecks
};
const char* const kCodeCheckNames[kCodeChecks] = {
    "code_change.pulse_at_first_show", "code_change.quiet_on_same_code",
    "code_change.field_alone_idle",    "code_change.non_code_fields",
    "code_change.same_values",         "code_change.boundary_apply",
    "code_change.stop_apply",          "code_change.two_channels_one_cycle",
    "code_change.quiet_in_reset",      "code_change.quiet_after_reset"};
int code_hits[kCodeChecks] = {};

// EVENT SOURCES
enum EventSource { kFromLoop, kFromVerify, kFromTimeBase };

struct OfferedEvent {
  EventSource source;
  bool taken;  // a loop-engine push seen with ready low is a drop
  std::vector<uint32_t> bits;
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) {
    dut_ = new Vtb_host;
    dut_->i_clk = 0;
    dut_->i_rst_n = 0;
    // inputs start random under randomized initial values, so every driven input is cleared
    dut_->i_time = 0;
    dut_->i_s_awvalid = 0;
    dut_->i_s_awaddr = 0;
    dut_->i_s_wvalid = 0;
    dut_->i_s_wdata = 0;
    dut_->i_s_wstrb = 0;
    dut_->i_s_bready = 0;
    dut_->i_s_arvalid = 0;
    dut_->i_s_araddr = 0;
    dut_->i_s_rready = 0;
    dut_->i_m_awready = 0;
    dut_->i_m_wready = 0;
    dut_->i_m_bvalid = 0;
    dut_->i_m_bid = 0;
    dut_->i_m_bresp = 0;
    dut_->i_m_arready = 0;
    dut_->i_m_rvalid = 0;
    dut_->i_m_rid = 0;
    dut_->i_m_rdata = 0;
    dut_->i_m_rresp = 0;
    dut_->i_m_rlast = 0;
    dut_->i_bnd_valid = 0;
    dut_->i_bnd_slot = 0;
    dut_->i_chan_state = 0;
    dut_->i_prior_release = 0;
    dut_->i_prior_channel = 0;
    dut_->i_code_busy = 0;
    dut_->i_cw_ready = 0;
    dut_->i_reload_req = 0;
    dut_->i_job_ready = 0;
    dut_->i_meas_valid = 0;
    dut_->i_corr_valid = 0;
    dut_->i_acq_valid = 0;
    dut_->i_loop_ev_valid = 0;
    dut_->i_ver_ev_valid = 0;
    dut_->i_tb_ev_valid = 0;
    dut_->i_fe_down = 0;
    dut_->i_slip_count = 0;
    dut_->i_hist_ready = 0;
    dut_->i_hist_loaded = 0;
    dut_->i_hist_missed = 0;
    dut_->i_hist_data = 0;
    for (int word = 0; word < 4; word++) dut_->i_hist_start[word] = 0;
    dut_->i_blanked_count = 0;
  }
  ~Bench() {
    dut_->final();
    delete dut_;
  }

  Vtb_host* dut_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  uint64_t time_ = 0;

  // MEMORY MODEL
  std::map<uint64_t, uint64_t> mem_;
  std::deque<WriteBurst> aw_queue_;
  std::deque<Response> b_queue_;
  std::deque<ReadBurst> ar_queue_;
  std::set<uint64_t> write_error_at_;
  std::set<uint64_t> read_error_at_;
  int ready_percent_ = 70;
  int b_delay_min_ = 0;
  int b_delay_max_ = 8;
  uint64_t last_b_due_ = 0;
  int writes_out_ = 0;
  int writes_out_max_ = 0;
  int reads_out_ = 0;
  int aw_count_by_id_[16] = {};
  std::vector<std::string> protocol_errors_;
  std::vector<std::pair<uint64_t, int>> write_log_;  // address, beats

  // CODE MEMORY MODEL
  std::vector<CodeWrite> code_writes_;
  int cw_ready_percent_ = 40;

  // RECORD SOURCES
  std::deque<std::vector<uint32_t>> tb_events_;
  std::deque<std::vector<uint32_t>> ver_events_;
  std::deque<std::vector<uint32_t>> meas_recs_;
  std::deque<std::vector<uint32_t>> acq_recs_;

  // FLAGS SEEN
  int abort_pulses_ = 0;
  std::vector<std::vector<uint32_t>> cmds_;
  struct Reload {
    int lane;
    int slot;
    bool ok;
  };
  std::vector<Reload> reloads_;
  uint32_t reload_req_ = 0;
  bool load_busy_seen_[kChannels] = {};

  // EVENT ARBITRATION SEEN
  bool log_events_ = false;
  std::vector<OfferedEvent> event_log_;
  int ver_tb_contests_ = 0;  // cycles with both waiting sources valid
  int loop_contests_ = 0;    // cycles with a push and a waiting source valid
  int waiting_stalls_ = 0;   // cycles a waiting source was valid and nothing was taken

  // FRONT-END SETTINGS SEEN
  int restart_pulses_[2] = {};
  int release_pulses_[2] = {};
  uint64_t restart_len_[2] = {};  // HIST_LEN passed on with the restart pulse

  uint64_t fe_field(int band, const char* name) const {
    return get_bits(&dut_->o_fe_cfg[0], kFeCfg.total * band + kFeCfg.lsb(name), kFeCfg.width(name));
  }

  bool auto_release_ = true;

  // CHANNEL SET MODEL
  // Shadow and applied sets as the host wrote and committed them. o_chan_cfg only places the
  // apply in time: the set it shows must be the one committed.
  ChannelSet shadow_[kChannels] = {};
  ChannelSet frozen_[kChannels] = {};
  bool is_frozen_[kChannels] = {};
  uint64_t stamp_[kChannels] = {};
  ChannelSet applied_[kChannels] = {};
  ChannelSet next_[kChannels] = {};
  bool has_next_[kChannels] = {};
  uint64_t next_deadline_[kChannels] = {};
  bool watch_live_ = false;
  int pulses_[kChannels] = {};
  uint64_t last_pulse_[kChannels] = {};
  int shows_[kChannels] = {};
  uint64_t last_show_[kChannels] = {};
  std::vector<std::string> code_errors_;

  static int channel_of(uint32_t addr) {
    if (addr < 0x1000 || addr >= 0x1000u + 0x80u * kChannels) return -1;
    return int((addr - 0x1000) >> 7);
  }

  void note_commit(uint32_t addr, uint32_t data, uint32_t strb) {
    int c = channel_of(addr);
    if (c < 0 || (addr & 0x7F) != MLS_CHAN_COMMIT || !(data & strb & 1) || is_frozen_[c]) return;
    frozen_[c] = shadow_[c];
    is_frozen_[c] = true;
    stamp_[c] = time_;
  }

  void note_shadow_write(uint32_t addr, uint32_t data, uint32_t strb) {
    int c = channel_of(addr);
    uint32_t offset = addr & 0x7F;
    if (c < 0 || offset > MLS_CHAN_CL_LEN || (offset & 3)) return;
    uint32_t bytes = 0;
    for (int b = 0; b < 4; b++) {
      if ((strb >> b) & 1) bytes |= 0xFFu << (8 * b);
    }
    uint32_t& word = shadow_[c].words[offset / 4];
    word = ((word & ~bytes) | (data & bytes)) & kSetMask[offset / 4];
  }

  void clear_set_model() {
    for (int c = 0; c < kChannels; c++) {
      shadow_[c] = ChannelSet{};
      applied_[c] = ChannelSet{};
      is_frozen_[c] = false;
      has_next_[c] = false;
    }
  }

  ChannelSet shown_set(int channel) const {
    const uint32_t* cfg = &dut_->o_chan_cfg[0];
    int base = kCfg.total * channel;
    auto field = [&](const char* name) {
      return uint32_t(get_bits(cfg, base + kCfg.lsb(name), kCfg.width(name)));
    };
    ChannelSet set;
    set.words[0] = (field("signal_type") & 1) | field("band") << 1 | field("arm_s1") << 2 |
                   field("arm_s2") << 6 | field("profile") << 11 | field("auto_handover") << 13 |
                   field("pair") << 14 | (field("signal_type") >> 1) << 19;
    set.words[1] = field("code_len");
    set.words[2] = field("dump_chips");
    set.words[3] = field("sec_len");
    set.words[4] = field("cm_taps");
    set.words[5] = field("cm_init");
    set.words[6] = field("cl_taps");
    set.words[7] = field("cl_init");
    set.words[8] = field("cl_len");
    return set;
  }

  void code_error(int channel, const char* what) {
    char text[160];
    std::snprintf(text, sizeof text, "channel %d cycle %llu: %s", channel,
                  (unsigned long long)cycle_, what);
    code_errors_.push_back(text);
  }

  // Judged on the outputs of the previous edge, then the inputs of this edge apply frozen sets.
  void watch_sets() {
    const bool in_reset = !dut_->i_rst_n;
    if (!watch_live_) {
      watch_live_ = in_reset && reset_edge_seen_;
      if (!watch_live_) {
        clear_set_model();
        return;
      }
    }
    const uint32_t pulses = dut_->o_code_change;
    if (in_reset && reset_edge_seen_) {
      if (pulses) code_error(-1, "code change while reset is held");
      code_hits[kQuietInReset] += pulses == 0;
      clear_set_model();
      return;
    }

    // FIRST SHOW OF A SET
    for (int c = 0; c < kChannels; c++) {
      const bool pulse = (pulses >> c) & 1u;
      if (pulse) {
        pulses_[c]++;
        last_pulse_[c] = cycle_;
      }
      const ChannelSet shown = shown_set(c);
      if (same_set(shown, applied_[c])) {
        if (pulse) code_error(c, "code change with no new set on o_chan_cfg");
        if (has_next_[c] && cycle_ > next_deadline_[c]) {
          code_error(c, "applied set never shown on o_chan_cfg");
          has_next_[c] = false;
        }
        continue;
      }
      shows_[c]++;
      last_show_[c] = cycle_;
      if (!has_next_[c] || !same_set(shown, next_[c])) {
        code_error(c, "o_chan_cfg shows a set that was not committed");
        applied_[c] = shown;
        has_next_[c] = false;
        continue;
      }
      const bool want = code_differs(applied_[c], next_[c]);
      if (pulse != want) {
        code_error(c, want ? "no code change as a set with new code fields shows"
                           : "code change on a set with the same code fields");
      } else {
        code_hits[want ? kPulseAtShow : kQuietNewSet]++;
      }
      applied_[c] = next_[c];
      has_next_[c] = false;
    }
    if (in_reset) {
      clear_set_model();
      return;
    }

    // APPLY RULES
    for (int c = 0; c < kChannels; c++) {
      if (!is_frozen_[c]) continue;
      const int lane = c / kLaneChannels, slot = c % kLaneChannels;
      const bool idle = ((dut_->i_chan_state >> (3 * c)) & 7u) == 0;
      const bool at_boundary = ((dut_->i_bnd_valid >> lane) & 1u) &&
                               int((dut_->i_bnd_slot >> (4 * lane)) & 15u) == slot &&
                               get_bits(&dut_->i_bnd_sample[0], 64 * lane, 64) > stamp_[c];
      if (!idle && !at_boundary) continue;
      is_frozen_[c] = false;
      if (has_next_[c]) code_error(c, "a set applied before the previous one showed");
      if (same_set(frozen_[c], applied_[c])) {
        has_next_[c] = false;
      } else {
        next_[c] = frozen_[c];
        has_next_[c] = true;
        next_deadline_[c] = cycle_ + 24;
      }
    }
  }

  // CLOCK
  void tick() {
    dut_->i_time = time_;
    dut_->i_clk = 0;
    dut_->eval();
    sample_edge();
    dut_->i_clk = 1;
    dut_->eval();
    cycle_++;
    drive_models();
    dut_->i_clk = 0;
    dut_->eval();
  }

  void run(int cycles) {
    for (int i = 0; i < cycles; i++) tick();
  }

  bool chance(int percent) { return int(rng_() % 100) < percent; }

  void reset() {
    dut_->i_rst_n = 0;
    aw_queue_.clear();
    b_queue_.clear();
    ar_queue_.clear();
    writes_out_ = 0;
    reads_out_ = 0;
    for (int i = 0; i < 4; i++) tick();
    dut_->i_rst_n = 1;
  }

  // Handshakes are judged on the values just before the rising edge.
  bool aw_fire_ = false, w_fire_ = false, b_fire_ = false, ar_fire_ = false, r_fire_ = false;
  bool cw_fire_[2] = {};
  bool tb_fire_ = false, ver_fire_ = false, meas_fire_ = false, acq_fire_ = false;
  bool in_reset_violation_ = false;
  bool reset_edge_seen_ = false;  // the previous edge saw the reset

  // The outputs are registers cleared by the synchronous reset, so they are low from the first
  // edge in reset on.
  void sample_edge() {
    if (!dut_->i_rst_n && reset_edge_seen_) {
      if (dut_->o_s_bvalid || dut_->o_s_rvalid || dut_->o_s_awready || dut_->o_s_wready || dut_->o_s_arready || dut_->o_m_awvalid ||
          dut_->o_m_wvalid || dut_->o_m_arvalid || dut_->o_m_bready || dut_->o_m_rready) {
        in_reset_violation_ = true;
      }
    }
    watch_sets();
    reset_edge_seen_ = !dut_->i_rst_n;
    aw_fire_ = dut_->o_m_awvalid && dut_->i_m_awready;
    w_fire_ = dut_->o_m_wvalid && dut_->i_m_wready;
    b_fire_ = dut_->i_m_bvalid && dut_->o_m_bready;
    ar_fire_ = dut_->o_m_arvalid && dut_->i_m_arready;
    r_fire_ = dut_->i_m_rvalid && dut_->o_m_rready;
    for (int lane = 0; lane < 2; lane++) {
      cw_fire_[lane] = ((dut_->o_cw_valid >> lane) & 1) && ((dut_->i_cw_ready >> lane) & 1);
    }
    tb_fire_ = dut_->i_tb_ev_valid && dut_->o_tb_ev_ready;
    meas_fire_ = dut_->i_meas_valid && dut_->o_meas_ready;
    acq_fire_ = dut_->i_acq_valid && dut_->o_acq_ready;
    ver_fire_ = dut_->i_ver_ev_valid && dut_->o_ver_ev_ready;
    sample_events();
    for (int band = 0; band < 2; band++) {
      if (fe_field(band, "hist_restart")) {
        restart_pulses_[band]++;
        restart_len_[band] = fe_field(band, "hist_len");
      }
      if (fe_field(band, "hist_release")) release_pulses_[band]++;
    }

    if (aw_fire_) {
      WriteBurst burst{dut_->o_m_awaddr, dut_->o_m_awlen, dut_->o_m_awid};
      check_burst(burst.addr, burst.len, dut_->o_m_awsize, dut_->o_m_awburst, "write");
      check_attributes(dut_->o_m_awcache, dut_->o_m_awprot, "write");
      aw_queue_.push_back(burst);
      aw_count_by_id_[burst.id & 15]++;
      writes_out_++;
      if (writes_out_ > writes_out_max_) writes_out_max_ = writes_out_;
      if (writes_out_ > 4) protocol_errors_.push_back("more than four writes outstanding");
    }
    if (w_fire_) {
      WriteBurst* target = nullptr;
      for (auto& burst : aw_queue_) {
        if (burst.beats <= burst.len) {
          target = &burst;
          break;
        }
      }
      if (!target) {
        protocol_errors_.push_back("W beat without an address");
      } else {
        target->data.push_back(dut_->o_m_wdata);
        target->beats++;
        bool last = target->beats == target->len + 1;
        if (bool(dut_->o_m_wlast) != last) protocol_errors_.push_back("WLAST misplaced");
        if (dut_->o_m_wstrb != 0xFF) protocol_errors_.push_back("partial strobe");
        if (last) finish_write(*target);
      }
    }
    if (b_fire_) {
      b_queue_.pop_front();
      writes_out_--;
    }
    if (ar_fire_) {
      ReadBurst burst{dut_->o_m_araddr, dut_->o_m_arlen};
      check_burst(burst.addr, burst.len, dut_->o_m_arsize, dut_->o_m_arburst, "read");
      check_attributes(dut_->o_m_arcache, dut_->o_m_arprot, "read");
      ar_queue_.push_back(burst);
      reads_out_++;
      if (reads_out_ > 2) protocol_errors_.push_back("more than two reads outstanding");
    }
    if (r_fire_) {
      ReadBurst& burst = ar_queue_.front();
      burst.beat++;
      if (burst.beat == burst.len + 1) {
        ar_queue_.pop_front();
        reads_out_--;
      }
    }
    for (int lane = 0; lane < 2; lane++) {
      if (cw_fire_[lane]) {
        uint32_t addr = (dut_->o_cw_addr >> (13 * lane)) & 0x1FFF;
        const uint32_t* data = &dut_->o_cw_data[0];
        code_writes_.push_back({lane, int(addr >> 9), int(addr & 0x1FF),
                                get_bits(data, 64 * lane, 64),
                                bool((dut_->o_cw_corrupt >> lane) & 1)});
      }
    }
    for (int c = 0; c < kChannels; c++) {
      if ((dut_->o_load_busy >> c) & 1) load_busy_seen_[c] = true;
    }
    if (dut_->o_fft_abort) abort_pulses_++;
    if (dut_->o_cmd_valid) {
      cmds_.push_back(std::vector<uint32_t>(&dut_->o_cmd[0], &dut_->o_cmd[0] + 12));
    }
    for (int lane = 0; lane < 2; lane++) {
      if ((dut_->o_reload_done >> lane) & 1) {
        int slot = (dut_->o_reload_slot >> (4 * lane)) & 15;
        reloads_.push_back({lane, slot, bool((dut_->o_reload_ok >> lane) & 1)});
        reload_req_ &= ~(1u << (16 * lane + slot));
      }
    }
  }

  // The drop stage takes one of loop engine and time base per cycle, in that order, and the wait
  // stage one of verification and peak search. A record taken by both stages in the same cycle
  // is placed drop stage first.
  void sample_events() {
    bool loop_valid = dut_->i_loop_ev_valid;
    bool ver_valid = dut_->i_ver_ev_valid;
    bool tb_valid = dut_->i_tb_ev_valid;
    bool loop_taken = loop_valid && dut_->o_loop_ev_ready;
    int taken = int(loop_taken) + int(ver_fire_) + int(tb_fire_) + int(acq_fire_);
    if (int(loop_taken) + int(tb_fire_) > 1) {
      protocol_errors_.push_back("more than one event taken by the drop stage");
    }
    if (int(ver_fire_) + int(acq_fire_) > 1) {
      protocol_errors_.push_back("more than one record taken by the wait stage");
    }
    if (tb_fire_ && loop_valid) {
      protocol_errors_.push_back("time-base event taken ahead of a loop-engine push");
    }
    if (acq_fire_ && ver_valid) {
      protocol_errors_.push_back("acquisition result taken ahead of a verification event");
    }
    if (!log_events_) return;

    if (ver_valid && tb_valid) ver_tb_contests_++;
    if (loop_valid && (ver_valid || tb_valid)) loop_contests_++;
    if ((ver_valid || tb_valid) && taken == 0) waiting_stalls_++;
    if (loop_valid) {
      event_log_.push_back({kFromLoop, loop_taken, wide(&dut_->i_loop_ev[0], 7)});
    }
    if (tb_fire_) event_log_.push_back({kFromTimeBase, true, wide(&dut_->i_tb_ev[0], 7)});
    if (ver_fire_) event_log_.push_back({kFromVerify, true, wide(&dut_->i_ver_ev[0], 7)});
  }

  static std::vector<uint32_t> wide(const uint32_t* src, int words) {
    return std::vector<uint32_t>(src, src + words);
  }

  void check_attributes(int cache, int prot, const char* kind) {
    if (cache != 0x3) protocol_errors_.push_back(std::string(kind) + " AxCACHE not 0011");
    if (prot != 0) protocol_errors_.push_back(std::string(kind) + " AxPROT not 000");
  }

  void check_burst(uint64_t addr, int len, int size, int burst, const char* kind) {
    if (len > 15) protocol_errors_.push_back(std::string(kind) + " burst over 16 beats");
    if (size != 3) protocol_errors_.push_back(std::string(kind) + " size not 8 bytes");
    if (burst != 1) protocol_errors_.push_back(std::string(kind) + " burst not INCR");
    if ((addr & 0xFFF) + 8 * (len + 1) > 0x1000) {
      protocol_errors_.push_back(std::string(kind) + " burst crosses 4 KB");
    }
    if (addr & 7) protocol_errors_.push_back(std::string(kind) + " unaligned");
  }

  void finish_write(WriteBurst& burst) {
    bool error = write_error_at_.count(burst.addr) != 0;
    if (!error) {
      for (size_t i = 0; i < burst.data.size(); i++) mem_[burst.addr + 8 * i] = burst.data[i];
    }
    write_log_.push_back({burst.addr, burst.len + 1});
    uint64_t delay = b_delay_min_ + rng_() % (b_delay_max_ - b_delay_min_ + 1);
    uint64_t due = std::max(cycle_ + delay, last_b_due_ + 1);
    last_b_due_ = due;
    b_queue_.push_back({due, burst.id, error ? 2 : 0});
    aw_queue_.pop_front();
  }

  void drive_models() {
    // The loop engine releases a kept set with the dump of its boundary, here in the next cycle.
    dut_->i_prior_release = 0;
    for (int c = 0; auto_release_ && c < kChannels; c++) {
      if ((dut_->o_prior_valid >> c) & 1u) {
        dut_->i_prior_release = 1;
        dut_->i_prior_channel = c;
        break;
      }
    }
    dut_->i_m_awready = chance(ready_percent_);
    dut_->i_m_wready = chance(ready_percent_);
    dut_->i_m_arready = chance(ready_percent_);
    if (!b_queue_.empty() && b_queue_.front().due <= cycle_) {
      dut_->i_m_bvalid = 1;
      dut_->i_m_bid = b_queue_.front().id;
      dut_->i_m_bresp = b_queue_.front().resp;
    } else {
      dut_->i_m_bvalid = 0;
    }
    if (!ar_queue_.empty() && (dut_->i_m_rvalid && !r_fire_ ? true : chance(ready_percent_))) {
      ReadBurst& burst = ar_queue_.front();
      uint64_t addr = burst.addr + 8 * burst.beat;
      dut_->i_m_rvalid = 1;
      dut_->i_m_rid = 4;
      dut_->i_m_rdata = mem_.count(addr) ? mem_[addr] : 0;
      dut_->i_m_rresp = read_error_at_.count(addr) ? 2 : 0;
      dut_->i_m_rlast = burst.beat == burst.len;
    } else {
      dut_->i_m_rvalid = 0;
    }
    uint32_t cw_ready = 0;
    for (int lane = 0; lane < 2; lane++) {
      if (chance(cw_ready_percent_)) cw_ready |= 1u << lane;
    }
    dut_->i_cw_ready = cw_ready;
    dut_->i_reload_req = reload_req_;

    // waiting sources hold until taken
    if (tb_fire_) tb_events_.pop_front();
    if (ver_fire_) ver_events_.pop_front();
    if (meas_fire_) meas_recs_.pop_front();
    if (acq_fire_) acq_recs_.pop_front();
    dut_->i_tb_ev_valid = !tb_events_.empty();
    if (!tb_events_.empty()) copy_wide(&dut_->i_tb_ev[0], tb_events_.front(), 7);
    dut_->i_ver_ev_valid = !ver_events_.empty();
    if (!ver_events_.empty()) copy_wide(&dut_->i_ver_ev[0], ver_events_.front(), 7);
    dut_->i_meas_valid = !meas_recs_.empty();
    if (!meas_recs_.empty()) copy_wide(&dut_->i_meas[0], meas_recs_.front(), 16);
    dut_->i_acq_valid = !acq_recs_.empty();
    if (!acq_recs_.empty()) copy_wide(&dut_->i_acq[0], acq_recs_.front(), (kAcq.total + 31) / 32);
    dut_->i_loop_ev_valid = 0;
    dut_->i_corr_valid = 0;
    dut_->i_bnd_valid = 0;
  }

  static void copy_wide(uint32_t* dst, const std::vector<uint32_t>& src, int words) {
    for (int i = 0; i < words; i++) dst[i] = i < int(src.size()) ? src[i] : 0;
  }

  // AXI4-LITE DRIVER
  // AW and W are offered with independent random delays so both orders occur.
  int write(uint32_t addr, uint32_t data, uint32_t strb = 0xF) {
    int aw_wait = rng_() % 3, w_wait = rng_() % 3;
    bool aw_done = false, w_done = false;
    note_commit(addr, data, strb);
    dut_->i_s_awaddr = addr;
    dut_->i_s_wdata = data;
    dut_->i_s_wstrb = strb;
    dut_->i_s_bready = 0;
    int guard = 0;
    while (!(aw_done && w_done)) {
      dut_->i_s_awvalid = !aw_done && aw_wait <= 0;
      dut_->i_s_wvalid = !w_done && w_wait <= 0;
      dut_->eval();
      bool aw = dut_->i_s_awvalid && dut_->o_s_awready;
      bool w = dut_->i_s_wvalid && dut_->o_s_wready;
      tick();
      aw_done |= aw;
      w_done |= w;
      aw_wait--;
      w_wait--;
      if (++guard > 1000) return -1;
    }
    dut_->i_s_awvalid = 0;
    dut_->i_s_wvalid = 0;
    while (true) {
      dut_->i_s_bready = chance(60);
      dut_->eval();
      if (dut_->o_s_bvalid && dut_->i_s_bready) {
        int resp = dut_->o_s_bresp;
        tick();
        dut_->i_s_bready = 0;
        if (resp == 0) note_shadow_write(addr, data, strb);
        return resp;
      }
      tick();
      if (++guard > 2000) return -1;
    }
  }

  int read(uint32_t addr, uint32_t* data) {
    dut_->i_s_araddr = addr;
    dut_->i_s_arvalid = 1;
    dut_->i_s_rready = 0;
    int guard = 0;
    while (true) {
      dut_->eval();
      bool take = dut_->o_s_arready;
      tick();
      if (take) break;
      if (++guard > 1000) return -1;
    }
    dut_->i_s_arvalid = 0;
    while (true) {
      dut_->i_s_rready = chance(60);
      dut_->eval();
      if (dut_->o_s_rvalid && dut_->i_s_rready) {
        *data = dut_->o_s_rdata;
        int resp = dut_->o_s_rresp;
        tick();
        dut_->i_s_rready = 0;
        return resp;
      }
      tick();
      if (++guard > 2000) return -1;
    }
  }

  uint32_t rd(uint32_t addr) {
    uint32_t data = 0xFFFFFFFF;
    int resp = read(addr, &data);
    if (resp != 0) {
      std::printf("  read of 0x%04x answered %d\n", addr, resp);
    }
    return data;
  }

  bool wait_for(const std::function<bool()>& done, int limit) {
    for (int i = 0; i < limit; i++) {
      if (done()) return true;
      tick();
    }
    return done();
  }
};

// CHECKS
struct Checker {
  int fails = 0;
  void operator()(bool ok, const char* what) {
    if (!ok) {
      fails++;
      std::printf("  check failed: %s\n", what);
    }
  }
  template <typename T>
  void eq(T got, T want, const char* what) {
    if (got != want) {
      fails++;
      std::printf("  check failed: %s: got 0x%llx, want 0x%llx\n", what,
                  (unsigned long long)got, (unsigned long long)want);
    }
  }
};

// REFERENCE RECORDS
// Event record beats as records.rst lays them out.
std::vector<uint64_t> event_beats(const std::vector<uint32_t>& ev) {
  std::vector<uint64_t> beats(16, 0);
  const uint32_t* w = ev.data();
  beats[0] = kRecEvent | (get_bits(w, kEvent.lsb("channel"), 8) << 8) |
             (get_bits(w, kEvent.lsb("code"), 8) << 16) | (get_bits(w, kEvent.lsb("id"), 8) << 24) |
             (get_bits(w, kEvent.lsb("flags"), 8) << 32);
  beats[1] = get_bits(w, kEvent.lsb("sample"), 64);
  beats[2] = get_bits(w, kEvent.lsb("args"), 64);
  beats[3] = get_bits(w, kEvent.lsb("args") + 64, 64);
  return beats;
}

std::vector<uint64_t> acq_beats(const std::vector<uint32_t>& acq) {
  std::vector<uint64_t> beats(16, 0);
  const uint32_t* w = acq.data();
  beats[0] = kRecEvent | (get_bits(w, kAcq.lsb("channel"), 5) << 8) | (uint64_t(0x01) << 16) |
             (get_bits(w, kAcq.lsb("id"), 8) << 24);
  beats[1] = get_bits(w, kAcq.lsb("start"), 64);
  beats[2] = get_bits(w, kAcq.lsb("floor_sum"), 64);
  beats[3] = get_bits(w, kAcq.lsb("floor_exponent"), 8) |
             (get_bits(w, kAcq.lsb("capture_bad"), 1) << 8) |
             (get_bits(w, kAcq.lsb("aborted"), 1) << 9) |
             (get_bits(w, kAcq.lsb("pass_floor"), 1) << 10) |
             (get_bits(w, kAcq.lsb("pass_second"), 1) << 11) |
             (get_bits(w, kAcq.lsb("count"), 4) << 12) |
             (get_bits(w, kAcq.lsb("saturated"), 32) << 32);
  for (int i = 0; i < 8; i++) {
    beats[4 + i] = get_bits(w, kAcq.lsb("cands") + 64 * i, 48);
  }
  return beats;
}

std::vector<uint32_t> random_bits(std::mt19937_64& rng, int bits) {
  std::vector<uint32_t> words((bits + 31) / 32);
  for (auto& word : words) word = uint32_t(rng());
  if (bits % 32) words.back() &= (1u << (bits % 32)) - 1;
  return words;
}

std::vector<uint32_t> make_event(std::mt19937_64& rng, int code, int channel) {
  std::vector<uint32_t> ev = random_bits(rng, kEvent.total);
  set_bits(ev.data(), kEvent.lsb("code"), 8, code);
  set_bits(ev.data(), kEvent.lsb("channel"), 8, channel);
  return ev;
}

bool record_matches(Bench& bench, uint64_t addr, const std::vector<uint64_t>& beats) {
  for (size_t i = 0; i < beats.size(); i++) {
    auto it = bench.mem_.find(addr + 8 * i);
    uint64_t got = it == bench.mem_.end() ? 0xBAD0BAD0BAD0BAD0ull : it->second;
    if (got != beats[i]) {
      std::printf("  record at 0x%llx beat %zu: got 0x%016llx, want 0x%016llx\n",
                  (unsigned long long)addr, i, (unsigned long long)got,
                  (unsigned long long)beats[i]);
      return false;
    }
  }
  return true;
}

uint32_t ring_reg(int ring, int offset) { return kRingBase + 0x20 * ring + offset; }

void setup_ring(Bench& bench, int ring, uint64_t base, int log2_size) {
  bench.write(ring_reg(ring, kRingCtrl), 0);
  bench.write(ring_reg(ring, 0x00), uint32_t(base));
  bench.write(ring_reg(ring, 0x04), uint32_t(base >> 32));
  bench.write(ring_reg(ring, kRingCtrl), (log2_size << 8) | 1);
}

// TESTS
bool test_reset_and_identity(Bench& bench) {
  Checker check;
  bench.dut_->i_rst_n = 0;
  bench.in_reset_violation_ = false;
  bench.dut_->i_s_arvalid = 1;
  bench.dut_->i_s_araddr = 0x000;
  bench.run(5);
  check(!bench.in_reset_violation_, "ready and valid outputs low during reset");
  bench.dut_->i_rst_n = 1;
  bench.dut_->eval();
  check(!bench.dut_->o_s_arready, "ready still low in the first cycle after reset");
  bench.tick();
  check(bench.dut_->o_s_arready, "second cycle after reset accepts a read");
  bench.tick();
  bench.dut_->i_s_arvalid = 0;
  bench.dut_->i_s_rready = 1;
  check(bench.wait_for([&] { return bool(bench.dut_->o_s_rvalid); }, 50), "first read answered");
  check.eq<uint32_t>(bench.dut_->o_s_rdata, 0x4D4C5331, "ID from the first access");
  bench.tick();
  bench.dut_->i_s_rready = 0;
  check.eq<uint32_t>(bench.rd(0x000), 0x4D4C5331, "ID");
  uint32_t params = 12 | (kChannels << 8) | (4 << 16) | (28 << 24);
  check.eq<uint32_t>(bench.rd(0x004), params, "PARAMS");
  check.eq<uint32_t>(bench.rd(0x008), 1023, "CODE_CHIPS");
  return check.fails == 0;
}

bool test_global_registers(Bench& bench) {
  Checker check;
  check.eq<uint32_t>(bench.rd(0x030), 400, "UPDATE_DELAY reset");
  check.eq<uint32_t>(bench.rd(0x034), 0x20000051, "TMBOC_LO reset");
  check.eq<uint32_t>(bench.rd(0x03C), 13120, "HALF_BIN_WORD reset");
  check.eq(bench.write(0x010, 0xF), 0, "CTRL write");
  check.eq<uint32_t>(bench.rd(0x010), 0xF, "CTRL readback");
  check.eq(bench.write(0x030, 0x12345678, 0x1), 0, "UPDATE_DELAY byte write");
  check.eq<uint32_t>(bench.rd(0x030), (400 & ~0xFFu) | 0x78, "UPDATE_DELAY byte lane 0 only");
  check.eq(bench.write(0x000, 0x1), 0, "write to read-only ID is OKAY");
  check.eq<uint32_t>(bench.rd(0x000), 0x4D4C5331, "ID unchanged");
  check.eq(bench.write(0x038, 0x3), 0, "TMBOC_HI write");
  check.eq<uint32_t>(bench.rd(0x038), 0x1, "TMBOC_HI holds bit 0 only");
  check.eq(bench.write(0x044, 0xA5A5A5A5), 0, "SNAP_EPOCH_HI write");
  check.eq<uint32_t>(bench.rd(0x044), 0xA5A5A5A5, "SNAP_EPOCH_HI readback");
  return check.fails == 0;
}

bool test_unmapped(Bench& bench) {
  Checker check;
  uint32_t data;
  const uint32_t reads[] = {0x00C, 0x058, 0x1C0, 0x180, 0x238, 0x600, 0x0FFC, 0x3FC, 0x001, 0x1002,
                            0x1000 + 0x80 * kChannels, 0x1024, 0x105C, 0x2000};
  for (uint32_t addr : reads) {
    char what[64];
    std::snprintf(what, sizeof what, "read of unmapped 0x%04x is SLVERR", addr);
    check.eq(bench.read(addr, &data), 2, what);
  }
  check.eq(bench.write(0x00C, 1), 2, "write of unmapped 0x00C is SLVERR");
  check.eq(bench.write(0x1000 + 0x80 * kChannels, 1), 2, "write past the last channel");
  return check.fails == 0;
}

bool test_time_latch(Bench& bench) {
  Checker check;
  bench.time_ = 0x0000000500000007ull;
  check.eq<uint32_t>(bench.rd(0x018), 0x7, "TIME_LO");
  bench.time_ = 0x0000000900000008ull;
  check.eq<uint32_t>(bench.rd(0x01C), 0x5, "TIME_HI as latched by the TIME_LO read");
  check.eq<uint32_t>(bench.rd(0x018), 0x8, "TIME_LO again");
  check.eq<uint32_t>(bench.rd(0x01C), 0x9, "TIME_HI latched again");
  return check.fails == 0;
}

// Job decode as the job descriptor table states it.
std::vector<uint32_t> expected_job(const uint32_t* words) {
  std::vector<uint32_t> job((kJob.total + 31) / 32, 0);
  auto put = [&](const char* name, uint64_t value) {
    set_bits(job.data(), kJob.lsb(name), kJob.width(name), value);
  };
  put("id", words[0] & 0xFF);
  put("channel", (words[0] >> 8) & 0x1F);
  put("band", (words[0] >> 13) & 1);
  put("signal_type", (words[0] >> 14) & 3);
  put("half_bin", (words[0] >> 16) & 1);
  if ((words[0] >> 16) & 1) put("half_bin_word", ((words[0] >> 14) & 3) == 3 ? 16400u : 13120u);
  put("reuse_capture", (words[0] >> 17) & 1);
  put("confirm", (words[0] >> 18) & 1);
  put("cap_shift", (words[0] >> 19) & 7);
  put("carr_word", words[1]);
  put("code_rate", words[2]);
  put("dwell", words[3]);
  put("step", uint64_t(words[4]) | uint64_t(words[5] >> 24) << 32);
  put("bin_count", words[5] & 0x1FF);
  put("bin_first", (words[5] >> 16) & 0xFF);
  put("thr_floor", words[6] & 0xFFFF);
  put("thr_second", words[6] >> 16);
  put("window", words[7] & 0xFFFF);
  put("confirm_m", (words[7] >> 16) & 0xF);
  put("confirm_n", (words[7] >> 20) & 0xF);
  put("confirm_thr", (words[7] >> 24) & 0xFF);
  return job;
}

// Grid step of a staged descriptor, and the Acquisition limit of 21 points a sample.
uint64_t staged_step(const uint32_t* words) { return uint64_t(words[4]) | uint64_t(words[5] >> 24) << 32; }

bool step_refused(const uint32_t* words) { return staged_step(words) > (uint64_t(21) << 32); }

bool test_job_queue(Bench& bench) {
  Checker check;
  std::vector<std::vector<uint32_t>> pushed;
  bench.dut_->i_job_ready = 0;
  // A push whose channel field is not below the build's channel count, whose code rate is
  // above 3/4 chip a sample, that names an E1C job on the L2 band, or whose grid step is
  // above 21 points a sample, is refused.
  uint32_t last_word0 = 0;
  unsigned refused = 0, refused_rate = 0, refused_band = 0, refused_step = 0, attempts = 0;
  while (pushed.size() < 8) {
    uint32_t words[8];
    for (int w = 0; w < 8; w++) {
      words[w] = uint32_t(bench.rng_());
    }
    // Draw the integer part of the step from 0 to 31, so that both sides of the limit come up.
    words[5] = (words[5] & 0x00FFFFFFu) | (uint32_t(bench.rng_() % 32) << 24);
    // The first two pushes sit on either side of the code rate limit.
    if (attempts < 2) {
      words[0] &= ~(0x1Fu << 8);
      words[2] = attempts == 0 ? 0xC0000000u : 0xC0000001u;
      words[5] &= 0x00FFFFFFu;
    }
    // The third is an E1C job on the L2 band, otherwise valid.
    if (attempts == 2) {
      words[0] = (words[0] & ~(0x1Fu << 8)) | (3u << 14) | (1u << 13);
      words[2] = 0x40000000u;
      words[5] &= 0x00FFFFFFu;
    }
    // The fourth has a step just above 21 points a sample, otherwise valid.
    if (attempts == 3) {
      words[0] &= ~((0x1Fu << 8) | (1u << 13));
      words[2] = 0x40000000u;
      words[4] |= 1u;
      words[5] = (words[5] & 0x00FFFFFFu) | (21u << 24);
    }
    attempts++;
    for (int w = 0; w < 8; w++) {
      check.eq(bench.write(0x200 + 4 * w, words[w]), 0, "JOB_W write");
    }
    last_word0 = words[0];
    const bool bad_channel = int((words[0] >> 8) & 0x1F) >= kChannels;
    const bool bad_rate = words[2] > 0xC0000000u;
    const bool bad_band = ((words[0] >> 14) & 3) == 3 && ((words[0] >> 13) & 1) == 1;
    const bool bad_step = step_refused(words);
    const bool bad = bad_channel || bad_rate || bad_band || bad_step;
    check.eq(bench.write(0x220, 1), bad ? 2 : 0,
             bad_channel ? "JOB_PUSH of a channel past the build"
             : bad_rate  ? "JOB_PUSH of a code rate above 0xC0000000"
             : bad_band  ? "JOB_PUSH of an E1C job on the L2 band"
             : bad_step  ? "JOB_PUSH of a grid step above 21 points"
                         : "JOB_PUSH with room");
    if (bad) {
      refused++;
      refused_rate += bad_rate && !bad_channel;
      refused_band += bad_band && !bad_rate && !bad_channel;
      refused_step += bad_step && !bad_band && !bad_rate && !bad_channel;
      check.eq<uint32_t>(bench.rd(0x224) & 0xF, uint32_t(pushed.size()), "refused push enqueued nothing");
    } else {
      pushed.push_back(expected_job(words));
    }
  }
  check(refused > refused_rate + refused_band + refused_step, "a push past the channel count was drawn");
  check(refused_rate > 0, "a push above the code rate limit was drawn");
  check(refused_band > 0, "an E1C push on the L2 band was drawn");
  check(refused_step > 0, "a push above the step limit was drawn");
  check.eq<uint32_t>(bench.rd(0x224) & 0xF, 8, "JOB_STATUS holds 8");
  check.eq(bench.write(0x220, 1), 2, "JOB_PUSH into a full queue is SLVERR");
  check.eq<uint32_t>(bench.rd(0x224) & 0xF, 8, "full push enqueued nothing");
  check.eq<uint32_t>(bench.rd(0x014) >> 8 & 0xF, 8, "STATUS jobs queued");
  for (int j = 0; j < 8; j++) {
    bench.dut_->eval();
    check(bench.dut_->o_job_valid, "job offered");
    bool same = true;
    for (int i = 0; i < kJob.total; i++) {
      if (get_bits(&bench.dut_->o_job[0], i, 1) != get_bits(pushed[j].data(), i, 1)) same = false;
    }
    check(same, "job fields decoded from the descriptor, in push order");
    bench.dut_->i_job_ready = 1;
    bench.tick();
    bench.dut_->i_job_ready = 0;
  }
  bench.tick();
  check(!bench.dut_->o_job_valid, "queue empty after eight pops");
  check.eq(bench.write(0x200, last_word0 & ~0x1F00u), 0, "JOB_W0 for channel 0");
  for (int j = 0; j < 3; j++) bench.write(0x220, 1);
  check.eq<uint32_t>(bench.rd(0x224) & 0xF, 3, "three queued");
  check.eq(bench.write(0x228, 1), 0, "flush");
  check.eq<uint32_t>(bench.rd(0x224) & 0xF, 0, "flushed");
  int before = bench.abort_pulses_;
  check.eq(bench.write(0x228, 2), 0, "abort");
  bench.run(3);
  check.eq(bench.abort_pulses_ - before, 1, "one abort pulse");
  return check.fails == 0;
}

// Pushes at the shortest dwell whose step the capture can fill, and one sample shorter, for
// two FFT sizes, then at the step limit itself and one unit above it.
bool test_job_step_limit(Bench& bench) {
  Checker check;
  bench.dut_->i_job_ready = 0;
  struct Job {
    uint32_t signal;
    uint32_t half_bin;
  };
  const Job jobs[] = {{MLS_SIGNAL_L1C_PILOT, 0}, {MLS_SIGNAL_E1C, 1}};
  std::vector<uint64_t> steps;
  for (uint64_t points : {2048ull, 65536ull}) {
    const uint64_t dwell = (points + 20) / 21;
    for (uint64_t length : {dwell, dwell - 1}) steps.push_back(((points << 32) + length - 1) / length);
  }
  steps.push_back(uint64_t(21) << 32);
  steps.push_back((uint64_t(21) << 32) + 1);
  unsigned accepted = 0, refused = 0;
  uint32_t words[8] = {};
  for (const Job& job : jobs) {
    for (size_t k = 0; k < steps.size(); k++) {
      check.eq(bench.write(0x228, 1), 0, "flush");
      for (int w = 0; w < 8; w++) words[w] = uint32_t(bench.rng_());
      words[0] = (words[0] & 0xFF) | (job.signal << 14) | (job.half_bin << 16);
      words[2] = 0x40000000u;
      words[4] = uint32_t(steps[k]);
      words[5] = (words[5] & 0x00FFFFFFu) | uint32_t(steps[k] >> 32) << 24;
      for (int w = 0; w < 8; w++) check.eq(bench.write(0x200 + 4 * w, words[w]), 0, "JOB_W write");
      const bool bad = step_refused(words);
      check(bad == (k % 2 == 1), "bench steps alternate about the limit");
      check.eq(bench.write(0x220, 1), bad ? 2 : 0,
               bad ? "JOB_PUSH above the step limit" : "JOB_PUSH at the step limit");
      check.eq<uint32_t>(bench.rd(0x224) & 0xF, bad ? 0 : 1, "jobs queued after the push");
      if (!bad) {
        bench.dut_->eval();
        const std::vector<uint32_t> want = expected_job(words);
        bool same = bool(bench.dut_->o_job_valid);
        for (int i = 0; i < kJob.total; i++) {
          if (get_bits(&bench.dut_->o_job[0], i, 1) != get_bits(want.data(), i, 1)) same = false;
        }
        check(same, "accepted job decoded from the descriptor");
      }
      (bad ? refused : accepted)++;
    }
  }
  check.eq(accepted, 6u, "pushes accepted");
  check.eq(refused, 6u, "pushes refused");

  // Leave a valid descriptor staged for the tests that push by channel alone.
  words[0] &= 0xFF;
  words[4] = 0;
  words[5] &= 0x00FFFFFFu;
  check.eq(bench.write(0x200, words[0]), 0, "JOB_W0 restored");
  check.eq(bench.write(0x210, words[4]), 0, "JOB_W4 restored");
  check.eq(bench.write(0x214, words[5]), 0, "JOB_W5 restored");
  check.eq(bench.write(0x228, 1), 0, "flush");
  return check.fails == 0;
}

bool test_unit_windows(Bench& bench) {
  Checker check;
  uint32_t data = 0;
  uint64_t start = bench.cycle_;
  check.eq(bench.read(0x404, &data), 2, "silent loop window answers SLVERR");
  check(bench.cycle_ - start >= 64, "after the time-out");
  check.eq(bench.read(0x508, &data), 0, "verification window read");
  check.eq<uint32_t>(data, 0xC0DE5008, "verification read data and offset");
  check.eq(bench.write(0x500, 0xDEAD0000), 2, "unit error passed back as SLVERR");
  check.eq(bench.write(0x504, 0x1), 0, "unit write OKAY");
  return check.fails == 0;
}

void set_state(Bench& bench, int channel, int state) {
  uint32_t states = bench.dut_->i_chan_state;
  states &= ~(7u << (3 * channel));
  states |= uint32_t(state) << (3 * channel);
  bench.dut_->i_chan_state = states;
}

void boundary(Bench& bench, int lane, int slot, uint64_t sample) {
  bench.dut_->i_bnd_valid = 1u << lane;
  bench.dut_->i_bnd_slot = uint32_t(slot) << (4 * lane);
  set_bits(&bench.dut_->i_bnd_sample[0], 64 * lane, 64, sample);
  bench.dut_->i_clk = 0;
  bench.dut_->i_time = bench.time_;
  bench.dut_->eval();
  bench.sample_edge();
  bench.dut_->i_clk = 1;
  bench.dut_->eval();
  bench.cycle_++;
  bench.drive_models();
  bench.dut_->i_clk = 0;
  bench.dut_->eval();
  bench.run(3);
}

ChannelSet random_set(std::mt19937_64& rng) {
  ChannelSet set;
  for (auto& word : set.words) word = uint32_t(rng());
  set.words[0] &= 0xFFFFF;
  if ((set.words[0] >> 19) & set.words[0] & 1) set.words[0] &= ~(1u << 19);  // signal code 3 is refused
  set.words[1] &= 0x7FFF;
  set.words[2] &= 0x7FFF;
  set.words[3] &= 0x7FF;
  set.words[8] &= 0xFFFFF;
  return set;
}

bool applied_matches(Bench& bench, int channel, const ChannelSet& set) {
  const uint32_t* cfg = &bench.dut_->o_chan_cfg[0];
  int base = kCfg.total * channel;
  auto field = [&](const char* name) {
    return get_bits(cfg, base + kCfg.lsb(name), kCfg.width(name));
  };
  uint32_t w0 = uint32_t((field("signal_type") & 1) | field("band") << 1 | field("arm_s1") << 2 |
                         field("arm_s2") << 6 | field("profile") << 11 |
                         field("auto_handover") << 13 | field("pair") << 14 |
                         (field("signal_type") >> 1) << 19);
  return w0 == set.words[0] && field("code_len") == set.words[1] &&
         field("dump_chips") == set.words[2] && field("sec_len") == set.words[3] &&
         field("cm_taps") == set.words[4] && field("cm_init") == set.words[5] &&
         field("cl_taps") == set.words[6] && field("cl_init") == set.words[7] &&
         field("cl_len") == set.words[8];
}

bool test_commit_and_freeze(Bench& bench) {
  Checker check;
  const int channel = 1;  // lane 0, slot 1
  uint32_t window = 0x1000 + 0x80 * channel;
  set_state(bench, channel, 2);
  ChannelSet set = random_set(bench.rng_);
  for (int w = 0; w < 9; w++) check.eq(bench.write(window + 4 * w, set.words[w]), 0, "set write");
  for (int w = 0; w < 9; w++) check.eq<uint32_t>(bench.rd(window + 4 * w), set.words[w], "set readback");
  bench.time_ = 1000;
  check.eq(bench.write(window + 0x30, 1), 0, "COMMIT");
  check.eq<uint32_t>(bench.rd(window + 0x30), 1, "COMMIT reads 1 while frozen");
  check.eq(bench.write(window + 0x00, 0), 2, "write to a frozen set is SLVERR");
  check.eq<uint32_t>(bench.rd(window + 0x00), set.words[0], "frozen set unchanged");
  check(!applied_matches(bench, channel, set), "not applied before a boundary");
  boundary(bench, 0, 1, 1000);
  check(!applied_matches(bench, channel, set), "boundary at the stamp does not apply");
  boundary(bench, 0, 0, 2000);
  boundary(bench, 1, 1, 2000);
  check(!applied_matches(bench, channel, set), "other channels' boundaries do not apply");
  boundary(bench, 0, 1, 1001);
  check(applied_matches(bench, channel, set), "first boundary after the stamp applies");
  check.eq<uint32_t>(bench.rd(window + 0x30), 0, "COMMIT reads 0 once applied");
  check.eq(bench.write(window + 0x00, 5), 0, "set writable again");

  const int idle = 2;  // lane 1, slot 0
  uint32_t idle_window = 0x1000 + 0x80 * idle;
  set_state(bench, idle, 0);
  ChannelSet idle_set = random_set(bench.rng_);
  for (int w = 0; w < 9; w++) bench.write(idle_window + 4 * w, idle_set.words[w]);
  check.eq(bench.write(idle_window + 0x30, 1), 0, "COMMIT on an idle channel");
  bench.run(2);
  check(applied_matches(bench, idle, idle_set), "idle channel applies at once");
  check.eq<uint32_t>(bench.rd(idle_window + 0x38), 0, "STATE reads IDLE");
  set_state(bench, channel, 0);
  return check.fails == 0;
}

// A set applied at a boundary keeps the loop engine's fields of the set it replaced, named by the
// boundary's sample, until the engine releases it. A set applied to an idle channel keeps none.
bool test_prior_sets(Bench& bench) {
  Checker check;
  const int channel = kLaneChannels + 1;  // lane 1, slot 1
  const int lane = 1, slot = 1;
  uint32_t window = 0x1000 + 0x80 * channel;
  auto prior_field = [&](int c, const char* name) {
    return get_bits(&bench.dut_->o_prior_cfg[0], kCfg.total * c + kCfg.lsb(name), kCfg.width(name));
  };
  auto prior_valid = [&](int c) { return (bench.dut_->o_prior_valid >> c) & 1u; };
  auto prior_sample = [&](int c) { return get_bits(&bench.dut_->o_prior_sample[0], 32 * c, 16); };
  auto release = [&](int c) {
    bench.dut_->i_prior_release = 1;
    bench.dut_->i_prior_channel = c;
    bench.tick();
    bench.dut_->i_prior_release = 0;
    bench.run(2);
  };

  bench.auto_release_ = false;
  set_state(bench, channel, 0);
  ChannelSet first = random_set(bench.rng_);
  for (int w = 0; w < 9; w++) bench.write(window + 4 * w, first.words[w]);
  check.eq(bench.write(window + 0x30, 1), 0, "COMMIT on an idle channel");
  bench.run(2);
  check(applied_matches(bench, channel, first), "idle channel applies at once");
  check.eq<uint32_t>(prior_valid(channel), 0, "an idle apply keeps no prior set");

  set_state(bench, channel, 2);
  ChannelSet second = random_set(bench.rng_);
  for (int w = 0; w < 9; w++) bench.write(window + 4 * w, second.words[w]);
  bench.time_ = 0x123456789;
  check.eq(bench.write(window + 0x30, 1), 0, "COMMIT on a tracking channel");
  boundary(bench, lane, slot, 0x12345678A);
  check(applied_matches(bench, channel, second), "the boundary applies the set");
  check.eq<uint32_t>(prior_valid(channel), 1, "the replaced set is kept");
  check.eq<uint64_t>(prior_sample(channel), 0x678A, "named by the boundary sample");
  check.eq<uint64_t>(prior_field(channel, "signal_type"), (first.words[0] & 1) | ((first.words[0] >> 19) & 1) << 1,
                     "kept signal");
  check.eq<uint64_t>(prior_field(channel, "profile"), (first.words[0] >> 11) & 3, "kept profile");
  check.eq<uint64_t>(prior_field(channel, "code_len"), first.words[1], "kept CODE_LEN");
  check.eq<uint64_t>(prior_field(channel, "dump_chips"), first.words[2], "kept DUMP_CHIPS");
  check.eq<uint64_t>(prior_field(channel, "sec_len"), first.words[3], "kept SEC_LEN");
  check.eq<uint64_t>(prior_field(channel, "cm_taps") | prior_field(channel, "arm_s2") | prior_field(channel, "pair"),
                     0, "fields the engine does not read are not kept");
  release(channel - 1);
  check.eq<uint32_t>(prior_valid(channel), 1, "another channel's release keeps it");
  release(channel);
  check.eq<uint32_t>(prior_valid(channel), 0, "the engine's release drops it");
  set_state(bench, channel, 0);
  bench.auto_release_ = true;
  return check.fails == 0;
}

bool test_commands(Bench& bench) {
  Checker check;
  const int channel = 3;
  uint32_t window = 0x1000 + 0x80 * channel;
  for (int w = 0; w < 7; w++) {
    check.eq<uint32_t>(bench.rd(0x1000 + 0x40 + 4 * w), 0, "start register reads 0 after reset");
  }
  const uint32_t chips[] = {0, 32, 33, 34, 1023, 10229, 16383, 12345};
  for (uint32_t chip : chips) {
    uint32_t start[7];
    for (auto& word : start) word = uint32_t(bench.rng_());
    start[2] = chip;
    for (int w = 0; w < 7; w++) bench.write(window + 0x40 + 4 * w, start[w]);
    bench.time_ = 5000 + chip;
    size_t before = bench.cmds_.size();
    check.eq(bench.write(window + 0x34, 2), 0, "CMD start");
    bench.run(2);
    check.eq<size_t>(bench.cmds_.size(), before + 1, "one command");
    if (bench.cmds_.size() != before + 1) continue;
    const uint32_t* cmd = bench.cmds_.back().data();
    auto field = [&](const char* name) { return get_bits(cmd, kCmd.lsb(name), kCmd.width(name)); };
    check.eq<uint64_t>(field("channel"), channel, "command channel");
    check.eq<uint64_t>(field("op"), 2, "start op");
    check.eq<uint64_t>(field("stamp"), 5000 + chip, "stamped with the current T");
    check.eq<uint64_t>(field("carr_rate"), start[0], "carrier rate");
    check.eq<uint64_t>(field("code_rate"), start[1], "code rate");
    check.eq<uint64_t>(field("chip"), chip & 0x7FFF, "chip");
    check.eq<uint64_t>(field("code_frac"), start[3], "code fraction");
    check.eq<uint64_t>(field("epoch"), start[4] & 0xFFFF, "epoch");
    check.eq<uint64_t>(field("carr_frac"), start[5], "carrier fraction");
    check.eq<uint64_t>(field("chip_mod33"), (chip & 0x7FFF) % 33, "chip modulo 33");
    check.eq<uint64_t>(field("cl_count"), start[6] & MLS_CHAN_START_CL_MASK, "CL position");
    check.eq<uint64_t>(field("cm_state"), 0, "CM state left to the lane");
    check.eq<uint64_t>(field("cl_state"), 0, "CL state left to the lane");
  }
  check.eq(bench.write(window + MLS_CHAN_START_CL, 0xFFFFFFFF), 0, "START_CL write");
  check.eq<uint32_t>(bench.rd(window + MLS_CHAN_START_CL), MLS_CHAN_START_CL_MASK,
                     "START_CL keeps 20 bits");
  check.eq(bench.write(window + MLS_CHAN_START_CL, 0x5A, 0x1), 0, "START_CL byte write");
  check.eq<uint32_t>(bench.rd(window + MLS_CHAN_START_CL), 0xFFF5A, "START_CL byte lane 0");
  check.eq(bench.write(window + 0x48, 0xAB00, 0x2), 0, "START_CHIP byte write");
  check.eq<uint32_t>(bench.rd(window + 0x48), ((12345 & 0xFF) | 0xAB00) & 0x7FFF,
                     "START_CHIP byte lane 1, 15 bits kept");
  check.eq(bench.write(window + 0x50, 0xFFFFFFFF), 0, "START_EPOCH write");
  check.eq<uint32_t>(bench.rd(window + 0x50), 0xFFFF, "START_EPOCH keeps 16 bits");
  bench.time_ = 77;
  size_t before = bench.cmds_.size();
  check.eq(bench.write(window + 0x34, 1), 0, "CMD stop");
  bench.run(2);
  check.eq<size_t>(bench.cmds_.size(), before + 1, "stop issued");
  if (bench.cmds_.size() == before + 1) {
    const uint32_t* cmd = bench.cmds_.back().data();
    check.eq<uint64_t>(get_bits(cmd, kCmd.lsb("op"), 2), 1, "stop op");
    check.eq<uint64_t>(get_bits(cmd, kCmd.lsb("stamp"), 64), 77, "stop stamp");
  }
  return check.fails == 0;
}

// A write starts at the edge after the later of its AW and W handshakes, and a command is
// stamped with T of that edge. T counts edges here.
struct TimedWrite {
  bool answered = false;
  uint64_t last_take = 0;  // edge of the later handshake
  uint64_t response = 0;   // first edge with BVALID high before it
};

TimedWrite timed_write(Bench& bench, uint32_t addr, uint32_t data) {
  TimedWrite result;
  int aw_wait = int(bench.rng_() % 4), w_wait = int(bench.rng_() % 4);
  bool aw_done = false, w_done = false;
  bench.dut_->i_s_awaddr = addr;
  bench.dut_->i_s_wdata = data;
  bench.dut_->i_s_wstrb = 0xF;
  bench.dut_->i_s_bready = 1;
  int guard = 0;
  while (!result.answered && ++guard < 200) {
    bench.dut_->i_s_awvalid = !aw_done && aw_wait-- <= 0;
    bench.dut_->i_s_wvalid = !w_done && w_wait-- <= 0;
    bench.dut_->eval();
    bool aw = bench.dut_->i_s_awvalid && bench.dut_->o_s_awready;
    bool w = bench.dut_->i_s_wvalid && bench.dut_->o_s_wready;
    bench.time_ = 100000 + bench.cycle_;
    if (aw || w) result.last_take = bench.time_;
    if (bench.dut_->o_s_bvalid) {
      result.answered = true;
      result.response = bench.time_;
    }
    bench.tick();
    aw_done |= aw;
    w_done |= w;
  }
  bench.dut_->i_s_awvalid = 0;
  bench.dut_->i_s_wvalid = 0;
  bench.dut_->i_s_bready = 0;
  return result;
}

bool test_write_timing(Bench& bench) {
  Checker check;
  const uint32_t window = 0x1000 + 0x80 * 3;
  for (int w = 0; w < 7; w++) bench.write(window + 0x40 + 4 * w, uint32_t(bench.rng_()));
  for (int trial = 0; trial < 12; trial++) {
    size_t before = bench.cmds_.size();
    TimedWrite cmd = timed_write(bench, window + 0x34, 2);
    check(cmd.answered, "CMD answered");
    check.eq<size_t>(bench.cmds_.size(), before + 1, "one command");
    if (bench.cmds_.size() != before + 1) continue;
    uint64_t stamp = get_bits(bench.cmds_.back().data(), kCmd.lsb("stamp"), 64);
    check.eq<uint64_t>(stamp, cmd.last_take + 1, "stamped at the edge after the later handshake");
  }

  // A global register answers from the edge after the start.
  for (int trial = 0; trial < 12; trial++) {
    TimedWrite global = timed_write(bench, 0x030, 100 + trial);
    check(global.answered, "UPDATE_DELAY answered");
    check.eq<uint64_t>(global.response, global.last_take + 3, "response edge");
    check.eq<uint32_t>(bench.rd(0x030), 100 + trial, "UPDATE_DELAY written");
  }
  bench.write(0x030, 400);
  return check.fails == 0;
}

bool test_interrupts(Bench& bench) {
  Checker check;
  bench.write(0x020, 0xFFFFFFFF);
  bench.write(0x028, 0xFFFFFFFF);
  bench.write(0x024, 1u << 8);
  bench.run(2);
  check(!bench.dut_->o_irq, "no interrupt with clear status");
  bench.dut_->i_slip_count = bench.dut_->i_slip_count + 1;
  bench.run(4);
  check(bench.dut_->o_irq, "front-end slip raises the interrupt");
  check((bench.rd(0x020) >> 8) & 1, "IRQ_STATUS bit 8");
  check((bench.rd(0x028) >> 6) & 1, "ERR_STATUS bit 6");
  check(bench.rd(0x118) & 2, "FAULT slip bit");
  bench.write(0x020, 1u << 8);
  bench.run(2);
  check(!bench.dut_->o_irq, "RW1C clears the interrupt");
  bench.write(0x118, 2);
  check.eq<uint32_t>(bench.rd(0x118) & 2, 0, "FAULT slip cleared");
  bench.write(0x024, 0);
  return check.fails == 0;
}

bool test_ring_in_flight(Bench& bench) {
  Checker check;
  const int ring = 2;
  const uint64_t base = 0x1000010000ull;
  setup_ring(bench, ring, base, 2);  // four records
  bench.b_delay_min_ = 20;
  bench.b_delay_max_ = 60;
  bench.writes_out_max_ = 0;
  bench.write(0x020, 0xFFFFFFFF);
  std::vector<std::vector<uint32_t>> events;
  for (int i = 0; i < 10; i++) {
    events.push_back(make_event(bench.rng_, 0x02 + i, i));
    bench.tb_events_.push_back(events.back());
  }
  bench.wait_for([&] { return bench.tb_events_.empty(); }, 2000);
  bench.run(300);
  check.eq<uint32_t>(bench.rd(ring_reg(ring, kRingWr)), 4, "WR_INDEX after four records");
  check.eq<uint32_t>(bench.rd(ring_reg(ring, kRingIssue)), 4, "ISSUE_INDEX stops at the size");
  check.eq<uint32_t>(bench.rd(ring_reg(ring, kRingDrops)), 6, "six records dropped");
  check(bench.writes_out_max_ >= 2, "records were in flight together");
  for (int i = 0; i < 4; i++) {
    check(record_matches(bench, base + 128 * i, event_beats(events[i])), "event record content");
  }
  uint32_t irq = bench.rd(0x020);
  check(irq & 1, "IRQ event record written");
  check(irq & 8, "IRQ ring dropped a record");

  check.eq(bench.write(ring_reg(ring, kRingRd), 2), 0, "host frees two records");
  std::vector<std::vector<uint32_t>> more;
  for (int i = 0; i < 3; i++) {
    more.push_back(make_event(bench.rng_, 0x10, 0xFF));
    bench.tb_events_.push_back(more.back());
  }
  bench.wait_for([&] { return bench.tb_events_.empty(); }, 2000);
  bench.run(300);
  check.eq<uint32_t>(bench.rd(ring_reg(ring, kRingWr)), 6, "two more written");
  check.eq<uint32_t>(bench.rd(ring_reg(ring, kRingDrops)), 7, "third one dropped");
  check(record_matches(bench, base, event_beats(more[0])), "slot 0 reused in order");
  check(record_matches(bench, base + 128, event_beats(more[1])), "slot 1 reused in order");
  check(record_matches(bench, base + 256, event_beats(events[2])), "unread slot 2 untouched");
  check(record_matches(bench, base + 384, event_beats(events[3])), "unread slot 3 untouched");
  bench.b_delay_min_ = 0;
  bench.b_delay_max_ = 8;
  return check.fails == 0;
}

bool test_meas_and_corr(Bench& bench) {
  Checker check;
  const uint64_t meas_base = 0x40000, corr_base = 0x80000;
  setup_ring(bench, 0, meas_base, 3);
  setup_ring(bench, 1, corr_base, 4);
  std::vector<std::vector<uint32_t>> meas;
  for (int i = 0; i < 5; i++) {
    meas.push_back(random_bits(bench.rng_, 512));
    bench.meas_recs_.push_back(meas.back());
  }
  // Correlator records arrive on one-cycle pushes that never wait.
  std::vector<std::vector<uint32_t>> taken;
  int pushed = 0;
  for (int i = 0; i < 12; i++) {
    std::vector<uint32_t> rec = random_bits(bench.rng_, 1024);
    bench.dut_->i_corr_valid = 1;
    Bench::copy_wide(&bench.dut_->i_corr[0], rec, 32);
    bench.dut_->eval();
    if (bench.dut_->o_corr_ready) taken.push_back(rec);
    pushed++;
    bench.tick();
  }
  bench.wait_for([&] { return bench.meas_recs_.empty(); }, 2000);
  bench.run(300);
  check.eq<uint32_t>(bench.rd(ring_reg(0, kRingWr)), 5, "five measurement records");
  for (int i = 0; i < 5; i++) {
    std::vector<uint64_t> beats(8);
    for (int b = 0; b < 8; b++) beats[b] = get_bits(meas[i].data(), 64 * b, 64);
    check(record_matches(bench, meas_base + 64 * i, beats), "measurement record content");
  }
  check(!taken.empty() && int(taken.size()) < pushed, "back-to-back pushes partly dropped");
  check.eq<uint32_t>(bench.rd(ring_reg(1, kRingWr)), taken.size(), "accepted corr records written");
  check.eq<uint32_t>(bench.rd(ring_reg(1, kRingDrops)), pushed - taken.size(), "corr drops counted");
  for (size_t i = 0; i < taken.size(); i++) {
    std::vector<uint64_t> beats(16);
    for (int b = 0; b < 16; b++) beats[b] = get_bits(taken[i].data(), 64 * b, 64);
    check(record_matches(bench, corr_base + 128 * i, beats), "corr record content, in order");
  }
  return check.fails == 0;
}

bool test_acq_and_loop_events(Bench& bench) {
  Checker check;
  const uint64_t base = 0xC0000;
  setup_ring(bench, 2, base, 5);
  uint32_t drops_before = bench.rd(ring_reg(2, kRingDrops));
  std::vector<uint32_t> acq = random_bits(bench.rng_, kAcq.total);
  bench.acq_recs_.push_back(acq);
  bench.wait_for([&] { return bench.acq_recs_.empty(); }, 500);
  std::vector<std::vector<uint32_t>> taken;
  int pushed = 0;
  for (int i = 0; i < 6; i++) {
    std::vector<uint32_t> ev = make_event(bench.rng_, 0x03, i);
    bench.dut_->i_loop_ev_valid = 1;
    Bench::copy_wide(&bench.dut_->i_loop_ev[0], ev, 7);
    bench.dut_->eval();
    if (bench.dut_->o_loop_ev_ready) taken.push_back(ev);
    pushed++;
    bench.tick();
  }
  bench.run(400);
  check(record_matches(bench, base, acq_beats(acq)), "acquisition result record");
  check.eq<uint32_t>(bench.rd(ring_reg(2, kRingWr)), 1 + taken.size(), "loop events written");
  check.eq<uint32_t>(bench.rd(ring_reg(2, kRingDrops)) - drops_before, pushed - taken.size(),
                     "loop events refused are counted");
  for (size_t i = 0; i < taken.size(); i++) {
    check(record_matches(bench, base + 128 * (i + 1), event_beats(taken[i])), "loop event record");
  }
  return check.fails == 0;
}

bool test_write_error(Bench& bench) {
  Checker check;
  const int ring = 2;
  const uint64_t base = 0x200000;
  setup_ring(bench, ring, base, 3);
  bench.write(0x020, 0xFFFFFFFF);
  bench.write(0x028, 0xFFFFFFFF);
  bench.write_error_at_.insert(base + 2 * 128);
  bench.b_delay_min_ = 10;
  bench.b_delay_max_ = 30;
  int aw_before = bench.aw_count_by_id_[ring];
  uint32_t drops_before = bench.rd(ring_reg(ring, kRingDrops));
  std::vector<std::vector<uint32_t>> events;
  for (int i = 0; i < 6; i++) {
    events.push_back(make_event(bench.rng_, 0x11, i));
    bench.tb_events_.push_back(events.back());
  }
  bench.wait_for([&] { return bench.tb_events_.empty(); }, 2000);
  bench.run(300);
  int issued = bench.aw_count_by_id_[ring] - aw_before;
  check.eq<uint32_t>(bench.rd(ring_reg(ring, kRingWr)), 2, "WR_INDEX stops before the failed record");
  check.eq<uint32_t>(bench.rd(ring_reg(ring, kRingIssue)), 2, "ISSUE_INDEX rolled back");
  check.eq<uint32_t>(bench.rd(ring_reg(ring, kRingStatus)) & 1, 1, "ring stopped");
  check.eq<uint32_t>(bench.rd(ring_reg(ring, kRingDrops)) - drops_before, 6 - issued,
                     "records after the stop dropped");
  check(record_matches(bench, base, event_beats(events[0])), "record 0 written");
  check(record_matches(bench, base + 128, event_beats(events[1])), "record 1 written");
  check(bench.rd(0x020) & (1u << 4), "IRQ ring stopped");
  check(bench.rd(0x028) & 1, "ERR record write");
  bench.write_error_at_.clear();
  check.eq(bench.write(ring_reg(ring, kRingCtrl), 0), 0, "disable");
  check.eq(bench.write(ring_reg(ring, kRingCtrl), (3 << 8) | 1), 0, "restart");
  check.eq<uint32_t>(bench.rd(ring_reg(ring, kRingStatus)) & 1, 0, "restart clears the stop");
  std::vector<uint32_t> ev = make_event(bench.rng_, 0x12, 1);
  bench.tb_events_.push_back(ev);
  bench.wait_for([&] { return bench.tb_events_.empty(); }, 500);
  bench.run(200);
  check.eq<uint32_t>(bench.rd(ring_reg(ring, kRingWr)), 1, "ring writes again from index 0");
  check(record_matches(bench, base, event_beats(ev)), "first record after the restart");
  bench.b_delay_min_ = 0;
  bench.b_delay_max_ = 8;
  return check.fails == 0;
}

bool test_ring_settings(Bench& bench) {
  Checker check;
  const int ring = 2;
  const uint64_t base = 0x600000;
  setup_ring(bench, ring, base, 3);
  check.eq(bench.write(ring_reg(ring, 0x00), 0x700000), 2, "BASE_LO while enabled is SLVERR");
  check.eq(bench.write(ring_reg(ring, 0x04), 0x1), 2, "BASE_HI while enabled is SLVERR");
  check.eq<uint32_t>(bench.rd(ring_reg(ring, 0x00)), uint32_t(base), "base kept");
  bench.b_delay_min_ = 300;
  bench.b_delay_max_ = 300;
  bench.tb_events_.push_back(make_event(bench.rng_, 0x13, 0));
  bench.wait_for([&] { return bench.writes_out_ > 0; }, 500);
  check.eq(bench.write(ring_reg(ring, kRingCtrl), 3 << 8), 0, "disable with a write in flight");
  check.eq<uint32_t>(bench.rd(ring_reg(ring, kRingStatus)), 2, "STATUS shows writes in flight");
  check.eq(bench.write(ring_reg(ring, kRingCtrl), (3 << 8) | 1), 2,
           "restart with a write in flight is SLVERR");
  uint32_t drops = bench.rd(ring_reg(ring, kRingDrops));
  bench.tb_events_.push_back(make_event(bench.rng_, 0x13, 1));
  bench.wait_for([&] { return bench.writes_out_ == 0 && bench.tb_events_.empty(); }, 1000);
  bench.run(20);
  check.eq<uint32_t>(bench.rd(ring_reg(ring, kRingDrops)), drops + 1, "disabled ring drops");
  check.eq<uint32_t>(bench.rd(ring_reg(ring, kRingWr)), 1, "the write in flight completed");
  check.eq(bench.write(ring_reg(ring, kRingCtrl), (25 << 8)), 2, "size above 24 is SLVERR");
  check.eq(bench.write(ring_reg(ring, kRingCtrl), (3 << 8) | 1), 0, "restart once idle");
  check.eq<uint32_t>(bench.rd(ring_reg(ring, kRingWr)), 0, "restart clears WR_INDEX");
  check.eq<uint32_t>(bench.rd(ring_reg(ring, 0x08)), (3 << 8) | 1, "CTRL readback");
  bench.b_delay_min_ = 0;
  bench.b_delay_max_ = 8;
  return check.fails == 0;
}

// Code image in host memory: primary words, then the 32 secondary words.
void place_code(Bench& bench, uint64_t addr, int words, std::vector<uint64_t>* image) {
  image->clear();
  for (int i = 0; i < words + kSecWords; i++) {
    uint64_t word = bench.rng_();
    image->push_back(word);
    bench.mem_[addr + 8 * i] = word;
  }
}

bool code_writes_match(Bench& bench, size_t from, int channel, const std::vector<uint64_t>& image,
                       int words, int corrupt_word) {
  int lane = channel / kLaneChannels, slot = channel % kLaneChannels;
  if (bench.code_writes_.size() - from != image.size()) {
    std::printf("  %zu code writes, want %zu\n", bench.code_writes_.size() - from, image.size());
    return false;
  }
  for (size_t i = 0; i < image.size(); i++) {
    const CodeWrite& write = bench.code_writes_[from + i];
    int word = int(i) < words ? int(i) : kCodeWords + int(i) - words;
    if (write.lane != lane || write.slot != slot || write.word != word || write.data != image[i] ||
        write.corrupt != (word == corrupt_word)) {
      std::printf("  code write %zu: lane %d slot %d word %d corrupt %d\n", i, write.lane,
                  write.slot, write.word, write.corrupt);
      return false;
    }
  }
  return true;
}

uint64_t find_event(Bench& bench, uint64_t base, int count, int code, int channel) {
  for (int i = 0; i < count; i++) {
    uint64_t beat = bench.mem_.count(base + 128 * i) ? bench.mem_[base + 128 * i] : 0;
    if ((beat & 0xFF) == kRecEvent && ((beat >> 16) & 0xFF) == uint64_t(code) &&
        ((beat >> 8) & 0xFF) == uint64_t(channel)) {
      return base + 128 * i;
    }
  }
  return 0;
}

bool wait_load(Bench& bench) {
  for (int i = 0; i < 200; i++) {
    if ((bench.rd(kLoadStatus) & 1) == 0) return true;
    bench.run(20);
  }
  return false;
}

bool test_code_load(Bench& bench) {
  Checker check;
  const uint64_t ev_base = 0x300000;
  setup_ring(bench, 2, ev_base, 5);
  bench.write(0x020, 0xFFFFFFFF);
  const int channel = 3;
  const uint64_t host = 0x1000020FA8ull;  // eleven beats short of a 4 KB page
  std::vector<uint64_t> image;
  place_code(bench, host, kCodeWords, &image);
  set_state(bench, channel, 0);
  size_t from = bench.code_writes_.size();
  bench.write(kLoadAddrLo, uint32_t(host));
  bench.write(kLoadAddrHi, uint32_t(host >> 32));
  bench.write(kLoadWords, kCodeWords);
  const int corrupt = 5;
  check.eq(bench.write(kLoadCmd, channel | (1 << 8) | (corrupt << 16)), 0, "LOAD_CMD");
  check.eq(bench.write(kLoadCmd, channel), 2, "second LOAD_CMD while busy is SLVERR");
  check(wait_load(bench), "load finishes");
  check(code_writes_match(bench, from, channel, image, kCodeWords, corrupt),
        "code words, addresses and the injected parity error");
  check(bench.load_busy_seen_[channel], "load_busy raised for the channel");
  check.eq<uint32_t>(bench.rd(kLoadStatus), (channel << 8) | (1 << 1), "LOAD_STATUS done");
  bench.run(200);
  uint64_t at = find_event(bench, ev_base, 4, 0x0C, channel);
  check(at != 0, "EV_LOAD_DONE record");
  if (at) check.eq<uint64_t>(bench.mem_[at + 16] & 0xFFFFFFFF, kCodeWords, "done argument 0");
  check(bench.rd(0x020) & (1u << 5), "IRQ load done");

  // reload repeats the last load, without the injected error
  from = bench.code_writes_.size();
  const int lane = channel / kLaneChannels, slot = channel % kLaneChannels;
  bench.reload_req_ = 1u << (16 * lane + slot);
  bench.wait_for([&] { return !bench.reloads_.empty(); }, 5000);
  check.eq<size_t>(bench.reloads_.size(), 1, "one reload answer");
  if (!bench.reloads_.empty()) {
    check(bench.reloads_[0].lane == lane && bench.reloads_[0].slot == slot && bench.reloads_[0].ok,
          "reload answered ok for the channel's lane and slot");
  }
  check(code_writes_match(bench, from, channel, image, kCodeWords, -1), "reload writes");
  bench.reloads_.clear();

  // reload of a channel never loaded fails
  bench.write(0x028, 0xFFFFFFFF);
  bench.reload_req_ = 1u << 0;
  bench.wait_for([&] { return !bench.reloads_.empty(); }, 2000);
  check(!bench.reloads_.empty() && !bench.reloads_[0].ok, "reload of an unloaded channel fails");
  bench.reloads_.clear();
  bench.run(200);
  uint64_t at_fail = find_event(bench, ev_base, 8, 0x0B, 0);
  check(at_fail != 0, "EV_RELOAD_FAIL record");
  if (at_fail) check.eq<uint64_t>(bench.mem_[at_fail + 16] & 0xFFFFFFFF, 2, "reason: never loaded");
  check(bench.rd(0x028) & (1u << 4), "ERR reload failed");
  check(bench.rd(0x020) & (1u << 7), "IRQ reload failed");

  // reload that meets an error response
  bench.write(0x028, 0xFFFFFFFF);
  bench.read_error_at_.insert(host + 8 * 3);
  bench.reload_req_ = 1u << (16 * lane + slot);
  bench.wait_for([&] { return !bench.reloads_.empty(); }, 5000);
  check(!bench.reloads_.empty() && !bench.reloads_[0].ok, "reload with an error response fails");
  bench.reloads_.clear();
  bench.read_error_at_.clear();
  bench.run(200);
  uint64_t at_axi = find_event(bench, ev_base, 8, 0x0B, channel);
  check(at_axi != 0, "EV_RELOAD_FAIL record for the error response");
  if (at_axi) check.eq<uint64_t>(bench.mem_[at_axi + 16] & 0xFFFFFFFF, 1, "reason: AXI error");
  uint32_t err = bench.rd(0x028);
  check((err & (1u << 1)) && (err & (1u << 4)), "ERR code read and reload failed");
  return check.fails == 0;
}

bool test_load_refused_and_error(Bench& bench) {
  Checker check;
  const uint64_t ev_base = 0x400000;
  setup_ring(bench, 2, ev_base, 5);
  bench.write(0x020, 0xFFFFFFFF);
  bench.write(0x028, 0xFFFFFFFF);
  const uint64_t host = 0x500000;
  std::vector<uint64_t> image;
  place_code(bench, host, 8, &image);
  bench.write(kLoadAddrLo, uint32_t(host));
  bench.write(kLoadAddrHi, 0);
  bench.write(kLoadWords, 8);

  set_state(bench, 0, 2);
  size_t from = bench.code_writes_.size();
  bench.write(kLoadCmd, 0);
  check(wait_load(bench), "refused load finishes");
  check.eq<uint32_t>(bench.rd(kLoadStatus), (0 << 8) | (1 << 3), "LOAD_STATUS refused");
  check.eq<size_t>(bench.code_writes_.size(), from, "nothing written");
  set_state(bench, 0, 0);

  bench.dut_->i_code_busy = 1u << 2;
  bench.write(kLoadCmd, 2);
  check(wait_load(bench), "busy-code load finishes");
  check.eq<uint32_t>(bench.rd(kLoadStatus), (2 << 8) | (1 << 3), "refused while a job needs the code");
  bench.dut_->i_code_busy = 0;
  bench.run(200);
  uint64_t at = find_event(bench, ev_base, 4, 0x15, 0);
  check(at != 0, "EV_LOAD_REFUSED for the tracking channel");
  if (at) check.eq<uint64_t>(bench.mem_[at + 16] & 0xFFFFFFFF, 1, "reason: not idle");
  at = find_event(bench, ev_base, 4, 0x15, 2);
  check(at != 0, "EV_LOAD_REFUSED for the busy code");
  if (at) check.eq<uint64_t>(bench.mem_[at + 16] & 0xFFFFFFFF, 2, "reason: code busy");
  check(bench.rd(0x028) & (1u << 2), "ERR load refused");

  bench.read_error_at_.insert(host + 8 * 20);
  bench.write(kLoadCmd, 1);
  check(wait_load(bench), "failing load finishes");
  check.eq<uint32_t>(bench.rd(kLoadStatus), (1 << 8) | (1 << 2), "LOAD_STATUS AXI error");
  bench.read_error_at_.clear();
  bench.run(200);
  check(find_event(bench, ev_base, 8, 0x0D, 1) != 0, "EV_LOAD_ERROR record");
  check(bench.rd(0x028) & (1u << 1), "ERR code read");
  check(bench.rd(0x020) & (1u << 6), "IRQ load failed");
  return check.fails == 0;
}

// Pushes a job whose descriptor names the channel; the other words stay as last written.
void push_job(Bench& bench, int id, int channel) {
  bench.write(0x200, uint32_t(id) | (uint32_t(channel) << 8));
  bench.write(0x220, 1);
}

uint32_t load_status_after(Bench& bench, int channel) {
  bench.write(kLoadCmd, uint32_t(channel));
  if (!wait_load(bench)) return 0xFFFFFFFF;
  return bench.rd(kLoadStatus);
}

bool test_code_busy_from_push(Bench& bench) {
  Checker check;
  const uint64_t ev_base = 0x700000;
  setup_ring(bench, 2, ev_base, 5);
  bench.dut_->i_job_ready = 0;
  bench.dut_->i_code_busy = 0;
  check.eq(bench.write(0x228, 1), 0, "flush before the test");
  for (int c = 0; c < kChannels; c++) set_state(bench, c, 0);
  bench.write(0x028, 0xFFFFFFFF);
  const uint64_t host = 0x600000;
  std::vector<uint64_t> image;
  place_code(bench, host, 8, &image);
  bench.write(kLoadAddrLo, uint32_t(host));
  bench.write(kLoadAddrHi, 0);
  bench.write(kLoadWords, 8);

  // Reference: every channel named by a job still in the queue, in push order.
  std::deque<int> queued;
  auto queued_busy = [&] {
    uint32_t busy = 0;
    for (int c : queued) {
      if (c < kChannels) busy |= 1u << c;
    }
    return busy;
  };
  const uint32_t refused = 1u << 3;
  const uint32_t done = 1u << 1;
  const int channel = kChannels - 1;
  const int other = 1;

  push_job(bench, 0x41, channel);
  queued.push_back(channel);
  check.eq<uint32_t>(bench.dut_->o_queue_code_busy, queued_busy(), "pushed channel is busy");
  check.eq<uint32_t>(load_status_after(bench, channel), (channel << 8) | refused,
                     "load of a queued job's channel refused");
  check(bench.rd(0x028) & (1u << 2), "ERR load refused");
  check.eq<uint32_t>(load_status_after(bench, other), (other << 8) | done,
                     "load of a channel no job names accepted");

  push_job(bench, 0x42, 31);
  queued.push_back(31);
  push_job(bench, 0x43, other);
  queued.push_back(other);
  check.eq<uint32_t>(bench.dut_->o_queue_code_busy, queued_busy(),
                     "busy set of three queued jobs, one naming no channel");

  // The engine takes the head job and holds the code until its search ends.
  bench.dut_->eval();
  check(bench.dut_->o_job_valid, "head job offered");
  check.eq<uint64_t>(get_bits(&bench.dut_->o_job[0], kJob.lsb("channel"), 5), channel,
                     "head job names the channel");
  bench.dut_->i_job_ready = 1;
  bench.tick();
  bench.dut_->i_job_ready = 0;
  bench.dut_->i_code_busy = 1u << channel;
  queued.pop_front();
  bench.tick();
  check.eq<uint32_t>(bench.dut_->o_queue_code_busy, queued_busy(),
                     "popped channel left the set");
  check.eq<uint32_t>(load_status_after(bench, channel), (channel << 8) | refused,
                     "load refused while the search runs");
  bench.dut_->i_code_busy = 0;
  check.eq<uint32_t>(load_status_after(bench, channel), (channel << 8) | done,
                     "load accepted after the search ends");

  // A flush releases the channels of the jobs it drops.
  check.eq<uint32_t>(load_status_after(bench, other), (other << 8) | refused,
                     "load of the other queued channel refused");
  check.eq(bench.write(0x228, 1), 0, "flush");
  queued.clear();
  check.eq<uint32_t>(bench.dut_->o_queue_code_busy, 0, "flush clears the set");
  check.eq<uint32_t>(load_status_after(bench, other), (other << 8) | done,
                     "load accepted after the flush");

  bench.run(200);
  uint64_t at = find_event(bench, ev_base, 8, 0x15, channel);
  check(at != 0, "EV_LOAD_REFUSED for the queued channel");
  if (at) check.eq<uint64_t>(bench.mem_[at + 16] & 0xFFFFFFFF, 2, "reason: code busy");
  return check.fails == 0;
}

// VERIFICATION EVENTS
struct EventFields {
  uint32_t code;
  uint32_t channel;
  uint32_t id;
  uint32_t flags;
  uint64_t sample;
  uint32_t args[4];
};

std::vector<uint32_t> pack_event(const EventFields& fields) {
  std::vector<uint32_t> ev((kEvent.total + 31) / 32, 0);
  set_bits(ev.data(), kEvent.lsb("code"), 8, fields.code);
  set_bits(ev.data(), kEvent.lsb("channel"), 8, fields.channel);
  set_bits(ev.data(), kEvent.lsb("id"), 8, fields.id);
  set_bits(ev.data(), kEvent.lsb("flags"), 8, fields.flags);
  set_bits(ev.data(), kEvent.lsb("sample"), 64, fields.sample);
  for (int a = 0; a < 4; a++) set_bits(ev.data(), kEvent.lsb("args") + 32 * a, 32, fields.args[a]);
  return ev;
}

// Event record beats written out field by field from the Event record table.
std::vector<uint64_t> expected_record(const EventFields& fields) {
  std::vector<uint64_t> beats(16, 0);
  beats[0] = uint64_t(kRecEvent) | uint64_t(fields.channel) << 8 | uint64_t(fields.code) << 16 |
             uint64_t(fields.id) << 24 | uint64_t(fields.flags) << 32;
  beats[1] = fields.sample;
  beats[2] = uint64_t(fields.args[0]) | uint64_t(fields.args[1]) << 32;
  beats[3] = uint64_t(fields.args[2]) | uint64_t(fields.args[3]) << 32;
  return beats;
}

// Fills the ring slots with a pattern, so zero beats must really be written.
void mark_slots(Bench& bench, uint64_t base, int records) {
  for (int i = 0; i < 16 * records; i++) bench.mem_[base + 8 * i] = 0x5A5A5A5A5A5A5A5Aull;
}

bool offer_verify_event(Bench& bench, const std::vector<uint32_t>& ev) {
  bench.ver_events_.push_back(ev);
  bool taken = bench.wait_for([&] { return bench.ver_events_.empty(); }, 2000);
  bench.wait_for([&] { return bench.writes_out_ == 0; }, 2000);
  bench.run(50);
  return taken;
}

bool test_verify_event_record(Bench& bench) {
  Checker check;
  const int ring = 2;
  const uint64_t base = 0x1800000;
  bench.wait_for([&] { return bench.writes_out_ == 0; }, 2000);
  check.eq(bench.write(ring_reg(ring, kRingCtrl), 0), 0, "disable the event ring");
  check.eq(bench.write(ring_reg(ring, 0x00), uint32_t(base)), 0, "BASE_LO");
  check.eq(bench.write(ring_reg(ring, 0x04), 0), 0, "BASE_HI");
  check.eq(bench.write(ring_reg(ring, kRingCtrl), (4 << 8) | 1), 0, "enable sixteen records");
  mark_slots(bench, base, 2);
  check.eq(bench.write(kErrStatus, 0xFFFFFFFF), 0, "clear ERR_STATUS");
  check.eq(bench.write(kIrqStatus, 0xFFFFFFFF), 0, "clear IRQ_STATUS");
  check.eq<uint32_t>(bench.rd(kErrStatus) & (kErrParity | kErrLoadLate), 0, "error bits clear");

  const EventFields fields = {kEvConfirm, 0x07, 0x5A, 0xC3, 0x0123456789ABCDEFull,
                              {0x11112222, 0x33334444, 0x55556666, 0x77778888}};
  uint32_t drops = bench.rd(ring_reg(ring, kRingDrops));
  int aw_before = bench.aw_count_by_id_[ring];
  size_t log_before = bench.write_log_.size();
  check(offer_verify_event(bench, pack_event(fields)), "EV_CONFIRM taken");
  check.eq(bench.aw_count_by_id_[ring] - aw_before, 1, "one burst with the event ring ID");
  check.eq<size_t>(bench.write_log_.size() - log_before, 1, "one burst written");
  if (bench.write_log_.size() == log_before + 1) {
    check.eq<uint64_t>(bench.write_log_.back().first, base, "burst at record 0 of the ring");
    check.eq(bench.write_log_.back().second, 16, "record is 16 beats");
  }
  check(record_matches(bench, base, expected_record(fields)), "EV_CONFIRM record fields");
  check.eq<uint32_t>(bench.rd(ring_reg(ring, kRingWr)), 1, "WR_INDEX");
  check.eq<uint32_t>(bench.rd(ring_reg(ring, kRingDrops)), drops, "nothing dropped");
  check(bench.rd(kIrqStatus) & kIrqEventWritten, "IRQ event record written");
  uint32_t err = bench.rd(kErrStatus);
  check.eq<uint32_t>(err & kErrParity, 0, "EV_CONFIRM leaves the parity bit clear");
  check.eq<uint32_t>(err & kErrLoadLate, 0, "EV_CONFIRM leaves the load-late bit clear");
  return check.fails == 0;
}

bool test_verify_parity(Bench& bench) {
  Checker check;
  const int ring = 2;
  const uint64_t base = 0x1900000;
  bench.wait_for([&] { return bench.writes_out_ == 0; }, 2000);
  check.eq(bench.write(ring_reg(ring, kRingCtrl), 0), 0, "disable the event ring");
  check.eq(bench.write(ring_reg(ring, 0x00), uint32_t(base)), 0, "BASE_LO");
  check.eq(bench.write(ring_reg(ring, 0x04), 0), 0, "BASE_HI");
  check.eq(bench.write(ring_reg(ring, kRingCtrl), (4 << 8) | 1), 0, "enable sixteen records");
  mark_slots(bench, base, 2);
  check.eq(bench.write(kErrStatus, 0xFFFFFFFF), 0, "clear ERR_STATUS");
  check.eq<uint32_t>(bench.rd(kErrStatus) & kErrParity, 0, "parity bit clear");

  EventFields fields = {kEvParity, 0x02, 0x00, 0x01, 0x00000000FEDCBA98ull,
                        {0x0000001F, 0, 0xA5A5A5A5, 0x80000000}};
  check(offer_verify_event(bench, pack_event(fields)), "EV_PARITY taken");
  check(record_matches(bench, base, expected_record(fields)), "EV_PARITY record fields");
  uint32_t err = bench.rd(kErrStatus);
  check.eq<uint32_t>(err & kErrParity, kErrParity, "EV_PARITY sets the parity bit");
  check.eq<uint32_t>(err & kErrLoadLate, 0, "EV_PARITY leaves the load-late bit clear");

  // The bit is set even when the ring drops the record.
  check.eq(bench.write(kErrStatus, kErrParity), 0, "clear the parity bit");
  check.eq<uint32_t>(bench.rd(kErrStatus) & kErrParity, 0, "parity bit cleared");
  check.eq(bench.write(ring_reg(ring, kRingCtrl), 4 << 8), 0, "disable the event ring");
  uint32_t drops = bench.rd(ring_reg(ring, kRingDrops));
  int aw_before = bench.aw_count_by_id_[ring];
  fields.sample += 1000;
  fields.channel = 0xFF;
  check(offer_verify_event(bench, pack_event(fields)), "EV_PARITY taken by a disabled ring");
  check.eq<uint32_t>(bench.rd(ring_reg(ring, kRingDrops)), drops + 1, "record dropped");
  check.eq(bench.aw_count_by_id_[ring], aw_before, "nothing written");
  check.eq<uint32_t>(bench.rd(kErrStatus) & kErrParity, kErrParity,
                     "parity bit set although the record was dropped");

  // Any other code from verification leaves it clear.
  check.eq(bench.write(kErrStatus, kErrParity), 0, "clear the parity bit again");
  fields.code = kEvReacqDone;
  check(offer_verify_event(bench, pack_event(fields)), "EV_REACQ_DONE taken");
  check.eq<uint32_t>(bench.rd(kErrStatus) & kErrParity, 0, "EV_REACQ_DONE leaves it clear");
  return check.fails == 0;
}

// Codes other than the two that raise error bits.
int plain_code(std::mt19937_64& rng) {
  while (true) {
    int code = 0x02 + int(rng() % 0x14);
    if (code != kEvParity && code != kEvLoadLate) return code;
  }
}

std::vector<uint32_t> mixed_event(std::mt19937_64& rng) {
  int code = plain_code(rng);
  return make_event(rng, code, int(rng() % 256));
}

bool test_event_sources_mixed(Bench& bench) {
  Checker check;
  const int ring = 2;
  const int kVerEvents = 20, kTbEvents = 20, kLoopEvents = 30;
  int ver_tb_before = bench.ver_tb_contests_;
  int loop_before = bench.loop_contests_;
  int stalls_before = bench.waiting_stalls_;
  int loop_drops = 0;
  int loop_taken = 0;

  // Round 0 has no error codes, round 1 and 2 put them on the two sources that count,
  // and round 3 puts them on the time base, which must not count.
  for (int round = 0; round < 4; round++) {
    const uint64_t base = 0x1A00000 + 0x100000 * uint64_t(round);
    bench.wait_for([&] { return bench.writes_out_ == 0; }, 2000);
    check.eq(bench.write(ring_reg(ring, kRingCtrl), 0), 0, "disable the event ring");
    check.eq(bench.write(ring_reg(ring, 0x00), uint32_t(base)), 0, "BASE_LO");
    check.eq(bench.write(ring_reg(ring, 0x04), 0), 0, "BASE_HI");
    check.eq(bench.write(ring_reg(ring, kRingCtrl), (7 << 8) | 1), 0, "enable 128 records");
    check.eq(bench.write(kErrStatus, 0xFFFFFFFF), 0, "clear ERR_STATUS");
    check.eq<uint32_t>(bench.rd(kErrStatus) & (kErrParity | kErrLoadLate), 0, "error bits clear");
    uint32_t drops_before = bench.rd(ring_reg(ring, kRingDrops));
    int aw_before = bench.aw_count_by_id_[ring];

    std::vector<std::vector<uint32_t>> ver, tb, loop;
    for (int i = 0; i < kVerEvents; i++) ver.push_back(mixed_event(bench.rng_));
    for (int i = 0; i < kTbEvents; i++) tb.push_back(mixed_event(bench.rng_));
    for (int i = 0; i < kLoopEvents; i++) loop.push_back(mixed_event(bench.rng_));
    // Parity goes in the first half of a list and load-late in the second, so both survive.
    auto plant = [&](std::vector<std::vector<uint32_t>>& list, int code) {
      size_t half = list.size() / 2;
      size_t index = (code == kEvParity ? 0 : half) + bench.rng_() % half;
      set_bits(list[index].data(), kEvent.lsb("code"), 8, code);
    };
    if (round == 1) {
      plant(ver, kEvParity);
      plant(loop, kEvLoadLate);
    } else if (round == 2) {
      plant(loop, kEvParity);
      plant(ver, kEvLoadLate);
    } else if (round == 3) {
      plant(tb, kEvParity);
      plant(tb, kEvLoadLate);
    }

    // Arrivals and write-channel stalls change every 64 cycles, so the stage fills and drains.
    const int kReadyChoices[] = {10, 60, 100};
    const int kArrivalChoices[] = {0, 3, 40};
    int arrival = 0;
    bench.event_log_.clear();
    bench.log_events_ = true;
    size_t next_ver = 0, next_tb = 0, next_loop = 0;
    int guard = 0;
    while (next_ver < ver.size() || next_tb < tb.size() || next_loop < loop.size() ||
           !bench.ver_events_.empty() || !bench.tb_events_.empty()) {
      if (guard % 64 == 0) {
        bench.ready_percent_ = kReadyChoices[bench.rng_() % 3];
        bench.b_delay_max_ = int(bench.rng_() % 40);
        arrival = kArrivalChoices[bench.rng_() % 3];
      }
      if (next_ver < ver.size() && bench.ver_events_.size() < 2 && bench.chance(arrival)) {
        bench.ver_events_.push_back(ver[next_ver++]);
      }
      if (next_tb < tb.size() && bench.tb_events_.size() < 2 && bench.chance(arrival)) {
        bench.tb_events_.push_back(tb[next_tb++]);
      }
      if (next_loop < loop.size() && bench.chance(4)) {
        bench.dut_->i_loop_ev_valid = 1;
        Bench::copy_wide(&bench.dut_->i_loop_ev[0], loop[next_loop++], 7);
      }
      bench.tick();
      if (++guard > 40000) break;
    }
    bench.log_events_ = false;
    check(guard <= 40000, "every source drained");
    bench.ready_percent_ = 70;
    bench.b_delay_max_ = 8;
    bench.wait_for([&] { return bench.writes_out_ == 0; }, 4000);
    bench.run(100);

    // Reference: accepted events in acceptance order, and the error bits of the rule.
    std::vector<std::vector<uint32_t>> accepted;
    std::vector<std::vector<uint32_t>> seen[3];
    uint32_t want_err = 0;
    int dropped = 0;
    for (const OfferedEvent& offered : bench.event_log_) {
      seen[offered.source].push_back(offered.bits);
      if (offered.taken) {
        accepted.push_back(offered.bits);
      } else {
        dropped++;
      }
      uint64_t code = get_bits(offered.bits.data(), kEvent.lsb("code"), 8);
      if (offered.source != kFromTimeBase && code == uint64_t(kEvParity)) want_err |= kErrParity;
      if (offered.source != kFromTimeBase && code == uint64_t(kEvLoadLate)) {
        want_err |= kErrLoadLate;
      }
    }
    loop_drops += dropped;
    loop_taken += int(seen[kFromLoop].size()) - dropped;
    check(seen[kFromVerify] == ver, "verification events taken once each, in order");
    check(seen[kFromTimeBase] == tb, "time-base events taken once each, in order");
    check(seen[kFromLoop] == loop, "every loop-engine push seen");

    uint32_t written = bench.rd(ring_reg(ring, kRingWr));
    check.eq<uint32_t>(written, accepted.size(), "WR_INDEX counts the accepted events");
    check.eq<uint32_t>(bench.rd(ring_reg(ring, kRingIssue)), accepted.size(), "ISSUE_INDEX");
    check.eq<uint32_t>(bench.rd(ring_reg(ring, kRingDrops)) - drops_before, dropped,
                       "refused pushes counted as drops");
    check.eq<int>(bench.aw_count_by_id_[ring] - aw_before, accepted.size(), "one burst each");
    int mismatches = 0;
    for (size_t i = 0; i < accepted.size() && mismatches == 0; i++) {
      if (!record_matches(bench, base + 128 * i, event_beats(accepted[i]))) mismatches++;
    }
    check.eq(mismatches, 0, "records in acceptance order");
    check.eq<uint32_t>(bench.rd(kErrStatus) & (kErrParity | kErrLoadLate), want_err,
                       "parity and load-late bits from the loop engine and verification only");
  }

  // The arbitration must have been contested, or the order checks prove nothing.
  check(bench.ver_tb_contests_ > ver_tb_before, "verification and time base valid together");
  check(bench.loop_contests_ > loop_before, "loop-engine push against a waiting source");
  check(bench.waiting_stalls_ > stalls_before, "waiting sources stalled by a full stage");
  check(loop_drops > 0, "loop-engine pushes refused by a full stage");
  check(loop_taken > 0, "loop-engine pushes taken");
  return check.fails == 0;
}


// A full ring that the host holds keeps the records of the waiting sources and drops the others.
bool test_wait_for_room(Bench& bench) {
  Checker check;
  const int ring = 2;
  const uint64_t base = 0x2800000;
  bench.wait_for([&] { return bench.writes_out_ == 0; }, 2000);
  setup_ring(bench, ring, base, 2);  // four records
  bench.write(kIrqStatus, 0xFFFFFFFF);
  const uint32_t drops_before = bench.rd(ring_reg(ring, kRingDrops));

  // Fill the ring from the time base.
  for (int i = 0; i < 4; i++) bench.tb_events_.push_back(make_event(bench.rng_, 0x12, i));
  bench.wait_for([&] { return bench.tb_events_.empty(); }, 1000);
  bench.run(200);
  check.eq<uint32_t>(bench.rd(ring_reg(ring, kRingWr)), 4, "ring filled");

  // A result and two verification events are taken and held.
  std::vector<std::vector<uint64_t>> held;
  std::vector<uint32_t> result = random_bits(bench.rng_, kAcq.total);
  held.push_back(acq_beats(result));
  bench.acq_recs_.push_back(result);
  check(bench.wait_for([&] { return bench.acq_recs_.empty(); }, 500), "result taken");
  for (int i = 0; i < 2; i++) {
    std::vector<uint32_t> ev = make_event(bench.rng_, kEvConfirm, 0x20 + i);
    held.push_back(event_beats(ev));
    bench.ver_events_.push_back(ev);
  }
  check(bench.wait_for([&] { return bench.ver_events_.empty(); }, 500), "verification taken");
  bench.run(200);
  check.eq<uint32_t>(bench.rd(ring_reg(ring, kRingIssue)), 4, "nothing issued without room");
  check.eq<uint32_t>(bench.rd(ring_reg(ring, kRingDrops)), drops_before, "nothing dropped");

  // Loop-engine pushes and time-base events meet no room and are dropped.
  int loop_taken = 0;
  for (int i = 0; i < 3; i++) {
    bench.dut_->i_loop_ev_valid = 1;
    Bench::copy_wide(&bench.dut_->i_loop_ev[0], make_event(bench.rng_, 0x11, i), 7);
    bench.dut_->eval();
    loop_taken += bench.dut_->o_loop_ev_ready;
    bench.tick();
    bench.run(20);
  }
  bench.tb_events_.push_back(make_event(bench.rng_, 0x12, 9));
  bench.wait_for([&] { return bench.tb_events_.empty(); }, 500);
  bench.run(50);
  check.eq(loop_taken, 3, "loop-engine pushes taken by the drop stage");
  check.eq<uint32_t>(bench.rd(ring_reg(ring, kRingDrops)) - drops_before, 4,
                     "loop-engine and time-base records dropped");
  check(bench.rd(kIrqStatus) & 8, "IRQ ring dropped a record");

  // Five more verification events fill the wait stage, so the next result waits.
  for (int i = 0; i < 5; i++) {
    std::vector<uint32_t> ev = make_event(bench.rng_, kEvConfirm, 0x30 + i);
    held.push_back(event_beats(ev));
    bench.ver_events_.push_back(ev);
  }
  check(bench.wait_for([&] { return bench.ver_events_.empty(); }, 500), "stage takes eight");
  std::vector<uint32_t> late = random_bits(bench.rng_, kAcq.total);
  bench.acq_recs_.push_back(late);
  bench.run(300);
  check.eq<size_t>(bench.acq_recs_.size(), 1, "peak search holds its result");
  held.push_back(acq_beats(late));

  // The host reads four at a time and the held records follow in the order they were taken.
  size_t next = 0;
  for (uint32_t read = 4; next < held.size(); read += 4) {
    check.eq(bench.write(ring_reg(ring, kRingRd), read), 0, "host frees the ring");
    bench.wait_for([&] { return bench.acq_recs_.empty() && bench.writes_out_ == 0; }, 2000);
    bench.run(300);
    size_t written = std::min<size_t>(held.size(), next + 4);
    check.eq<uint32_t>(bench.rd(ring_reg(ring, kRingWr)), uint32_t(4 + written), "WR_INDEX");
    for (; next < written; next++) {
      check(record_matches(bench, base + 128 * ((4 + next) % 4), held[next]),
            "held record written in order");
    }
  }
  check.eq<uint32_t>(bench.rd(ring_reg(ring, kRingDrops)) - drops_before, 4,
                     "no held record dropped");

  // Disabling the ring drops a held record.
  uint32_t wr = bench.rd(ring_reg(ring, kRingWr));
  uint32_t room = 4 - (wr - bench.rd(ring_reg(ring, kRingRd)));
  for (uint32_t i = 0; i < room; i++) {
    bench.tb_events_.push_back(make_event(bench.rng_, 0x12, 0x40 + i));
  }
  bench.wait_for([&] { return bench.tb_events_.empty() && bench.writes_out_ == 0; }, 1000);
  bench.run(100);
  check.eq<uint32_t>(bench.rd(ring_reg(ring, kRingIssue)) - bench.rd(ring_reg(ring, kRingRd)), 4,
                     "ring full again");
  bench.ver_events_.push_back(make_event(bench.rng_, kEvConfirm, 0x50));
  bench.wait_for([&] { return bench.ver_events_.empty(); }, 500);
  bench.run(100);
  uint32_t drops = bench.rd(ring_reg(ring, kRingDrops));
  check.eq(bench.write(ring_reg(ring, kRingCtrl), 2 << 8), 0, "disable the ring");
  bench.run(50);
  check.eq<uint32_t>(bench.rd(ring_reg(ring, kRingDrops)), drops + 1, "held record dropped");
  check.eq<uint32_t>(bench.rd(ring_reg(ring, kRingIssue)), wr + room, "nothing issued");
  return check.fails == 0;
}

// FRONT-END WINDOW
bool test_fe_window(Bench& bench) {
  Checker check;
  const uint32_t settings[] = {MLS_FE_HIST_LEN, MLS_FE_HIST_SEL, MLS_FE_BLANK_CTRL,
                               MLS_FE_BLANK_HOLD};
  for (int band = 0; band < 2; band++) {
    const uint32_t fe = MLS_REG_FE(band);
    const int other = 1 - band;
    for (uint32_t offset : settings) {
      check.eq<uint32_t>(bench.rd(fe + offset), 0, "front-end setting reads 0 after reset");
    }

    const int restarts = bench.restart_pulses_[band];
    const int other_restarts = bench.restart_pulses_[other];
    check.eq(bench.write(fe + MLS_FE_HIST_LEN, 0xFFFFFFFF), 0, "HIST_LEN write");
    check.eq(bench.restart_pulses_[band] - restarts, 1, "one restart per HIST_LEN write");
    check.eq<uint64_t>(bench.restart_len_[band], 0xFFFFFF, "new length passed on with the restart");
    check.eq(bench.restart_pulses_[other], other_restarts, "other band not restarted");
    check.eq<uint32_t>(bench.rd(fe + MLS_FE_HIST_LEN), MLS_FE_HIST_LEN_MASK, "HIST_LEN 24 bits");
    check.eq(bench.write(fe + MLS_FE_HIST_LEN, 0x00001200, 0x2), 0, "HIST_LEN byte write");
    check.eq<uint32_t>(bench.rd(fe + MLS_FE_HIST_LEN), 0xFF12FF, "HIST_LEN byte lane 1 only");
    check.eq<uint64_t>(bench.restart_len_[band], 0xFF12FF, "merged length passed on");
    check.eq<uint64_t>(bench.fe_field(band, "hist_len"), 0xFF12FF, "length setting");

    check.eq(bench.write(fe + MLS_FE_HIST_SEL, 0xFFFFFFFF), 0, "HIST_SEL write");
    check.eq<uint32_t>(bench.rd(fe + MLS_FE_HIST_SEL), 0x3F, "HIST_SEL keeps 6 bits");
    check.eq<uint64_t>(bench.fe_field(band, "hist_sel"), 0x3F, "selection setting");
    check.eq(bench.write(fe + MLS_FE_BLANK_CTRL, 0xFFFFFFFF), 0, "BLANK_CTRL write");
    check.eq<uint32_t>(bench.rd(fe + MLS_FE_BLANK_CTRL), 0x1F01, "BLANK_CTRL fields");
    check.eq(bench.write(fe + MLS_FE_BLANK_CTRL, 0x0700), 0, "BLANK_CTRL level 7, disabled");
    check.eq<uint64_t>(bench.fe_field(band, "blank_enable"), 0, "blanking disabled");
    check.eq<uint64_t>(bench.fe_field(band, "blank_level"), 7, "blanking level");
    check.eq(bench.write(fe + MLS_FE_BLANK_HOLD, 0xFFFFFFFF), 0, "BLANK_HOLD write");
    check.eq<uint32_t>(bench.rd(fe + MLS_FE_BLANK_HOLD), MLS_FE_BLANK_HOLD_MASK, "BLANK_HOLD 16 bits");
    check.eq<uint64_t>(bench.fe_field(band, "blank_hold"), 0xFFFF, "tail setting");
    check.eq<uint64_t>(bench.fe_field(other, "blank_hold"), band == 0 ? 0 : 0xFFFF,
                       "other band's tail untouched");

    const int releases = bench.release_pulses_[band];
    check.eq(bench.write(fe + MLS_FE_HIST_STATUS, 0xFFFFFFFE), 0, "HIST_STATUS write of 0");
    check.eq(bench.release_pulses_[band], releases, "writing 0 to READY releases nothing");
    check.eq(bench.write(fe + MLS_FE_HIST_STATUS, 1, 0x2), 0, "HIST_STATUS without byte 0");
    check.eq(bench.release_pulses_[band], releases, "strobe off releases nothing");
    check.eq(bench.write(fe + MLS_FE_HIST_STATUS, 1), 0, "HIST_STATUS release");
    check.eq(bench.release_pulses_[band] - releases, 1, "one release pulse");

    const uint64_t start = 0x0000000123456789ull + band;
    bench.dut_->i_hist_data = uint64_t(0xABCDEF - band) << (24 * band);
    bench.dut_->i_hist_ready = 1u << band;
    bench.dut_->i_hist_missed = uint32_t(0x5A + band) << (8 * band);
    set_bits(&bench.dut_->i_hist_start[0], 64 * band, 64, start);
    bench.dut_->i_blanked_count = uint64_t(0xCAFEF00D + band) << (32 * band);
    check.eq<uint32_t>(bench.rd(fe + MLS_FE_HIST_DATA), 0xABCDEF - band, "HIST_DATA");
    check.eq<uint32_t>(bench.rd(fe + MLS_FE_HIST_STATUS), ((0x5A + band) << 8) | 1, "HIST_STATUS");
    check.eq<uint32_t>(bench.rd(fe + MLS_FE_HIST_START_LO), uint32_t(start), "HIST_START_LO");
    check.eq<uint32_t>(bench.rd(fe + MLS_FE_HIST_START_HI), uint32_t(start >> 32), "HIST_START_HI");
    check.eq<uint32_t>(bench.rd(fe + MLS_FE_BLANKED), 0xCAFEF00D + band, "BLANKED");
    check.eq<uint32_t>(bench.rd(MLS_REG_FE(other) + MLS_FE_HIST_STATUS), 0, "other band's status");
    bench.dut_->i_hist_data = 0;
    bench.dut_->i_hist_ready = 0;
    bench.dut_->i_hist_missed = 0;
    bench.dut_->i_blanked_count = 0;
  }
  uint32_t data;
  check.eq(bench.read(0x1C0, &data), 2, "offset 0x80 of the front-end window is SLVERR");
  check.eq(bench.write(0x1FC, 1), 2, "write past the second band is SLVERR");
  for (int band = 0; band < 2; band++) {
    for (uint32_t offset : settings) bench.write(MLS_REG_FE(band) + offset, 0);
  }
  return check.fails == 0;
}

// Every interrupt source sets its own bit, raises o_irq only when enabled, and clears on a 1.
bool test_irq_sources(Bench& bench) {
  Checker check;
  const uint32_t kNewBits = 0xFC00;
  check.eq(bench.write(MLS_REG_IRQ_ENABLE, 0xFFFFFFFF), 0, "IRQ_ENABLE write");
  check.eq<uint32_t>(bench.rd(MLS_REG_IRQ_ENABLE), MLS_IRQ_ALL, "IRQ_ENABLE holds 16 bits");
  bench.write(MLS_REG_IRQ_ENABLE, 0);

  auto loop_push = [&](int code) {
    bench.dut_->i_loop_ev_valid = 1;
    Bench::copy_wide(&bench.dut_->i_loop_ev[0], make_event(bench.rng_, code, 1), 7);
    bench.tick();
  };
  auto verify_offer = [&](int code) {
    bench.ver_events_.push_back(make_event(bench.rng_, code, 2));
    bench.wait_for([&] { return bench.ver_events_.empty(); }, 500);
  };
  auto histogram = [&](int band) {
    bench.dut_->i_hist_loaded = 1u << band;
    bench.tick();
    bench.dut_->i_hist_loaded = 0;
  };
  struct Source {
    const char* name;
    uint32_t bit;
    std::function<void()> fire;
  };
  const std::vector<Source> sources = {
      {"L1 histogram ready", MLS_IRQ_HIST_READY(0), [&] { histogram(0); }},
      {"L2 histogram ready", MLS_IRQ_HIST_READY(1), [&] { histogram(1); }},
      {"acquisition job done", MLS_IRQ_JOB_DONE,
       [&] {
         bench.acq_recs_.push_back(random_bits(bench.rng_, kAcq.total));
         bench.wait_for([&] { return bench.acq_recs_.empty(); }, 500);
       }},
      {"EV_TRACK", MLS_IRQ_TRACK, [&] { loop_push(MLS_EV_TRACK); }},
      {"EV_LOSS_OF_LOCK", MLS_IRQ_LOCK_LOST, [&] { loop_push(MLS_EV_LOSS_OF_LOCK); }},
      {"EV_LOST", MLS_IRQ_LOCK_LOST, [&] { loop_push(MLS_EV_LOST); }},
      {"EV_CONFIRM", MLS_IRQ_TASK_DONE, [&] { verify_offer(MLS_EV_CONFIRM); }},
      {"EV_HANDOVER_DONE", MLS_IRQ_TASK_DONE, [&] { verify_offer(MLS_EV_HANDOVER_DONE); }},
      {"EV_HANDOVER_ABORT", MLS_IRQ_TASK_DONE, [&] { verify_offer(MLS_EV_HANDOVER_ABORT); }},
      {"EV_REACQ_DONE", MLS_IRQ_TASK_DONE, [&] { verify_offer(MLS_EV_REACQ_DONE); }},
      {"EV_SYNC sets no bit", 0, [&] { loop_push(MLS_EV_SYNC); }},
      {"EV_UPDATE_LATE sets no bit", 0, [&] { loop_push(MLS_EV_UPDATE_LATE); }},
      {"EV_TRACK from verification sets no bit", 0, [&] { verify_offer(MLS_EV_TRACK); }},
      {"EV_PARITY sets no bit", 0, [&] { verify_offer(MLS_EV_PARITY); }},
  };
  for (const Source& source : sources) {
    const int fails_before = check.fails;
    bench.run(4);
    bench.write(kIrqStatus, 0xFFFFFFFF);
    check.eq<uint32_t>(bench.rd(kIrqStatus) & kNewBits, 0, "status clear before the source");
    source.fire();
    bench.run(3);
    check.eq<uint32_t>(bench.rd(kIrqStatus) & kNewBits, source.bit, "status bit of the source");
    check(!bench.dut_->o_irq, "no interrupt while disabled");
    if (source.bit == 0) {
      if (check.fails != fails_before) std::printf("  with source %s\n", source.name);
      continue;
    }
    bench.write(MLS_REG_IRQ_ENABLE, MLS_IRQ_ALL & ~source.bit);
    bench.write(kIrqStatus, 0xFF);
    bench.run(2);
    check(!bench.dut_->o_irq, "other enables do not pass the bit");
    bench.write(MLS_REG_IRQ_ENABLE, source.bit);
    bench.run(2);
    check(bench.dut_->o_irq, "enabled bit raises o_irq");
    bench.write(kIrqStatus, MLS_IRQ_ALL & ~source.bit);
    bench.run(2);
    check(bench.dut_->o_irq, "clearing other bits keeps o_irq");
    bench.write(kIrqStatus, source.bit);
    bench.run(2);
    check(!bench.dut_->o_irq, "write-one-to-clear drops o_irq");
    check.eq<uint32_t>(bench.rd(kIrqStatus) & source.bit, 0, "bit cleared");
    bench.write(MLS_REG_IRQ_ENABLE, 0);
    if (check.fails != fails_before) std::printf("  with source %s\n", source.name);
  }
  return check.fails == 0;
}

// Sets of both banks apply together when both lanes reach a boundary in the same cycle.
bool test_shadow_banks(Bench& bench) {
  Checker check;
  std::vector<ChannelSet> sets;
  for (int c = 0; c < kChannels; c++) {
    set_state(bench, c, 2);
    sets.push_back(random_set(bench.rng_));
    for (int w = 0; w < 9; w++) bench.write(0x1000 + 0x80 * c + 4 * w, sets[c].words[w]);
  }
  for (int c = 0; c < kChannels; c++) {
    for (int w = 0; w < 9; w++) {
      check.eq<uint32_t>(bench.rd(0x1000 + 0x80 * c + 4 * w), sets[c].words[w], "set readback");
    }
  }
  bench.time_ = 4000;
  for (int c = 0; c < kChannels; c++) {
    check.eq(bench.write(0x1000 + 0x80 * c + MLS_CHAN_COMMIT, 1), 0, "COMMIT");
  }
  for (int c = 0; c < kChannels; c++) {
    const uint32_t window = 0x1000 + 0x80 * c;
    check.eq<uint32_t>(bench.rd(window + MLS_CHAN_COMMIT), 1, "frozen after COMMIT");
    check.eq(bench.write(window + MLS_CHAN_CM_TAPS, ~sets[c].words[4]), 2, "frozen write SLVERR");
    check.eq<uint32_t>(bench.rd(window + MLS_CHAN_CM_TAPS), sets[c].words[4], "frozen word kept");
    check(!applied_matches(bench, c, sets[c]), "not applied before its boundary");
  }
  for (int slot = 0; slot < kLaneChannels; slot++) {
    bench.dut_->i_bnd_valid = 3;
    bench.dut_->i_bnd_slot = uint32_t(slot) | uint32_t(slot) << 4;
    set_bits(&bench.dut_->i_bnd_sample[0], 0, 64, 4001);
    set_bits(&bench.dut_->i_bnd_sample[0], 64, 64, 4001);
    bench.dut_->i_time = bench.time_;
    bench.dut_->eval();
    bench.sample_edge();
    bench.dut_->i_clk = 1;
    bench.dut_->eval();
    bench.cycle_++;
    bench.drive_models();
    bench.dut_->i_clk = 0;
    bench.dut_->eval();
    bench.run(3);
    for (int c = 0; c < kChannels; c++) {
      const bool due = (c % kLaneChannels) <= slot;
      check(applied_matches(bench, c, sets[c]) == due, "set applied by its own boundary only");
      check.eq<uint32_t>(bench.rd(0x1000 + 0x80 * c + MLS_CHAN_COMMIT), due ? 0 : 1,
                         "COMMIT follows the apply");
    }
  }
  for (int c = 0; c < kChannels; c++) set_state(bench, c, 0);
  return check.fails == 0;
}

// CODE CHANGES
uint32_t chan_window(int channel) { return 0x1000 + 0x80 * channel; }

struct FieldChange {
  const char* name;
  int word;
  uint32_t mask;
};

// The signal bits are flipped there and back, so code 3 is never written.
const FieldChange kCodeFields[] = {
    {"signal bit 0", 0, 1u << 0},   {"signal bit 0 back", 0, 1u << 0}, {"signal bit 19", 0, 1u << 19},
    {"signal bit 19 back", 0, 1u << 19}, {"CODE_LEN", 1, 0x7FFF},      {"SEC_LEN", 3, 0x7FF},
    {"CM_TAPS", 4, 0xFFFFFFFF},     {"CM_INIT", 5, 0xFFFFFFFF},        {"CL_TAPS", 6, 0xFFFFFFFF},
    {"CL_INIT", 7, 0xFFFFFFFF},     {"CL_LEN", 8, 0xFFFFF}};
constexpr int kFirstCodeRegister = 4;  // CODE_LEN onwards

const FieldChange kOtherFields[] = {
    {"band", 0, 1u << 1},           {"S1", 0, 0xFu << 2},           {"S2", 0, 0x1Fu << 6},
    {"loop profile", 0, 3u << 11},  {"automatic handover", 0, 1u << 13}, {"pair", 0, 0x1Fu << 14},
    {"DUMP_CHIPS", 2, 0x7FFF}};

uint32_t nonzero(std::mt19937_64& rng, uint32_t mask) {
  uint32_t value = 0;
  while (value == 0) value = uint32_t(rng()) & mask;
  return value;
}

ChannelSet changed(Bench& bench, const ChannelSet& set, const FieldChange& field) {
  ChannelSet next = set;
  next.words[field.word] ^= nonzero(bench.rng_, field.mask);
  return next;
}

ChannelSet code_changed(Bench& bench, const ChannelSet& set) {
  const int count = int(sizeof kCodeFields / sizeof kCodeFields[0]) - kFirstCodeRegister;
  return changed(bench, set, kCodeFields[kFirstCodeRegister + int(bench.rng_() % count)]);
}

ChannelSet others_changed(Bench& bench, const ChannelSet& set) {
  ChannelSet next = set;
  for (const FieldChange& field : kOtherFields) next.words[field.word] ^= nonzero(bench.rng_, field.mask);
  return next;
}

void write_set(Bench& bench, Checker& check, int channel, const ChannelSet& set) {
  for (int w = 0; w < kSetWords; w++) {
    check.eq(bench.write(chan_window(channel) + 4 * w, set.words[w]), 0, "set write");
  }
}

bool commit_now(Bench& bench, Checker& check, int channel) {
  check.eq(bench.write(chan_window(channel) + MLS_CHAN_COMMIT, 1), 0, "COMMIT");
  bool applied = false;
  for (int i = 0; i < 4 && !applied; i++) applied = bench.rd(chan_window(channel) + MLS_CHAN_COMMIT) == 0;
  check(applied, "COMMIT on an IDLE channel applies at once");
  bench.run(4);
  return applied;
}

void commit_frozen(Bench& bench, Checker& check, int channel, uint64_t stamp) {
  bench.time_ = stamp;
  check.eq(bench.write(chan_window(channel) + MLS_CHAN_COMMIT, 1), 0, "COMMIT");
  check.eq<uint32_t>(bench.rd(chan_window(channel) + MLS_CHAN_COMMIT), 1, "COMMIT frozen on a running channel");
}

struct SetCounts {
  int pulses[kChannels];
  int shows[kChannels];
};

SetCounts set_counts(const Bench& bench) {
  SetCounts counts;
  for (int c = 0; c < kChannels; c++) {
    counts.pulses[c] = bench.pulses_[c];
    counts.shows[c] = bench.shows_[c];
  }
  return counts;
}

// Each channel of pulse_mask pulses once, in the cycle its new set first shows, and no other
// channel pulses.
bool expect_sets(Bench& bench, Checker& check, const SetCounts& before, uint32_t show_mask,
                 uint32_t pulse_mask, const char* what) {
  const int fails = check.fails;
  char text[200];
  for (int c = 0; c < kChannels; c++) {
    const int pulses = bench.pulses_[c] - before.pulses[c];
    const int shows = bench.shows_[c] - before.shows[c];
    const int want_pulses = (pulse_mask >> c) & 1, want_shows = (show_mask >> c) & 1;
    if (pulses != want_pulses || shows != want_shows) {
      std::snprintf(text, sizeof text, "%s: channel %d pulsed %d times and showed %d sets, want %d and %d",
                    what, c, pulses, shows, want_pulses, want_shows);
      check(false, text);
    } else if (want_pulses && bench.last_pulse_[c] != bench.last_show_[c]) {
      std::snprintf(text, sizeof text, "%s: channel %d pulsed in cycle %llu, its set showed in %llu", what, c,
                    (unsigned long long)bench.last_pulse_[c], (unsigned long long)bench.last_show_[c]);
      check(false, text);
    }
  }
  return check.fails == fails;
}

bool test_code_change_fields(Bench& bench) {
  Checker check;
  for (int c = 0; c < kChannels; c++) {
    set_state(bench, c, 0);
    ChannelSet set = random_set(bench.rng_);
    set.words[0] &= ~kSignalBits;
    write_set(bench, check, c, set);
    commit_now(bench, check, c);
    for (const FieldChange& field : kCodeFields) {
      ChannelSet next = changed(bench, set, field);
      SetCounts before = set_counts(bench);
      write_set(bench, check, c, next);
      commit_now(bench, check, c);
      check(applied_matches(bench, c, next), "set applied");
      if (expect_sets(bench, check, before, 1u << c, 1u << c, field.name)) code_hits[kFieldAlone]++;
      set = next;
    }
  }
  return check.fails == 0;
}

bool test_code_change_quiet(Bench& bench) {
  Checker check;
  for (int c : {0, kChannels - 1}) {
    set_state(bench, c, 0);
    ChannelSet set = random_set(bench.rng_);
    write_set(bench, check, c, set);
    commit_now(bench, check, c);
    for (const FieldChange& field : kOtherFields) {
      ChannelSet next = changed(bench, set, field);
      SetCounts before = set_counts(bench);
      write_set(bench, check, c, next);
      commit_now(bench, check, c);
      check(applied_matches(bench, c, next), "set applied");
      if (expect_sets(bench, check, before, 1u << c, 0, field.name)) code_hits[kNonCodeFields]++;
      set = next;
    }

    ChannelSet next = others_changed(bench, set);
    SetCounts before = set_counts(bench);
    write_set(bench, check, c, next);
    commit_now(bench, check, c);
    if (expect_sets(bench, check, before, 1u << c, 0, "every non-code field")) code_hits[kNonCodeFields]++;
    set = next;

    for (int round = 0; round < 2; round++) {
      before = set_counts(bench);
      write_set(bench, check, c, set);
      commit_now(bench, check, c);
      check(applied_matches(bench, c, set), "same set still applied");
      if (expect_sets(bench, check, before, 0, 0, "every register written again")) code_hits[kSameValues]++;
    }
  }
  return check.fails == 0;
}

bool test_code_change_boundary(Bench& bench) {
  Checker check;
  for (int lane = 0; lane < 2; lane++) {
    const int slot = lane == 0 ? kLaneChannels - 1 : 1;
    const int c = lane * kLaneChannels + slot;
    const int other_slot = (slot + 1) % kLaneChannels;
    set_state(bench, c, 0);
    ChannelSet set = random_set(bench.rng_);
    write_set(bench, check, c, set);
    commit_now(bench, check, c);
    set_state(bench, c, 2);

    const uint64_t stamp = 0x200000000ull + 0x1000 * lane;
    ChannelSet next = code_changed(bench, set);
    SetCounts before = set_counts(bench);
    write_set(bench, check, c, next);
    commit_frozen(bench, check, c, stamp);
    bench.run(6);
    boundary(bench, lane, slot, stamp);
    boundary(bench, lane, other_slot, stamp + 5);
    boundary(bench, 1 - lane, slot, stamp + 5);
    bench.run(2);
    check(!applied_matches(bench, c, next), "still frozen");
    expect_sets(bench, check, before, 0, 0, "boundaries that do not apply");

    before = set_counts(bench);
    boundary(bench, lane, slot, stamp + 1);
    bench.run(2);
    check(applied_matches(bench, c, next), "first boundary after the stamp applies");
    if (expect_sets(bench, check, before, 1u << c, 1u << c, "code change at a boundary")) {
      code_hits[kAtBoundary]++;
    }
    set = next;

    next = others_changed(bench, set);
    write_set(bench, check, c, next);
    commit_frozen(bench, check, c, stamp + 100);
    before = set_counts(bench);
    boundary(bench, lane, slot, stamp + 101);
    bench.run(2);
    check(applied_matches(bench, c, next), "non-code set applied at a boundary");
    if (expect_sets(bench, check, before, 1u << c, 0, "non-code set at a boundary")) {
      code_hits[kNonCodeFields]++;
    }
    set_state(bench, c, 0);
  }
  return check.fails == 0;
}

bool test_code_change_stop(Bench& bench) {
  Checker check;
  for (int round = 0; round < 4; round++) {
    const int c = round % 2 == 0 ? 1 : kLaneChannels;
    const int running = 1 + round;  // PULL_IN, TRACK, COAST, REACQ
    set_state(bench, c, 0);
    ChannelSet set = random_set(bench.rng_);
    write_set(bench, check, c, set);
    commit_now(bench, check, c);

    for (bool code : {true, false}) {
      set_state(bench, c, running);
      ChannelSet next = code ? code_changed(bench, set) : others_changed(bench, set);
      write_set(bench, check, c, next);
      SetCounts before = set_counts(bench);
      commit_frozen(bench, check, c, 0x300000000ull + 0x100 * round);
      check.eq(bench.write(chan_window(c) + MLS_CHAN_CMD, 1), 0, "CMD stop");
      bench.run(8);
      check(!applied_matches(bench, c, next), "frozen until the stop reaches IDLE");
      expect_sets(bench, check, before, 0, 0, "stop not yet served");

      set_state(bench, c, 0);
      bench.run(4);
      check(applied_matches(bench, c, next), "set applied as the stop reaches IDLE");
      check.eq<uint32_t>(bench.rd(chan_window(c) + MLS_CHAN_COMMIT), 0, "COMMIT reads 0 after the stop");
      if (expect_sets(bench, check, before, 1u << c, code ? 1u << c : 0,
                      code ? "code change at a stop" : "non-code set at a stop")) {
        code_hits[code ? kAtStop : kNonCodeFields]++;
      }
      set = next;
    }
  }
  return check.fails == 0;
}

bool test_code_change_two_channels(Bench& bench) {
  Checker check;
  const int slot = kLaneChannels - 1;
  const int a = slot, b = kLaneChannels + slot;
  ChannelSet sets[2];
  for (int i = 0; i < 2; i++) {
    const int c = i == 0 ? a : b;
    set_state(bench, c, 0);
    sets[i] = random_set(bench.rng_);
    write_set(bench, check, c, sets[i]);
    commit_now(bench, check, c);
  }

  // both lanes at a boundary, then both stops served together, then one code change of two
  for (int step = 0; step < 3; step++) {
    const uint64_t stamp = 0x400000000ull + 0x100 * step;
    ChannelSet next[2];
    for (int i = 0; i < 2; i++) {
      const int c = i == 0 ? a : b;
      set_state(bench, c, 2);
      next[i] = step == 2 && i == 1 ? others_changed(bench, sets[i]) : code_changed(bench, sets[i]);
      write_set(bench, check, c, next[i]);
      commit_frozen(bench, check, c, stamp);
    }
    SetCounts before = set_counts(bench);
    if (step == 1) {
      set_state(bench, a, 0);
      set_state(bench, b, 0);
      bench.tick();
    } else {
      bench.dut_->i_bnd_valid = 3;
      bench.dut_->i_bnd_slot = uint32_t(slot) | uint32_t(slot) << 4;
      set_bits(&bench.dut_->i_bnd_sample[0], 0, 64, stamp + 1);
      set_bits(&bench.dut_->i_bnd_sample[0], 64, 64, stamp + 1);
      bench.tick();
    }
    bench.run(5);
    const uint32_t pulse_mask = step == 2 ? 1u << a : (1u << a) | (1u << b);
    bool ok = applied_matches(bench, a, next[0]) && applied_matches(bench, b, next[1]);
    check(ok, "both sets applied");
    ok &= expect_sets(bench, check, before, (1u << a) | (1u << b), pulse_mask,
                      step == 1 ? "two stops in one cycle" : "two boundaries in one cycle");
    if (bench.last_show_[a] != bench.last_show_[b]) {
      check(false, "both sets show in the same cycle");
      ok = false;
    }
    if (ok) code_hits[kTwoChannels]++;
    sets[0] = next[0];
    sets[1] = next[1];
    set_state(bench, a, 0);
    set_state(bench, b, 0);
  }
  return check.fails == 0;
}

// The reset cuts an IDLE commit at a random point and holds through boundaries and a stop.
bool test_code_change_reset(Bench& bench) {
  Checker check;
  const int running = 0, idle = kLaneChannels;  // slot 0 of each lane
  ChannelSet base_running = random_set(bench.rng_), base_idle = random_set(bench.rng_);
  set_state(bench, running, 0);
  set_state(bench, idle, 0);
  write_set(bench, check, running, base_running);
  commit_now(bench, check, running);
  write_set(bench, check, idle, base_idle);
  commit_now(bench, check, idle);

  set_state(bench, running, 2);
  write_set(bench, check, running, code_changed(bench, base_running));
  commit_frozen(bench, check, running, 9000);
  write_set(bench, check, idle, code_changed(bench, base_idle));

  // COMMIT handshakes
  const uint32_t addr = chan_window(idle) + MLS_CHAN_COMMIT;
  bench.note_commit(addr, 1, 0xF);
  bench.dut_->i_s_awaddr = addr;
  bench.dut_->i_s_wdata = 1;
  bench.dut_->i_s_wstrb = 0xF;
  bench.dut_->i_s_bready = 1;
  bool aw_done = false, w_done = false;
  for (int guard = 0; guard < 100 && !(aw_done && w_done); guard++) {
    bench.dut_->i_s_awvalid = !aw_done;
    bench.dut_->i_s_wvalid = !w_done;
    bench.dut_->eval();
    const bool aw = bench.dut_->i_s_awvalid && bench.dut_->o_s_awready;
    const bool w = bench.dut_->i_s_wvalid && bench.dut_->o_s_wready;
    bench.tick();
    aw_done |= aw;
    w_done |= w;
  }
  check(aw_done && w_done, "COMMIT taken");
  bench.dut_->i_s_awvalid = 0;
  bench.dut_->i_s_wvalid = 0;
  bench.run(int(bench.rng_() % 5));

  // RESET IN MID-TRAFFIC
  bench.dut_->i_rst_n = 0;
  bench.aw_queue_.clear();
  bench.b_queue_.clear();
  bench.ar_queue_.clear();
  bench.writes_out_ = 0;
  bench.reads_out_ = 0;
  const int in_reset_before = code_hits[kQuietInReset];
  for (int i = 0; i < 6; i++) {
    if (i == 2) set_state(bench, running, 0);
    if (i == 4) set_state(bench, running, 2);
    bench.dut_->i_bnd_valid = 3;
    bench.dut_->i_bnd_slot = 0;
    set_bits(&bench.dut_->i_bnd_sample[0], 0, 64, 9001 + i);
    set_bits(&bench.dut_->i_bnd_sample[0], 64, 64, 9001 + i);
    bench.tick();
  }
  check.eq(code_hits[kQuietInReset] - in_reset_before, 5, "reset cycles judged");
  bench.dut_->i_s_bready = 0;
  bench.dut_->i_rst_n = 1;
  bench.dut_->eval();
  check.eq<uint32_t>(bench.dut_->o_code_change, 0, "no code change as the reset is released");
  bench.tick();
  check.eq<uint32_t>(bench.dut_->o_code_change, 0, "no code change in the first cycle after reset");
  bench.tick();
  check.eq<uint32_t>(bench.dut_->o_code_change, 0, "no code change in the second cycle after reset");
  if (check.fails == 0) code_hits[kQuietAfterReset]++;
  for (int c = 0; c < kChannels; c++) check(applied_matches(bench, c, ChannelSet{}), "reset applied set");

  // nothing stays frozen over the reset
  SetCounts before = set_counts(bench);
  boundary(bench, 0, 0, 9100);
  set_state(bench, running, 0);
  bench.run(6);
  check.eq<uint32_t>(bench.rd(chan_window(running) + MLS_CHAN_COMMIT), 0, "COMMIT cleared by reset");
  check.eq<uint32_t>(bench.rd(chan_window(idle) + MLS_CHAN_COMMIT), 0, "COMMIT cleared by reset");
  if (expect_sets(bench, check, before, 0, 0, "boundary and stop after reset")) code_hits[kQuietAfterReset]++;

  // the reset set is the one replaced
  ChannelSet quiet = others_changed(bench, ChannelSet{});
  before = set_counts(bench);
  write_set(bench, check, idle, quiet);
  commit_now(bench, check, idle);
  if (expect_sets(bench, check, before, 1u << idle, 0, "non-code set after reset")) {
    code_hits[kQuietAfterReset]++;
  }
  ChannelSet loud = code_changed(bench, quiet);
  before = set_counts(bench);
  write_set(bench, check, idle, loud);
  commit_now(bench, check, idle);
  if (expect_sets(bench, check, before, 1u << idle, 1u << idle, "code change after reset")) {
    code_hits[kQuietAfterReset]++;
  }
  set_state(bench, idle, 0);
  return check.fails == 0;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  // An assertion failure fails the running test instead of ending the run.
  Verilated::fatalOnError(false);

  struct Test {
    const char* name;
    bool (*run)(Bench&);
  };
  const Test tests[] = {
      {"reset_and_identity", test_reset_and_identity},
      {"global_registers", test_global_registers},
      {"unmapped_slverr", test_unmapped},
      {"time_latch", test_time_latch},
      {"job_queue", test_job_queue},
      {"job_step_limit", test_job_step_limit},
      {"unit_windows", test_unit_windows},
      {"commit_and_freeze", test_commit_and_freeze},
      {"prior_sets", test_prior_sets},
      {"channel_commands", test_commands},
      {"interrupts", test_interrupts},
      {"write_timing", test_write_timing},
      {"ring_in_flight", test_ring_in_flight},
      {"meas_and_corr_rings", test_meas_and_corr},
      {"acq_and_loop_events", test_acq_and_loop_events},
      {"record_write_error", test_write_error},
      {"ring_settings", test_ring_settings},
      {"code_load_and_reload", test_code_load},
      {"load_refused_and_error", test_load_refused_and_error},
      {"code_busy_from_push", test_code_busy_from_push},
      {"verify_event_record", test_verify_event_record},
      {"verify_parity", test_verify_parity},
      {"event_sources_mixed", test_event_sources_mixed},
      {"wait_for_room", test_wait_for_room},
      {"fe_window", test_fe_window},
      {"irq_sources", test_irq_sources},
      {"shadow_banks", test_shadow_banks},
      {"code_change_fields", test_code_change_fields},
      {"code_change_quiet", test_code_change_quiet},
      {"code_change_boundary", test_code_change_boundary},
      {"code_change_stop", test_code_change_stop},
      {"code_change_two_channels", test_code_change_two_channels},
      {"code_change_reset", test_code_change_reset},
  };
  // Each seed reruns the list from reset with its own backpressure and response delays.
  std::vector<uint64_t> seeds = {12345, 2, 3};
  if (const char* list = std::getenv("TB_SEEDS")) {
    seeds.clear();
    for (const char* p = list; *p;) {
      char* end = nullptr;
      seeds.push_back(std::strtoull(p, &end, 10));
      p = (*end == ',') ? end + 1 : end;
      if (end == p && *p) break;
    }
  }
  int passed = 0, failed = 0;
  for (uint64_t seed : seeds) {
    Bench bench(seed);
    bench.dut_->i_chan_state = 0;
    bench.dut_->i_code_busy = 0;
    bench.dut_->i_job_ready = 0;
    bench.dut_->i_fe_down = 0;
    bench.dut_->i_slip_count = 0;
    for (const Test& test : tests) {
      size_t errors_before = bench.protocol_errors_.size();
      bool ok = test.run(bench);
      if (Verilated::gotError()) {
        std::printf("  an RTL assertion failed\n");
        Verilated::gotError(false);
        ok = false;
      }
      for (size_t i = errors_before; i < bench.protocol_errors_.size(); i++) {
        std::printf("  protocol: %s\n", bench.protocol_errors_[i].c_str());
        ok = false;
      }
      for (const std::string& error : bench.code_errors_) {
        std::printf("  code change: %s\n", error.c_str());
        ok = false;
      }
      bench.code_errors_.clear();
      std::printf("%s %s (seed %llu)\n", ok ? "PASS" : "FAIL", test.name,
                  (unsigned long long)seed);
      (ok ? passed : failed)++;
    }
  }
  // A check that never ran fails the run.
  for (int i = 0; i < kCodeChecks; i++) {
    std::printf("check %s: %d hits\n", kCodeCheckNames[i], code_hits[i]);
    if (code_hits[i] == 0) failed++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
