// Unit test of mls_lane against the reference model in lane_model.h.
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vmls_lane.h"
#include "lane_model.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

using namespace lane_model;

namespace {

constexpr int kSlotsUsed = SLOTS_USED;
constexpr int kLane = LANE;
constexpr int kAccWidth = ACC_WIDTH;
constexpr int kCodeChips = CODE_CHIPS;
constexpr int kCodeWords = (kCodeChips + 31) / 32;
constexpr int kFrame = 22;
constexpr int kSecWords = 32;
constexpr int kSatSlot = 4;
constexpr int kL2cSlot = 6;
// E1 channels on the 16-slot lane: slot 9 takes the second parity case, slot 10 is synchronized at
// inverted polarity, slot 11 raises sync with a shift, and slot 13 dumps once per code period.
constexpr int kE1First = 8;
constexpr int kE1Last = 13;
constexpr int kE1ParitySlot = 9;
constexpr int kE1InvertSlot = 10;
constexpr int kE1SyncSlot = 11;
constexpr int kE1PeriodSlot = 13;
constexpr uint32_t kE1SecLen = 25;
constexpr uint32_t kE1CodeLen = kCodeChips < 4092 ? kCodeChips : 4092;
constexpr uint32_t kSatCodeRate = 1u << 27;  // 32 samples a composite chip
constexpr int kSlipSlot = 1;
constexpr uint64_t kCrowdChangeLead = 128;

// PACKED STRUCT ACCESS
struct Bits {
  std::vector<uint32_t> w;
  explicit Bits(int width) : w((width + 31) / 32, 0) {}
  void set(int lsb, int width, uint64_t value) {
    for (int b = 0; b < width; b++) {
      int p = lsb + b;
      uint32_t bit = (value >> b) & 1u;
      w[p / 32] = (w[p / 32] & ~(1u << (p % 32))) | (bit << (p % 32));
    }
  }
};

// Fields listed from the most significant one, as in the package.
struct Layout {
  std::vector<std::pair<std::string, int>> fields;
  int width() const {
    int t = 0;
    for (auto& f : fields) t += f.second;
    return t;
  }
  int lsb(const std::string& name) const {
    int pos = width();
    for (auto& f : fields) {
      pos -= f.second;
      if (f.first == name) return pos;
    }
    std::fprintf(stderr, "no field %s\n", name.c_str());
    std::abort();
  }
  int size(const std::string& name) const {
    for (auto& f : fields)
      if (f.first == name) return f.second;
    std::abort();
  }
};

const Layout kCfg{{{"signal", 2}, {"band", 1}, {"s1", 4}, {"s2", 5}, {"profile", 2}, {"handover", 1},
                   {"pair", 5}, {"code_len", 15}, {"dump_chips", 15}, {"sec_len", 11}, {"cm_taps", 32},
                   {"cm_init", 32}, {"cl_taps", 32}, {"cl_init", 32}, {"cl_len", 20}}};
const Layout kGlb{{{"tmboc", 33}, {"update_delay", 32}, {"band_enable", 2}, {"band_format", 2},
                   {"half_bin", 32}, {"half_bin_e1", 32}, {"snap_epoch", 64}, {"snap_period", 32}, {"snap_enable", 1}}};
const Layout kPhase{{{"carr_cycles", 32}, {"carr_frac", 32}, {"carr_rate", 32}, {"epoch", 16}, {"chip", 15},
                     {"code_frac", 32}, {"code_rate", 32}, {"mod33", 6}, {"sec_index", 11}, {"cm_state", 32},
                     {"cl_state", 32}, {"cl_count", 20}}};
const Layout kStatus{{{"state", 3}, {"slip", 1}, {"sync", 1}, {"sec_invert", 1}}};
const Layout kUpd{{{"apply", 64}, {"set_rates", 1}, {"carr_rate", 32}, {"code_rate", 32}, {"step", 1},
                   {"step_sixteenths", 8}, {"load", 1}, {"phase", 292}, {"status", 6}}};
const Layout kDump{{{"channel", 5}, {"sample", 64}, {"acc", 384}, {"fe_fault", 1}, {"parity", 1}, {"reload", 1},
                    {"saturated", 1},
                    {"phase", 292}, {"status", 6}}};
const Layout kSnap{{{"channel", 5}, {"epoch", 16}, {"chip", 15}, {"chip_frac", 16}, {"carr_cycles", 32},
                    {"carr_frac", 16}, {"carr_rate", 32}, {"code_rate", 32}, {"status", 6}, {"last_dump_bad", 1},
                    {"discontinuous", 1}, {"band_slip", 1}}};

template <typename W>
uint64_t get(const W& words, int lsb, int width) {
  uint64_t v = 0;
  for (int b = 0; b < width; b++) {
    int p = lsb + b;
    v |= static_cast<uint64_t>((words[p / 32] >> (p % 32)) & 1u) << b;
  }
  return v;
}

void put_phase(Bits& bits, int base, const Phase& p) {
  auto f = [&](const char* n, uint64_t v) { bits.set(base + kPhase.lsb(n), kPhase.size(n), v); };
  f("carr_cycles", static_cast<uint32_t>(p.carr_cycles));
  f("carr_frac", p.carr_frac);
  f("carr_rate", p.carr_rate);
  f("epoch", p.epoch);
  f("chip", p.chip);
  f("code_frac", p.code_frac);
  f("code_rate", p.code_rate);
  f("mod33", p.chip_mod33);
  f("sec_index", p.sec_index);
  f("cm_state", p.cm_state);
  f("cl_state", p.cl_state);
  f("cl_count", p.cl_count);
}

uint64_t pack_status(const Status& s) {
  return (static_cast<uint64_t>(s.state) << 3) | (s.slip << 2) | (s.sync << 1) | s.sec_invert;
}

template <typename W>
Phase get_phase(const W& words, int base) {
  auto f = [&](const char* n) { return get(words, base + kPhase.lsb(n), kPhase.size(n)); };
  Phase p;
  p.carr_cycles = static_cast<int32_t>(f("carr_cycles"));
  p.carr_frac = f("carr_frac");
  p.carr_rate = f("carr_rate");
  p.epoch = f("epoch");
  p.chip = f("chip");
  p.code_frac = f("code_frac");
  p.code_rate = f("code_rate");
  p.chip_mod33 = f("mod33");
  p.sec_index = f("sec_index");
  p.cm_state = f("cm_state");
  p.cl_state = f("cl_state");
  p.cl_count = f("cl_count");
  return p;
}

uint32_t lfsr_at(uint32_t taps, uint32_t init, uint32_t position) {
  uint32_t state = init;
  for (uint32_t k = 0; k < position; k++) state = lfsr_step(state, taps);
  return state;
}

bool same_phase(const Phase& a, const Phase& b) {
  return a.carr_cycles == b.carr_cycles && a.carr_frac == b.carr_frac && a.carr_rate == b.carr_rate &&
         a.epoch == b.epoch && a.chip == b.chip && a.code_frac == b.code_frac && a.code_rate == b.code_rate &&
         a.chip_mod33 == b.chip_mod33 && a.sec_index == b.sec_index && a.cm_state == b.cm_state &&
         a.cl_state == b.cl_state && a.cl_count == b.cl_count;
}

// CHECK BOOK
struct Check {
  std::string name;
  int errors = 0;
  int hits = 0;
};

std::map<std::string, Check> g_checks;
std::vector<std::string> g_order;

Check& check(const std::string& name) {
  if (!g_checks.count(name)) {
    g_checks[name].name = name;
    g_order.push_back(name);
  }
  return g_checks[name];
}

void fail(const std::string& name, const char* what, uint64_t t) {
  Check& c = check(name);
  if (c.errors < 5) std::printf("  %s: %s at sample %llu\n", name.c_str(), what, (unsigned long long)t);
  c.errors++;
}

// TEST BENCH
class Bench {
 public:
  explicit Bench(uint32_t seed) : rng(seed), model(kSlotsUsed, kAccWidth) {
    dut = std::make_unique<Vmls_lane>();
  }

  std::mt19937_64 rng;
  Lane model;
  std::unique_ptr<Vmls_lane> dut;
  uint64_t t = 0;
  int frame_cycle = 0;
  Sample samples[2];
  bool band_slip[2] = {false, false};
  bool snap = false;
  bool constant_l2 = false;

  struct Write {
    int slot, word;
    uint64_t data;
    bool corrupt;
  };
  std::deque<Write> writes;
  std::deque<std::pair<int, Update>> updates;
  std::vector<std::vector<uint64_t>> image;  // code memory image per slot, in words
  std::vector<std::vector<uint8_t>> written;
  struct ReaderOp {
    bool busy = false;
    int slot = 0, word = 0;
    bool expect = false;
    bool known = false;
    int wait = 0;
    uint64_t value = 0;
  } readers[3];

