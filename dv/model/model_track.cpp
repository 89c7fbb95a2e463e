#include <algorithm>
#include <cmath>
#include <limits>
#include <set>

#include "mls_model.h"

namespace mls {

namespace {

// CHANNEL STATES AND EVENTS
constexpr unsigned kIdle = 0;
constexpr unsigned kPullIn = 1;
constexpr unsigned kTrack = 2;
constexpr unsigned kCoast = 3;
constexpr unsigned kReacq = 4;
constexpr unsigned kLost = 5;
constexpr unsigned kError = 6;
constexpr unsigned kEventChanError = 0x16;
constexpr unsigned kEventLost = 0x04;
constexpr unsigned kEventLossOfLock = 0x03;
constexpr unsigned kEventCycleSlip = 0x11;
constexpr unsigned kEventTrack = 0x13;
constexpr unsigned kEventSync = 0x10;
constexpr unsigned kEventParity = 0x0A;
constexpr unsigned kEventLoadLate = 0x05;
constexpr unsigned kArms = 6;
constexpr unsigned kReloadLimit = 8;
constexpr unsigned kCordicSteps = 20;

int32_t cordic_angle(unsigned step) {
  const double pi = 3.14159265358979323846;
  return static_cast<int32_t>(std::llround(std::atan(std::ldexp(1.0, -static_cast<int>(step))) * 4294967296.0 / (2 * pi)));
}

uint64_t low32(int64_t value) { return static_cast<uint64_t>(value) & 0xFFFFFFFFull; }

}  // namespace

// LOOP ARITHMETIC
int32_t sat32(int64_t value) {
  return static_cast<int32_t>(std::clamp<int64_t>(value, std::numeric_limits<int32_t>::min(),
                                                  std::numeric_limits<int32_t>::max()));
}

int32_t wrap32(int64_t value) { return static_cast<int32_t>(static_cast<uint32_t>(value)); }

int64_t multiply_round(int64_t a, int64_t b, unsigned shift) {
  const __int128 product = static_cast<__int128>(a) * b + (static_cast<__int128>(1) << (shift - 1));
  const __int128 result = product >> shift;
  const __int128 top = std::numeric_limits<int64_t>::max();
  const __int128 bottom = std::numeric_limits<int64_t>::min();
  return static_cast<int64_t>(std::clamp(result, bottom, top));
}

int32_t multiply_word(int64_t a, int64_t b, unsigned shift) { return sat32(multiply_round(a, b, shift)); }

int64_t multiply_wide(int64_t a, int64_t b, unsigned shift) { return multiply_round(a, b, shift); }

Vectoring cordic_vector(int32_t x_in, int32_t y_in, bool full_angle) {
  int64_t x = 4 * int64_t{x_in};
  int64_t y = 4 * int64_t{y_in};
  int64_t z = 0;
  if (x < 0) {
    x = -x;
    y = -y;
    z = full_angle ? (int64_t{1} << 31) : 0;
  }
  for (unsigned i = 0; i < kCordicSteps; i++) {
    const int64_t x_shift = x >> i;
    const int64_t y_shift = y >> i;
    if (y >= 0) {
      x += y_shift;
      y -= x_shift;
      z += cordic_angle(i);
    } else {
      x -= y_shift;
      y += x_shift;
      z -= cordic_angle(i);
    }
  }
  return Vectoring{x >> 2, wrap32(z)};
}

int32_t cordic_divide(int64_t numerator, int64_t divisor) {
  int64_t y = numerator;
  int64_t z = 0;
  for (unsigned i = 0; i < kCordicSteps; i++) {
    if (y >= 0) {
      y -= divisor >> i;
      z += int64_t{1} << (30 - i);
    } else {
      y += divisor >> i;
      z -= int64_t{1} << (30 - i);
    }
  }
  return static_cast<int32_t>(z);
}

int64_t mitchell_log2(uint64_t value) {
  if (value == 0) return 0;
  const int lead = 63 - __builtin_clzll(value);
  const uint64_t below = value & ((uint64_t{1} << lead) - 1);
  const uint64_t fraction = lead >= 8 ? below >> (lead - 8) : below << (8 - lead);
  return 256 * int64_t{lead} + static_cast<int64_t>(fraction);
}

// CHANNEL OF THE TRACKING CHAIN
struct TrackModel::Channel {
  unsigned index = 0;
  ChannelConfig config;
  ChannelCode code;
  unsigned profile = 0;
  std::unique_ptr<LaneChannel> replica;

  // Lane
  ChannelState phase;
  unsigned applied_state = kIdle;
  bool applied_slip = false;
  std::array<int64_t, 12> acc{};
  bool integration_bad = false;
  bool integration_saturated = false;
  bool last_dump_good = false;
  bool discontinuous = false;
  bool slip_since_measurement = false;
  bool band_mark = false;
  std::set<unsigned> corrupted;       // words with a parity error, not read yet
  bool reports_fed = false;           // the test passes every reload report of a corrupted word
  std::optional<unsigned> bad_copy;   // corrupted word read and still bad in the window
  std::optional<uint64_t> reread_at;  // sample whose pass reads the bad copy again
  bool integration_parity = false;
  std::optional<uint64_t> read_at;    // sample of its read, until the dump that holds it
  std::set<unsigned> stuck;           // words with a parity error that no reload rewrites
  std::set<unsigned> stuck_held;      // stuck words in the window, read and still bad
  bool reload_pending = false;        // from the sample after a stuck word's read to the report
  bool read_again = false;            // a report came, so a held stuck word is missing again
  bool integration_reload = false;
  uint32_t boundary_chips = 0;  // chips since the last dump boundary

