#include <algorithm>
#include <cmath>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "tests_common.h"
#include "tests_episode.h"

namespace tb {

namespace {

constexpr uint16_t kUpdateDelay = 0x030;
constexpr uint16_t kLossPli = 0x484;
constexpr uint16_t kCoastCtrl = 0x4A0;
constexpr uint16_t kPullinLimit = 0x4A4;
constexpr uint16_t kReacqCtrl = 0x4A8;
constexpr uint16_t kBumpCtrl = 0x4B0;
constexpr uint16_t kStartCl = 0x58;
constexpr uint32_t kTmboc = 0x20000051u;
constexpr unsigned kSignalL2c = 1;
constexpr unsigned kProfileL1c = 0;
constexpr unsigned kProfileL2c = 1;
constexpr unsigned kEventLossOfLock = 0x03;
constexpr unsigned kEventLost = 0x04;
constexpr unsigned kEventLoadLate = 0x05;
constexpr unsigned kEventUpdateLate = 0x06;
constexpr unsigned kEventSync = 0x10;
constexpr unsigned kEventCycleSlip = 0x11;
constexpr unsigned kEventChanError = 0x16;
constexpr unsigned kStateIdle = 0;
constexpr unsigned kStatePullIn = 1;
constexpr unsigned kStateTrack = 2;
constexpr uint32_t kDelay = 200;

unsigned record_channel(const std::vector<uint64_t>& record) { return (record[0] >> 8) & 0xFFu; }
unsigned event_code(const std::vector<uint64_t>& record) { return (record[0] >> 16) & 0xFFu; }
bool record_synced(const std::vector<uint64_t>& record) { return (record[0] >> 27) & 1u; }
int32_t prompt_i(const std::vector<uint64_t>& record) { return static_cast<int32_t>(static_cast<uint32_t>(record[4])); }

uint32_t cfg_word(const mls::ChannelConfig& set, unsigned profile) {
  return (set.signal & 1u) | set.band << 1 | set.arm_s1 << 2 | set.arm_s2 << 6 | profile << 11 | (set.signal >> 1) << 19;
}

void write_set(Harness& h, unsigned channel, const mls::ChannelConfig& set, unsigned profile) {
  const uint32_t words[] = {cfg_word(set, profile), set.code_len, set.dump_chips, set.sec_len, set.cm_taps,
                            set.cm_init,            set.cl_taps,  set.cl_init,    set.cl_len};
  for (unsigned k = 0; k < 9; k++) h.lite_write_ok(channel_register(channel, static_cast<uint16_t>(4 * k)), words[k]);
}

// LOOP SETTINGS
// The integrator gains of both profiles are scaled to the dump of the tracked set, and the
// C/N0 offset to its length in samples.
mls::LoopProfile scaled(mls::LoopProfile profile, double dump_samples) {
  const double scale = dump_samples / 4092.0;
  profile.pll_k1 = static_cast<int32_t>(std::lround(profile.pll_k1 * scale));
  profile.dll_k1 = static_cast<int32_t>(std::lround(profile.dll_k1 * scale));
  return profile;
}

mls::LoopSettings fetch_loop(double dump_samples) {
  mls::LoopSettings loop = track_settings();
  loop.profiles[kProfileL1c] = scaled(loop.profiles[kProfileL1c], dump_samples);
  loop.profiles[kProfileL2c] = scaled(mls::LoopProfile{283400, 37800, 0, 100000, 20000, 20, 3579139, false}, dump_samples);
  loop.cn0_offset = static_cast<int32_t>(std::lround(2560.0 * std::log10(16.368e6 / (2.0 * dump_samples))));
  loop.update_delay = kDelay;
  return loop;
}

// SIGNAL AT A SAMPLE
// Unwrapped chips of the signal (composite chips on L2C) and its code period
double signal_chips(const mls::Scenario& scenario, uint64_t gap_end, uint64_t time) {
  const double elapsed = static_cast<double>(time) - static_cast<double>(gap_end);
  return scenario.value("chip_at_sample0") + scenario.value("code_rate") * elapsed;
}

double code_period(const mls::Scenario& scenario) {
  return (scenario.config.signal == kSignalL2c ? 2.0 : 1.0) * scenario.config.code_len;
}

mls::TrackStart signal_start(const mls::Scenario& scenario, uint64_t gap_end, uint64_t apply) {
  const double elapsed = static_cast<double>(apply) - static_cast<double>(gap_end);
  const double period = code_period(scenario);
  const double first = scenario.value("chip_at_sample0");
  const double chips = signal_chips(scenario, gap_end, apply);
  const double cycles = scenario.value("doppler_cycles_per_sample") * elapsed;
  mls::TrackStart start;
  start.chip = static_cast<uint32_t>(std::fmod(std::floor(chips), period));
  start.epoch = static_cast<uint32_t>(std::floor(chips / period)) & 0xFFFFu;
  start.code_frac = static_cast<uint32_t>((chips - std::floor(chips)) * 4294967296.0);
  start.carr_frac = static_cast<uint32_t>((cycles - std::floor(cycles)) * 4294967296.0);
  start.code_rate = static_cast<uint32_t>(std::llround(scenario.value("code_rate") * 4294967296.0));
  start.carr_rate = static_cast<uint32_t>(std::llround(scenario.value("doppler_cycles_per_sample") * 4294967296.0));
  if (scenario.config.signal == kSignalL2c) {
    const double moved = std::floor(std::floor(chips) / 2) - std::floor(std::floor(first) / 2);
    const double count = std::fmod(scenario.value("cl_count_at_sample0") + moved, scenario.config.cl_len);
    start.cl_count = static_cast<uint32_t>(count < 0 ? count + scenario.config.cl_len : count);
  }
  return start;
}

// SET COMMITTED BETWEEN A START AND ITS APPLY SAMPLE
// The channel is IDLE under its first set. The second set, that of the tracked signal, is
// written into the shadow before the start command, or written again after it, and COMMIT
// goes in sample A - lead. The set applies at once, and the start must run under it.
struct FetchCase {
  unsigned channel = 0;
  std::string scene;  // case of the tracked signal, in sat0
  mls::ChannelConfig first;
  unsigned first_profile = kProfileL1c;
  mls::ChannelConfig second;
  unsigned second_profile = kProfileL1c;
  uint32_t lead = 10;
  bool write_after_start = false;
  std::function<bool(double)> start_chip;  // accepts the chip of A within the code period
  mls::LoopSettings loop;
  uint64_t length = 9000;  // samples after the start command
  bool check_sync = false;
};

struct StateRead {
  uint64_t before = 0;
  uint64_t after = 0;
  unsigned state = 0;
};

void run_fetch_case(Harness& h, const FetchCase& plan, const mls::Scenario& scenario) {
  const unsigned band = scenario.config.band;
  const unsigned format = static_cast<unsigned>(scenario.value("format"));
  const unsigned c = plan.channel;
  const bool l2c = plan.second.signal == kSignalL2c;
  h.expect_eq(h.build.channels, 12u, "two lanes of six slots");
  h.expect_eq(static_cast<unsigned>(scenario.value("width")), h.build.sample_width, "scenario sample width matches the build");
  h.expect_eq(plan.second.band, band, "the second set tracks the scenario's band");
  std::printf("channel %u (lane %u slot %u): first set signal %u band %u CODE_LEN %u DUMP_CHIPS %u SEC_LEN %u profile %u; "
              "second set signal %u band %u CODE_LEN %u DUMP_CHIPS %u SEC_LEN %u profile %u, COMMIT at A - %u\n",
              c, c / 6, c % 6, plan.first.signal, plan.first.band, plan.first.code_len, plan.first.dump_chips,
              plan.first.sec_len, plan.first_profile, plan.second.signal, plan.second.band, plan.second.code_len,
              plan.second.dump_chips, plan.second.sec_len, plan.second_profile, plan.lead);

  // FRONT END, RINGS AND LOOP
  h.fe[band].load_file(case_folder(plan.scene) + "/sat0/samples.bin");
  h.fe[band].set_lead_in(20);
  h.lite_write_ok(kCtrl, (1u << band) | (format << (2 + band)));
  Ring events;
  Ring corr;
  ring_program(h, events, 2, kEventRingBase, 8);
  ring_program(h, corr, 1, kCorrRingBase, 9);
  const mls::LoopSettings& loop = plan.loop;
  program_loop(h, loop);
  h.lite_write_ok(kLossPli, static_cast<uint32_t>(loop.loss_pli) & 0xFFFFu);
  h.lite_write_ok(kCoastCtrl, loop.coast_window | loop.return_dumps << 16);
  h.lite_write_ok(kPullinLimit, loop.pullin_limit);
  h.lite_write_ok(kReacqCtrl, loop.reacq_timeout | loop.reacq_attempts << 16);
  h.lite_write_ok(kBumpCtrl, loop.bump_limit);
  h.lite_write_ok(kUpdateDelay, loop.update_delay);

  // FIRST SET, CODE AND SHADOW
  write_set(h, c, plan.first, plan.first_profile);
  h.lite_write_ok(channel_register(c, kCommit), 1);
  h.expect_eq(h.lite_read_ok(channel_register(c, kCommit)), 0, "the first set applies at once on the IDLE channel");
  if (!l2c) load_code(h, events, c, scenario.code);
  write_set(h, c, plan.write_after_start ? plan.first : plan.second,
            plan.write_after_start ? plan.first_profile : plan.second_profile);

  // START
  const uint64_t gap_end = uint64_t{h.lite_read_ok(fe_register(band, 0x14))} << 32 | h.lite_read_ok(fe_register(band, 0x10));
  h.expect(gap_end != 0, "GAP_END reports the first stream sample");
  const double period = code_period(scenario);
  uint64_t stamp = std::max(h.read_time(), gap_end) + 40;
  while (!plan.start_chip(std::fmod(signal_chips(scenario, gap_end, stamp + loop.update_delay), period))) stamp++;
  const uint64_t apply = stamp + loop.update_delay;
  const mls::TrackStart start = signal_start(scenario, gap_end, apply);
  const uint32_t words[] = {start.carr_rate, start.code_rate, start.chip, start.code_frac, start.epoch, start.carr_frac};
  for (unsigned k = 0; k < 6; k++) h.lite_write_ok(channel_register(c, static_cast<uint16_t>(kStartCarrRate + 4 * k)), words[k]);
  if (l2c) h.lite_write_ok(channel_register(c, kStartCl), start.cl_count);
  std::printf("start stamped at %llu, A = %llu: chip %u (%.3f) epoch %u CL %u\n", static_cast<unsigned long long>(stamp),
              static_cast<unsigned long long>(apply), start.chip, std::fmod(signal_chips(scenario, gap_end, apply), period),
              start.epoch, start.cl_count);
  h.expect(h.read_time() + 4 < stamp, "start registers written before the start's sample");
  h.expect_eq(h.write_at_time(stamp, channel_register(c, kChannelCmd), 2), stamp, "start command stamped in its sample");

  // COMMIT BEFORE A
  const uint64_t commit = apply - plan.lead;
  if (plan.write_after_start) write_set(h, c, plan.second, plan.second_profile);
  h.expect_eq(h.lite_read_ok(channel_register(c, 0x00)), cfg_word(plan.second, plan.second_profile), "shadow CFG read back");
  h.expect(h.read_time() + 4 < commit, "COMMIT still ahead");
  h.expect_eq(h.write_at_time(commit, channel_register(c, kCommit), 1), commit, "COMMIT stamped in its sample");
  h.expect_eq(h.lite_read_ok(channel_register(c, kCommit)), 0, "COMMIT reads 0, so the set applied at once");
  std::vector<StateRead> reads;
  auto read_state = [&]() {
    StateRead read;
    read.before = h.read_time();
    read.state = h.lite_read_ok(channel_register(c, kChannelState));
    read.after = h.read_time();
    reads.push_back(read);
  };
  read_state();

  // RUN AND COLLECT
  std::vector<std::vector<uint64_t>> seen_corr;
  std::vector<std::vector<uint64_t>> seen_events;
  auto drain = [&]() {
    for (auto& record : ring_drain(h, corr)) seen_corr.push_back(record);
    for (auto& record : ring_drain(h, events)) seen_events.push_back(record);
  };
  const uint64_t now = h.read_time();
  if (now < apply + 10) h.cycles(22 * (apply + 10 - now));
  read_state();
  const uint64_t end_time = std::min<uint64_t>(gap_end + scenario.samples.size() - 500, stamp + plan.length);
  h.expect(end_time > apply + 2000, "the stream runs well past A");
  while (h.read_time() < end_time) {
    h.cycles(22 * 400);
    drain();
    read_state();
  }
  h.cycles(22 * 100);
  const uint64_t last_time = h.read_time();
  h.cycles(22 * 300);
  drain();
  h.expect_eq(h.lite_read_ok(ring_register(1, kRingDrops)), 0, "no correlator record dropped");
  h.expect_eq(h.lite_read_ok(ring_register(2, kRingDrops)), 0, "no event record dropped");

  // MODEL
  mls::TrackModel model(h.build, kTmboc, loop);
  model.add_channel(c, plan.first, scenario.code, plan.first_profile);
  model.start(c, stamp, start);
  model.commit(c, commit, plan.second, plan.second_profile);
  const StreamSource source(scenario, gap_end);
  std::vector<unsigned> model_state;  // state after each sample from the start's stamp
  for (uint64_t time = stamp; time <= last_time + 10; time++) {
    model.step(band == 0 ? source.at(time) : mls::Sample{}, band == 1 ? source.at(time) : mls::Sample{}, time);
    model_state.push_back(model.state(c));
  }
  auto state_at = [&](uint64_t time) { return model_state.at(time - stamp); };

  // RECORDS AND EVENTS AGAINST THE MODEL
  auto late = [&](const std::vector<uint64_t>& record) { return record[1] + 50 >= last_time; };
  seen_corr.erase(std::remove_if(seen_corr.begin(), seen_corr.end(), late), seen_corr.end());
  std::vector<mls::CorrRecord> expected_corr;
  for (const auto& record : model.corr_records) {
    if (record[1] + 50 < last_time) expected_corr.push_back(record);
  }
  std::vector<std::vector<uint64_t>> loop_events;
  for (const auto& record : events_with(seen_events, {kEventTrack, kEventLossOfLock, kEventLost, kEventLoadLate,
                                                      kEventUpdateLate, kEventSync, kEventCycleSlip, kEventChanError})) {
    if (!late(record)) loop_events.push_back(record);
  }
  std::vector<mls::EventRecord> expected_events;
  for (const auto& record : model.events) {
    if (record[1] + 50 < last_time) expected_events.push_back(record);
  }
  std::string seen_text;
  std::string expected_text;
  for (const auto& record : seen_corr) seen_text += " " + std::to_string(record[1]) + ":" + std::to_string((record[0] >> 16) & 7u);
  for (const auto& record : expected_corr) {
    expected_text += " " + std::to_string(record[1]) + ":" + std::to_string((record[0] >> 16) & 7u);
  }
  std::printf("channel %u dumps seen:%s\n          expected:%s\n", c, seen_text.substr(0, 400).c_str(),
              expected_text.substr(0, 400).c_str());
  for (const auto& record : loop_events) {
    std::printf("seen event 0x%02x channel %u at %llu\n", event_code(record), record_channel(record),
                static_cast<unsigned long long>(record[1]));
  }
  for (const auto& record : expected_events) {
    std::printf("model event 0x%02x channel %u at %llu\n", static_cast<unsigned>((record[0] >> 16) & 0xFFu),
                static_cast<unsigned>((record[0] >> 8) & 0xFFu), static_cast<unsigned long long>(record[1]));
  }
  h.expect(events_with(loop_events, {kEventLoadLate}).empty(), "no EV_LOAD_LATE, so the start was not refused");
  h.expect(!expected_corr.empty() && !seen_corr.empty(), "the channel dumps after its start");
  compare_records(h, seen_corr, expected_corr, "correlator record");
  h.expect_eq(seen_corr.size(), expected_corr.size(), "correlator records");
  compare_records(h, loop_events, expected_events, "loop-engine event");
  h.expect_eq(loop_events.size(), expected_events.size(), "loop-engine events");

  // STATE READS
  // A read is compared where the model's state holds for a few samples on either side of it,
  // because the register follows a dump's service by up to a few samples.
  unsigned compared = 0;
  for (const StateRead& read : reads) {
    const unsigned expected = state_at(read.before - 4);
    bool steady = true;
    for (uint64_t time = read.before - 4; time <= read.after + 4; time++) steady = steady && state_at(time) == expected;
    if (!steady) continue;
    h.expect_eq(read.state, expected, "STATE read in samples " + std::to_string(read.before) + " to " +
                                          std::to_string(read.after) + " equal to the model's");
    compared++;
  }
  std::printf("STATE reads: %zu, %u compared\n", reads.size(), compared);
  h.expect(compared + 2 >= reads.size(), "STATE reads compared");
  if (reads.at(0).after < apply) h.expect_eq(reads.at(0).state, kStateIdle, "STATE reads IDLE between COMMIT and A");
  h.expect_eq(reads.at(1).state, kStatePullIn, "STATE reads PULL_IN after A");

  // TRACK
  uint64_t track_at = 0;
  for (const auto& record : expected_events) {
    if (((record[0] >> 16) & 0xFFu) == kEventTrack && track_at == 0) track_at = record[1];
  }
  std::printf("model: EV_TRACK at %llu, final state %u\n", static_cast<unsigned long long>(track_at), model.state(c));
  h.expect(track_at != 0, "the model reaches TRACK");
  h.expect_eq(model.state(c), kStateTrack, "the model ends in TRACK");
  h.expect_eq(h.lite_read_ok(channel_register(c, kChannelState)), kStateTrack, "STATE reads TRACK at the end");

  // SECONDARY WIPE-OFF
  // Before sync the pilot prompt follows the secondary code from dump to dump. After it the
  // wipe-off holds its sign, across at least one wrap of the secondary index.
  if (plan.check_sync) {
    unsigned flips_before = 0;
    unsigned flips_after = 0;
    unsigned synced = 0;
    for (size_t k = 1; k < seen_corr.size(); k++) {
      const auto& previous = seen_corr[k - 1];
      const auto& record = seen_corr[k];
      if (((previous[0] >> 16) & 7u) != kStateTrack || ((record[0] >> 16) & 7u) != kStateTrack) continue;
      const bool flipped = (prompt_i(previous) < 0) != (prompt_i(record) < 0);
      if (record_synced(previous) && record_synced(record)) {
        flips_after += flipped;
        synced++;
      } else if (!record_synced(record)) {
        flips_before += flipped;
      }
    }
    std::printf("pilot prompt sign changes: %u before sync, %u over %u synced TRACK dumps\n", flips_before, flips_after, synced);
    h.expect_eq(events_with(loop_events, {kEventSync}).size(), 1, "one EV_SYNC");
    h.expect(flips_before >= 4, "the secondary code shows in the prompt before sync");
    h.expect(synced > plan.second.sec_len, "synced dumps past a wrap of the secondary index");
    h.expect(flips_after <= 1, "the wipe-off holds the prompt's sign after sync");
  }
}

mls::Scenario scene_signal(const std::string& scene) { return mls::load_scenario(case_folder(scene) + "/sat0"); }

bool in_last_word(const mls::ChannelConfig& set, double chip) {
  return chip >= 32.0 * ((set.code_len - 1) / 32) + 0.5 && chip < set.code_len - 0.5;
}

// CODE_LEN 132 before the start, the signal's 99 chips after. The start chip lies in the last
// word of the 99-chip code, whose next word is word 0 under 99 chips and word 4 under 132.
void test_commit_start_code_len(Harness& h) {
  const mls::Scenario scenario = scene_signal("commit_stop_pair");
  FetchCase plan;
  plan.channel = 4;
  plan.scene = "commit_stop_pair";
  plan.second = scenario.config;
  plan.first = scenario.config;
  plan.first.code_len = 132;
  plan.start_chip = [&](double chip) { return in_last_word(plan.second, chip); };
  plan.loop = fetch_loop(4.0 * plan.second.dump_chips);
  run_fetch_case(h, plan, scenario);
}

// SEC_LEN 33 after the start, another length before it whose last bit differs from bit 32, so
// the previous secondary bit of the start's window differs. The run reaches sync.
void test_commit_start_sec_len(Harness& h) {
  const mls::Scenario scenario = scene_signal("commit_fetch_sec");
  FetchCase plan;
  plan.channel = 9;
  plan.scene = "commit_fetch_sec";
  plan.second = scenario.config;
  plan.first = scenario.config;
  const std::vector<uint8_t>& bits = scenario.code.secondary;
  h.expect_eq(plan.second.sec_len, 33, "a 33-bit secondary code");
  auto bit = [&](unsigned index) { return index < bits.size() ? bits[index] : uint8_t{0}; };
  for (unsigned length = 64; length >= 2 && plan.first.sec_len == plan.second.sec_len; length--) {
    if (length != plan.second.sec_len && bit(length - 1) != bit(plan.second.sec_len - 1)) plan.first.sec_len = length;
  }
  h.expect(plan.first.sec_len != plan.second.sec_len, "a first SEC_LEN with another previous bit");
  plan.start_chip = [](double chip) { return chip >= 0.5 && chip < 3.0; };
  plan.loop = fetch_loop(4.0 * plan.second.dump_chips);
  plan.length = 33000;
  plan.check_sync = true;
  run_fetch_case(h, plan, scenario);
}

// The L2C set of dump_change_l2c before the start, the L1C set of the signal after it
void test_commit_start_from_l2c(Harness& h) {
  const mls::Scenario scenario = scene_signal("commit_stop_pair");
  const mls::Scenario other = scene_signal("dump_change_l2c");
  FetchCase plan;
  plan.channel = 2;
  plan.scene = "commit_stop_pair";
  plan.first = other.config;
  plan.first_profile = kProfileL2c;
  plan.second = scenario.config;
  plan.start_chip = [&](double chip) { return in_last_word(plan.second, chip); };
  plan.loop = fetch_loop(4.0 * plan.second.dump_chips);
  h.expect(plan.first.signal == kSignalL2c && plan.first.band != plan.second.band, "the first set is L2C on the other band");
  run_fetch_case(h, plan, scenario);
}

// The signal's L2C set applied before the start, then every register written again with the
// same values but DUMP_CHIPS 198, committed two samples before A. The start lies in the first
// half of the epoch, so its first dump already ends on the new length.
void test_commit_start_same_code(Harness& h) {
  const mls::Scenario scenario = scene_signal("dump_change_l2c");
  FetchCase plan;
  plan.channel = 7;
  plan.scene = "dump_change_l2c";
  plan.first = scenario.config;
  plan.first_profile = kProfileL2c;
  plan.second = scenario.config;
  plan.second.dump_chips = plan.first.dump_chips / 2;
  plan.second_profile = kProfileL2c;
  plan.lead = 2;
  plan.write_after_start = true;
  plan.start_chip = [](double chip) { return chip >= 20.0 && chip < 150.0; };
  plan.loop = fetch_loop(4.0 * plan.second.dump_chips);
  h.expect_eq(plan.first.dump_chips, 396, "one dump per L2C epoch before the change");
  run_fetch_case(h, plan, scenario);
}

}  // namespace

const TestRegistrar kCommitStartCodeLen("commit_start_code_len", test_commit_start_code_len);
const TestRegistrar kCommitStartSecLen("commit_start_sec_len", test_commit_start_sec_len);
const TestRegistrar kCommitStartFromL2c("commit_start_from_l2c", test_commit_start_from_l2c);
const TestRegistrar kCommitStartSameCode("commit_start_same_code", test_commit_start_same_code);

}  // namespace tb