  // A corrupt word planted in a slot's code, found by the slot, reloaded and reported done.
  struct ParityCase {
    int slot = 0;
    std::string prefix;  // check names of the case
    uint32_t word = 10;
    int state = 0;  // 0 planted, 1 requested, 2 rewritten, 3 done
    uint64_t good_word = 0;
    uint64_t rewrite_at = 0;
    uint64_t dump_at = 0;
    bool bad_sent = false;  // one bad sample on the slot's band while its reload is pending
    uint64_t request_sample = 0;
  };
  std::vector<ParityCase> parity_cases;
  std::map<int, int> sync_shift;  // shift posted per slot, until sync applies
  std::map<int, bool> sync_invert;
  // The reload is reported in the first sample of an integration, so that sample alone sets the
  // flag of its dump. Lane 0 reports it before the parity slot's write-back in the frame, lane 1
  // after it.
  static constexpr int kReloadDoneCycle = kLane == 0 ? 2 : 21;
  std::vector<uint64_t> boundary_log;
  std::vector<uint64_t> dump_log;
  std::set<std::pair<int, int>> arm_pairs;
  size_t next_pair = 0;
  int late_seen = 0, refused_seen = 0, applied_seen = 0;
  std::vector<int> applied_reports = std::vector<int>(16, 0);  // per slot, from the lane
  std::vector<int> refused_reports = std::vector<int>(16, 0);
  std::vector<int> dumps_seen = std::vector<int>(16, 0);
  uint64_t cycles = 0;

  // A shadow set with a new dump length, committed at a stamp. It applies at the slot's first dump
  // after the stamp, in the model after that sample and in the lane two cycles after the boundary
  // pulse, as the register block applies it.
  struct LengthSet {
    uint64_t stamp = 0;
    uint32_t length = 0;
  };
  std::map<int, LengthSet> length_sets;
  std::map<int, uint32_t> held_length;  // length the lane still sees until the apply
  std::map<int, uint64_t> release_sample;  // boundary sample at which the lane takes the new length
  std::map<int, uint64_t> release_cycle;
  std::map<int, std::string> length_check;  // check of the dumps after a change, per slot
  std::set<int> keep_load;  // slots whose pending load no dump update replaces
  std::map<int, uint64_t> applied_at;

  // CYCLE SLIPS
  // From slip_from on, the updates of the slip slot's next dumps follow this plan, and each adds
  // snapshots at the given offsets from its apply sample. A slip must be reported by the first
  // snapshot at or after its apply sample and by no later one.
  struct SlipStep {
    bool slip;
    std::vector<int> offsets;
  };
  const std::vector<SlipStep> slip_plan = {
      {true, {0, 100}},   // at the snapshot sample, then a snapshot while the slip bit is applied
      {false, {-1, 1}},   // the slip bit still applied, and cleared
      {true, {-1, 1}},    // just before and just after the apply sample
      {true, {-1, 1}},    // a second slip update in a row
      {false, {-1, 1}},
      {true, {}},         // no snapshot until the next update has applied
      {false, {1}},
      {false, {1}},
  };
  size_t slip_step = 0;
  uint64_t slip_from = ~0ull;
  std::set<uint64_t> snap_samples;
  std::set<uint64_t> slip_snaps;

  void plan_slip(Update& u) {
    u.status.slip = false;
    if (t < slip_from || slip_step == slip_plan.size()) return;
    const SlipStep& step = slip_plan[slip_step++];
    u.status.slip = step.slip;
    for (int offset : step.offsets) {
      snap_samples.insert(u.apply + offset);
      slip_snaps.insert(u.apply + offset);
    }
  }

  uint64_t rand(uint64_t n) { return rng() % n; }

  ParityCase* parity_case(int slot) {
    for (auto& p : parity_cases)
      if (p.slot == slot) return &p;
    return nullptr;
  }

  static bool e1_slot(int s) { return s >= kE1First && s <= kE1Last && s < kSlotsUsed; }

  void set_cfg() {
    for (int s = 0; s < 16; s++) {
      Bits b(kCfg.width());
      if (s < kSlotsUsed) {
        const Config& c = model.ch[s].cfg;
        auto f = [&](const char* n, uint64_t v) { b.set(kCfg.lsb(n), kCfg.size(n), v); };
        f("signal", c.l2c ? 1 : (c.e1 ? 2 : 0));
        f("band", c.band);
        f("s1", c.s1);
        f("s2", c.s2);
        f("code_len", c.code_len);
        f("dump_chips", held_length.count(s) ? held_length.at(s) : c.dump_chips);
        f("sec_len", c.sec_len);
        f("cm_taps", c.cm_taps);
        f("cm_init", c.cm_init);
        f("cl_taps", c.cl_taps);
        f("cl_init", c.cl_init);
        f("cl_len", c.cl_len);
      }
      for (size_t k = 0; k < b.w.size(); k++) dut->i_chan_cfg[s][k] = b.w[k];
    }
  }

  void set_glb() {
    Bits b(kGlb.width());
    b.set(kGlb.lsb("tmboc"), 33, model.tmboc_mask);
    for (size_t k = 0; k < b.w.size(); k++) dut->i_glb_cfg[k] = b.w[k];
  }


  void new_sample() {
    for (int b = 0; b < 2; b++) {
      samples[b].bad = rand(700) == 0;
      samples[b].i = samples[b].bad ? 0 : static_cast<int>(rand(16)) * 2 - 15;
      samples[b].q = samples[b].bad ? 0 : static_cast<int>(rand(16)) * 2 - 15;
    }
    // a full-scale constant L2 stream drives the saturation channel
    if (constant_l2) samples[1] = {15, 15, false};
    for (auto& p : parity_cases) {
      if (p.state == 1 && !p.bad_sent) {
        samples[model.ch[p.slot].cfg.band] = {0, 0, true};
        p.bad_sent = true;
      }
    }
    uint32_t bus = 0;
    for (int b = 0; b < 2; b++) {
      uint32_t field = ((samples[b].i & 31u) << 6) | ((samples[b].q & 31u) << 1) | (samples[b].bad ? 1u : 0u);
      bus |= field << (11 * b);
    }
    dut->i_sample = bus;
  }

  void configure() {
    model.tmboc_mask = rng() & ((1ull << 33) - 1);
    image.assign(16, std::vector<uint64_t>(kCodeWords + kSecWords, 0));
    written.assign(16, std::vector<uint8_t>(kCodeWords + kSecWords, 0));
    for (int s = 0; s < kSlotsUsed; s++) {
      Config& c = model.ch[s].cfg;
      c.l2c = (s == 4 || s == 6);
      c.e1 = e1_slot(s);
      c.band = (s == kSatSlot || s == 5) ? 1 : 0;
      c.s1 = 1;
      c.s2 = 1;
      c.code_len = c.l2c ? 1023 : (c.e1 ? kE1CodeLen : kCodeChips);
      c.dump_chips = s == kSatSlot ? 2046 : (c.l2c ? 2 * 341 : (s == 3 ? 31 : 93));
      if (s == kE1PeriodSlot) c.dump_chips = c.code_len;
      c.sec_len = c.l2c ? 0 : (c.e1 ? kE1SecLen : 100 + s * 37);
      // an all-zero CM code on the saturation channel
      // The L2C channels of a lane share one CM and one CL tap word, so the jump engine holds both.
      c.cm_taps = 0x80000051u;
      c.cm_init = s == kSatSlot ? 0 : 0x1234567u + s;
      c.cl_taps = 0xA3000061u;
      c.cl_init = 0x7654321u + s;
      c.cl_len = 3001;
      model.build_sequences(s);
      model.pilot[s].assign(c.code_len, 0);
      model.data[s].assign(c.code_len, 0);
      model.zeroed[s].assign(c.code_len, 0);
      model.sec[s].assign(2048, 0);
      for (int w = 0; w < kCodeWords + kSecWords; w++) {
        uint64_t word = rng();
        writes.push_back({s, w, word, false});
        for (int j = 0; j < 32; j++) {
          uint32_t chip = 32 * w + j;
          if (w < kCodeWords && chip < c.code_len) {
            model.pilot[s][chip] = (word >> (32 + j)) & 1u;
            model.data[s][chip] = (word >> j) & 1u;
          }
        }
        if (w >= kCodeWords) {
          for (int j = 0; j < 64; j++) model.sec[s][64 * (w - kCodeWords) + j] = (word >> j) & 1u;
        }
      }
    }
    // a corrupt word that each parity channel will reach
    parity_cases.push_back({});
    parity_cases.back().slot = 1;
    if (e1_slot(kE1ParitySlot)) {
      parity_cases.push_back({});
      parity_cases.back().slot = kE1ParitySlot;
      parity_cases.back().prefix = "E1 ";
    }
    for (auto& p : parity_cases) {
      p.good_word = writes[p.slot * (kCodeWords + kSecWords) + p.word].data;
      writes.push_back({p.slot, static_cast<int>(p.word), p.good_word, true});
      for (uint32_t chip = 32 * p.word; chip < 32 * p.word + 32; chip++) model.zeroed[p.slot][chip] = 1;
    }
    set_cfg();
    set_glb();
  }