  struct Update {
    uint64_t apply = 0;
    bool set_rates = false;
    uint32_t carr_rate = 0;
    uint32_t code_rate = 0;
    bool load = false;
    ChannelState phase;
    unsigned state = kIdle;
    bool slip = false;
    int step = 0;
    bool sync = false;
    bool invert = false;
    bool has_shift = false;
    unsigned shift = 0;
    LoadKind kind = LoadKind::kStart;
    uint64_t refused_at = 0;  // T of the lane's refusal, 0 when applied
  };
  std::optional<Update> pending;

  // Shadow set waiting for a dump boundary after its stamp
  std::optional<std::pair<uint64_t, ChannelConfig>> shadow;
  std::optional<unsigned> shadow_profile;
  void apply_shadow(uint64_t tmboc_mask, unsigned acc_width);

  // Loop engine
  unsigned state = kIdle;
  unsigned counter = 0;
  int32_t w = 0;
  int32_t a = 0;
  int32_t k = 0;
  int32_t c0 = 0;
  int32_t k0 = 0;
  bool have_prompt = false;
  int32_t theta_prev = 0;
  int64_t sum_m = 0;
  int64_t sum_p = 0;
  unsigned count = 0;
  int32_t cn0 = 0;
  bool episode = false;
  unsigned attempts = 0;
  unsigned steps = 0;  // kept dumps of the current recovery step
  bool load_posted = false;  // posted to the lane, no report yet
  bool after_load = false;   // applied, no dump kept since
  uint64_t load_sample = 0;
  uint64_t previous_dump = 0;
  bool parity_armed = false;  // a successful reload report waits for a dump past its margin
  uint64_t reload_sample = 0;
  unsigned reloads = 0;  // successful reports since the code was last clean for an epoch
  bool dirty = false;
  BumpJump bump;