  Phase start_phase(int s, uint32_t chip) {
    const Config& c = model.ch[s].cfg;
    Phase p;
    p.carr_cycles = static_cast<int32_t>(rng());
    p.carr_frac = rng();
    p.carr_rate = static_cast<uint32_t>(static_cast<int32_t>(rand(40000000)) - 20000000);
    p.code_rate = (1u << 30) + static_cast<uint32_t>(rand(200000)) - 100000;
    p.epoch = rand(65536);
    p.chip = chip;
    p.code_frac = rng();
    p.chip_mod33 = chip % 33;
    p.sec_index = c.sec_len ? rand(c.sec_len) : 0;
    if (c.l2c) {
      p.cl_count = rand(c.cl_len);
      p.cl_state = model.cl_seq[s][p.cl_count];
      p.cm_state = model.cm_seq[s][chip / 2];
    }
    return p;
  }

  void post_update(int s, const Update& u) { updates.push_back({s, u}); }

  bool queued(int s) const {
    for (auto& u : updates)
      if (u.first == s) return true;
    return false;
  }

  void write_update(int s, const Update& u) {
    Bits b(kUpd.width());
    auto f = [&](const char* n, uint64_t v) { b.set(kUpd.lsb(n), kUpd.size(n), v); };
    f("apply", u.apply);
    f("set_rates", u.set_rates);
    f("carr_rate", u.carr_rate);
    f("code_rate", u.code_rate);
    f("step", u.step);
    f("step_sixteenths", static_cast<uint8_t>(u.step_sixteenths));
    f("load", u.load);
    put_phase(b, kUpd.lsb("phase"), u.phase);
    f("status", pack_status(u.status));
    for (size_t k = 0; k < b.w.size(); k++) dut->i_upd[k] = b.w[k];
    dut->i_upd_slot = s;
    dut->i_upd_valid = 1;
    model.post(s, u, t);
  }

  void check_dump() {
    const auto& w = dut->o_dump;
    int channel = get(w, kDump.lsb("channel"), 5);
    int slot = channel - kLane * kSlotsUsed;
    uint64_t sample = get(w, kDump.lsb("sample"), 64);
    check("dump records");
    if (slot < 0 || slot >= kSlotsUsed) {
      std::printf("  channel %d\n", channel);
      fail("dump records", "dump from an unpopulated slot", t);
      return;
    }
    if (slot == 7 && !crowded) fail("idle slot quiet", "idle slot dumped", t);
    dumps_seen[slot]++;
    auto it = model.dumps.begin();
    while (it != model.dumps.end() && it->slot != slot) ++it;
    if (it == model.dumps.end()) {
      fail("dump records", "unexpected dump", sample);
      if (length_check.count(slot)) fail(length_check.at(slot), "unexpected dump", sample);
      return;
    }
    Dump d = *it;
    model.dumps.erase(it);
    dump_log.push_back((uint64_t(slot) << 56) | sample);
    bool ok = d.sample == sample;
    for (int k = 0; k < kAccs; k++) {
      int64_t v = static_cast<int32_t>(get(w, kDump.lsb("acc") + 32 * k, 32));
      ok = ok && v == d.acc[k];
    }
    ok = ok && get(w, kDump.lsb("fe_fault"), 1) == d.fe_fault && get(w, kDump.lsb("parity"), 1) == d.parity &&
         get(w, kDump.lsb("reload"), 1) == d.reload && get(w, kDump.lsb("saturated"), 1) == d.saturated;
    ok = ok && same_phase(get_phase(w, kDump.lsb("phase")), d.phase);
    ok = ok && get(w, kDump.lsb("status"), 6) == pack_status(d.status);
    check("dump records").hits++;
    if (!ok) {
      std::printf("  slot %d sample %llu/%llu front-end fault %d/%d parity %d/%d reload %d/%d P %d/%lld\n", slot,
                  (unsigned long long)sample, (unsigned long long)d.sample, (int)get(w, kDump.lsb("fe_fault"), 1), d.fe_fault,
                  (int)get(w, kDump.lsb("parity"), 1), d.parity, (int)get(w, kDump.lsb("reload"), 1), d.reload,
                  (int)(int32_t)get(w, kDump.lsb("acc") + 64, 32), (long long)d.acc[2]);
      Phase got = get_phase(w, kDump.lsb("phase"));
      std::printf("  chip %u/%u frac %08x/%08x cm %08x/%08x cl %08x/%08x count %u/%u mod33 %u/%u epoch %u/%u\n",
                  got.chip, d.phase.chip, got.code_frac, d.phase.code_frac, got.cm_state, d.phase.cm_state,
                  got.cl_state, d.phase.cl_state, got.cl_count, d.phase.cl_count, got.chip_mod33,
                  d.phase.chip_mod33, got.epoch, d.phase.epoch);
      for (size_t k = 0; k < model.cm_seq[slot].size(); k++)
        if (model.cm_seq[slot][k] == got.cm_state) std::printf("  dut cm at position %zu\n", k);
      fail("dump records", "dump differs from the model", sample);
    }
    if (ok) check(model.ch[slot].cfg.l2c ? "L2C dumps" : (model.ch[slot].cfg.e1 ? "E1 dumps" : "L1C dumps")).hits++;
    if (length_check.count(slot)) {
      if (ok) check(length_check.at(slot)).hits++;
      else fail(length_check.at(slot), "dump differs from the model", sample);
    }
    if (d.parity) check("parity zeroes chips").hits++;
    if (d.saturated) check("accumulator saturation").hits++;
    if (ok && model.ch[slot].cfg.e1) {
      const Config& e1 = model.ch[slot].cfg;
      if (d.status.sync && d.status.sec_invert) check("E1 dumps at inverted polarity").hits++;
      if (d.status.sync && !d.status.sec_invert) check("E1 dumps at normal polarity").hits++;
      if (!d.status.sync) check("E1 dumps before sync").hits++;
      if (e1.dump_chips == e1.code_len && d.phase.chip == 0) check("E1 dumps of a whole code period").hits++;
    }
    if (ParityCase* p = parity_case(slot)) {
      if (d.bad && d.reload && !d.parity && p->state >= 1) check(p->prefix + "dumps bad during reload").hits++;
      if (p->state == 3 && !d.bad) check(p->prefix + "dumps good after reload").hits++;
      if (d.fe_fault && d.reload) check(p->prefix + "front-end fault beside a pending reload").hits++;
    }
    if (crowded) return;
    if (keep_load.count(slot) && (model.ch[slot].pending || queued(slot))) return;
    // the next update, as the loop engine would post it
    Update u;
    u.apply = sample + 30 + rand(20);
    u.set_rates = true;
    Channel& c = model.ch[slot];
    u.carr_rate = c.ph.carr_rate + static_cast<uint32_t>(static_cast<int>(rand(2001)) - 1000);
    u.code_rate = (1u << 30) + static_cast<uint32_t>(rand(200000)) - 100000;
    if (slot == kSatSlot) {
      u.carr_rate = 0;
      u.code_rate = kSatCodeRate;
    }
    if (!c.cfg.l2c && rand(3) == 0) {
      u.step = true;
      int mag = 1 + static_cast<int>(rand(rand(4) == 0 ? 127 : 16));
      u.step_sixteenths = rand(2) ? mag : -mag;
    }
    if (c.cfg.l2c && slot != kSatSlot && rand(2) == 0) {
      u.apply = sample + kStepLead + 10 + rand(20);
      u.step = true;
      int mag = rand(2) ? 8 : 1 + static_cast<int>(rand(127));
      u.step_sixteenths = rand(3) ? -mag : mag;
    }
    // a directed L2C update in flight is left alone
    if (c.cfg.l2c && (c.pending || queued(slot))) return;
    u.status = c.status;
    // a later post repeats a sync shift that has not been applied
    if (sync_shift.count(slot) && !c.status.sync) {
      u.status.sync = true;
      u.status.sec_invert = sync_invert[slot];
      u.phase.sec_index = static_cast<uint32_t>(sync_shift[slot]);
    }
    if (slot == kSlipSlot) plan_slip(u);
    post_update(slot, u);
    // walk through every arm spacing
    if (ok) arm_pairs.insert({c.cfg.s1, c.cfg.s2});
    if (rand(2) == 0) {
      std::vector<std::pair<int, int>> pairs;
      for (int s1 = 1; s1 <= 8; s1++)
        for (int s2 = s1; s2 <= 16; s2++) pairs.push_back({s1, s2});
      c.cfg.s1 = pairs[next_pair % pairs.size()].first;
      c.cfg.s2 = pairs[next_pair % pairs.size()].second;
      next_pair++;
      set_cfg();
    }
  }

  void check_snap() {
    const auto& w = dut->o_snap;
    int slot = static_cast<int>(get(w, kSnap.lsb("channel"), 5)) - kLane * kSlotsUsed;
    if (model.snaps.empty()) {
      fail("snapshot records", "unexpected snapshot", t);
      return;
    }
    Snap s = model.snaps.front();
    model.snaps.pop_front();
    bool ok = slot == s.slot && get(w, kSnap.lsb("status"), 6) == pack_status(s.status);
    if (s.status.state != kIdle) {
      ok = ok && get(w, kSnap.lsb("epoch"), 16) == s.phase.epoch && get(w, kSnap.lsb("chip"), 15) == s.phase.chip &&
           get(w, kSnap.lsb("chip_frac"), 16) == (s.phase.code_frac >> 16) &&
           static_cast<int32_t>(get(w, kSnap.lsb("carr_cycles"), 32)) == s.phase.carr_cycles &&
           get(w, kSnap.lsb("carr_frac"), 16) == (s.phase.carr_frac >> 16) &&
           get(w, kSnap.lsb("carr_rate"), 32) == s.phase.carr_rate &&
           get(w, kSnap.lsb("code_rate"), 32) == s.phase.code_rate &&
           get(w, kSnap.lsb("last_dump_bad"), 1) == s.last_dump_bad &&
           get(w, kSnap.lsb("discontinuous"), 1) == s.discontinuous;
    }
    ok = ok && get(w, kSnap.lsb("band_slip"), 1) == s.band_slip;
    check("snapshot records").hits++;
    if (s.band_slip) check("band slip sticky").hits++;
    if (s.status.state != kIdle && s.status.sync && s.status.sec_invert && ok)
      check(model.ch[s.slot].cfg.e1 ? "E1 carrier phase at inverted polarity" : "carrier phase at inverted polarity").hits++;
    if (!ok) fail("snapshot records", "snapshot differs from the model", t);
    if (idle_watch.count(slot) && case_snaps.count(t)) {
      if ((get(w, kSnap.lsb("status"), 6) >> 3) == kIdle) check(idle_watch.at(slot)).hits++;
      else fail(idle_watch.at(slot), "the slot left IDLE", t);
    }
    if (s.slot == kSlipSlot && slip_snaps.count(t)) {
      check("cycle slip in one measurement").hits++;
      if (!ok) fail("cycle slip in one measurement", "snapshot differs from the model", t);
    }
  }

  void tick() {
    dut->i_clk = 0;
    dut->eval();
    dut->i_clk = 1;
    dut->eval();
  }

  void cycle() {
    for (auto it = release_cycle.begin(); it != release_cycle.end();) {
      if (it->second != cycles) {
        ++it;
        continue;
      }
      held_length.erase(it->first);
      it = release_cycle.erase(it);
      set_cfg();
    }
    cycles++;
    for (int s = 0; s < 16; s++) dut->i_code_change[s] = 0;
    bool new_set = false;
    for (auto it = set_changes.begin(); it != set_changes.end();) {
      if (it->sample != t || it->frame_cycle != frame_cycle) {
        ++it;
        continue;
      }
      model.set_config(it->slot, it->cfg);
      fill_code(it->slot);
      dut->i_code_change[it->slot] = 1;
      model.code_change(it->slot, t);
      new_set = true;
      it = set_changes.erase(it);
    }
    if (new_set) set_cfg();
    // inputs of this cycle
    dut->i_tick = frame_cycle == 0;
    dut->i_frame_next = (frame_cycle + 1) % kFrame;
    dut->i_time = t;
    dut->i_time_next = t + 1;
    dut->i_snap = snap;
    dut->i_band_slip[0] = band_slip[0];
    dut->i_band_slip[1] = band_slip[1];
    dut->i_upd_valid = 0;
    dut->i_reload_done = 0;
    if (frame_cycle >= 20 && !updates.empty()) {
      auto u = updates.front();
      updates.pop_front();
      write_update(u.first, u.second);
    }
    for (auto& p : parity_cases) {
      if (frame_cycle == kReloadDoneCycle && p.state == 2 && writes.empty() && p.dump_at > p.rewrite_at &&
          t == p.dump_at + 1 && !dut->i_reload_done) {
        dut->i_reload_done = 1;
        dut->i_reload_slot = p.slot;
        dut->i_reload_ok = 1;
        model.reload_pending[p.slot] = false;
        for (uint32_t chip = 32 * p.word; chip < 32 * p.word + 32; chip++) model.zeroed[p.slot][chip] = 0;
        p.state = 3;
        check(p.prefix + "parity reload").hits++;
      }
    }
    dut->i_cw_valid = !writes.empty();
    if (!writes.empty()) {
      dut->i_cw_addr = (writes.front().slot << 9) | writes.front().word;
      dut->i_cw_data = writes.front().data;
      dut->i_cw_corrupt = writes.front().corrupt;
    }
    for (int r = 0; r < 3; r++) {
      if (!readers[r].busy && rand(4) == 0) {
        readers[r].busy = true;
        readers[r].slot = static_cast<int>(rand(kSlotsUsed));
        readers[r].word = static_cast<int>(rand(kCodeWords + kSecWords));
      }
      dut->i_cr_valid[r] = readers[r].busy;
      dut->i_cr_addr[r] = (readers[r].slot << 9) | readers[r].word;
    }
    dut->i_dump_pop = 0;
    dut->i_clk = 0;
    dut->eval();
    if (dut->o_dump_valid) {
      check_dump();
      dut->i_dump_pop = 1;
    }
    dut->eval();

    // outputs before the edge
    for (int r = 0; r < 3; r++) {
      if (readers[r].expect && readers[r].known) {
        check("reader data").hits++;
        if (!dut->o_cr_rvalid[r] || dut->o_cr_rdata != readers[r].value) {
          fail("reader data", "wrong read data", t);
        }
      } else if (dut->o_cr_rvalid[r] != readers[r].expect) {
        fail("reader data", "read valid out of place", t);
      }
      readers[r].expect = false;
      // round robin over four requesters serves a request within one frame
      if (readers[r].busy && !dut->o_cr_ready[r] && ++readers[r].wait > kFrame) {
        fail("reader fairness", "a read waited more than a frame", t);
        readers[r].wait = 0;
      }
      if (readers[r].busy && dut->o_cr_ready[r]) {
        check("reader fairness").hits++;
        readers[r].wait = 0;
        readers[r].busy = false;
        readers[r].expect = true;
        readers[r].value = image[readers[r].slot][readers[r].word];
        readers[r].known = written[readers[r].slot][readers[r].word];
      }
    }
    if (!writes.empty() && dut->o_cw_ready) {
      const Write& w = writes.front();
      image[w.slot][w.word] = w.data;
      written[w.slot][w.word] = 1;
      writes.pop_front();
    }
    if (dut->o_snap_valid) check_snap();
    if (dut->o_upd_late) {
      late_seen++;
      if (model.late_events.empty() || model.late_events.front() != dut->o_late_slot)
        fail("late rate update", "unexpected late report", t);
      else
        model.late_events.pop_front();
    }
    if (dut->o_load_refused) {
      refused_seen++;
      refused_reports[dut->o_late_slot]++;
      if (model.refused_events.empty() || model.refused_events.front() != dut->o_late_slot)
        fail("late state load", "unexpected refusal", t);
      else
        model.refused_events.pop_front();
    }
    if (dut->o_load_applied) {
      applied_seen++;
      applied_reports[dut->o_late_slot]++;
      if (dut->o_load_refused) fail("state load reports", "applied and refused together", t);
      if (model.applied_events.empty() || model.applied_events.front() != dut->o_late_slot)
        fail("state load reports", "unexpected applied report", t);
      else
        model.applied_events.pop_front();
    }
    if (dut->o_boundary_valid) {
      boundary_log.push_back((uint64_t(dut->o_boundary_slot) << 56) | dut->o_boundary_sample);
      auto it = release_sample.find(dut->o_boundary_slot);
      if (it != release_sample.end() && it->second == dut->o_boundary_sample) {
        release_cycle[it->first] = cycles + 1;
        release_sample.erase(it);
      }
    }
    uint32_t planted = 0;
    for (auto& p : parity_cases) planted |= 1u << p.slot;
    if ((dut->o_reload_req & ~planted) != 0) fail("parity reload", "reload request from a clean slot", t);
    for (auto& p : parity_cases) {
      bool requested = (dut->o_reload_req >> p.slot) & 1u;
      if (p.state == 0 && requested) {
        p.state = 1;
        p.request_sample = t;
        model.reload_pending[p.slot] = true;
        // the integration that holds the read carries the parity flag
        model.ch[p.slot].parity = true;
      }
    }
    tick();
  }