  // Secondary sync
  uint32_t sign_window = 0;
  unsigned sign_count = 0;
  unsigned last_index = 0;
  bool synced = false;
  bool invert = false;
  unsigned shift = 0;
  std::optional<SyncMatch> match;
  bool handover_mark = false;  // a handover may still hand a load
  bool in_flight = false;      // from the request to the end report
  bool retry_waiting = false;
  unsigned retry_dumps = 0;  // dumps of the paired channel since the failed handover
};

// A new dump length counts from the chip index modulo that length
void TrackModel::Channel::apply_shadow(uint64_t tmboc_mask, unsigned acc_width) {
  const unsigned new_length = shadow->second.dump_chips;
  if (new_length != config.dump_chips && new_length != 0) boundary_chips = phase.chip % new_length;
  config = shadow->second;
  profile = shadow_profile.value_or(profile);
  replica = std::make_unique<LaneChannel>(config, code, tmboc_mask, acc_width);
  shadow.reset();
  shadow_profile.reset();
}

TrackModel::TrackModel(const Build& build, uint64_t tmboc_mask, const LoopSettings& settings)
    : build_(build), tmboc_mask_(tmboc_mask), settings_(settings) {
  for (unsigned c = 0; c < build_.channels; c++) channels_.emplace_back();
}

TrackModel::~TrackModel() = default;

void TrackModel::add_channel(unsigned channel, const ChannelConfig& config, const ChannelCode& code,
                             unsigned profile) {
  auto entry = std::make_unique<Channel>();
  entry->index = channel;
  entry->config = config;
  entry->code = code;
  entry->profile = profile;
  entry->replica = std::make_unique<LaneChannel>(config, code, tmboc_mask_, build_.acc_width);
  channels_.at(channel) = std::move(entry);
}

void TrackModel::start(unsigned channel, uint64_t stamp, const TrackStart& start) {
  ChannelState phase;
  phase.carr_frac = start.carr_frac;
  phase.carr_rate = start.carr_rate;
  phase.epoch = start.epoch & 0xFFFFu;
  phase.chip = start.chip & 0x7FFFu;
  phase.code_frac = start.code_frac;
  phase.code_rate = start.code_rate;
  phase.cl_count = start.cl_count;
  load(channel, stamp + settings_.update_delay, phase, LoadKind::kStart);
}

unsigned TrackModel::state(unsigned channel) const { return channels_.at(channel)->state; }

void TrackModel::load(unsigned channel, uint64_t apply, const ChannelState& phase, LoadKind kind,
                      uint64_t refused_at) {
  Channel& c = *channels_.at(channel);

  // SERVED BY THE LOOP ENGINE
  // An E1 start or load with a length the build cannot hold is dropped
  const bool unfit = c.config.signal == 2 && (c.config.code_len > build_.code_chips || c.config.dump_chips == 0 ||
                                              c.config.dump_chips > c.config.code_len);
  const bool dropped = c.state == kError || (kind == LoadKind::kReacq && c.state != kReacq) ||
                       (kind == LoadKind::kHandover && !c.handover_mark) || unfit;
  if (dropped) {
    cmd_drops++;
    return;
  }
  c.load_posted = true;

  // POSTED LOAD
  Channel::Update update;
  update.apply = apply;
  update.set_rates = true;
  update.carr_rate = phase.carr_rate;
  update.code_rate = phase.code_rate;
  update.load = true;
  update.phase = phase;
  update.phase.cl_history = false;
  update.state = kPullIn;
  update.kind = kind;
  update.refused_at = refused_at;
  c.pending = update;
}

// Loop-engine side of a state load: at the service of a start command, otherwise at the
// lane's applied report.
void TrackModel::engine_load(unsigned channel, uint64_t apply, const ChannelState& phase, LoadKind kind) {
  Channel& c = *channels_.at(channel);
  const bool keep_episode = kind == LoadKind::kReacq && c.episode;
  const unsigned before = c.state;
  c.handover_mark = false;
  c.retry_waiting = false;
  c.load_posted = false;
  c.after_load = true;
  c.load_sample = apply;
  c.state = kPullIn;
  c.counter = 0;
  c.w = static_cast<int32_t>(phase.carr_rate);
  c.a = 0;
  c.k = 0;
  c.c0 = static_cast<int32_t>(phase.carr_rate);
  c.k0 = static_cast<int32_t>(phase.code_rate);
  c.have_prompt = false;
  c.sum_m = 0;
  c.sum_p = 0;
  c.count = 0;
  c.cn0 = 0;
  c.steps = 0;
  c.episode = keep_episode;
  c.bump.clear();
  c.sign_count = 0;
  c.synced = false;
  c.match.reset();
  c.parity_armed = false;
  c.reloads = 0;
  c.dirty = false;
  handover_requests(channel, before, apply, c.config.signal);
}

void TrackModel::handover_end(unsigned target, bool loaded) {
  Channel& c = *channels_.at(target);
  c.in_flight = false;
  if (loaded) return;
  c.handover_mark = false;
  const Channel* paired = channels_.at(c.config.paired).get();
  if (paired == nullptr || paired->state != kTrack || (c.state != kIdle && c.state != kLost)) return;
  c.retry_waiting = true;
  c.retry_dumps = 0;
}

void TrackModel::corrupt_word(unsigned channel, unsigned word, bool reported) {
  Channel& c = *channels_.at(channel);
  c.corrupted.insert(word);
  c.reports_fed = c.reports_fed || reported;
}

void TrackModel::stick_word(unsigned channel, unsigned word) { channels_.at(channel)->stuck.insert(word); }

void TrackModel::reload_requested(unsigned channel) { channels_.at(channel)->reload_pending = true; }

void TrackModel::report_error(unsigned channel, uint64_t time, unsigned cause) {
  enter_error(channel, time);
  EventRecord e{};
  e[0] = 0x03 | uint64_t{channel} << 8 | uint64_t{kEventChanError} << 16;
  e[1] = time;
  e[2] = cause;
  events.push_back(e);
}

void TrackModel::reload_failed(unsigned channel, uint64_t time) {
  const Channel& c = *channels_.at(channel);
  if (c.state == kIdle || c.state == kError) return;
  report_error(channel, time, 1);
}

void TrackModel::reload_done(unsigned channel, uint64_t time) {
  Channel& c = *channels_.at(channel);
  if (c.bad_copy) c.reread_at = time + 1;
  c.reload_pending = false;
  c.read_again = true;
  if (c.state == kIdle || c.state == kError) return;

  // RELOAD LIMIT
  if (c.reloads >= kReloadLimit) {
    report_error(channel, time, 3);
    return;
  }
  c.reloads++;
  c.dirty = true;

  // The margin runs from the first report of a fault
  if (!c.parity_armed) c.reload_sample = time;
  c.parity_armed = true;
}

// ERROR ENTRY
// The loss episode closes without an event, and the status update replaces any posted load.
void TrackModel::enter_error(unsigned channel, uint64_t sample) {
  Channel& c = *channels_.at(channel);
  c.state = kError;
  c.counter = 0;
  c.steps = 0;
  c.episode = false;
  c.bump.clear();
  c.sign_count = 0;
  c.synced = false;
  c.match.reset();
  c.handover_mark = false;
  c.retry_waiting = false;
  c.load_posted = false;
  c.parity_armed = false;
  Channel::Update update;
  update.apply = sample + settings_.update_delay;
  update.state = kError;
  c.pending = update;
}

void TrackModel::stop(unsigned channel, uint64_t stamp) { stops_.emplace(stamp, channel); }

// STOP COMMAND
// The channel goes to IDLE when the command is served, and its IDLE status applies in the lane
// UPDATE_DELAY samples after the stamp. A frozen set applies at the service, and the lane runs
// on under it until the IDLE status applies.
void TrackModel::serve_stop(unsigned channel, uint64_t stamp) {
  Channel& c = *channels_.at(channel);
  const unsigned before = c.state;
  c.state = kIdle;
  if (c.shadow) c.apply_shadow(tmboc_mask_, build_.acc_width);
  c.counter = 0;
  c.steps = 0;
  c.episode = false;
  c.bump.clear();
  c.handover_mark = false;
  c.retry_waiting = false;
  c.load_posted = false;
  c.parity_armed = false;
  c.reloads = 0;
  c.dirty = false;
  Channel::Update update;
  update.apply = stamp + settings_.update_delay;
  update.state = kIdle;
  c.pending = update;
  handover_requests(channel, before, stamp, c.config.signal);
}

void TrackModel::commit(unsigned channel, uint64_t stamp, const ChannelConfig& config) {
  commits_.push_back(Commit{channel, stamp, config, std::nullopt});
}

void TrackModel::commit(unsigned channel, uint64_t stamp, const ChannelConfig& config, unsigned profile) {
  commits_.push_back(Commit{channel, stamp, config, profile});
}

void TrackModel::set_code(unsigned channel, const ChannelCode& code) {
  Channel& c = *channels_.at(channel);
  c.code = code;
  c.replica = std::make_unique<LaneChannel>(c.config, c.code, tmboc_mask_, build_.acc_width);
}

void TrackModel::set_snapshots(uint64_t epoch, uint32_t period) {
  snap_enable_ = true;
  snap_next_ = epoch;
  snap_period_ = period;
}

// SNAPSHOT AND MEASUREMENT RECORDS
void TrackModel::snapshot(uint64_t time) {
  for (unsigned index = 0; index < build_.channels; index++) {
    MeasRecord record{};
    record[0] = 0x01 | uint64_t{index} << 8 | uint64_t{snap_number_} << 32;
    record[1] = time;
    Channel* c = channels_[index].get();
    if (c != nullptr && c->applied_state != kIdle) {
      const bool valid = c->applied_state == kTrack && c->last_dump_good && !c->band_mark;
      record[0] |= uint64_t{c->applied_state} << 16 | uint64_t{valid} << 24 | uint64_t{c->discontinuous} << 25 |
                   uint64_t{c->phase.sync} << 26 | uint64_t{c->slip_since_measurement} << 27;
      record[2] = (c->phase.code_frac >> 16) | uint64_t{c->phase.chip & 0x7FFFu} << 16 | uint64_t{c->phase.epoch} << 32;
      // At inverted polarity the NCO runs half a cycle from the true carrier, which the
      // report takes out.
      uint64_t carrier = uint64_t{static_cast<uint32_t>(c->phase.carr_cycles)} << 32 | c->phase.carr_frac;
      if (c->phase.sync && c->phase.sec_invert) carrier -= uint64_t{1} << 31;
      record[3] = (static_cast<uint32_t>(carrier) >> 16) | (carrier >> 32) << 16;
      record[4] = c->phase.carr_rate | uint64_t{c->phase.code_rate} << 32;
      c->discontinuous = false;
      c->slip_since_measurement = false;
    }
    meas_records.push_back(record);
  }
  snap_number_++;
}

// ONE SAMPLE OF EVERY CHANNEL
void TrackModel::step(const Sample& l1, const Sample& l2, uint64_t time) {
  struct Served {
    unsigned index;
    Dump dump;
    ChannelConfig set;  // set in force during the integration
    unsigned profile;
  };
  std::vector<Served> dumps;

  // SHADOW SETS STAMPED IN THIS SAMPLE
  // A set applies at once while the loop engine holds the channel IDLE, which a stop sets at its
  // service and a start leaves until its load applies.
  for (const Commit& commit : commits_) {
    if (commit.stamp != time) continue;
    Channel& c = *channels_.at(commit.channel);
    c.shadow = std::make_pair(commit.stamp, commit.config);
    c.shadow_profile = commit.profile;
    if (c.state == kIdle) c.apply_shadow(tmboc_mask_, build_.acc_width);
  }

  // PENDING UPDATES
  for (auto& entry : channels_) {
    if (!entry || !entry->pending || entry->pending->apply > time) continue;
    Channel& c = *entry;
    const Channel::Update update = *c.pending;
    c.pending.reset();

    // A refused load leaves the lane and the loop engine as they were
    if (update.load && update.refused_at != 0) {
      refusals++;
      c.load_posted = false;
      EventRecord e{};
      const unsigned half = build_.channels / 2;
      e[0] = 0x03 | uint64_t{c.index} << 8 | uint64_t{kEventLoadLate} << 16;
      e[1] = update.refused_at;
      e[2] = uint64_t{c.index / half} | uint64_t{c.index % half} << 32;
      events.push_back(e);
      continue;
    }
    if (update.load) engine_load(c.index, update.apply, update.phase, update.kind);
    const bool corrected = c.phase.sync && c.phase.sec_invert;
    if (update.load) {
      c.phase = update.phase;
      c.boundary_chips = c.config.dump_chips != 0 ? c.phase.chip % c.config.dump_chips : 0;
      c.acc.fill(0);
      c.integration_bad = false;
      c.integration_saturated = false;
      c.integration_reload = false;
      c.discontinuous = true;
    }
    if (update.set_rates) {
      c.phase.carr_rate = update.carr_rate;
      c.phase.code_rate = update.code_rate;
    }
    if (update.step != 0 && c.config.signal != 1) apply_code_step(c.phase, update.step, c.config);
    if (update.step != 0 && c.config.signal == 1) apply_l2c_step(c.phase, c.config, update.step);
    if (update.sync && !c.phase.sync) {
      if (update.has_shift && c.config.sec_len != 0) c.phase.sec_index = (c.phase.sec_index + update.shift) % c.config.sec_len;
      c.discontinuous = true;
    }
    c.phase.sync = update.sync;
    c.phase.sec_invert = update.invert;
    if (corrected != (c.phase.sync && c.phase.sec_invert)) c.discontinuous = true;
    if (update.slip) {
      c.discontinuous = true;
      c.slip_since_measurement = true;
    }
    // The band mark restarts at the entry into TRACK, from the first sample of the integration
    if (update.state == kTrack && c.applied_state != kTrack) c.band_mark = c.integration_bad;
    c.applied_state = update.state;
    c.applied_slip = update.slip;
  }

  // STOP COMMANDS STAMPED IN THIS SAMPLE
  for (auto [entry, last] = stops_.equal_range(time); entry != last; ++entry) serve_stop(entry->second, time);

  // BAND MARKS
  // A bad sample counts for the measurement of its own snapshot sample.
  for (auto& entry : channels_) {
    if (!entry || entry->applied_state == kIdle) continue;
    const Sample& sample = entry->config.band == 0 ? l1 : l2;
    if (sample.bad) entry->band_mark = true;
  }

  if (snap_enable_ && time == snap_next_) {
    snapshot(time);
    snap_next_ += snap_period_;
    if (snap_period_ == 0) snap_enable_ = false;
  }

  for (auto& entry : channels_) {
    if (!entry || entry->applied_state == kIdle) continue;
    Channel& c = *entry;
    const Sample& sample = c.config.band == 0 ? l1 : l2;

    // WIPE AND ACCUMULATE
    if (c.bad_copy && c.reread_at && time > *c.reread_at) {
      c.bad_copy.reset();
      c.reread_at.reset();
    }
    if (sample.bad) {
      c.integration_bad = true;
      c.discontinuous = true;
    } else {
      int64_t wiped_i = 0;
      int64_t wiped_q = 0;
      wipe(sample, c.phase.carr_frac, wiped_i, wiped_q);
      const int64_t largest = (int64_t{1} << (build_.acc_width - 1)) - 1;
      const int64_t smallest = -(int64_t{1} << (build_.acc_width - 1));
      for (unsigned arm = 0; arm < kArms; arm++) {
        int value = c.replica->arm_value(arm, c.phase);
        if (c.bad_copy && c.replica->arm_chip(arm, c.phase) / 32 == *c.bad_copy) {
          value = 0;
          c.integration_parity = true;
        }
        for (unsigned part = 0; part < 2; part++) {
          int64_t& sum = c.acc[arm + part * kArms];
          sum += (part == 0 ? wiped_i : wiped_q) * value;
          if (sum > largest || sum < smallest) c.integration_saturated = true;
          sum = std::clamp(sum, smallest, largest);
        }
      }
    }

    // NCO ADVANCE
    const uint64_t carrier = (uint64_t{static_cast<uint32_t>(c.phase.carr_cycles)} << 32 | c.phase.carr_frac) +
                             static_cast<uint64_t>(static_cast<int64_t>(static_cast<int32_t>(c.phase.carr_rate)));
    c.phase.carr_cycles = static_cast<int32_t>(carrier >> 32);
    c.phase.carr_frac = static_cast<uint32_t>(carrier);
    const uint32_t word_before = c.phase.chip / 32;
    bool carried = false;
    advance_code(c.phase, c.config, carried);

    // The sample after a read up to the report's sample holds the reload flag
    if (c.reload_pending) c.integration_reload = true;

    // READ OF A CORRUPTED WORD
    if (!c.corrupted.empty() && c.config.signal != 1) {
      const unsigned words = (c.config.code_len + 31) / 32;
      const uint32_t word = c.phase.chip / 32;
      if (word != word_before && c.corrupted.erase((word + 1) % words) != 0) {
        c.read_at = time;
        c.reload_pending = c.reload_pending || c.reports_fed;
        if (c.reports_fed) c.bad_copy = (word + 1) % words;
      }
    }

    // READS OF A STUCK WORD
    // After each report a stuck word still in the window is missing again and read in the
    // next pass.
    if (!c.stuck.empty() && c.config.signal != 1 && c.applied_state != kError) {
      const unsigned words = (c.config.code_len + 31) / 32;
      const uint32_t word = c.phase.chip / 32;
      for (const unsigned stuck : c.stuck) {
        const bool in_window = stuck == word || stuck == (word + 1) % words || (stuck + 1) % words == word;
        if (!in_window) {
          c.stuck_held.erase(stuck);
          continue;
        }
        if (c.stuck_held.count(stuck) != 0 && (c.reload_pending || !c.read_again)) continue;
        c.stuck_held.insert(stuck);
        if (!c.read_at) c.read_at = time;
        c.reload_pending = true;
        c.read_again = false;
        break;
      }
    }

    // DUMP BOUNDARY
    // A dump length that does not divide the code period is counted on across the epoch
    // boundary, and the loop engine reports it with cause 4 on E1 alone.
    const unsigned length = c.config.dump_chips;
    const unsigned period = c.config.signal == 1 ? 2 * c.config.code_len : c.config.code_len;
    const bool counted = length != 0 && period % length != 0;
    if (carried && counted) c.boundary_chips++;
    const bool boundary = counted ? carried && c.boundary_chips >= length : carried && length != 0 && c.phase.chip % length == 0;
    if (!boundary) continue;
    c.boundary_chips = 0;
    Dump dump;
    dump.sample = time;
    dump.acc = c.acc;
    dump.fe_fault = c.integration_bad;
    for (auto [entry, last] = marked_dumps_.equal_range(c.index); entry != last; ++entry) {
      if (std::get<0>(entry->second) != time) continue;
      dump.parity = std::get<1>(entry->second);
      dump.reload = std::get<2>(entry->second);
    }
    if (c.read_at) {
      dump.parity = true;
      dump.reload = dump.reload || *c.read_at < time;
      c.read_at.reset();
    }
    dump.reload = dump.reload || c.integration_reload;
    dump.parity = dump.parity || c.integration_parity;
    c.integration_reload = false;
    c.integration_parity = false;
    dump.bad = dump.fe_fault || dump.parity || dump.reload;
    dump.saturated = c.integration_saturated;
    dump.chip = c.phase.chip;
    dump.epoch = c.phase.epoch;
    c.acc.fill(0);
    c.integration_bad = false;
    c.integration_saturated = false;
    c.last_dump_good = !dump.bad;
    dumps.push_back(Served{c.index, dump, c.config, c.profile});

    // Shadow set at the first boundary after its stamp
    // The program of this dump still runs under the set of its integration.
    if (c.shadow && time > c.shadow->first) c.apply_shadow(tmboc_mask_, build_.acc_width);
  }

  for (const Served& served : dumps) serve_dump(served.index, served.dump, served.set, served.profile);
}

// HANDOVER REQUESTS AND ABORTS OF AN L1C CHANNEL
// The signal of the requesting channel is that of the set of its dump, and the targets are
// searched in the applied sets.
void TrackModel::handover_requests(unsigned index, unsigned before, uint64_t sample, unsigned signal) {
  const Channel& q = *channels_.at(index);
  if (signal != 0) return;
  const bool tracked = before != kTrack && q.state == kTrack;
  const bool left = before == kTrack && q.state != kTrack;
  const bool stays = before == kTrack && q.state == kTrack;
  const unsigned interval = std::max(1u, settings_.handover_retry);
  for (auto& entry : channels_) {
    if (!entry || entry->config.signal != 1 || !entry->config.auto_handover || entry->config.paired != index) continue;
    Channel& target = *entry;
    const bool free = target.state == kIdle || target.state == kLost;

    // RETRY AFTER A FAILED HANDOVER
    bool retry = false;
    if (stays && target.retry_waiting && ++target.retry_dumps >= interval) {
      target.retry_waiting = false;
      retry = free;
    }
    if (left) target.retry_waiting = false;

    if ((tracked || retry) && free && !target.in_flight) {
      target.handover_mark = true;
      target.in_flight = true;
      target.retry_waiting = false;
      Handover request{target.index, sample + 1, q.phase, false};
      request.retry = retry;
      handovers.push_back(request);
    }
    if (left && target.handover_mark) {
      target.handover_mark = false;
      handovers.push_back(Handover{target.index, sample + 1, q.phase, true});
    }
  }
}

// LOOP ENGINE PROGRAM OF ONE DUMP
void TrackModel::serve_dump(unsigned index, const Dump& dump, const ChannelConfig& set, unsigned profile) {
  Channel& c = *channels_.at(index);
  if (c.state == kIdle || c.state == kError) return;
  if (c.load_posted && (c.state == kPullIn || c.state == kTrack || c.state == kCoast)) return;
  if (c.after_load && dump.sample < c.load_sample) return;
  const uint64_t begin = c.after_load ? c.load_sample : c.previous_dump + 1;
  c.after_load = false;
  c.previous_dump = dump.sample;

  // CLEAN EPOCHS CLEAR THE RELOAD COUNT
  c.dirty = c.dirty || dump.parity || dump.reload;
  if (dump.chip < set.dump_chips) {
    if (!c.dirty) c.reloads = 0;
    c.dirty = false;
  }

  // PARITY CHECK AFTER A RELOAD
  // The first dump that begins past the margin disarms the check, and with a parity flag it
  // enters ERROR in place of its own transition.
  bool parity_error = false;
  if (c.parity_armed && wrap32(static_cast<int64_t>(begin) - static_cast<int64_t>(c.reload_sample)) > 16) {
    parity_error = dump.parity;
    c.parity_armed = false;
  }

  // E1 LENGTHS
  // A set applied at a dump boundary can hold lengths that a start would have been refused for.
  const ChannelConfig& lengths = set;
  const bool ends_epoch = dump.chip < lengths.dump_chips;
  const bool length_error = lengths.signal == 2 && ((ends_epoch && dump.chip != 0) || lengths.code_len > build_.code_chips ||
                                                   lengths.dump_chips == 0 || lengths.dump_chips > lengths.code_len);

  std::array<int32_t, 12> acc{};
  for (unsigned k = 0; k < 12; k++) acc[k] = static_cast<int32_t>(dump.acc[k]);
  const int32_t ie = acc[1], qe = acc[7], ip = acc[2], qp = acc[8], il = acc[3], ql = acc[9];
  const bool sync = c.phase.sync;

  // DISCRIMINATORS
  Discriminators d;
  const int64_t re = cordic_vector(ie, qe, true).magnitude;
  const int64_t rl = cordic_vector(il, ql, true).magnitude;
  const Vectoring prompt = cordic_vector(ip, qp, sync);
  d.pll = prompt.angle;
  if (c.have_prompt) {
    int32_t delta = wrap32(int64_t{prompt.angle} - c.theta_prev);
    if (!sync && (delta > (1 << 30) || delta < -(1 << 30))) delta = wrap32(int64_t{delta} ^ (int64_t{1} << 31));
    d.fll = delta;
  }
  d.dll = re + rl == 0 ? 0 : cordic_divide(re - rl, re + rl);
  d.prompt = multiply_word(prompt.magnitude, 1304065748, 31);
  const int32_t cosine = d.prompt == 0 ? 0 : cordic_divide(ip, d.prompt);
  const int32_t q = sat32(multiply_wide(cosine, cosine, 29) - (int64_t{1} << 30));
  d.pli = static_cast<int32_t>(std::min<int64_t>((int64_t{q} + (1 << 14)) >> 15, 32767));

  // A code fault alone sets the dump aside. A front-end fault takes its own rows whatever
  // code fault the dump also holds.
  const bool code_fault = dump.parity || dump.reload;
  const bool faulted = dump.fe_fault;
  const bool discarded = code_fault && !faulted;
  const bool good = !faulted && !code_fault;
  const unsigned before = c.state;
  bool post = false;
  bool set_rates = false;
  bool slip = false;
  unsigned lock_event = 0;
  int32_t carr_rate = 0;
  int32_t code_rate = 0;

  if (good) {
    c.have_prompt = true;
    c.theta_prev = prompt.angle;

    // C/N0 WINDOW
    c.sum_m += d.prompt;
    c.sum_p += multiply_wide(d.prompt, d.prompt, 8);
    c.count++;
    if (c.count == (1u << settings_.cn0_window)) {
      const int64_t u = std::min<int64_t>(c.sum_m >> settings_.cn0_window, (int64_t{1} << 31) - 1);
      const int64_t u2 = multiply_wide(u, u, 8);
      int64_t v = (c.sum_p >> settings_.cn0_window) - u2;
      if (v <= 0) v = 1;
      const int32_t b = multiply_word(mitchell_log2(static_cast<uint64_t>(u2)) - mitchell_log2(static_cast<uint64_t>(v)),
                                      771, 8);
      const int32_t offset = set.signal == 2 ? settings_.cn0_offset_e1 : settings_.cn0_offset;
      c.cn0 = std::clamp<int32_t>(sat32(int64_t{b} + offset), 0, 65535);
      c.sum_m = 0;
      c.sum_p = 0;
      c.count = 0;
    }
  } else {
    c.have_prompt = false;
  }

  // STATE MACHINE
  const bool passes = d.pli >= settings_.lock_pli && static_cast<uint32_t>(d.prompt) >= settings_.prompt_min;
  const bool fails = d.pli < settings_.loss_pli || static_cast<uint32_t>(d.prompt) < settings_.prompt_min;
  const bool returns = static_cast<uint32_t>(d.prompt) >= settings_.prompt_min;
  const unsigned lock_target = std::max(1u, settings_.lock_dumps);
  const unsigned loss_target = std::max(1u, settings_.loss_dumps);
  const bool recovering = before == kCoast || before == kReacq || before == kPullIn;
  if (recovering) c.steps = std::min(c.steps + 1, 65535u);
  auto change = [&](unsigned next) {
    c.state = next;
    c.counter = 0;
    c.steps = 0;
    c.bump.clear();
    post = true;
    set_rates = false;
  };
  auto give_up_or_ask = [&]() {
    if (c.attempts < settings_.reacq_attempts) {
      change(kReacq);
      c.attempts++;
      requests++;
      request_log.push_back(ReacqRequest{index, dump.sample + 1, c.phase});
    } else {
      change(kLost);
      c.episode = false;
      lock_event = kEventLost;
    }
  };

  if (discarded || parity_error || length_error) {
    // no state, counter or filter change and no update
  } else if (before == kPullIn) {
    bool locked = false;
    if (good) {
      post = set_rates = true;
      if (!passes) {
        c.counter = 0;
      } else if (c.counter + 1 >= lock_target) {
        c.state = kTrack;
        c.counter = 0;
        c.steps = 0;
        c.bump.clear();
        c.episode = false;
        lock_event = kEventTrack;
        locked = true;
      } else {
        c.counter = std::min(c.counter + 1, 255u);
      }
    }
    if (faulted) c.counter = 0;
    // Every entry into PULL_IN starts the limit, and outside an episode it ends in LOST
    if (!locked && c.steps >= std::max(1u, settings_.pullin_limit)) {
      if (c.episode) {
        give_up_or_ask();
      } else {
        change(kLost);
        lock_event = kEventLost;
        c.attempts = 0;
      }
    }
  } else if (before == kTrack && faulted) {
    change(kPullIn);
  } else if (before == kTrack && good) {
    post = set_rates = true;
    if (!fails) {
      c.counter = 0;
    } else if (c.counter + 1 >= loss_target) {
      change(kCoast);
      c.episode = true;
      c.attempts = 0;
      lock_event = kEventLossOfLock;
    } else {
      c.counter = std::min(c.counter + 1, 255u);
    }
    slip = settings_.slip_thr != 0 && static_cast<uint32_t>(std::abs(int64_t{d.pll})) > settings_.slip_thr;
  } else if (before == kCoast) {
    bool back = false;
    if (good && returns) {
      if (c.counter + 1 >= std::max(1u, settings_.return_dumps)) {
        change(kPullIn);
        back = true;
      } else {
        c.counter = std::min(c.counter + 1, 255u);
      }
    } else if (good) {
      c.counter = 0;
    }
    if (!back && c.steps >= std::max(1u, settings_.coast_window)) give_up_or_ask();
  } else if (before == kReacq) {
    if (c.steps >= std::max(1u, settings_.reacq_timeout)) give_up_or_ask();
  }

  // BUMP-JUMP
  int step = 0;
  if (settings_.bump_limit != 0 && good && before == kTrack && c.state == kTrack) {
    const int64_t very_early = cordic_vector(acc[0], acc[6], true).magnitude;
    const int64_t very_late = cordic_vector(acc[4], acc[10], true).magnitude;
    step = c.bump.update(very_early, prompt.magnitude, very_late, settings_.bump_limit);
    if (step != 0) bumps.push_back(Bump{index, dump.sample, step});
  }

  // SECONDARY SYNC
  std::optional<SyncMatch> synced_now;
  const unsigned sec_len = set.sec_len;
  // An E1 table of 25 bits is read circularly against the 32-sign window
  const unsigned shortest = set.signal == 2 ? 25 : 32;
  if (set.signal != 1 && sec_len >= shortest && !c.synced && dump.chip < set.dump_chips) {
    std::optional<SyncMatch> result = c.match;
    c.match.reset();
    if (result && result->unique) {
      c.synced = true;
      c.invert = result->inverted;
      c.shift = result->shift;
      synced_now = result;
    } else if (good && before == kTrack) {
      const unsigned index = c.phase.sec_index;
      if (c.sign_count > 0 && index != (c.last_index + 1) % sec_len) c.sign_count = 0;
      c.sign_window = (c.sign_window >> 1) | uint32_t{ip < 0} << 31;
      c.sign_count = std::min(c.sign_count + 1, 32u);
      c.last_index = index;
      if (c.sign_count == 32) c.match = match_secondary(c.sign_window, index, c.code.secondary, sec_len, settings_.sync_mismatch);
    } else {
      c.sign_count = 0;
    }
  }

  // ERROR ON A PARITY FLAG AFTER A RELOAD OR ON AN E1 LENGTH
  if (parity_error || length_error) {
    enter_error(index, dump.sample);
    post = true;
  }

  // LOOP FILTERS
  if (set_rates) {
    const LoopProfile& p = settings_.profiles[profile];
    const int32_t t0 = multiply_word(d.pll, p.pll_k0, 32);
    const int32_t t1 = multiply_word(d.pll, p.pll_k1, 32);
    const int32_t t2 = multiply_word(d.pll, p.pll_k2, 32);
    const int32_t tf = multiply_word(d.fll, p.fll_k, 32);
    const int32_t a_next = sat32(int64_t{c.a} + t2);
    const int32_t w1 = p.third_order ? sat32(int64_t{c.w} + a_next) : c.w;
    const int32_t w_next = sat32(int64_t{sat32(int64_t{w1} + t1)} + tf);
    carr_rate = sat32(int64_t{w_next} + t0);
    const int32_t aiding = multiply_word(sat32(int64_t{carr_rate} - c.c0), p.aid_ratio, 32);
    const int32_t k_next = sat32(int64_t{c.k} + multiply_word(d.dll, p.dll_k1, 32));
    code_rate = sat32(int64_t{sat32(int64_t{sat32(int64_t{c.k0} + aiding)} + k_next)} +
                      multiply_word(d.dll, p.dll_k0, 32));
    c.w = w_next;
    c.k = k_next;
    if (p.third_order) c.a = a_next;
  }

  // POSTED UPDATE
  const uint64_t apply = dump.sample + settings_.update_delay;
  if (post) {
    Channel::Update update;
    update.apply = apply;
    update.set_rates = set_rates;
    update.carr_rate = static_cast<uint32_t>(carr_rate);
    update.code_rate = static_cast<uint32_t>(code_rate);
    update.state = c.state;
    update.slip = slip;
    update.step = step;
    update.sync = c.synced;
    update.invert = c.synced && c.invert;
    if (c.synced && !c.phase.sync) {
      update.has_shift = true;
      update.shift = c.shift;
    }
    // A status post of REACQ or LOST replaces a posted load, whose report is then ignored
    c.pending = update;
    c.load_posted = false;
  }

  // CORRELATOR RECORD
  CorrRecord record{};
  record[0] = 0x02 | uint64_t{index} << 8 | uint64_t{c.state} << 16 | uint64_t{dump.bad} << 24 | uint64_t{dump.parity} << 25 |
              uint64_t{dump.saturated} << 26 | uint64_t{sync} << 27 |
              uint64_t{dump.reload} << 28 | uint64_t{dump.fe_fault} << 29;
  record[1] = dump.sample;
  for (unsigned arm = 0; arm < kArms; arm++) record[2 + arm] = low32(acc[arm]) | low32(acc[arm + kArms]) << 32;
  record[8] = low32(d.pll) | low32(d.fll) << 32;
  record[9] = low32(d.dll) | uint64_t(c.cn0 & 0xFFFF) << 32 | (uint64_t(d.pli) & 0xFFFF) << 48;
  if (set_rates) record[10] = low32(carr_rate) | low32(code_rate) << 32;
  if (post) record[11] = apply;
  corr_records.push_back(record);

  // EVENTS
  auto event = [&](unsigned code, uint64_t arg0, uint64_t arg1) {
    EventRecord e{};
    e[0] = 0x03 | uint64_t{index} << 8 | uint64_t{code} << 16;
    e[1] = dump.sample;
    e[2] = low32(static_cast<int64_t>(arg0)) | low32(static_cast<int64_t>(arg1)) << 32;
    events.push_back(e);
  };
  const uint64_t pli = static_cast<uint64_t>(static_cast<int64_t>(d.pli));
  if (lock_event == kEventTrack) event(kEventTrack, static_cast<uint64_t>(c.cn0), pli);
  handover_requests(index, before, dump.sample, set.signal);
  if (lock_event == kEventLossOfLock) event(kEventLossOfLock, pli, static_cast<uint64_t>(d.prompt));
  if (lock_event == kEventLost) event(kEventLost, c.attempts, static_cast<uint64_t>(d.prompt));
  if (slip) event(kEventCycleSlip, static_cast<uint64_t>(static_cast<int64_t>(d.pll)), 0);
  if (synced_now) {
    event(kEventSync, synced_now->offset, synced_now->inverted);
    events.back()[3] = synced_now->shift | uint64_t{synced_now->mismatches} << 32;
  }
  if (dump.parity) event(kEventParity, 0, 0);
  if (parity_error || length_error) event(kEventChanError, length_error ? 4 : 2, 0);
}

}  // namespace mls