  void run_frame() {
    frame_cycle = 0;
    new_sample();
    model.process(t, samples, band_slip, snap);
    for (auto it = length_sets.begin(); it != length_sets.end();) {
      const int s = it->first;
      bool dumped = false;
      for (auto& d : model.dumps) dumped = dumped || (d.slot == s && d.sample == t);
      if (!dumped || t <= it->second.stamp) {
        ++it;
        continue;
      }
      held_length[s] = model.ch[s].cfg.dump_chips;
      model.ch[s].cfg.dump_chips = it->second.length;
      release_sample[s] = t;
      applied_at[s] = t;
      it = length_sets.erase(it);
    }
    for (auto& p : parity_cases)
      for (auto& d : model.dumps)
        if (d.slot == p.slot && d.sample == t) p.dump_at = t;
    for (frame_cycle = 0; frame_cycle < kFrame; frame_cycle++) cycle();
    t++;
  }

  // Composite chip and CL count that slot s reaches at sample a, with the rate held
  void predict(int s, uint64_t a, int64_t& chip, int64_t& cl_count) {
    const Channel& c = model.ch[s];
    uint64_t full = c.ph.code_frac + static_cast<uint64_t>(c.ph.code_rate) * (a - t);
    chip = c.ph.chip + static_cast<int64_t>(full >> 32);
    int64_t moved = (chip >> 1) - (c.ph.chip >> 1);
    cl_count = (c.ph.cl_count + moved) % c.cfg.cl_len;
    chip %= 2 * c.cfg.code_len;
  }

  // Every slot turns L2C with new tap words, loads at one sample and then steps at one sample.
  bool crowded = false;

  void crowd(int& loads, int& steps) {
    crowded = true;
    for (int k = 0; k < 60; k++) run_frame();
    for (int s = 0; s < kSlotsUsed; s++) {
      Update u;
      u.apply = t + 20;
      u.status.state = kIdle;
      post_update(s, u);
    }
    for (int k = 0; k < 200; k++) run_frame();
    for (int s = 0; s < kSlotsUsed; s++) {
      Config& c = model.ch[s].cfg;
      c.l2c = true;
      c.e1 = false;
      c.code_len = 1023;
      c.dump_chips = 682;
      c.sec_len = 0;
      c.cm_taps = 0x80000F01u;
      c.cm_init = 0x2233445u + s;
      c.cl_taps = 0xC0000203u;
      c.cl_init = 0x1122334u + s;
      c.cl_len = 3001 + s;
      model.set_config(s, c);
    }
    set_cfg();

    int loads_before = 0, steps_before = 0;
    for (auto& c : model.ch) {
      loads_before += c.l2c_loads;
      steps_before += c.l2c_steps;
    }
    uint64_t load_at = t + kStepLead + 10;
    for (int s = 0; s < kSlotsUsed; s++) {
      Update u;
      u.load = true;
      u.apply = load_at;
      u.phase = start_phase(s, static_cast<uint32_t>(rand(2046)));
      u.phase.cm_state = static_cast<uint32_t>(rng());
      u.status.state = kTrack;
      post_update(s, u);
    }
    while (t < load_at + 20) run_frame();

    uint64_t step_at = t + kStepLead + 10;
    for (int s = 0; s < kSlotsUsed; s++) {
      Update u;
      u.apply = step_at;
      u.step = true;
      int mag = rand(2) ? 8 : 127;
      u.step_sixteenths = rand(2) ? mag : -mag;
      u.status = model.ch[s].status;
      post_update(s, u);
    }
    while (t < step_at + 3000) run_frame();
    loads = -loads_before;
    steps = -steps_before;
    for (auto& c : model.ch) {
      loads += c.l2c_loads;
      steps += c.l2c_steps;
    }
  }

  int directed_steps = 0;
  int l2c_loads_posted = 0;
  uint64_t next_l2c_load = 0;
  bool late_l2c_step_done = false;

  void l2c_directed() {
    const int s = kL2cSlot;
    Channel& c = model.ch[s];
    if (c.pending || queued(s) || c.status.state == kIdle) return;
    Update u;
    u.status = c.status;
    if (t >= next_l2c_load) {
      // a load at an arbitrary CL position, with LFSR fields that the lane must ignore
      u.load = true;
      u.apply = t + kStepLead + rand(60);
      // every other load lands a little ahead of the CM period end or of the CL reload
      uint32_t span = 2 * c.cfg.code_len;
      uint32_t chip = static_cast<uint32_t>(rand(span));
      uint32_t count = static_cast<uint32_t>(rand(c.cfg.cl_len));
      if (l2c_loads_posted % 4 == 1) chip = span - 60 + static_cast<uint32_t>(rand(20));
      if (l2c_loads_posted % 4 == 3) count = c.cfg.cl_len - 40 + static_cast<uint32_t>(rand(10));
      l2c_loads_posted++;
      u.phase = start_phase(s, chip);
      u.phase.cl_count = count;
      u.phase.cm_state = static_cast<uint32_t>(rng());
      u.phase.cl_state = static_cast<uint32_t>(rng());
      u.status.state = kTrack;
      post_update(s, u);
      next_l2c_load = t + 1500 + rand(1000);
      return;
    }
    if (!late_l2c_step_done && c.l2c_steps > 2) {
      // too late for the jump: the step is dropped and the rates still apply
      u.apply = t + 20;
      u.set_rates = true;
      u.carr_rate = c.ph.carr_rate + 55;
      u.code_rate = c.ph.code_rate + 77;
      u.step = true;
      u.step_sixteenths = 40;
      post_update(s, u);
      late_l2c_step_done = true;
      return;
    }
    u.apply = t + kStepLead + 8;
    int64_t chip, cl_count;
    predict(s, u.apply, chip, cl_count);
    int64_t span = 2 * c.cfg.code_len;
    int sixteenths = 0;
    // a forward crossing jumps over the window of the backward one, so the two take turns
    bool cm_forward = c.steps_wrap_forward <= c.steps_wrap_backward;
    bool cl_forward = c.cl_reloads_forward <= c.cl_reloads_backward;
    if (cm_forward && c.steps_wrap_forward < 3 && chip >= span - 6) sixteenths = 127;
    else if (c.steps_wrap_backward < 3 && chip <= 5) sixteenths = -127;
    else if (cl_forward && c.cl_reloads_forward < 3 && cl_count == c.cfg.cl_len - 1) sixteenths = 127;
    else if (c.cl_reloads_backward < 3 && cl_count == 0) sixteenths = -127;
    else if (rand(400) == 0) sixteenths = -8;
    if (sixteenths == 0) return;
    u.step = true;
    u.step_sixteenths = sixteenths;
    post_update(s, u);
    directed_steps++;
  }

  // Sample of the next dump of slot s, while no update is pending for it
  uint64_t next_dump(int s) {
    const Channel& c = model.ch[s];
    uint64_t length = c.cfg.dump_chips;
    uint64_t to_go = length - c.ph.chip % length;
    uint64_t need = (to_go << 32) - c.ph.code_frac;
    uint64_t advances = (need + c.ph.code_rate - 1) / c.ph.code_rate;
    return t + advances - 1;
  }

  // DUMP LENGTH CHANGES
  // Shadow sets change the dump length of running channels, to longer and to shorter lengths whose
  // boundaries fall inside the epoch. The last change of slot 3 applies while a state load is
  // pending, at the dump of the sample before the load.
  void length_changes() {
    struct Plan {
      int slot;
      std::vector<uint32_t> lengths;
      std::string name;
      size_t next = 0;
      uint64_t commit_at = 0;
    };
    std::vector<Plan> plans;
    plans.push_back({3, {341, 33, 1023, 93, 33, 341}, "dump length change, L1C"});
    plans.push_back({kL2cSlot, {186, 2046, 66, 682}, "dump length change, L2C"});
    if (kSlotsUsed > 15) plans.push_back({15, {341, 33, 1023, 11, 93}, "dump length change, L1C at the frame end"});
    if (kSlotsUsed > 12) {
      uint32_t period = model.ch[12].cfg.code_len;
      plans.push_back({12, {341, 33, period, 11, 93}, "dump length change, E1"});
    }
    for (auto& p : plans) {
      p.commit_at = t + rand(300);
      length_check[p.slot] = p.name;
      check(p.name);
    }
    keep_load.insert(3);
    check("state load across a dump length change");
    uint64_t load_at = 0;
    uint64_t end = t + 400000;
    while (t < end) {
      bool busy = false;
      for (auto& p : plans) {
        Channel& c = model.ch[p.slot];
        if (length_sets.count(p.slot) || held_length.count(p.slot)) {
          busy = true;
          continue;
        }
        if (p.next == p.lengths.size()) {
          busy = busy || t < p.commit_at;
          continue;
        }
        busy = true;
        if (t < p.commit_at || c.pending || queued(p.slot)) continue;
        bool with_load = p.slot == 3 && p.next + 1 == p.lengths.size();
        uint64_t at = next_dump(p.slot);
        if (with_load && at < t + 20) continue;
        length_sets[p.slot] = {t, p.lengths[p.next]};
        if (with_load) {
          Update u;
          u.load = true;
          u.apply = at + 1;
          u.phase = start_phase(p.slot, static_cast<uint32_t>(rand(c.cfg.code_len)));
          u.status = c.status;
          post_update(p.slot, u);
          load_at = u.apply;
        }
        // the set applies within one old length, and two dumps of the new one follow
        p.commit_at = t + 4 * static_cast<uint64_t>(c.cfg.dump_chips) + 12 * static_cast<uint64_t>(p.lengths[p.next]) +
                      rand(400);
        p.next++;
      }
      if (load_at != 0 && t == load_at + 1) {
        length_check[3] = "state load across a dump length change";
        if (applied_at[3] + 1 != load_at)
          fail("state load across a dump length change", "the set did not apply at the dump before the load", t);
      }
      if (!busy && (load_at == 0 || t > load_at + 3000)) break;
      run_frame();
    }
    for (int k = 0; k < 4; k++) run_frame();
    if (t >= end) fail("dump length change, L1C", "the changes did not finish", t);

    // A set applies at once, in any cycle of the frame, to an IDLE channel whose start is pending.
    const char* at_once = "state load after a set applied at once";
    check(at_once);
    Update idle;
    idle.apply = t + 20;
    idle.status.state = kIdle;
    post_update(3, idle);
    while (t < idle.apply + 10) run_frame();
    const uint32_t lengths[] = {341, 33, 93};
    for (uint32_t length : lengths) {
      Update start;
      start.load = true;
      start.apply = t + 60;
      start.phase = start_phase(3, static_cast<uint32_t>(rand(model.ch[3].cfg.code_len)));
      start.status.state = kTrack;
      post_update(3, start);
      while (t < start.apply - 30) run_frame();
      held_length[3] = model.ch[3].cfg.dump_chips;
      model.ch[3].cfg.dump_chips = length;
      release_cycle[3] = cycles + rand(kFrame);
      length_check[3] = at_once;
      while (t < start.apply + 8 * length) run_frame();
      Update stop;
      stop.apply = t + 20;
      stop.status.state = kIdle;
      post_update(3, stop);
      while (t < stop.apply + 10) run_frame();
    }
    length_check.clear();
    keep_load.clear();
  }

  // SETS WITH NEW CODE FIELDS ON A PENDING LOAD
  // Each case loads an IDLE slot under one set and replaces the set, with its pulse, while the load
  // is pending.
  struct SetChange {
    uint64_t sample;
    int frame_cycle;
    int slot;
    Config cfg;
  };
  std::vector<SetChange> set_changes;
  std::set<uint64_t> case_snaps;
  std::map<int, std::string> idle_watch;  // slots that must report IDLE in a case snapshot

  // model code of slot s for its set, from the code memory image
  void fill_code(int s) {
    const Config& c = model.ch[s].cfg;
    model.pilot[s].assign(c.code_len, 0);
    model.data[s].assign(c.code_len, 0);
    model.zeroed[s].assign(c.code_len, 0);
    for (uint32_t chip = 0; chip < c.code_len; chip++) {
      uint64_t word = image[s][chip / 32];
      model.pilot[s][chip] = (word >> (32 + chip % 32)) & 1u;
      model.data[s][chip] = (word >> (chip % 32)) & 1u;
    }
    for (int k = 0; k < 64 * kSecWords; k++) model.sec[s][k] = (image[s][kCodeWords + k / 64] >> (k % 64)) & 1u;
  }

  void run_until(uint64_t end) {
    while (t < end) {
      snap = case_snaps.count(t) > 0;
      run_frame();
    }
    snap = false;
  }

  void stop_slots() {
    for (int s = 0; s < kSlotsUsed; s++) {
      Update u;
      u.apply = t + 20;
      u.status.state = kIdle;
      post_update(s, u);
    }
    run_until(t + 60);
  }

  void set_idle(int s, const Config& cfg) {
    model.set_config(s, cfg);
    fill_code(s);
    set_cfg();
  }

  Update change_load(int s, uint32_t chip, uint32_t cl_count, const Config& after, uint64_t apply) {
    Update u;
    u.load = true;
    u.apply = apply;
    u.phase = start_phase(s, chip);
    u.phase.sec_index = after.sec_len ? static_cast<uint32_t>(rand(after.sec_len)) : 0;
    if (after.l2c) {
      u.phase.cl_count = cl_count;
      u.phase.cm_state = static_cast<uint32_t>(rng());
      u.phase.cl_state = static_cast<uint32_t>(rng());
    }
    u.status.state = kTrack;
    return u;
  }

  // the old set must give other generator states or other window words than the new one
  bool sets_differ(int s, const Update& u, const Config& before, const Config& after) {
    uint32_t chip = u.phase.chip;
    if (after.l2c) {
      uint32_t cm = lfsr_at(after.cm_taps, after.cm_init, chip / 2);
      uint32_t cl = lfsr_at(after.cl_taps, after.cl_init, u.phase.cl_count);
      uint32_t old_cm = before.l2c ? lfsr_at(before.cm_taps, before.cm_init, chip / 2) : u.phase.cm_state;
      uint32_t old_cl = before.l2c ? lfsr_at(before.cl_taps, before.cl_init, u.phase.cl_count) : u.phase.cl_state;
      return cm != old_cm && cl != old_cl;
    }
    uint32_t last = (after.code_len - 1) / 32;
    return chip / 32 == last && 32 * (last + 1) < before.code_len && image[s][last + 1] != image[s][0];
  }

  struct CodeCase {
    std::string name;
    int slot = 0;
    Config before, after;
    uint32_t chip = 0, cl_count = 0;
    uint64_t lead = 0;  // samples from the new set to the apply sample
    int frame_cycle = 0;
    bool applies = true;
  };

  void code_case(const CodeCase& k) {
    const int s = k.slot;
    check(k.name);
    set_idle(s, k.before);
    run_until(t + 5);

    uint64_t apply = t + k.lead + (k.before.l2c ? kStepLead : kLoadLead) + 40;
    Update u = change_load(s, k.chip, k.cl_count, k.after, apply);
    if (!sets_differ(s, u, k.before, k.after)) fail(k.name, "the two sets cannot be told apart", t);
    post_update(s, u);
    set_changes.push_back({apply - k.lead, k.frame_cycle, s, k.after});
    length_check[s] = k.name;
    if (!k.applies) {
      idle_watch[s] = k.name;
      case_snaps.insert(apply + 3);
    }
    int applied = applied_reports[s], refused = refused_reports[s], dumps = dumps_seen[s];
    uint64_t dump_samples = 4ull * k.after.dump_chips;  // the code rate is near a quarter chip
    run_until(apply + (k.applies ? 4 * dump_samples : 400));
    length_check.erase(s);
    idle_watch.erase(s);
    stop_slots();

    applied = applied_reports[s] - applied;
    refused = refused_reports[s] - refused;
    dumps = dumps_seen[s] - dumps;
    if (k.applies) {
      if (applied != 1 || refused != 0) fail(k.name, "the load was not applied", t);
      if (dumps < 3) fail(k.name, "too few dumps after the load", t);
    } else {
      if (refused != 1 || applied != 0) fail(k.name, "the load was not refused", t);
      else check(k.name).hits++;
      if (dumps != 0) fail(k.name, "the slot dumped after the refusal", t);
    }
  }

  Config l2c_set(int s, uint32_t cm_init, uint32_t cl_init, uint32_t dump_chips) {
    Config c = model.ch[s].cfg;
    c.l2c = true;
    c.e1 = false;
    c.code_len = 1023;
    c.dump_chips = dump_chips;
    c.sec_len = 0;
    c.cm_taps = 0x80000F01u;
    c.cm_init = cm_init;
    c.cl_taps = 0xC0000203u;
    c.cl_init = cl_init;
    c.cl_len = 3001 + s;
    return c;
  }

  Config l1c_set(int s, uint32_t code_len, uint32_t dump_chips) {
    Config c = l2c_set(s, 0x1234567u + s, 0x7654321u + s, dump_chips);
    c.l2c = false;
    c.code_len = code_len;
    c.sec_len = 100 + s * 37;
    return c;
  }

  void code_changes() {
    stop_slots();

    CodeCase l2c;
    l2c.name = "L2C code change on a pending load";
    l2c.slot = kL2cSlot;
    l2c.before = l2c_set(l2c.slot, 0x2233445u, 0x1122334u, 186);
    l2c.after = l2c_set(l2c.slot, 0x5A5A5A5u, 0x3C3C3C3u, 186);
    l2c.chip = static_cast<uint32_t>(rand(2046));
    l2c.cl_count = static_cast<uint32_t>(rand(l2c.after.cl_len));
    l2c.lead = 150 + rand(50);
    l2c.frame_cycle = static_cast<int>(rand(kFrame));
    code_case(l2c);

    CodeCase turn;
    turn.name = "L1C set turned L2C on a pending load";
    turn.slot = 2;
    turn.before = l1c_set(turn.slot, kCodeChips, 93);
    turn.after = l2c_set(turn.slot, 0x1357913u, 0x2468ACEu, 93);
    turn.chip = static_cast<uint32_t>(rand(1023));
    turn.cl_count = static_cast<uint32_t>(rand(turn.after.cl_len));
    turn.lead = 150 + rand(50);
    turn.frame_cycle = static_cast<int>(rand(kFrame));
    code_case(turn);

    // The loaded chip lies in the last word of the shorter code, whose next word is word 0 and
    // not the next word of the old code. 33 chips divides both lengths and keeps them multiples of 33.
    CodeCase shorter;
    shorter.name = "L1C code length change on a pending load";
    shorter.slot = 3;
    shorter.before = l1c_set(shorter.slot, kCodeChips, 33);
    shorter.after = l1c_set(shorter.slot, kCodeChips - 33, 33);
    shorter.chip = shorter.after.code_len - 1 - static_cast<uint32_t>(rand(8));
    shorter.lead = kLoadLead;
    shorter.frame_cycle = 0;
    code_case(shorter);

    CodeCase late;
    late.name = "L2C code change 1 sample before the load refuses it";
    late.slot = 5;
    late.before = l2c_set(late.slot, 0x2233445u, 0x1122334u, 186);
    late.after = l2c_set(late.slot, 0x6B6B6B6u, 0x4D4D4D4u, 186);
    late.chip = static_cast<uint32_t>(rand(2046));
    late.cl_count = static_cast<uint32_t>(rand(late.after.cl_len));
    late.lead = 1;
    late.frame_cycle = static_cast<int>(rand(kFrame));
    late.applies = false;
    code_case(late);

    code_change_crowds();
  }

  // CODE CHANGES ON EVERY PENDING L2C LOAD
  // Every slot holds a pending L2C load and takes new initial states in one cycle. All slots share
  // one old and one new pair of tap words.
  struct CrowdCase {
    std::string name;
    std::string dumps_name;
    uint32_t old_cm_taps = 0x80000F01u, old_cl_taps = 0xC0000203u;
    uint32_t new_cm_taps = 0x80000F01u, new_cl_taps = 0xC0000203u;
    uint32_t new_cm_init = 0x0ABCDEFu, new_cl_init = 0x0FEDCBAu;
    uint64_t lead = kCrowdChangeLead;  // samples from the change to the apply sample
    uint64_t change_after = kStepLead + 40;  // samples from the post of the loads to the change
    int frame_cycle = 0;
  };

  void code_change_crowd(const CrowdCase& k) {
    check(k.name);
    check(k.dumps_name);
    for (int s = 0; s < kSlotsUsed; s++) {
      Config before = l2c_set(s, 0x2233445u + s, 0x1122334u + s, 186);
      before.cm_taps = k.old_cm_taps;
      before.cl_taps = k.old_cl_taps;
      set_idle(s, before);
    }
    run_until(t + 5);

    uint64_t change = t + k.change_after;
    uint64_t apply = change + k.lead;
    std::vector<int> applied(kSlotsUsed);
    for (int s = 0; s < kSlotsUsed; s++) {
      Config after = l2c_set(s, k.new_cm_init + 3 * s, k.new_cl_init + 11 * s, 186);
      after.cm_taps = k.new_cm_taps;
      after.cl_taps = k.new_cl_taps;
      Update u = change_load(s, static_cast<uint32_t>(rand(2046)), static_cast<uint32_t>(rand(after.cl_len)), after, apply);
      if (!sets_differ(s, u, model.ch[s].cfg, after)) fail(k.name, "the two sets cannot be told apart", t);
      post_update(s, u);
      set_changes.push_back({change, k.frame_cycle, s, after});
      length_check[s] = k.dumps_name;
      applied[s] = applied_reports[s];
    }
    run_until(change);
    for (int s = 0; s < kSlotsUsed; s++)
      if (!model.ch[s].pending || !model.ch[s].upd.load) fail(k.name, "a load was not pending at the change", t);
    run_until(apply + 4 * 4 * 186);
    length_check.clear();
    stop_slots();

    int loads = 0;
    for (int s = 0; s < kSlotsUsed; s++) loads += applied_reports[s] - applied[s];
    check(k.name).hits = loads;
    if (loads != kSlotsUsed) fail(k.name, "a load was not applied", t);
  }

  void code_change_crowds() {
    // both sets on the two tap words that the engine already holds
    CrowdCase held;
    held.name = "code change on every pending L2C load at one sample";
    held.dumps_name = "dumps after a code change on every pending L2C load";
    code_change_crowd(held);

    // CM and CL tap words that the engine does not hold, so it builds both before the 32 jumps
    CrowdCase fresh;
    fresh.name = "code change with new tap words on every pending L2C load at one sample";
    fresh.dumps_name = "dumps after a code change with new tap words on every pending L2C load";
    fresh.new_cm_taps = 0x80000E21u;
    fresh.new_cl_taps = 0xC0000411u;
    fresh.new_cm_init = 0x3141592u;
    fresh.new_cl_init = 0x2718281u;
    fresh.lead = kL2cSetLead;
    code_change_crowd(fresh);

    // The loads come with two old tap words that the engine does not hold, and slot 0 asks for
    // both builds. The change lands 17 samples after the post, a few cycles after slot 0's CL
    // request has entered the engine and before its build starts, so the engine drains and builds
    // once more for the old set ahead of the two new builds. The loads reach the lane less than 128
    // samples ahead, which is harmless because the change prepares every load again.
    CrowdCase behind;
    behind.name = "code change with new tap words behind a build for the old set";
    behind.dumps_name = "dumps after a code change with new tap words behind a build for the old set";
    behind.old_cm_taps = 0x80000B09u;
    behind.old_cl_taps = 0xA0000C11u;
    behind.new_cm_taps = 0x90000505u;
    behind.new_cl_taps = 0xC0000A05u;
    behind.new_cm_init = 0x3141592u;
    behind.new_cl_init = 0x2718281u;
    behind.lead = kL2cSetLead;
    behind.change_after = 17;
    behind.frame_cycle = 0;
    code_change_crowd(behind);
  }

  void reset() {
    dut->i_rst_n = 0;
    dut->i_reload_ok = 0;
    dut->i_reload_slot = 0;
    // The bench raises no reload on behalf of the verification unit
    dut->i_verify_reload = 0;
    for (int s = 0; s < 16; s++) dut->i_code_change[s] = 0;
    for (int k = 0; k < 4; k++) tick();
    dut->i_rst_n = 1;
  }
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = argc > 1 ? static_cast<uint32_t>(std::atoi(argv[1])) : 1;
  uint64_t samples = argc > 2 ? std::strtoull(argv[2], nullptr, 10) : 70000;
  Bench b(seed);
  b.configure();
  b.reset();

  // code load, then a state load per active channel
  while (!b.writes.empty() || b.t < 10) b.run_frame();
  uint64_t start = b.t + 30;
  for (int s = 0; s < kSlotsUsed; s++) {
    if (s == 7) continue;
    Update u;
    u.load = true;
    u.apply = start + 3 * s + (b.model.ch[s].cfg.l2c ? kStepLead : 0);
    const Config& cfg = b.model.ch[s].cfg;
    uint32_t chip = b.parity_case(s) ? 200 : static_cast<uint32_t>(b.rand(cfg.l2c ? 2046 : cfg.code_len));
    if (s == kSatSlot) chip = 0;
    u.phase = b.start_phase(s, chip);
    if (s == kSatSlot) {
      // carrier held in table bin 4, where the wipe of (15, 15) is (330, -30)
      u.phase.carr_rate = 0;
      u.phase.carr_frac = 0x24000000u;
      u.phase.code_rate = kSatCodeRate;
    }
    u.status.state = (s == 3) ? kPullIn : kTrack;
    u.status.sync = !b.model.ch[s].cfg.l2c && s != 0 && s != kE1SyncSlot;
    u.status.sec_invert = s == 2 || s == kE1InvertSlot;
    b.post_update(s, u);
    check("state load").hits++;
  }
  b.constant_l2 = true;

  uint64_t late_rate_at = start + 3000, late_load_at = start + 5000, reload_load_at = start + 9000;
  std::set<uint64_t> snaps = {start + 2000, start + 7001, samples - 500};
  uint64_t slip_at = start + 1500, track_entry_at = start + 4000;
  b.slip_from = start + 6000;
  while (b.t < samples) {
    b.snap = snaps.count(b.t) > 0 || b.snap_samples.count(b.t) > 0;
    b.band_slip[0] = b.t == slip_at;
    if (b.t == late_rate_at) {
      Update u;
      u.apply = b.t - 4;
      u.set_rates = true;
      u.carr_rate = b.model.ch[2].ph.carr_rate + 777;
      u.code_rate = b.model.ch[2].ph.code_rate - 99;
      u.status = b.model.ch[2].status;
      b.post_update(2, u);
    }
    if (b.t == track_entry_at) {
      // slot 3 enters TRACK, which restarts its band mark from the integration in progress
      Update u;
      u.apply = b.t + 60;
      u.status = b.model.ch[3].status;
      u.status.state = kTrack;
      b.post_update(3, u);
      check("band mark at TRACK entry").hits++;
    }
    if (b.t == late_load_at) {
      Update u;
      u.load = true;
      u.apply = b.t - 2;
      u.phase = b.start_phase(5, 17);
      u.status.state = kPullIn;
      b.post_update(5, u);
    }
    if (b.t == reload_load_at) {
      // a fresh load on a tracking channel, into another word, entering pull-in again
      Update u;
      u.load = true;
      u.apply = b.t + 60;
      u.phase = b.start_phase(0, 600);
      u.status.state = kPullIn;
      b.post_update(0, u);
      check("state load").hits++;
    }
    // secondary sync on slot 0, and at normal polarity on an E1 slot, with an epoch boundary while
    // the update is pending
    for (int s : {0, kE1SyncSlot}) {
      if (s >= kSlotsUsed) continue;
      Channel& synced = b.model.ch[s];
      uint64_t after = s == 0 ? reload_load_at + 100 : start + 2500;
      uint32_t last = synced.cfg.code_len - 1;
      if (b.t > after && !b.sync_shift.count(s) && !b.queued(s) && !synced.pending && synced.ph.chip + 23 >= last &&
          synced.ph.chip + 13 < last) {
        b.sync_shift[s] = 1 + static_cast<int>(b.rand(synced.cfg.sec_len - 1));
        b.sync_invert[s] = s == 0;
        Update u;
        u.apply = b.t + 100;
        u.status = synced.status;
        u.status.sync = true;
        u.status.sec_invert = b.sync_invert[s];
        u.phase.sec_index = static_cast<uint32_t>(b.sync_shift[s]);
        b.post_update(s, u);
      }
    }

    // steps across the code boundary, forward on slot 2 and backward on slot 5
    for (int s : {2, 5}) {
      Channel& c = b.model.ch[s];
      bool forward = s == 2;
      bool done = forward ? c.steps_wrap_forward > 0 : c.steps_wrap_backward > 0;
      bool near = forward ? c.ph.chip + 3 == c.cfg.code_len : c.ph.chip == 2;
      if (!done && near && c.status.state != kIdle && b.t > late_load_at + 100) {
        Update u;
        u.apply = b.t + 2;
        u.step = true;
        u.step_sixteenths = forward ? 100 : -100;
        u.status = c.status;
        b.post_update(s, u);
      }
    }

    // L2C code steps across the CM period end and the CL reload, and loads at any CL position
    if (b.t > late_load_at + 100) b.l2c_directed();

    // Rewrite the corrupt word just before the dump at chip 372 and report the reload in the first
    // sample after that dump, so the reload spans a dump boundary and the next integration holds no
    // zeroed chip.
    for (auto& p : b.parity_cases) {
      uint32_t chip = b.model.ch[p.slot].ph.chip;
      if (p.state == 1 && chip >= 32 * (p.word + 1) + 16 && chip < 32 * (p.word + 1) + 20) {
        b.writes.push_back({p.slot, static_cast<int>(p.word), p.good_word, false});
        p.state = 2;
        p.rewrite_at = b.t;
      }
    }
    b.run_frame();
  }
  for (int k = 0; k < 4; k++) b.run_frame();
  b.length_changes();
  int crowd_loads = 0, crowd_steps = 0;
  b.crowd(crowd_loads, crowd_steps);
  check("every slot loads L2C at one sample").hits = crowd_loads;
  check("every slot steps L2C at one sample").hits = crowd_steps;
  if (crowd_loads != kSlotsUsed) fail("every slot loads L2C at one sample", "a load was not applied", b.t);
  if (crowd_steps != kSlotsUsed) fail("every slot steps L2C at one sample", "a step was not applied", b.t);
  b.code_changes();

  // ARM SPACINGS AND CODE STEPS
  int forward = 0, backward = 0;
  for (auto& c : b.model.ch) {
    forward += c.steps_word_forward;
    backward += c.steps_word_backward;
  }
  check("step across a word, forward").hits = forward;
  check("step across the code end, forward").hits = b.model.ch[2].steps_wrap_forward;
  check("step across the code end, backward").hits = b.model.ch[5].steps_wrap_backward;
  check("step across a word, backward").hits = backward;
  const Channel& l2c = b.model.ch[kL2cSlot];
  check("L2C step across the CM period end, forward").hits = l2c.steps_wrap_forward;
  check("L2C step across the CM period end, backward").hits = l2c.steps_wrap_backward;
  check("L2C step across the CL reload, forward").hits = l2c.cl_reloads_forward;
  check("L2C step across the CL reload, backward").hits = l2c.cl_reloads_backward;
  check("L2C half-chip step, backward").hits = l2c.half_chips_backward;
  check("L2C code steps").hits = l2c.l2c_steps;
  check("L2C state loads").hits = l2c.l2c_loads;
  check("late L2C step dropped").hits = l2c.l2c_steps_dropped;
  check("secondary sync shift").hits = b.model.ch[0].sync_shifts;
  if (kSlotsUsed > kE1Last) {
    int doubled = 0;
    for (int s = kE1First; s <= kE1Last; s++) doubled += b.model.ch[s].e1_doubled;
    check("E1 levels of two").hits = doubled;
    check("E1 secondary sync shift").hits = b.model.ch[kE1SyncSlot].sync_shifts;
    for (const char* name : {"E1 dumps", "E1 dumps at normal polarity", "E1 dumps at inverted polarity",
                             "E1 dumps before sync", "E1 dumps of a whole code period", "E1 carrier phase at inverted polarity"})
      check(name);
    for (auto& p : b.parity_cases) {
      if (p.prefix.empty()) continue;
      check(p.prefix + "parity reload");
      check(p.prefix + "dumps bad during reload");
      check(p.prefix + "dumps good after reload");
    }
  }
  check("cycle slips applied").hits = b.model.ch[kSlipSlot].slips;
  if (b.slip_step != b.slip_plan.size()) fail("cycle slip in one measurement", "the plan did not finish", b.t);
  check("late rate update").hits = b.late_seen;
  check("late state load").hits = b.refused_seen;
  check("state load reports").hits = b.applied_seen;
  if (!b.model.late_events.empty()) fail("late rate update", "late report missing", b.t);
  if (!b.model.refused_events.empty()) fail("late state load", "refusal missing", b.t);
  if (!b.model.applied_events.empty()) fail("state load reports", "applied report missing", b.t);
  if (b.model.snaps.size() != 0) fail("snapshot records", "snapshot missing", b.t);
  size_t leftover = 0;
  for (auto& d : b.model.dumps)
    if (d.sample + 4 < b.t) leftover++;
  if (leftover) fail("dump records", "dumps missing", b.t);
  check("boundary pulses").hits = static_cast<int>(b.boundary_log.size());
  std::sort(b.boundary_log.begin(), b.boundary_log.end());
  std::sort(b.dump_log.begin(), b.dump_log.end());
  if (b.boundary_log != b.dump_log) fail("boundary pulses", "boundary pulses differ from the dumps", b.t);
  check("idle slot quiet").hits++;
  check("arm spacings").hits = static_cast<int>(b.arm_pairs.size());
  if (b.arm_pairs.size() != 100) fail("arm spacings", "not every S1, S2 pair was dumped", b.t);
  check("parity zeroes chips");
  check("dumps bad during reload");
  check("dumps good after reload");
  check("band slip sticky");
  check("accumulator saturation");
  check("carrier phase at inverted polarity");

  int passed = 0, failed = 0;
  for (auto& name : g_order) {
    Check& c = g_checks[name];
    bool ok = c.errors == 0 && c.hits > 0;
    std::printf("%s %s (%d)\n", ok ? "PASS" : "FAIL", name.c_str(), c.hits);
    (ok ? passed : failed)++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  b.dut->final();
#if VM_COVERAGE
  Verilated::threadContextp()->coveragep()->write(std::getenv("COVERAGE_FILE") ? std::getenv("COVERAGE_FILE") : "coverage.dat");
#endif
  return failed ? 1 : 0;
}
