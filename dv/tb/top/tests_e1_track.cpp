#include <algorithm>
#include <cmath>
#include <cstdio>
#include <fstream>
#include <functional>
#include <map>
#include <memory>
#include <sstream>
#include <string>
#include <tuple>
#include <vector>

#include "tests_common.h"
#include "tests_episode.h"

namespace tb {

namespace {

// REGISTERS AND CODES
constexpr uint16_t kUpdateDelay = 0x030;
constexpr uint16_t kLossPli = 0x484;
constexpr uint16_t kCoastCtrl = 0x4A0;
constexpr uint16_t kPullinLimit = 0x4A4;
constexpr uint16_t kReacqCtrl = 0x4A8;
constexpr uint16_t kBumpCtrl = 0x4B0;
constexpr uint16_t kCn0OffsetE1 = 0x4BC;
constexpr uint16_t kReacqDwellE1 = 0x54C;
constexpr uint16_t kStartCl = 0x58;
constexpr uint32_t kTmboc = 0x20000051u;
constexpr unsigned kSignalL2c = 1;
constexpr unsigned kSignalE1 = 2;
constexpr unsigned kProfileL1c = 0;
constexpr unsigned kProfileL2c = 1;
constexpr unsigned kProfileE1 = 2;
constexpr unsigned kEventSync = 0x10;
constexpr unsigned kEventParity = 0x0A;
constexpr unsigned kEventReloadFail = 0x0B;
constexpr unsigned kEventChanError = 0x16;
constexpr unsigned kEventCycleSlip = 0x11;
constexpr uint16_t kSlipThr = 0x494;
constexpr uint16_t kCmdDrops = 0x49C;
constexpr unsigned kStateIdle = 0;
constexpr unsigned kStatePullIn = 1;
constexpr unsigned kStateTrack = 2;
constexpr unsigned kStateReacq = 4;
constexpr unsigned kStateError = 6;
constexpr double kSampleRate = 16.368e6;

unsigned record_channel(const std::vector<uint64_t>& record) { return (record[0] >> 8) & 0xFFu; }
unsigned record_state(const std::vector<uint64_t>& record) { return (record[0] >> 16) & 7u; }
unsigned event_code(const std::vector<uint64_t>& record) { return (record[0] >> 16) & 0xFFu; }
bool record_valid(const std::vector<uint64_t>& record) { return (record[0] >> 24) & 1u; }
int32_t low_word(uint64_t beat) { return static_cast<int32_t>(static_cast<uint32_t>(beat)); }
std::string name_of(unsigned signal) { return signal == kSignalE1 ? "E1" : (signal == kSignalL2c ? "L2C" : "L1C"); }

// LOOP SETTINGS
// Gains for 4,092-sample dumps on every profile, with the integrator gains of the E1 profile
// scaled to its own dump length. A shorter dump keeps the proportional and FLL gains, because
// they act on rates, and scales the integrator gains with the dump.
mls::LoopProfile scaled_profile(const mls::LoopProfile& base, double dump_samples) {
  mls::LoopProfile profile = base;
  const double scale = dump_samples / 4092.0;
  profile.pll_k1 = static_cast<int32_t>(std::lround(base.pll_k1 * scale));
  profile.dll_k1 = static_cast<int32_t>(std::lround(base.dll_k1 * scale));
  return profile;
}

// C/N0 offset of a dump of N samples (10 log10(1 / 2T) in dB x 256), so that the reading is the
// C/N0 of the pilot. The whole signal is 1.25 dB above it on L1C and 3.01 dB on E1.
int32_t cn0_offset(double dump_samples) {
  return static_cast<int32_t>(std::lround(256.0 * 10.0 * std::log10(kSampleRate / (2.0 * dump_samples))));
}

double pilot_share_db(unsigned signal) { return signal == kSignalE1 ? 3.01 : 1.25; }

mls::LoopSettings mix_loop(double l1c_dump, double e1_dump) {
  mls::LoopSettings loop = track_settings();
  const mls::LoopProfile base = loop.profiles[0];
  loop.profiles[kProfileL1c] = scaled_profile(base, l1c_dump);
  loop.profiles[kProfileL2c] = mls::LoopProfile{283400, 37800, 0, 100000, 20000, 20, 3579139, false};
  loop.profiles[kProfileE1] = scaled_profile(base, e1_dump);
  loop.cn0_offset = cn0_offset(l1c_dump);
  loop.cn0_offset_e1 = cn0_offset(e1_dump);
  return loop;
}

// SCENE OF SATELLITES
// A case folder holds one folder per satellite, satK, each with the samples of its band.
struct Scene {
  std::map<unsigned, mls::Scenario> satellites;
  const mls::Scenario* band[2] = {nullptr, nullptr};
  uint64_t gap_end[2] = {0, 0};
};

std::string satellite_folder(const std::string& scene, unsigned satellite) {
  return case_folder(scene) + "/sat" + std::to_string(satellite);
}

// Bits of one line of a satellite's codes.txt.
std::vector<uint8_t> code_line(const std::string& folder, const std::string& name) {
  std::ifstream file(folder + "/codes.txt");
  std::string line;
  while (std::getline(file, line)) {
    std::istringstream fields(line);
    std::string key;
    std::string bits;
    fields >> key >> bits;
    if (key != name) continue;
    std::vector<uint8_t> values;
    for (char c : bits) values.push_back(c == '1');
    return values;
  }
  return {};
}

struct MixChannel {
  unsigned satellite = 0;
  unsigned dump_chips = 0;  // 0 keeps one code period
  unsigned code_len = 0;    // 0 keeps the satellite's
  bool no_dump = false;     // DUMP_CHIPS of 0
  bool start = true;
  double offset_chips = 0;
  double offset_cycles = 0;
  bool auto_handover = false;
  unsigned paired = 0;
  int corrupt_ahead = -1;  // words ahead of the prompt at the code load, for a parity error
};

struct MixRun;

struct MixPlan {
  std::string scene;
  std::vector<MixChannel> channels;
  mls::LoopSettings loop = mix_loop(4092, 4092);
  int32_t loss_pli = 16384;
  mls::ReacqSettings reacq;
  uint64_t length = 40000;  // samples after the first start
  uint32_t snap_period = 4092;
  uint32_t snap_lead = 1500;  // samples from the last start to the first snapshot
  uint32_t poll_samples = 2000;
  bool starts_in_one_dump = false;  // every start applies in one integration of satellite 0
  // Called after the starts to place commits, register writes and the first snapshot
  std::function<void(Harness&, const MixPlan&, MixRun&)> schedule;
  // Called after each scheduled access with its sample
  std::function<void(Harness&, uint64_t)> after_access;
  // Shadow set stamped in the sample of a dump of one channel
  bool commit = false;
  unsigned commit_channel = 0;
  unsigned commit_dump = 0;
  mls::ChannelConfig commit_config;
};

// Shadow set of one channel stamped in a chosen sample
struct MixCommit {
  unsigned channel = 0;
  uint64_t stamp = 0;
  mls::ChannelConfig config;
  int profile = -1;       // -1 keeps the profile of the signal
  bool write_set = true;  // false writes COMMIT alone, over a set already written
  int frame_cycle = -1;   // start edge in the frame of the stamp, -1 for the harness's default
  uint64_t edge = 0;      // start edge taken
};

// Start or stop command of one channel stamped in a chosen sample
struct MixCommand {
  unsigned channel = 0;
  uint64_t stamp = 0;
  bool start = false;
  mls::TrackStart state;  // start registers, the truth at the apply sample
  int frame_cycle = -1;
  uint64_t edge = 0;
};

// Loop register written in a chosen sample, with the settings the model takes from then on
struct MixWrite {
  uint64_t time = 0;
  uint16_t address = 0;
  uint32_t data = 0;
  mls::LoopSettings settings;
  bool loop = true;      // the settings go to the model from this sample
  bool refused = false;  // the write must answer SLVERR and leave the register at kept
  uint32_t kept = 0;
};

struct MixRun {
  EpisodeRun run;
  Scene scene;
  std::vector<mls::ChannelConfig> configs;
  std::vector<mls::TrackStart> starts;
  std::vector<std::vector<uint64_t>> reloads;  // reload reports of each channel
  std::vector<int> corrupted;                   // word with a parity error, or -1
  uint64_t commit_stamp = 0;
  // Placed by the plan's schedule after the starts
  std::vector<MixCommit> commits;
  std::vector<MixWrite> writes;
  std::vector<MixCommand> commands;
  uint64_t snap_at = 0;  // first snapshot, 0 for the plan's lead
};

uint64_t image_base(unsigned channel) { return kImageBase + 0x10000ull * channel; }

mls::ChannelConfig mix_config(const MixPlan& plan, const Scene& scene, unsigned channel) {
  const MixChannel& entry = plan.channels[channel];
  mls::ChannelConfig config = scene.satellites.at(entry.satellite).config;
  if (entry.dump_chips != 0) config.dump_chips = entry.dump_chips;
  if (entry.code_len != 0) config.code_len = entry.code_len;
  if (entry.no_dump) config.dump_chips = 0;
  config.auto_handover = entry.auto_handover;
  config.paired = entry.paired;
  return config;
}

unsigned profile_of(unsigned signal) {
  return signal == kSignalE1 ? kProfileE1 : (signal == kSignalL2c ? kProfileL2c : kProfileL1c);
}

uint32_t cfg_word(const mls::ChannelConfig& config, int profile = -1) {
  const unsigned chosen = profile < 0 ? profile_of(config.signal) : static_cast<unsigned>(profile);
  return (config.signal & 1u) | config.band << 1 | config.arm_s1 << 2 | config.arm_s2 << 6 | chosen << 11 |
         uint32_t{config.auto_handover} << 13 | config.paired << 14 | (config.signal >> 1) << 19;
}

// Start state of a satellite at sample A, moved by offsets in chips and cycles.
mls::TrackStart truth_start(const mls::Scenario& scenario, uint64_t gap_end, uint64_t apply, double offset_chips,
                            double offset_cycles) {
  const double elapsed = static_cast<double>(apply) - static_cast<double>(gap_end);
  const bool l2c = scenario.config.signal == kSignalL2c;
  const double period = (l2c ? 2.0 : 1.0) * scenario.config.code_len;
  const double first = scenario.value("chip_at_sample0");
  const double chips = first + scenario.value("code_rate") * elapsed + offset_chips;
  const double cycles = scenario.value("doppler_cycles_per_sample") * elapsed + offset_cycles;
  mls::TrackStart start;
  start.chip = static_cast<uint32_t>(std::fmod(std::floor(chips), period));
  start.epoch = static_cast<uint32_t>(std::floor(chips / period)) & 0xFFFFu;
  start.code_frac = static_cast<uint32_t>((chips - std::floor(chips)) * 4294967296.0);
  start.carr_frac = static_cast<uint32_t>((cycles - std::floor(cycles)) * 4294967296.0);
  start.code_rate = static_cast<uint32_t>(std::llround(scenario.value("code_rate") * 4294967296.0));
  start.carr_rate = static_cast<uint32_t>(std::llround(scenario.value("doppler_cycles_per_sample") * 4294967296.0));
  if (l2c) {
    const double moved = std::floor(std::floor(chips) / 2) - std::floor(std::floor(first) / 2);
    const double count = std::fmod(scenario.value("cl_count_at_sample0") + moved, scenario.config.cl_len);
    start.cl_count = static_cast<uint32_t>(count < 0 ? count + scenario.config.cl_len : count);
  }
  return start;
}

void load_scene(Scene& scene, const MixPlan& plan) {
  for (const MixChannel& entry : plan.channels) {
    if (scene.satellites.count(entry.satellite) != 0) continue;
    scene.satellites.emplace(entry.satellite, mls::load_scenario(satellite_folder(plan.scene, entry.satellite)));
  }
  for (const auto& [number, scenario] : scene.satellites) scene.band[scenario.config.band] = &scenario;
}

std::unique_ptr<mls::TrackModel> make_model(Harness& h, const MixPlan& plan, const MixRun& mix) {
  auto model = std::make_unique<mls::TrackModel>(h.build, kTmboc, plan.loop);
  for (unsigned c = 0; c < plan.channels.size(); c++) {
    const MixChannel& entry = plan.channels[c];
    model->add_channel(c, mix.configs[c], mix.scene.satellites.at(entry.satellite).code, profile_of(mix.configs[c].signal));
    if (entry.start) model->start(c, mix.run.stamps[c], mix.starts[c]);
    if (mix.corrupted[c] >= 0) model->corrupt_word(c, static_cast<unsigned>(mix.corrupted[c]), true);
  }
  if (plan.snap_period != 0) model->set_snapshots(mix.run.snap_epoch, plan.snap_period);
  return model;
}

// Every channel's records and events up to a sample, without reacquisitions.
void step_model(mls::TrackModel& model, const MixRun& mix, uint64_t first, uint64_t last) {
  const Scene& scene = mix.scene;
  for (uint64_t time = first; time <= last; time++) {
    mls::Sample samples[2];
    for (unsigned b = 0; b < 2; b++) {
      if (scene.band[b] == nullptr) continue;
      samples[b] = StreamSource(*scene.band[b], scene.gap_end[b]).at(time);
    }
    model.step(samples[0], samples[1], time);
  }
}

// DESIGN RUN
MixRun run_mix_design(Harness& h, const MixPlan& plan) {
  MixRun mix;
  Scene& scene = mix.scene;
  load_scene(scene, plan);
  EpisodeRun& run = mix.run;

  // FRONT ENDS
  const uint64_t lead_in = 300 + h.random() % 64;
  uint32_t ctrl = 0;
  for (unsigned b = 0; b < 2; b++) {
    if (scene.band[b] == nullptr) continue;
    const unsigned format = static_cast<unsigned>(scene.band[b]->value("format"));
    h.expect_eq(static_cast<unsigned>(scene.band[b]->value("width")), h.build.sample_width, "scene sample width matches the build");
    for (const auto& [number, scenario] : scene.satellites) {
      if (&scenario == scene.band[b]) h.fe[b].load_file(satellite_folder(plan.scene, number) + "/samples.bin");
    }
    h.fe[b].set_lead_in(lead_in);
    ctrl |= (1u << b) | (format << (2 + b));
  }
  h.lite_write_ok(kCtrl, ctrl);
  h.cycles(22 * (lead_in + 100));
  for (unsigned b = 0; b < 2; b++) {
    if (scene.band[b] == nullptr) continue;
    scene.gap_end[b] = uint64_t{h.lite_read_ok(fe_register(b, 0x14))} << 32 | h.lite_read_ok(fe_register(b, 0x10));
    h.expect(scene.gap_end[b] != 0, "GAP_END reports the first stream sample");
  }
  run.gap_end = scene.gap_end[0] != 0 ? scene.gap_end[0] : scene.gap_end[1];

  // RINGS, LOOP AND VERIFICATION SETTINGS
  Ring events;
  Ring corr;
  Ring meas;
  ring_program(h, events, 2, kEventRingBase, 8);
  ring_program(h, corr, 1, kCorrRingBase, 10);
  ring_program(h, meas, 0, kMeasRingBase, 10);
  const mls::LoopSettings& loop = plan.loop;
  program_loop(h, loop);
  h.lite_write_ok(kLossPli, static_cast<uint32_t>(plan.loss_pli) & 0xFFFFu);
  h.lite_write_ok(kCoastCtrl, loop.coast_window | loop.return_dumps << 16);
  h.lite_write_ok(kPullinLimit, loop.pullin_limit);
  h.lite_write_ok(kReacqCtrl, loop.reacq_timeout | loop.reacq_attempts << 16);
  h.lite_write_ok(kBumpCtrl, loop.bump_limit);
  h.lite_write_ok(kUpdateDelay, loop.update_delay);
  h.lite_write_ok(kCn0OffsetE1, static_cast<uint32_t>(loop.cn0_offset_e1) & 0xFFFFu);
  h.expect_eq(h.lite_read_ok(kCn0OffsetE1), static_cast<uint32_t>(loop.cn0_offset_e1) & 0xFFFFu, "CN0_OFFSET_E1 read back");
  h.lite_write_ok(kReacqDwell, plan.reacq.dwell);
  h.lite_write_ok(kReacqDwellE1, plan.reacq.dwell_e1);
  h.lite_write_ok(kReacqStep, plan.reacq.step);
  h.lite_write_ok(kReacqTask, plan.reacq.m | plan.reacq.n << 4 | plan.reacq.threshold << 8);
  h.expect_eq(h.lite_read_ok(kReacqDwellE1), plan.reacq.dwell_e1, "REACQ_DWELL_E1 read back");

  // CHANNELS AND CODES
  // Each channel loads its code from an image of its own, because a reload repeats the
  // channel's last load.
  for (unsigned c = 0; c < plan.channels.size(); c++) {
    const MixChannel& entry = plan.channels[c];
    const mls::ChannelConfig config = mix_config(plan, scene, c);
    mix.configs.push_back(config);
    mix.corrupted.push_back(-1);
    const uint32_t words[] = {cfg_word(config), config.code_len, config.dump_chips, config.sec_len, config.cm_taps,
                              config.cm_init,   config.cl_taps,  config.cl_init,    config.cl_len};
    for (unsigned k = 0; k < 9; k++) h.lite_write_ok(channel_register(c, static_cast<uint16_t>(4 * k)), words[k]);
    h.lite_write_ok(channel_register(c, kCommit), 1);
    h.expect_eq(h.lite_read_ok(channel_register(c, 0x00)), cfg_word(config), "CFG of channel " + std::to_string(c) + " read back");
    if (config.signal == kSignalL2c) continue;
    write_image(h, image_base(c), scene.satellites.at(entry.satellite).code);
    uint32_t command = c;
    if (entry.corrupt_ahead >= 0) {
      const mls::Scenario& scenario = scene.satellites.at(entry.satellite);
      const double elapsed = static_cast<double>(h.read_time()) - static_cast<double>(scene.gap_end[config.band]);
      const double chip = std::fmod(scenario.value("chip_at_sample0") + scenario.value("code_rate") * elapsed, config.code_len);
      const unsigned words = (config.code_len + 31) / 32;
      mix.corrupted[c] = static_cast<int>((static_cast<unsigned>(chip) / 32 + static_cast<unsigned>(entry.corrupt_ahead)) % words);
      command |= 1u << 8 | static_cast<uint32_t>(mix.corrupted[c]) << 16;
      std::printf("word %d of channel %u corrupted\n", mix.corrupted[c], c);
    }
    const uint32_t status = start_load(h, image_base(c), primary_words(h), command);
    h.expect_eq(status & 0x1Fu, 0x2u, "LOAD_STATUS done without error");
    const auto record = ring_wait_event(h, events, kEventLoadDone, h.now() + 200000);
    h.expect_eq((record[0] >> 8) & 0xFF, c, "EV_LOAD_DONE channel");
  }

  // STARTS
  FrameClock clock;
  calibrate(h, clock);
  const uint32_t delay = h.lite_read_ok(kUpdateDelay);
  if (plan.starts_in_one_dump) {
    const mls::Scenario& scenario = scene.satellites.at(0);
    const double length = scenario.config.dump_chips;
    auto chips_into_dump = [&]() {
      const double elapsed = static_cast<double>(h.read_time() + 12 + delay) - static_cast<double>(scene.gap_end[0]);
      return std::fmod(scenario.value("chip_at_sample0") + scenario.value("code_rate") * elapsed, length);
    };
    while (chips_into_dump() < 4.0 || chips_into_dump() > 12.0) h.cycles(22 * 8);
  }
  mix.starts.resize(plan.channels.size());
  run.stamps.resize(plan.channels.size());
  for (unsigned c = 0; c < plan.channels.size(); c++) {
    const MixChannel& entry = plan.channels[c];
    if (!entry.start) continue;
    const mls::Scenario& scenario = scene.satellites.at(entry.satellite);
    const uint64_t gap_end = scene.gap_end[scenario.config.band];
    for (unsigned attempt = 0;; attempt++) {
      h.expect(attempt < 8, "start command placed inside its sample");
      const uint64_t stamp = h.read_time() + 12;
      mix.starts[c] = truth_start(scenario, gap_end, stamp + delay, entry.offset_chips, entry.offset_cycles);
      const mls::TrackStart& start = mix.starts[c];
      const uint32_t words[] = {start.carr_rate, start.code_rate, start.chip, start.code_frac, start.epoch, start.carr_frac};
      for (unsigned k = 0; k < 6; k++) {
        h.lite_write_ok(channel_register(c, static_cast<uint16_t>(kStartCarrRate + 4 * k)), words[k]);
      }
      if (scenario.config.signal == kSignalL2c) h.lite_write_ok(channel_register(c, kStartCl), start.cl_count);
      run.stamps[c] = stamp;
      if (write_in_sample(h, clock, stamp, channel_register(c, kChannelCmd), 2)) break;
    }
    std::printf("channel %u (%s, satellite %u) started at stamp %llu: chip %u epoch %u\n", c,
                name_of(scenario.config.signal).c_str(), entry.satellite, static_cast<unsigned long long>(run.stamps[c]),
                mix.starts[c].chip, mix.starts[c].epoch);
  }
  uint64_t first_stamp = 0;
  for (unsigned c = 0; c < plan.channels.size(); c++) {
    if (plan.channels[c].start && (first_stamp == 0 || run.stamps[c] < first_stamp)) first_stamp = run.stamps[c];
  }
  for (unsigned c = 0; c < plan.channels.size(); c++) {
    if (!plan.channels[c].start) run.stamps[c] = first_stamp;
  }

  if (plan.schedule) plan.schedule(h, plan, mix);

  // SNAPSHOTS
  if (plan.snap_period != 0) {
    if (mix.snap_at != 0) {
      h.expect(mix.snap_at > h.read_time() + 20, "the first snapshot lies ahead of its set-up");
      run.snap_epoch = mix.snap_at;
    } else {
      run.snap_epoch = h.read_time() + plan.snap_lead;
    }
    h.lite_write_ok(kSnapEpochLo, static_cast<uint32_t>(run.snap_epoch));
    h.lite_write_ok(kSnapEpochHi, static_cast<uint32_t>(run.snap_epoch >> 32));
    h.lite_write_ok(kSnapPeriod, plan.snap_period);
    h.lite_write_ok(kSnapCtrl, 1);
  }

  // COMMIT IN THE SAMPLE OF A DUMP
  if (plan.commit) {
    std::unique_ptr<mls::TrackModel> preview = make_model(h, plan, mix);
    std::vector<uint64_t> dumps;
    uint64_t time = first_stamp;
    while (dumps.size() <= plan.commit_dump) {
      step_model(*preview, mix, time, time + 999);
      time += 1000;
      dumps.clear();
      for (const auto& record : preview->corr_records) {
        if (((record[0] >> 8) & 0xFFu) == plan.commit_channel) dumps.push_back(record[1]);
      }
    }
    mix.commit_stamp = dumps[plan.commit_dump];
    std::printf("commit stamped at the dump of sample %llu\n", static_cast<unsigned long long>(mix.commit_stamp));
    h.expect(h.read_time() + 200 < mix.commit_stamp, "the commit lies ahead of the set-up");
    h.cycles(22 * (mix.commit_stamp - 60 - h.read_time()));
    const mls::ChannelConfig& config = plan.commit_config;
    const uint32_t words[] = {cfg_word(config), config.code_len, config.dump_chips};
    for (unsigned k = 0; k < 3; k++) {
      h.lite_write_ok(channel_register(plan.commit_channel, static_cast<uint16_t>(4 * k)), words[k]);
    }
    h.expect(write_in_sample(h, clock, mix.commit_stamp, channel_register(plan.commit_channel, kCommit), 1),
             "COMMIT placed inside the dump sample");
    h.expect_eq(h.lite_read_ok(channel_register(plan.commit_channel, kCommit)), 1, "COMMIT reads 1 until the set applies");
  }

  // SCHEDULED COMMITS, WRITES AND COMMANDS
  // An access may follow the last one by a few samples, and its register words are then
  // written right after that one. An access with a frame cycle starts at that cycle of its
  // sample. A second such access in the same sample is sent as soon as the first returns, so
  // it writes no register words and after_access runs only after it.
  std::vector<std::tuple<uint64_t, int, size_t>> actions;
  const size_t commands_from = mix.commits.size() + mix.writes.size();
  for (size_t k = 0; k < mix.commits.size(); k++) actions.emplace_back(mix.commits[k].stamp, mix.commits[k].frame_cycle, k);
  for (size_t k = 0; k < mix.writes.size(); k++) actions.emplace_back(mix.writes[k].time, -1, mix.commits.size() + k);
  for (size_t k = 0; k < mix.commands.size(); k++) {
    actions.emplace_back(mix.commands[k].stamp, mix.commands[k].frame_cycle, commands_from + k);
  }
  std::sort(actions.begin(), actions.end());
  for (size_t a = 0; a < actions.size(); a++) {
    const auto& [time, cycle, index] = actions[a];
    const bool follows = a > 0 && cycle >= 0 && std::get<0>(actions[a - 1]) == time;
    const bool followed = a + 1 < actions.size() && std::get<0>(actions[a + 1]) == time;
    if (a > 0 && !follows && plan.after_access) plan.after_access(h, std::get<0>(actions[a - 1]));
    if (!follows) {
      h.expect(h.read_time() + 4 < time, "a scheduled access lies ahead of the last one");
      if (h.read_time() + 60 < time) h.cycles(22 * (time - 60 - h.read_time()));
    }
    auto place = [&, time = time, cycle = cycle](uint16_t address, uint32_t data, const std::string& what) {
      if (cycle < 0) {
        h.expect(write_in_sample(h, clock, time, address, data), what + " placed in its sample");
        return h.last_start_edge();
      }
      const uint64_t edge = h.frame_zero() + 22 * time + static_cast<uint64_t>(cycle);
      const uint64_t stamp = h.write_at_edge(edge, address, data, followed);
      std::printf("%s written at sample %llu, frame cycle %u\n", what.c_str(), static_cast<unsigned long long>(stamp),
                  static_cast<unsigned>(h.last_start_edge() - h.frame_zero() - 22 * stamp));
      h.expect(stamp == time && h.last_start_edge() == edge,
               what + " placed at frame cycle " + std::to_string(cycle) + " of sample " + std::to_string(time));
      return edge;
    };
    if (index < mix.commits.size()) {
      MixCommit& commit = mix.commits[index];
      h.expect(!follows || !commit.write_set, "a COMMIT that follows another access in its sample writes no set");
      const uint32_t words[] = {cfg_word(commit.config, commit.profile), commit.config.code_len, commit.config.dump_chips};
      for (unsigned k = 0; commit.write_set && k < 3; k++) {
        h.lite_write_ok(channel_register(commit.channel, static_cast<uint16_t>(4 * k)), words[k]);
      }
      commit.edge = place(channel_register(commit.channel, kCommit), 1, "COMMIT of channel " + std::to_string(commit.channel));
      continue;
    }
    if (index >= commands_from) {
      MixCommand& command = mix.commands[index - commands_from];
      h.expect(!follows || !command.start, "a CMD that follows another access in its sample is a stop");
      if (command.start) {
        const mls::TrackStart& start = command.state;
        const uint32_t words[] = {start.carr_rate, start.code_rate, start.chip, start.code_frac, start.epoch, start.carr_frac};
        for (unsigned k = 0; k < 6; k++) {
          h.lite_write_ok(channel_register(command.channel, static_cast<uint16_t>(kStartCarrRate + 4 * k)), words[k]);
        }
        if (mix.configs[command.channel].signal == kSignalL2c) {
          h.lite_write_ok(channel_register(command.channel, kStartCl), start.cl_count);
        }
      }
      command.edge = place(channel_register(command.channel, kChannelCmd), command.start ? 2 : 1,
                           std::string(command.start ? "start" : "stop") + " of channel " + std::to_string(command.channel));
      continue;
    }
    const MixWrite& write = mix.writes[index - mix.commits.size()];
    if (write.refused) {
      h.cycles(22 * (time - h.read_time()));
      h.expect_eq(h.lite_write(write.address, write.data), 2, "write to " + hex(write.address) + " answers SLVERR");
      h.expect_eq(h.lite_read_ok(write.address), write.kept, "a refused write leaves " + hex(write.address));
      continue;
    }
    h.expect(write_in_sample(h, clock, time, write.address, write.data), "register write placed in its sample");
  }

  if (!actions.empty() && plan.after_access) plan.after_access(h, std::get<0>(actions.back()));

  // RUN AND COLLECT
  uint64_t stream_end = 0;
  for (unsigned b = 0; b < 2; b++) {
    if (scene.band[b] != nullptr) stream_end = std::max(stream_end, scene.gap_end[b] + scene.band[b]->samples.size());
  }
  const uint64_t end_time = std::min<uint64_t>(stream_end - 100, first_stamp + plan.length);
  while (h.read_time() < end_time) {
    h.cycles(22 * uint64_t{plan.poll_samples});
    for (auto& record : ring_drain(h, corr)) run.corr.push_back(record);
    for (auto& record : ring_drain(h, events)) run.events.push_back(record);
    for (auto& record : ring_drain(h, meas)) run.meas.push_back(record);
  }
  // A burst of 32 records takes about 200 samples to leave, so the last drain waits longer than
  // the 50 samples that the comparison leaves out.
  h.cycles(22 * 100);
  run.last_time = h.read_time();
  h.cycles(22 * 300);
  for (auto& record : ring_drain(h, corr)) run.corr.push_back(record);
  for (auto& record : ring_drain(h, events)) run.events.push_back(record);
  for (auto& record : ring_drain(h, meas)) run.meas.push_back(record);
  h.expect_eq(h.lite_read_ok(ring_register(1, kRingDrops)), 0, "no correlator record dropped");
  h.expect_eq(h.lite_read_ok(ring_register(0, kRingDrops)), 0, "no measurement record dropped");
  if (plan.commit) {
    h.expect_eq(h.lite_read_ok(channel_register(plan.commit_channel, kCommit)), 0, "COMMIT reads 0 after the set applied");
  }
  for (unsigned c = 0; c < plan.channels.size(); c++) {
    mix.reloads.push_back(mix.corrupted[c] >= 0
                              ? reload_reports(h, image_base(c), primary_words(h), run.stamps[c])
                              : std::vector<uint64_t>{});
  }
  return mix;
}

// MODEL OF THE RUN
// Each reacquisition request takes the first dwell sample of the channel's next EV_REACQ_DONE.
EpisodeModel run_mix_model(Harness& h, const MixPlan& plan, const MixRun& mix) {
  EpisodeModel model;
  model.track = make_model(h, plan, mix);
  mls::TrackModel& track = *model.track;
  const unsigned channels = static_cast<unsigned>(plan.channels.size());
  const Scene& scene = mix.scene;
  const EpisodeRun& run = mix.run;
  if (plan.commit) track.commit(plan.commit_channel, mix.commit_stamp, plan.commit_config);
  for (const MixCommit& commit : mix.commits) {
    if (commit.profile < 0) {
      track.commit(commit.channel, commit.stamp, commit.config);
    } else {
      track.commit(commit.channel, commit.stamp, commit.config, static_cast<unsigned>(commit.profile));
    }
  }
  std::multimap<uint64_t, const MixCommand*> commands;
  for (const MixCommand& command : mix.commands) commands.emplace(command.stamp, &command);
  std::multimap<uint64_t, mls::LoopSettings> changes;
  for (const MixWrite& write : mix.writes) {
    if (write.loop) changes.emplace(write.time, write.settings);
  }
  std::vector<std::vector<uint64_t>> done(channels);
  for (const auto& record : run.events) {
    if (event_code(record) == kEventReacqDone) done.at(record_channel(record)).push_back(record[1]);
  }
  std::vector<unsigned> served(channels, 0);
  std::vector<size_t> reported(channels, 0);
  std::multimap<uint64_t, std::pair<unsigned, mls::ReacqOutcome>> loads;
  size_t requests = 0;
  mls::ReacqSettings reacq = plan.reacq;
  reacq.update_delay = plan.loop.update_delay;
  uint64_t first = run.last_time;
  for (unsigned c = 0; c < channels; c++) first = std::min(first, run.stamps[c]);
  for (uint64_t time = first; time <= run.last_time; time++) {
    for (auto entry = loads.find(time); entry != loads.end() && entry->first == time; ++entry) {
      track.load(entry->second.first, entry->second.second.apply, entry->second.second.load, mls::LoadKind::kReacq);
    }
    for (unsigned c = 0; c < channels; c++) {
      for (; reported[c] < mix.reloads[c].size() && mix.reloads[c][reported[c]] + 1 == time; reported[c]++) {
        track.reload_done(c, mix.reloads[c][reported[c]]);
      }
    }
    for (auto entry = changes.find(time); entry != changes.end() && entry->first == time; ++entry) {
      track.set_settings(entry->second);
    }
    for (auto entry = commands.find(time); entry != commands.end() && entry->first == time; ++entry) {
      const MixCommand& command = *entry->second;
      if (command.start) {
        track.start(command.channel, command.stamp, command.state);
      } else {
        track.stop(command.channel, command.stamp);
      }
    }
    step_model(track, mix, time, time);
    for (; requests < track.request_log.size(); requests++) {
      const mls::ReacqRequest& request = track.request_log[requests];
      unsigned& index = served.at(request.channel);
      if (index >= done[request.channel].size()) continue;
      const uint64_t first_dwell = done[request.channel][index++];
      const unsigned satellite = plan.channels[request.channel].satellite;
      const mls::Scenario& scenario = scene.satellites.at(satellite);
      const StreamSource source(*scene.band[scenario.config.band], scene.gap_end[scenario.config.band]);
      const mls::ReacqOutcome outcome =
          mls::run_reacq(request, reacq, mix.configs[request.channel], scenario.code, kTmboc, first_dwell, source);
      std::printf("model: request of channel %u at %llu, first dwell %llu, %s\n", request.channel,
                  static_cast<unsigned long long>(request.sample), static_cast<unsigned long long>(first_dwell),
                  outcome.found ? "found" : "not found");
      model.reacq_events.push_back(outcome.event);
      if (outcome.found) {
        loads.emplace(outcome.end + 2, std::make_pair(request.channel, outcome));
        model.loads.push_back(ReacqLoad{request.channel, outcome});
      }
    }
  }
  return model;
}

// States of every channel against the model, then the records and events.
void compare_mix(Harness& h, const MixPlan& plan, const MixRun& mix, const EpisodeModel& model) {
  for (unsigned c = 0; c < plan.channels.size(); c++) {
    std::string seen;
    std::string expected;
    for (const auto& record : mix.run.corr) {
      if (record_channel(record) == c) seen += " " + std::to_string(record[1]) + ":" + std::to_string(record_state(record));
    }
    for (const auto& record : model.track->corr_records) {
      if (((record[0] >> 8) & 0xFFu) == c && record[1] + 50 < mix.run.last_time) {
        expected += " " + std::to_string(record[1]) + ":" + std::to_string((record[0] >> 16) & 7u);
      }
    }
    std::printf("channel %u dumps seen:%s\n          expected:%s\n", c, seen.substr(0, 600).c_str(),
                expected.substr(0, 600).c_str());
  }
  // Records and events of the last 50 samples are left out on both sides, as the model's are
  EpisodeRun run = mix.run;
  auto late = [&](const std::vector<uint64_t>& record) { return record[1] + 50 >= run.last_time; };
  run.events.erase(std::remove_if(run.events.begin(), run.events.end(), late), run.events.end());
  run.corr.erase(std::remove_if(run.corr.begin(), run.corr.end(), late), run.corr.end());
  run.meas.erase(std::remove_if(run.meas.begin(), run.meas.end(),
                                [&](const std::vector<uint64_t>& record) { return record[1] > run.last_time; }),
                 run.meas.end());
  compare_episode(h, run, model, static_cast<unsigned>(plan.channels.size()));
  for (unsigned c = 0; c < plan.channels.size(); c++) {
    h.expect_eq(h.lite_read_ok(channel_register(c, kChannelState)), model.track->state(c),
                "channel " + std::to_string(c) + " state equal to the model's");
  }
}

// Mean of the reported C/N0 of a channel over its TRACK dumps after the first full window.
double mean_cn0(const std::vector<std::vector<uint64_t>>& corr, unsigned channel, unsigned skip) {
  double sum = 0;
  unsigned count = 0;
  unsigned seen = 0;
  for (const auto& record : corr) {
    if (record_channel(record) != channel || record_state(record) != kStateTrack) continue;
    if (seen++ < skip) continue;
    sum += static_cast<double>((record[9] >> 32) & 0xFFFFu) / 256.0;
    count++;
  }
  return count == 0 ? 0.0 : sum / count;
}

// E1 TRACKING BESIDE L1C AND L2C
// Satellite 0 is E1, 1 is L1C and 2 is L2C. Every lane holds E1 channels, and L1C and L2C
// channels fill the other slots. On builds that hold 4,092 chips the E1 code is 4,092 chips at
// 16 samples per chip, and the E1 and L1C dumps are 528 and 992 samples, so that their C/N0
// comes from dumps of two lengths through the offset of each signal.
void test_e1_track(Harness& h) {
  const bool long_code = h.build.code_chips >= 4092;
  MixPlan plan;
  plan.scene = long_code ? "e1_track_l10k" : "e1_track_mix";
  const unsigned e1_dump = long_code ? 33 : 0;
  const unsigned l1c_dump = long_code ? 62 : 0;
  plan.loop = mix_loop(long_code ? 62 * 16 : 4092, long_code ? 33 * 16 : 4092);
  plan.loop.cn0_window = long_code ? 3 : 2;
  plan.length = long_code ? 36000 : 34000;
  plan.snap_period = 4092;
  const unsigned half = h.build.channels / 2;
  const unsigned pattern[] = {0, 1, 0, 2};
  for (unsigned c = 0; c < h.build.channels; c++) {
    MixChannel entry;
    const unsigned slot = c % half;
    entry.satellite = c / half == 0 ? pattern[slot % 4] : pattern[(slot + 2) % 4];
    if (half == 2) entry.satellite = c == 1 ? 1 : (c == 3 ? 2 : 0);
    entry.dump_chips = entry.satellite == 0 ? e1_dump : (entry.satellite == 1 ? l1c_dump : 0);
    plan.channels.push_back(entry);
  }
  const MixRun mix = run_mix_design(h, plan);
  const EpisodeModel model = run_mix_model(h, plan, mix);
  compare_mix(h, plan, mix, model);

  // EVERY CHANNEL IN TRACK
  unsigned lanes_with_e1 = 0;
  for (unsigned lane = 0; lane < 2; lane++) {
    bool e1 = false;
    for (unsigned c = lane * half; c < (lane + 1) * half; c++) e1 = e1 || mix.configs[c].signal == kSignalE1;
    lanes_with_e1 += e1;
  }
  h.expect_eq(lanes_with_e1, 2, "E1 channels on both lanes");
  for (unsigned c = 0; c < plan.channels.size(); c++) {
    h.expect_eq(model.track->state(c), kStateTrack, "channel " + std::to_string(c) + " in TRACK in the model");
  }
  unsigned valid = 0;
  for (const auto& record : mix.run.meas) valid += record_valid(record) && mix.configs[record_channel(record)].signal == kSignalE1;
  h.expect(valid > 0, "valid E1 measurements");

  // C/N0 OF L1C AND E1 AT ONE SIGNAL LEVEL
  // Windows of 8 dumps over most of a run are needed for a mean within a dB or two, so the
  // builds with 1,023-chip codes only compare the C/N0 fields with the model. Each reading is
  // the pilot's, and the pilot's share of the power is added back to compare the signals.
  if (!long_code) return;
  const double level = mix.scene.satellites.at(0).value("cn0_dbhz");
  h.expect(mix.scene.satellites.at(1).value("cn0_dbhz") == level, "E1 and L1C satellites at one level");
  double e1_sum = 0;
  double l1c_sum = 0;
  unsigned e1_count = 0;
  unsigned l1c_count = 0;
  for (unsigned c = 0; c < plan.channels.size(); c++) {
    const unsigned signal = mix.configs[c].signal;
    if (signal == kSignalL2c) continue;
    const double pilot = mean_cn0(mix.run.corr, c, 1u << plan.loop.cn0_window);
    const double whole = pilot + pilot_share_db(signal);
    std::printf("channel %u (%s): mean pilot C/N0 %.2f dB-Hz in TRACK, %.2f dB-Hz for the signal at %.1f dB-Hz\n", c,
                name_of(signal).c_str(), pilot, whole, level);
    h.expect(pilot > 0 && std::fabs(whole - level) < 3.0, "channel " + std::to_string(c) + " C/N0 within 3 dB of the signal's");
    (signal == kSignalE1 ? e1_sum : l1c_sum) += whole;
    (signal == kSignalE1 ? e1_count : l1c_count)++;
  }
  const double e1_mean = e1_count != 0 ? e1_sum / e1_count : 0.0;
  const double l1c_mean = l1c_count != 0 ? l1c_sum / l1c_count : 0.0;
  std::printf("C/N0 %.2f dB-Hz on E1 and %.2f dB-Hz on L1C (offsets %d and %d)\n", e1_mean, l1c_mean, plan.loop.cn0_offset_e1,
              plan.loop.cn0_offset);
  h.expect(e1_count > 0 && l1c_count > 0 && std::fabs(e1_mean - l1c_mean) < 2.0, "E1 and L1C report one C/N0 within 2 dB");
}

// SECONDARY SYNC AT BOTH POLARITIES
// Channels 2 and 3 start half a cycle from the carrier, so their Costas loops lock at the
// inverted polarity. After the sync every channel reports the true carrier phase, and the data
// arm gives every E1B symbol its true sign.
void test_e1_sync(Harness& h) {
  MixPlan plan;
  plan.scene = "e1_track_sync";
  plan.loop = mix_loop(4092, 2044);
  plan.length = 96000;
  plan.snap_period = 2044 * 3;
  for (unsigned c = 0; c < 4; c++) {
    MixChannel entry;
    entry.offset_cycles = c >= 2 ? 0.5 : 0.0;
    plan.channels.push_back(entry);
  }
  const MixRun mix = run_mix_design(h, plan);
  const EpisodeModel model = run_mix_model(h, plan, mix);
  compare_mix(h, plan, mix, model);
  const mls::Scenario& scenario = mix.scene.satellites.at(0);
  const uint64_t gap_end = mix.scene.gap_end[0];

  // SYNC EVENTS AND POLARITY
  std::vector<uint64_t> sync_at(4, 0);
  for (const auto& record : mix.run.events) {
    if (event_code(record) != kEventSync) continue;
    const unsigned c = record_channel(record);
    std::printf("channel %u syncs at %llu, offset %llu, polarity %llu\n", c, static_cast<unsigned long long>(record[1]),
                static_cast<unsigned long long>(record[2] & 0xFFFFFFFFu), static_cast<unsigned long long>(record[2] >> 32));
    h.expect_eq(sync_at[c], 0, "one EV_SYNC per channel");
    h.expect_eq(record[2] >> 32, c >= 2 ? 1u : 0u, "channel " + std::to_string(c) + " syncs at its lock polarity");
    sync_at[c] = record[1];
  }
  for (unsigned c = 0; c < 4; c++) h.expect(sync_at[c] != 0, "channel " + std::to_string(c) + " syncs");

  // CARRIER PHASE MODULO ONE CYCLE
  const double doppler = scenario.value("doppler_cycles_per_sample");
  unsigned before = 0;
  unsigned after = 0;
  unsigned off = 0;
  for (const auto& record : mix.run.meas) {
    if (!record_valid(record)) continue;
    const unsigned c = record_channel(record);
    const bool synced = (record[0] >> 26) & 1u;
    const double reported = static_cast<double>(static_cast<int32_t>(static_cast<uint32_t>(record[3] >> 16))) +
                            static_cast<double>(record[3] & 0xFFFFu) / 65536.0;
    double difference = std::fmod(reported - doppler * (static_cast<double>(record[1]) - static_cast<double>(gap_end)), 1.0);
    if (difference >= 0.5) difference -= 1.0;
    if (difference < -0.5) difference += 1.0;
    const bool half_off = !synced && c >= 2;
    const bool near = half_off ? std::fabs(difference) > 0.35 : std::fabs(difference) < 0.15;
    off += !near;
    (synced ? after : before)++;
    if (!near) {
      std::printf("channel %u at %llu: carrier %.4f cycles from the signal's, synced %d\n", c,
                  static_cast<unsigned long long>(record[1]), difference, synced);
    }
  }
  std::printf("valid measurements: %u before the sync, %u after it, %u off the expected phase\n", before, after, off);
  h.expect(before > 0 && after >= 4, "valid measurements on both sides of the sync");
  h.expect_eq(off, 0, "true carrier phase after the sync at both polarities");

  // E1B SYMBOLS
  const std::vector<uint8_t> symbols = code_line(satellite_folder(plan.scene, 0), "data_bits");
  h.expect(!symbols.empty(), "scene lists its E1B symbols");
  const double period = scenario.config.code_len;
  unsigned checked = 0;
  unsigned wrong = 0;
  for (const auto& record : mix.run.corr) {
    const unsigned c = record_channel(record);
    if (sync_at[c] == 0 || record[1] <= sync_at[c] + plan.loop.update_delay + 2044 || symbols.empty()) continue;
    const double middle = static_cast<double>(record[1]) - 1022.0 - static_cast<double>(gap_end);
    const double chips = scenario.value("chip_at_sample0") + scenario.value("code_rate") * middle;
    const uint64_t epoch = static_cast<uint64_t>(std::floor(chips / period)) + static_cast<uint64_t>(scenario.value("epoch_at_sample0"));
    const int expected = symbols[epoch % symbols.size()] ? -1 : 1;
    const int seen = low_word(record[7]) < 0 ? -1 : 1;
    checked++;
    if (seen != expected) {
      wrong++;
      std::printf("channel %u dump %llu: E1B symbol of epoch %llu is %+d, data arm I %d\n", c,
                  static_cast<unsigned long long>(record[1]), static_cast<unsigned long long>(epoch), expected,
                  low_word(record[7]));
    }
  }
  std::printf("E1B symbols: %u checked after the sync, %u with the wrong sign\n", checked, wrong);
  h.expect(checked >= 16, "E1B symbols checked on every channel");
  h.expect_eq(wrong, 0, "E1B symbol signs equal to the signal's");
}

// PARITY ERROR IN MID-TRACK
// A word about 1,300 samples ahead of the start holds a parity error, and its reload succeeds.
// The channel loads its code last and locks on its second 73-chip dump, so the word is read in
// TRACK. Flagged dumps are compared with their accumulators masked, and the measurements on both
// sides of the reload stay continuous and on the signal.
void test_e1_parity(Harness& h) {
  MixPlan plan;
  plan.scene = "e1_track_sync";
  plan.loop = mix_loop(4092, 292);
  plan.loop.lock_dumps = 1;
  plan.length = 12000;
  plan.snap_period = 256;
  plan.snap_lead = 300;
  MixChannel entry;
  entry.dump_chips = 73;
  plan.channels.push_back(entry);
  entry.corrupt_ahead = 4;
  plan.channels.push_back(entry);
  const unsigned parity_channel = 1;

  MixRun mix = run_mix_design(h, plan);
  EpisodeModel model = run_mix_model(h, plan, mix);
  const mls::Scenario& scenario = mix.scene.satellites.at(0);
  h.expect_eq(mix.reloads[parity_channel].size(), 1, "one reload after the read");
  unsigned flagged = 0;
  for (size_t k = 0; k < mix.run.corr.size() && k < model.track->corr_records.size(); k++) {
    const bool code_fault = ((mix.run.corr[k][0] >> 25) & 1u) || ((mix.run.corr[k][0] >> 28) & 1u);
    if (!code_fault) continue;
    flagged++;
    for (unsigned beat = 2; beat < 10; beat++) mix.run.corr[k][beat] = model.track->corr_records[k][beat] = 0;
  }
  compare_parity(h, mix.run.events, model.track->events);
  auto& events = model.track->events;
  events.erase(std::remove_if(events.begin(), events.end(),
                              [](const mls::EventRecord& record) { return ((record[0] >> 16) & 0xFFu) == kEventParity; }),
               events.end());
  compare_mix(h, plan, mix, model);
  h.expect(flagged >= 1 && flagged <= 3, "one to three dumps carry a code fault");
  h.expect(events_with(mix.run.events, {kEventReloadFail}).empty(), "no reload fails");

  // CONTINUITY AROUND THE RELOAD
  // The measurements in PULL_IN and TRACK after the first one that follows the start's apply
  // sample carry no discontinuity.
  uint64_t parity_at = 0;
  uint64_t tracked_at = 0;
  for (const auto& record : mix.run.events) {
    if (event_code(record) == kEventParity && parity_at == 0) parity_at = record[1];
    if (event_code(record) == kEventTrack && record_channel(record) == parity_channel && tracked_at == 0) tracked_at = record[1];
  }
  h.expect(parity_at != 0, "EV_PARITY raised");
  h.expect(tracked_at != 0 && tracked_at < parity_at, "the word is read in TRACK");
  const double period = scenario.config.code_len;
  unsigned before = 0;
  unsigned after = 0;
  const uint64_t apply = mix.run.stamps[parity_channel] + plan.loop.update_delay;
  bool first = true;
  for (const auto& record : mix.run.meas) {
    if (record_channel(record) != parity_channel || record[1] < apply) continue;
    if (first) {
      first = false;
      continue;
    }
    if (record[1] > parity_at + 4000 || record_state(record) < kStatePullIn || record_state(record) > kStateTrack) continue;
    (record[1] < parity_at ? before : after)++;
    const double tracked = static_cast<double>((record[2] >> 16) & 0x7FFFu) + static_cast<double>(record[2] & 0xFFFFu) / 65536.0;
    const double elapsed = static_cast<double>(record[1]) - static_cast<double>(mix.scene.gap_end[0]);
    double error = std::fmod(tracked - scenario.value("chip_at_sample0") - scenario.value("code_rate") * elapsed, period);
    if (error >= period / 2) error -= period;
    if (error < -period / 2) error += period;
    h.expect(!((record[0] >> 25) & 1u), "no carrier discontinuity across the reload");
    h.expect(std::fabs(error) < 0.1, "code phase on the signal across the reload");
  }
  std::printf("%u dumps flagged; EV_TRACK at %llu, EV_PARITY at %llu; %u measurements before it and %u after\n",
              flagged, static_cast<unsigned long long>(tracked_at), static_cast<unsigned long long>(parity_at), before, after);
  h.expect(before >= 1 && after >= 4, "measurements on both sides of the reload");
}

// COMMIT IN THE SAMPLE OF AN E1 DUMP
// The new set gives channel 0 a third of the dump and a narrower early arm from the dump after
// the stamp's own.
void test_e1_commit_dump(Harness& h) {
  MixPlan plan;
  plan.scene = "e1_track_mix";
  plan.loop = mix_loop(4092, 4092);
  plan.length = 30000;
  for (unsigned c = 0; c < 2; c++) {
    MixChannel entry;
    entry.satellite = c == 0 ? 0 : 1;
    plan.channels.push_back(entry);
  }
  plan.commit = true;
  plan.commit_channel = 0;
  plan.commit_dump = 3;
  const mls::Scenario scenario = mls::load_scenario(satellite_folder(plan.scene, 0));
  plan.commit_config = scenario.config;
  plan.commit_config.dump_chips = scenario.config.code_len / 3;
  plan.commit_config.arm_s1 = 2;
  const MixRun mix = run_mix_design(h, plan);
  const EpisodeModel model = run_mix_model(h, plan, mix);
  compare_mix(h, plan, mix, model);

  // A set applied at the stamp's own dump gives other records
  MixPlan early = plan;
  MixRun shifted = mix;
  shifted.commit_stamp = mix.commit_stamp - 1;
  const EpisodeModel other = run_mix_model(h, early, shifted);
  bool differs = false;
  for (size_t k = 0; k < mix.run.corr.size() && k < other.track->corr_records.size(); k++) {
    differs = differs || !std::equal(other.track->corr_records[k].begin(), other.track->corr_records[k].end(),
                                     mix.run.corr[k].begin());
  }
  h.expect(differs, "records tell a set applied at the stamp's own dump from one applied at the next");
  unsigned short_dumps = 0;
  for (const auto& record : model.track->corr_records) short_dumps += record[1] > mix.commit_stamp && ((record[0] >> 8) & 0xFFu) == 0;
  h.expect(short_dumps >= 6, "dumps of the new length after the commit");
}

// REACQUISITION OF AN L1C AND AN E1 CHANNEL TOGETHER
// A blockage longer than the coast window sends both into REACQ. Every E1 dwell is one E1 code
// period and starts on an epoch of the channel's estimate, and a gap of the band falls in the
// dwells of the E1 task.
void test_e1_reacq_pair(Harness& h) {
  MixPlan plan;
  plan.scene = "e1_track_reacq";
  plan.loop = mix_loop(4092, 2044);
  plan.loop.lock_pli = 16384;
  plan.loop.prompt_min = 12000;
  plan.loop.loss_dumps = 2;
  plan.loop.coast_window = 3;
  plan.loop.return_dumps = 2;
  plan.loop.pullin_limit = 10;
  plan.loop.reacq_timeout = 10;
  plan.loop.reacq_attempts = 3;
  plan.loop.lock_dumps = 2;
  plan.reacq.dwell = 4092;
  plan.reacq.dwell_e1 = 2044;
  plan.reacq.m = 1;
  plan.reacq.n = 2;
  plan.reacq.threshold = 0x80;
  plan.length = 92000;
  plan.snap_period = 4092;
  for (unsigned c = 0; c < 2; c++) {
    MixChannel entry;
    entry.satellite = c;
    plan.channels.push_back(entry);
  }
  const MixRun mix = run_mix_design(h, plan);
  const EpisodeModel model = run_mix_model(h, plan, mix);
  compare_mix(h, plan, mix, model);

  // BOTH IN REACQ TOGETHER AND BACK IN TRACK
  std::vector<uint64_t> reacq_from(2, 0);
  std::vector<uint64_t> reacq_to(2, 0);
  for (unsigned c = 0; c < 2; c++) {
    std::string states;
    for (const auto& record : mix.run.corr) {
      if (record_channel(record) != c) continue;
      states += static_cast<char>('0' + record_state(record));
      if (record_state(record) == kStateReacq && reacq_from[c] == 0) reacq_from[c] = record[1];
      if (record_state(record) == kStateReacq) reacq_to[c] = record[1];
    }
    std::printf("channel %u (%s) states: %s\n", c, name_of(mix.configs[c].signal).c_str(), states.c_str());
    const size_t reacq = states.find('4');
    h.expect(reacq != std::string::npos && states.find('2', reacq) != std::string::npos,
             "channel " + std::to_string(c) + " goes through REACQ back to TRACK");
  }
  h.expect(reacq_from[0] != 0 && reacq_from[1] != 0 && reacq_from[0] <= reacq_to[1] && reacq_from[1] <= reacq_to[0],
           "the L1C and the E1 channel are in REACQ together");

  // DWELL STARTS AND LENGTHS
  // A found task's load follows its last dwell by the update delay, so the load's apply sample
  // gives the dwell length that the block used.
  unsigned bad_rounds = 0;
  for (const auto& record : events_with(mix.run.events, {kEventReacqDone})) {
    const unsigned c = record_channel(record);
    const mls::ChannelConfig& config = mix.configs[c];
    if (config.signal != kSignalE1) continue;
    bad_rounds += (record[2] >> 8) & 0xFu;
  }
  for (const mls::ReacqRequest& request : model.track->request_log) {
    if (mix.configs[request.channel].signal != kSignalE1) continue;
    for (const auto& record : events_with(mix.run.events, {kEventReacqDone})) {
      if (record_channel(record) != request.channel || record[1] < request.sample) continue;
      mls::PilotStageSetup setup = mls::reacq_setup(request, plan.reacq, mix.configs[request.channel]);
      const uint64_t epoch = mls::period_start(setup, record[1]);
      std::printf("E1 task of channel %u from %llu: first dwell at %llu, the estimate's epoch at %llu\n", request.channel,
                  static_cast<unsigned long long>(request.sample), static_cast<unsigned long long>(record[1]),
                  static_cast<unsigned long long>(epoch));
      h.expect_eq(record[1], epoch, "E1 reacquisition dwells start on an E1 epoch");
      break;
    }
  }
  for (const ReacqLoad& load : model.loads) {
    const uint32_t length = mix.configs[load.channel].signal == kSignalE1 ? plan.reacq.dwell_e1 : plan.reacq.dwell;
    h.expect_eq(load.outcome.apply - load.outcome.fine_start + 1, uint64_t{length} + plan.loop.update_delay,
                "fine dwell of the channel's own length");
  }
  std::printf("E1 reacquisition rounds with a bad sample: %u\n", bad_rounds);
  h.expect(bad_rounds >= 1, "the band's gap falls in an E1 dwell");
}

// REACQUISITION ON NOISE
// Four E1 satellites set for good after TRACK. Every task then runs on noise, one round of three
// dwells of eight cells, and a load is a false detection. With the threshold scaled by 5/2 a
// cell passes with probability exp(-t) for a threshold t, so a task loads with probability
// 1 - (1 - exp(-t))^24 at most, the cells being counted as independent.
void test_e1_reacq_noise(Harness& h) {
  MixPlan plan;
  plan.scene = "e1_track_noise";
  plan.loop = mix_loop(4092, 2044);
  plan.loop.lock_pli = 16384;
  plan.loop.prompt_min = 12000;
  plan.loop.loss_dumps = 2;
  plan.loop.coast_window = 2;
  plan.loop.return_dumps = 2;
  plan.loop.pullin_limit = 6;
  plan.loop.reacq_timeout = 4;
  plan.loop.reacq_attempts = 6;
  plan.loop.lock_dumps = 2;
  plan.reacq.dwell_e1 = 2044;
  plan.reacq.m = 1;
  plan.reacq.n = 1;
  plan.reacq.threshold = 0x50;
  plan.length = 80000;
  plan.snap_period = 0;
  for (unsigned c = 0; c < 4; c++) {
    MixChannel entry;
    entry.satellite = c;
    plan.channels.push_back(entry);
  }
  const MixRun mix = run_mix_design(h, plan);
  const EpisodeModel model = run_mix_model(h, plan, mix);
  compare_mix(h, plan, mix, model);

  const double sets_at = mix.scene.satellites.at(0).value("sets_at");
  unsigned tasks = 0;
  unsigned loads = 0;
  for (const auto& record : events_with(mix.run.events, {kEventReacqDone})) {
    if (static_cast<double>(record[1]) < mix.scene.gap_end[0] + sets_at) continue;
    tasks++;
    loads += (record[0] >> 32) & 1u;
  }
  const double cell = std::exp(-static_cast<double>(plan.reacq.threshold) / 16.0);
  const double rate = 1.0 - std::pow(1.0 - cell, 24.0);
  const double bound = tasks * rate + 3.3 * std::sqrt(tasks * rate * (1.0 - rate)) + 1.0;
  std::printf("noise-only E1 tasks: %u, false loads %u, stated rate %.3f per task, bound %.1f\n", tasks, loads, rate, bound);
  h.expect(tasks >= 16, "enough tasks on noise");
  h.expect(loads <= bound, "false loads within the stated rate");
}

// NO HANDOVER FROM AN E1 CHANNEL
// Channels 2 and 3 are L2C with automatic handover, paired with the E1 channels 0 and 1, and
// channel 1 asks for handover itself. Neither E1 channel's TRACK starts a handover.
void test_e1_no_handover(Harness& h) {
  MixPlan plan;
  plan.scene = "e1_track_mix";
  plan.loop = mix_loop(4092, 4092);
  plan.length = 30000;
  for (unsigned c = 0; c < 4; c++) {
    MixChannel entry;
    entry.satellite = c < 2 ? 0 : 2;
    entry.start = c < 2;
    entry.auto_handover = c >= 1;
    entry.paired = c >= 2 ? c - 2 : 0;
    plan.channels.push_back(entry);
  }
  const MixRun mix = run_mix_design(h, plan);
  const EpisodeModel model = run_mix_model(h, plan, mix);
  compare_mix(h, plan, mix, model);
  h.expect(model.track->handovers.empty(), "the model raises no handover request");
  h.expect_eq(model.track->state(0), kStateTrack, "channel 0 in TRACK");
  h.expect_eq(model.track->state(1), kStateTrack, "channel 1 in TRACK");
  for (unsigned c = 2; c < 4; c++) {
    h.expect_eq(h.lite_read_ok(channel_register(c, kChannelState)), kStateIdle, "L2C channel " + std::to_string(c) + " stays IDLE");
  }
  unsigned tasks = 0;
  for (const auto& record : mix.run.events) tasks += event_code(record) == kEventConfirm || event_code(record) == kEventReacqDone;
  h.expect_eq(tasks, 0, "no verification task runs");
  h.expect_eq(h.lite_read_ok(kStatus) >> 8 & 0xFFu, 0, "STATUS shows no verification task");
}

// E1 SETTINGS THE BUILD CANNOT HOLD
// Starts of E1 channels whose code is longer than the build holds or whose dump length is 0 are
// dropped and counted. Channel 3 runs with a dump length that does not divide the code, and its
// first dump past the epoch boundary takes it to ERROR with cause 4. Channel 0 tracks, and a set
// with a dump longer than the code, committed in the sample of one of its dumps, takes it to
// ERROR with cause 4 as well.
void test_e1_bad_config(Harness& h) {
  MixPlan plan;
  plan.scene = "e1_track_sync";
  plan.loop = mix_loop(4092, 2044);
  plan.loop.lock_dumps = 2;
  plan.length = 20000;
  plan.snap_period = 0;
  const mls::Scenario scenario = mls::load_scenario(satellite_folder(plan.scene, 0));
  for (unsigned c = 0; c < 4; c++) {
    MixChannel entry;
    if (c == 1) entry.code_len = h.build.code_chips + 1;
    if (c == 2) entry.no_dump = true;
    if (c == 3) entry.dump_chips = 300;
    plan.channels.push_back(entry);
  }
  plan.commit = true;
  plan.commit_channel = 0;
  plan.commit_dump = 4;
  plan.commit_config = scenario.config;
  plan.commit_config.dump_chips = scenario.config.code_len + 89;

  // SIGNAL CODE 3
  mls::ChannelConfig config = scenario.config;
  const uint32_t good = cfg_word(config);
  h.lite_write_ok(channel_register(0, 0x00), good);
  h.expect_eq(h.lite_write(channel_register(0, 0x00), good | 1u | 1u << 19), 2, "CFG with signal code 3 answers SLVERR");
  h.expect_eq(h.lite_read_ok(channel_register(0, 0x00)), good, "a refused CFG write keeps the register");
  const uint32_t drops = h.lite_read_ok(kCmdDrops);

  const MixRun mix = run_mix_design(h, plan);
  const EpisodeModel model = run_mix_model(h, plan, mix);
  compare_mix(h, plan, mix, model);
  std::printf("CMD_DROPS %u before the starts, %u after; the model drops %u\n", drops, h.lite_read_ok(kCmdDrops),
              model.track->cmd_drops);
  h.expect_eq(model.track->cmd_drops, 2, "the model drops the two starts");
  h.expect_eq(h.lite_read_ok(kCmdDrops) - drops, 2, "CMD_DROPS counts the two starts");
  for (unsigned c = 1; c < 3; c++) {
    h.expect_eq(h.lite_read_ok(channel_register(c, kChannelState)), kStateIdle, "channel " + std::to_string(c) + " stays IDLE");
  }
  for (unsigned c : {0u, 3u}) {
    unsigned cause4 = 0;
    for (const auto& record : mix.run.events) {
      cause4 += event_code(record) == kEventChanError && record_channel(record) == c && (record[2] & 0xFFFFFFFFu) == 4;
    }
    h.expect_eq(cause4, 1, "one EV_CHAN_ERROR with cause 4 on channel " + std::to_string(c));
    h.expect_eq(model.track->state(c), kStateError, "channel " + std::to_string(c) + " in ERROR in the model");
  }
  unsigned tracked = 0;
  for (const auto& record : mix.run.events) tracked += event_code(record) == kEventTrack && record_channel(record) == 0;
  h.expect_eq(tracked, 1, "channel 0 tracks before the commit");
}

const TestRegistrar kE1Track("e1_track", test_e1_track);
const TestRegistrar kE1Sync("e1_sync", test_e1_sync);
const TestRegistrar kE1Parity("e1_parity", test_e1_parity);
const TestRegistrar kE1CommitDump("e1_commit_dump", test_e1_commit_dump);
const TestRegistrar kE1ReacqPair("e1_reacq_pair", test_e1_reacq_pair);
const TestRegistrar kE1ReacqNoise("e1_reacq_noise", test_e1_reacq_noise);
const TestRegistrar kE1NoHandover("e1_no_handover", test_e1_no_handover);
const TestRegistrar kE1BadConfig("e1_bad_config", test_e1_bad_config);

// 32 E1 CHANNELS DUMPING AND REACHING SYNC TOGETHER
// Every channel tracks one satellite from starts inside one integration, so all of them dump on
// the same sample and reach sync on the same dump, the longest burst of the loop engine.
void test_e1_sync_all(Harness& h) {
  MixPlan plan;
  plan.scene = "e1_track_sync_all";
  plan.loop = mix_loop(4092, 2044);
  plan.length = 94000;
  plan.snap_period = 8176;
  plan.starts_in_one_dump = true;
  for (unsigned c = 0; c < h.build.channels; c++) plan.channels.push_back(MixChannel{});
  const MixRun mix = run_mix_design(h, plan);
  const EpisodeModel model = run_mix_model(h, plan, mix);
  compare_mix(h, plan, mix, model);

  std::vector<uint64_t> sync_at(plan.channels.size(), 0);
  for (const auto& record : mix.run.events) {
    if (event_code(record) == kEventSync) sync_at.at(record_channel(record)) = record[1];
  }
  unsigned after = 0;
  for (const auto& record : mix.run.corr) after += record[1] > sync_at[0] && ((record[0] >> 27) & 1u);
  for (unsigned c = 0; c < plan.channels.size(); c++) {
    h.expect(sync_at[c] != 0 && sync_at[c] == sync_at[0], "channel " + std::to_string(c) + " syncs on the dump of channel 0");
  }
  const uint32_t latency = h.lite_read_ok(kUpdateLatency);
  std::printf("all %zu channels sync at %llu, %u records after it with the code wiped; UPDATE_LATENCY %u cycles, target %u\n",
              plan.channels.size(), static_cast<unsigned long long>(sync_at[0]), after, latency, kLatencyTarget);
  h.expect(after >= 4 * plan.channels.size(), "records after the sync");
  h.expect(latency > 0 && latency <= kLatencyTarget, "worst update latency within the target");
}

const TestRegistrar kE1SyncAll("e1_sync_all", test_e1_sync_all);

// DUMP LENGTH CHANGES ON RUNNING CHANNELS
// In the main scene satellite 0 is L1C with a 99-chip code, 1 is L1C and 2 is E1, both with
// 198 chips. Each started channel tracks and gets a set with a new DUMP_CHIPS, committed in the
// sample of the dump that ends at a chosen chip, so that it applies at the channel's next
// boundary. Where the old boundary is no multiple of the new length, the next dump must still
// end on one.
struct LengthChange {
  unsigned satellite = 0;
  unsigned from = 0;
  unsigned to = 0;
  unsigned stamp_chip = 0;  // chip at which the dump of the stamp ends
  bool start = true;
};

// Chips of one code period, composite chips on L2C
double chip_period(const mls::ChannelConfig& config) {
  return (config.signal == kSignalL2c ? 2.0 : 1.0) * config.code_len;
}

// Prompt phase of a satellite's signal at a sample, counted on from the stream's first sample
double unwrapped_chip(const MixRun& mix, unsigned satellite, uint64_t time) {
  const mls::Scenario& scenario = mix.scene.satellites.at(satellite);
  const double elapsed = static_cast<double>(time) - static_cast<double>(mix.scene.gap_end[scenario.config.band]);
  return scenario.value("chip_at_sample0") + scenario.value("code_rate") * elapsed;
}

double truth_chip(const MixRun& mix, unsigned satellite, uint64_t time) {
  const double period = chip_period(mix.scene.satellites.at(satellite).config);
  const double chip = std::fmod(unwrapped_chip(mix, satellite, time), period);
  return chip < 0 ? chip + period : chip;
}

// Chips from the phase after a dump's last sample to the nearest multiple of a length
double off_boundary(const MixRun& mix, unsigned satellite, uint64_t dump, unsigned length) {
  const double rest = std::fmod(truth_chip(mix, satellite, dump + 1), length);
  return std::min(rest, length - rest);
}

void run_length_change(Harness& h, const std::string& scene, const std::vector<LengthChange>& changes) {
  MixPlan plan;
  plan.scene = scene;
  plan.loop = mix_loop(264, 264);
  plan.loop.update_delay = 100;
  plan.length = 9000;
  plan.snap_period = 1000;
  for (const LengthChange& change : changes) {
    MixChannel entry;
    entry.satellite = change.satellite;
    entry.dump_chips = change.from;
    entry.start = change.start;
    plan.channels.push_back(entry);
  }

  // STAMPS FROM A PREVIEW
  // Each commit takes the earliest dump in TRACK at its chip, 200 samples past the last one.
  plan.schedule = [&changes](Harness& harness, const MixPlan& mix_plan, MixRun& mix) {
    std::unique_ptr<mls::TrackModel> preview = make_model(harness, mix_plan, mix);
    const uint64_t first = *std::min_element(mix.run.stamps.begin(), mix.run.stamps.end());
    step_model(*preview, mix, first, first + 6000);
    std::vector<bool> placed(changes.size(), false);
    uint64_t after = harness.read_time() + 300;
    for (;;) {
      unsigned chosen = 0;
      uint64_t stamp = UINT64_MAX;
      for (unsigned c = 0; c < changes.size(); c++) {
        if (placed[c] || !changes[c].start) continue;
        const unsigned length = mix.configs[c].code_len;
        for (const auto& record : preview->corr_records) {
          if (((record[0] >> 8) & 0xFFu) != c || record[1] <= after || ((record[0] >> 16) & 7u) != kStateTrack) continue;
          const unsigned chip = static_cast<unsigned>(std::lround(truth_chip(mix, changes[c].satellite, record[1] + 1))) % length;
          if (chip != changes[c].stamp_chip) continue;
          if (record[1] < stamp) {
            stamp = record[1];
            chosen = c;
          }
          break;
        }
      }
      if (stamp == UINT64_MAX) break;
      mls::ChannelConfig config = mix.configs[chosen];
      config.dump_chips = changes[chosen].to;
      mix.commits.push_back(MixCommit{chosen, stamp, config});
      placed[chosen] = true;
      after = stamp + 200;
      std::printf("channel %u: DUMP_CHIPS %u to %u stamped at %llu, chip %u\n", chosen, changes[chosen].from, changes[chosen].to,
                  static_cast<unsigned long long>(stamp), changes[chosen].stamp_chip);
    }
    for (unsigned c = 0; c < changes.size(); c++) {
      harness.expect(placed[c] || !changes[c].start, "a TRACK dump at the stamp chip for channel " + std::to_string(c));
    }
  };
  const MixRun mix = run_mix_design(h, plan);
  const EpisodeModel model = run_mix_model(h, plan, mix);
  compare_mix(h, plan, mix, model);

  // DUMP ENDS FROM THE SIGNAL
  // Every dump of a tracking channel ends within half a chip of a multiple of the length in
  // force, the old one up to the first boundary after the stamp and the new one after it.
  for (const MixCommit& commit : mix.commits) {
    const unsigned c = commit.channel;
    const LengthChange& change = changes[c];
    uint64_t applied = 0;
    unsigned after = 0;
    double worst = 0;
    std::string ends;
    for (const auto& record : mix.run.corr) {
      if (record_channel(record) != c || record_state(record) != kStateTrack) continue;
      const bool new_length = applied != 0 && record[1] > applied;
      if (applied == 0 && record[1] > commit.stamp) applied = record[1];
      const unsigned length = new_length ? change.to : change.from;
      worst = std::max(worst, off_boundary(mix, change.satellite, record[1], length));
      after += new_length;
      if (record[1] + 2000 > commit.stamp && ends.size() < 160) {
        ends += " " + std::to_string(std::lround(truth_chip(mix, change.satellite, record[1] + 1)) % commit.config.code_len);
      }
    }
    std::printf("channel %u (%s): set applied at %llu, dump chips:%s; worst %.2f chip off a boundary\n", c,
                name_of(commit.config.signal).c_str(), static_cast<unsigned long long>(applied), ends.c_str(), worst);
    h.expect(applied != 0 && after >= 4, "channel " + std::to_string(c) + " dumps in TRACK under its new length");
    h.expect(worst < 0.5, "channel " + std::to_string(c) + " dumps end on multiples of DUMP_CHIPS");
    h.expect_eq(model.track->state(c), kStateTrack, "channel " + std::to_string(c) + " in TRACK at the end");
  }
  unsigned errors = 0;
  for (const auto& record : mix.run.events) errors += event_code(record) == kEventChanError;
  h.expect_eq(errors, 0, "no EV_CHAN_ERROR");
  const auto started = std::count_if(changes.begin(), changes.end(), [](const LengthChange& change) { return change.start; });
  h.expect_eq(mix.commits.size(), static_cast<uint64_t>(started), "every change committed");
}

// Channels 4 and 5 stay IDLE, so that channels 6 and 7 are slots 0 and 1 of lane 1
void test_dump_length_change(Harness& h) {
  run_length_change(h, "dump_change",
                    {{0, 33, 99, 33}, {0, 99, 33, 0}, {1, 99, 66, 0}, {2, 66, 99, 66}, {0, 33, 33, 0, false},
                     {0, 33, 33, 0, false}, {0, 33, 99, 33}, {2, 66, 99, 66}});
}

// E1 channels on a 99-chip code moved from 33 to 99 chips at the boundary of chip 66. The dump
// at that boundary runs under the set of its integration, so it ends no epoch, and no dump
// after it ends at another chip than 0.
void test_dump_length_e1(Harness& h) {
  run_length_change(h, "dump_change_e1",
                    {{0, 33, 99, 33}, {0, 33, 33, 0, false}, {0, 33, 33, 0, false}, {0, 33, 33, 0, false},
                     {0, 33, 33, 0, false}, {0, 33, 33, 0, false}, {0, 33, 99, 33}});
}

// CYCLE SLIP BETWEEN SNAPSHOTS
// SLIP_THR is 1 for exactly one TRACK dump, so that its update carries the slip. The snapshot
// grid is placed against the slip dump. A measurement reports bit 27 when the slip update
// applied after the previous snapshot and up to its own sample. Until the stream ends nothing
// else sets discontinuous, so bit 25 must equal bit 27 from the third measurement on.
void run_slip_mark(Harness& h, const std::string& scene, unsigned dump_chips, uint64_t snap_offset) {
  MixPlan plan;
  plan.scene = scene;
  plan.loop = mix_loop(4.0 * dump_chips, 4.0 * dump_chips);
  plan.loop.update_delay = 200;
  plan.snap_period = 500;
  MixChannel entry;
  entry.dump_chips = dump_chips;
  plan.channels.push_back(entry);
  uint64_t slip_dump = 0;
  uint64_t next_dump = 0;
  plan.schedule = [&](Harness& harness, const MixPlan& mix_plan, MixRun& mix) {
    std::unique_ptr<mls::TrackModel> preview = make_model(harness, mix_plan, mix);
    const uint64_t first = mix.run.stamps[0];
    step_model(*preview, mix, first, first + 40 * dump_chips * 4);
    std::vector<std::pair<uint64_t, unsigned>> dumps;
    for (const auto& record : preview->corr_records) dumps.emplace_back(record[1], (record[0] >> 16) & 7u);
    size_t k = 1;
    while (k + 1 < dumps.size() && (dumps[k - 1].second != kStateTrack || dumps[k - 1].first < harness.read_time() + 400)) k++;
    harness.expect(k + 1 < dumps.size(), "a TRACK dump to flag");
    slip_dump = dumps[k].first;
    next_dump = dumps[k + 1].first;
    mls::LoopSettings flagged = mix_plan.loop;
    flagged.slip_thr = 1;
    mix.writes.push_back(MixWrite{(dumps[k - 1].first + slip_dump) / 2, kSlipThr, 1, flagged});
    mix.writes.push_back(MixWrite{(slip_dump + next_dump) / 2, kSlipThr, 0, mix_plan.loop});
    const uint64_t phase = (slip_dump + snap_offset) % mix_plan.snap_period;
    uint64_t snap = harness.read_time() + 100;
    snap += (phase + mix_plan.snap_period - snap % mix_plan.snap_period) % mix_plan.snap_period;
    mix.snap_at = snap;
    std::printf("slip dump at %llu, next dump at %llu, first snapshot at %llu\n", static_cast<unsigned long long>(slip_dump),
                static_cast<unsigned long long>(next_dump), static_cast<unsigned long long>(snap));
  };
  plan.length = 24 * dump_chips * 4;
  const MixRun mix = run_mix_design(h, plan);
  const EpisodeModel model = run_mix_model(h, plan, mix);
  compare_mix(h, plan, mix, model);

  // SLIP EVENT AND MEASUREMENTS
  const auto slips = events_with(mix.run.events, {kEventCycleSlip});
  h.expect_eq(slips.size(), 1, "one EV_CYCLE_SLIP");
  h.expect_eq(slips.empty() ? 0 : slips[0][1], slip_dump, "EV_CYCLE_SLIP at the flagged dump");
  const uint64_t apply = slip_dump + plan.loop.update_delay;
  const uint64_t stream_end = mix.scene.gap_end[0] + mix.scene.satellites.at(0).samples.size();
  std::vector<std::vector<uint64_t>> meas;
  for (const auto& record : mix.run.meas) {
    if (record_channel(record) == 0 && record[1] < stream_end) meas.push_back(record);
  }
  unsigned marked = 0;
  uint64_t previous = 0;
  for (size_t m = 0; m < meas.size(); m++) {
    const uint64_t time = meas[m][1];
    const bool slip = (meas[m][0] >> 27) & 1u;
    const bool discontinuous = (meas[m][0] >> 25) & 1u;
    const bool expected = m > 0 && previous < apply && apply <= time;
    std::printf("measurement at %llu: slip %d, discontinuous %d, expected %d\n", static_cast<unsigned long long>(time), slip,
                discontinuous, expected);
    h.expect_eq(slip, expected, "bit 27 of the measurement at " + std::to_string(time));
    if (m >= 2) h.expect_eq(discontinuous, expected, "bit 25 of the measurement at " + std::to_string(time));
    h.expect_eq((meas[m][0] >> 26) & 1u, 0, "no secondary sync");
    marked += slip;
    previous = time;
  }
  h.expect_eq(marked, 1, "one measurement reports the slip");
  h.expect(!meas.empty() && meas.back()[1] > next_dump + plan.loop.update_delay + 500, "measurements past the next update");
}

// Dumps of 1,364 samples, three snapshots between the slip update and the next
void test_slip_mark(Harness& h) { run_slip_mark(h, "slip_mark", 341, 455); }

// Dumps of 372 samples, the slip update and the next between two snapshots
void test_slip_mark_short(Harness& h) { run_slip_mark(h, "slip_mark_short", 93, 120); }

// MODEL OF THE ACTIONS PLACED SO FAR
// A preview for placing the next action, with the commits, commands and loop writes already
// placed, and without reacquisitions.
std::unique_ptr<mls::TrackModel> preview_mix(Harness& h, const MixPlan& plan, const MixRun& mix, uint64_t last) {
  std::unique_ptr<mls::TrackModel> model = make_model(h, plan, mix);
  for (const MixCommit& commit : mix.commits) {
    if (commit.profile < 0) {
      model->commit(commit.channel, commit.stamp, commit.config);
    } else {
      model->commit(commit.channel, commit.stamp, commit.config, static_cast<unsigned>(commit.profile));
    }
  }
  uint64_t first = UINT64_MAX;
  for (unsigned c = 0; c < plan.channels.size(); c++) first = std::min(first, mix.run.stamps[c]);
  for (uint64_t time = first; time <= last; time++) {
    for (const MixWrite& write : mix.writes) {
      if (write.time == time && write.loop) model->set_settings(write.settings);
    }
    for (const MixCommand& command : mix.commands) {
      if (command.stamp != time) continue;
      if (command.start) {
        model->start(command.channel, command.stamp, command.state);
      } else {
        model->stop(command.channel, command.stamp);
      }
    }
    step_model(*model, mix, time, time);
  }
  return model;
}

std::vector<std::pair<uint64_t, unsigned>> dumps_of(const mls::TrackModel& model, unsigned channel) {
  std::vector<std::pair<uint64_t, unsigned>> dumps;
  for (const auto& record : model.corr_records) {
    if (((record[0] >> 8) & 0xFFu) == channel) dumps.emplace_back(record[1], (record[0] >> 16) & 7u);
  }
  return dumps;
}

unsigned chip_of_dump(const MixRun& mix, unsigned satellite, uint64_t dump) {
  const double period = chip_period(mix.scene.satellites.at(satellite).config);
  return static_cast<unsigned>(std::lround(truth_chip(mix, satellite, dump + 1))) % static_cast<unsigned>(period);
}

// DUMP ENDS AGAINST THE LENGTH IN FORCE
// Each pair of TRACK dumps of a channel is checked on the signal's own phase. From the chip
// at which the earlier one ends, the later must end at the next multiple of the length of its
// integration. A length that does not divide the code period is counted on across the code
// boundary, so after the first integration under it every integration holds that length.
struct AppliedLength {
  uint64_t boundary = 0;  // dump at which the new length applies
  unsigned to = 0;
};

unsigned check_dump_ends(Harness& h, const MixRun& mix, unsigned channel, unsigned satellite, unsigned from,
                         const std::vector<AppliedLength>& changes) {
  const double period = chip_period(mix.scene.satellites.at(satellite).config);
  uint64_t previous = 0;
  unsigned checked = 0;
  double worst = 0;
  std::string ends;
  for (const auto& record : mix.run.corr) {
    if (record_channel(record) != channel) continue;
    const uint64_t dump = record[1];
    if (record_state(record) != kStateTrack) {
      previous = 0;
      continue;
    }
    unsigned length = from;
    for (const AppliedLength& change : changes) {
      if (change.boundary != 0 && change.boundary < dump) length = change.to;
    }
    if (previous != 0) {
      const double begin = unwrapped_chip(mix, satellite, previous + 1);
      const unsigned start = static_cast<unsigned>(std::lround(std::fmod(begin, period))) % static_cast<unsigned>(period);
      bool first = false;
      for (const AppliedLength& change : changes) first = first || (change.boundary != 0 && change.boundary == previous);
      const bool divides = static_cast<unsigned>(period) % length == 0;
      const unsigned expected = divides || first ? (start / length + 1) * length - start : length;
      const double seen = unwrapped_chip(mix, satellite, dump + 1) - begin;
      const double error = std::fabs(seen - expected);
      worst = std::max(worst, error);
      checked++;
      if (error >= 0.5) {
        std::printf("channel %u: dump at %llu ends %.2f chips after chip %u, expected %u (length %u)\n", channel,
                    static_cast<unsigned long long>(dump), seen, start, expected, length);
      }
    }
    if (ends.size() < 200) ends += " " + std::to_string(chip_of_dump(mix, satellite, dump)) + "/" + std::to_string(length);
    previous = dump;
  }
  std::printf("channel %u: TRACK dump chips and lengths:%s; worst %.2f chip off\n", channel, ends.c_str(), worst);
  h.expect(worst < 0.5, "channel " + std::to_string(channel) + " dumps end where the length in force puts them");
  return checked;
}

// DUMP LENGTH SEQUENCES
// Each step gives a channel a new DUMP_CHIPS. A plain step is stamped in the sample of the
// channel's first TRACK dump at a chosen chip, at least three dumps after its previous step
// applied. A step in a row is stamped 80 samples into the first integration of the channel's
// previous step, so that it applies at the very next boundary.
struct LengthStep {
  unsigned channel = 0;
  unsigned to = 0;
  unsigned stamp_chip = 0;
  bool in_row = false;
};

struct LengthPlan {
  std::string scene;
  std::vector<MixChannel> channels;
  std::vector<LengthStep> steps;
  mls::LoopSettings loop;
  uint64_t length = 9000;
};

void run_length_steps(Harness& h, const LengthPlan& lengths) {
  MixPlan plan;
  plan.scene = lengths.scene;
  plan.loop = lengths.loop;
  plan.length = lengths.length;
  plan.snap_period = 1000;
  plan.channels = lengths.channels;
  const std::vector<LengthStep>& steps = lengths.steps;
  std::vector<uint64_t> applied(steps.size(), 0);

  plan.schedule = [&](Harness& harness, const MixPlan& mix_plan, MixRun& mix) {
    uint64_t first = UINT64_MAX;
    for (unsigned c = 0; c < mix_plan.channels.size(); c++) first = std::min(first, mix.run.stamps[c]);
    uint64_t after = harness.read_time() + 300;
    for (size_t k = 0; k < steps.size(); k++) {
      const LengthStep& step = steps[k];
      const unsigned c = step.channel;
      const unsigned satellite = mix_plan.channels[c].satellite;
      int previous = -1;
      for (size_t j = 0; j < k; j++) {
        if (steps[j].channel == c) previous = static_cast<int>(j);
      }
      const std::unique_ptr<mls::TrackModel> preview = preview_mix(harness, mix_plan, mix, first + lengths.length);
      const auto dumps = dumps_of(*preview, c);
      uint64_t stamp = 0;
      if (step.in_row) {
        harness.expect(previous >= 0 && applied[previous] != 0, "a step before the step in a row");
        uint64_t next = 0;
        for (const auto& [sample, state] : dumps) {
          if (sample > applied[previous] && next == 0) next = sample;
        }
        stamp = std::max(applied[previous] + 80, after);
        harness.expect(next != 0 && stamp + 20 < next, "the step in a row lies inside one integration");
      } else {
        unsigned seen = 0;
        for (const auto& [sample, state] : dumps) {
          if (previous >= 0 && sample > applied[previous]) seen++;
          if (sample <= after || state != kStateTrack || (previous >= 0 && seen < 3)) continue;
          if (chip_of_dump(mix, satellite, sample) != step.stamp_chip) continue;
          stamp = sample;
          break;
        }
      }
      harness.expect(stamp != 0, "a stamp for step " + std::to_string(k) + " of channel " + std::to_string(c));
      for (const auto& [sample, state] : dumps) {
        if (sample > stamp && applied[k] == 0) applied[k] = sample;
      }
      mls::ChannelConfig config = mix.configs[c];
      config.dump_chips = step.to;
      mix.commits.push_back(MixCommit{c, stamp, config});
      after = stamp + 8;
      std::printf("channel %u: DUMP_CHIPS to %u stamped at %llu%s, boundary %llu\n", c, step.to,
                  static_cast<unsigned long long>(stamp), step.in_row ? " in a row" : "",
                  static_cast<unsigned long long>(applied[k]));
    }
  };
  const MixRun mix = run_mix_design(h, plan);
  const EpisodeModel model = run_mix_model(h, plan, mix);
  compare_mix(h, plan, mix, model);

  // DUMP ENDS AND SETS
  for (unsigned c = 0; c < plan.channels.size(); c++) {
    if (!plan.channels[c].start) continue;
    std::vector<AppliedLength> changes;
    for (size_t k = 0; k < steps.size(); k++) {
      if (steps[k].channel == c) changes.push_back(AppliedLength{applied[k], steps[k].to});
    }
    const unsigned checked = check_dump_ends(h, mix, c, plan.channels[c].satellite, mix.configs[c].dump_chips, changes);
    h.expect(checked >= 8, "TRACK dumps of channel " + std::to_string(c) + " checked");
    h.expect_eq(h.lite_read_ok(channel_register(c, kCommit)), 0, "COMMIT of channel " + std::to_string(c) + " reads 0");
    h.expect_eq(model.track->state(c), kStateTrack, "channel " + std::to_string(c) + " in TRACK at the end");
  }
  for (size_t k = 0; k < steps.size(); k++) {
    const unsigned c = steps[k].channel;
    unsigned under = 0;
    uint64_t next_boundary = UINT64_MAX;
    for (size_t j = k + 1; j < steps.size(); j++) {
      if (steps[j].channel == c) {
        next_boundary = applied[j];
        break;
      }
    }
    for (const auto& record : mix.run.corr) {
      under += record_channel(record) == c && record[1] > applied[k] && record[1] <= next_boundary;
    }
    h.expect(under >= 1, "channel " + std::to_string(c) + " dumps under the length of step " + std::to_string(k));
  }
  h.expect(events_with(mix.run.events, {kEventChanError}).empty(), "no EV_CHAN_ERROR");
}

MixChannel length_channel(unsigned satellite, unsigned dump_chips, bool start = true) {
  MixChannel entry;
  entry.satellite = satellite;
  entry.dump_chips = dump_chips;
  entry.start = start;
  return entry;
}

// Steps in a row and changes on both lanes, every length a divisor of its code. The scene is
// that of dump_length_change: satellite 0 is L1C with 99 chips, 1 is L1C and 2 is E1, both
// with 198 chips. Every integration that the changes leave is at least 33 chips long, so
// UPDATE_DELAY stays shorter than every dump.
void test_dump_length_steps(Harness& h) {
  LengthPlan lengths;
  lengths.scene = "dump_change";
  lengths.loop = mix_loop(264, 264);
  lengths.loop.update_delay = 80;
  lengths.length = 10500;
  const MixChannel idle = length_channel(0, 33, false);
  lengths.channels = {length_channel(0, 33), length_channel(1, 66), length_channel(1, 99), idle, idle, idle,
                      length_channel(0, 33), length_channel(2, 66), idle, idle, idle, length_channel(1, 66)};
  lengths.steps = {{0, 99, 33}, {1, 99, 0},  {1, 66, 0, true}, {2, 66, 0}, {2, 198, 0, true}, {6, 99, 0},
                   {6, 33, 0, true}, {7, 99, 0}, {7, 198, 0, true}, {11, 99, 0}, {0, 33, 0}, {11, 66, 0}};
  run_length_steps(h, lengths);
}

// L1C lengths that do not divide the code. Channel 0 goes from 33 to 50 chips of its 99-chip
// code and back, channel 2 from 99 to 70 chips of its 198-chip code and back, and channel 1
// runs on 50 chips from its start. Such a length is counted on across the code boundary and
// the loop engine does not check it on L1C. The steps back are stamped at chips 54 and 12,
// which the counted dumps reach soon after the first steps.
void test_dump_length_odd(Harness& h) {
  LengthPlan lengths;
  lengths.scene = "dump_change";
  lengths.loop = mix_loop(264, 264);
  lengths.loop.update_delay = 80;
  lengths.length = 10500;
  const MixChannel idle = length_channel(0, 33, false);
  lengths.channels = {length_channel(0, 33), length_channel(0, 50), length_channel(1, 99), idle, idle, idle,
                      idle,                  idle,                  idle,                  idle, idle, idle};
  lengths.steps = {{0, 50, 33}, {2, 70, 99}, {0, 33, 54}, {2, 99, 12}};
  run_length_steps(h, lengths);
}

// L2C channels with 198-chip CM codes, so 396 composite chips a period, on both lanes. Lengths
// are in composite chips, and a start on L2C needs a lead of 128 samples, so UPDATE_DELAY is 200.
void test_dump_length_l2c(Harness& h) {
  LengthPlan lengths;
  lengths.scene = "dump_change_l2c";
  lengths.loop = mix_loop(528, 528);
  lengths.loop.profiles[kProfileL2c] = scaled_profile(lengths.loop.profiles[kProfileL2c], 528);
  lengths.loop.update_delay = 200;
  lengths.length = 16000;
  const MixChannel idle = length_channel(0, 132, false);
  lengths.channels = {idle, idle, length_channel(0, 132), idle, idle, idle, length_channel(0, 198), idle, idle, idle, idle,
                      length_channel(0, 132)};
  lengths.steps = {{2, 198, 132}, {6, 132, 0}, {11, 396, 0}, {11, 198, 0, true}};
  run_length_steps(h, lengths);
}

// SETS BESIDE COMMANDS AND OTHER COMMITS
// Loop profile 3 is the L1C profile with other gains, and a changed set also moves the arms,
// so the records tell which set a dump's program and integration ran under.
constexpr int kOtherProfile = 3;

mls::LoopSettings set_probe_loop(uint32_t update_delay) {
  mls::LoopSettings loop = mix_loop(264, 264);
  loop.update_delay = update_delay;
  mls::LoopProfile other = loop.profiles[kProfileL1c];
  other.pll_k0 = other.pll_k0 / 4 * 3;
  other.dll_k0 = other.dll_k0 / 2;
  loop.profiles[kOtherProfile] = other;
  return loop;
}

mls::ChannelConfig changed_set(mls::ChannelConfig config, unsigned dump_chips) {
  config.dump_chips = dump_chips;
  config.arm_s1 = 2;
  config.arm_s2 = 6;
  return config;
}

uint64_t first_dump_after(const std::vector<std::pair<uint64_t, unsigned>>& dumps, uint64_t time) {
  for (const auto& [sample, state] : dumps) {
    if (sample > time) return sample;
  }
  return 0;
}

// Loop-engine events of the run and of the model, for the log
void print_loop_events(const MixRun& mix, const EpisodeModel& model) {
  auto line = [](const char* side, const uint64_t* record) {
    std::printf("%s event 0x%02x channel %u at %llu, arguments 0x%llx\n", side, static_cast<unsigned>((record[0] >> 16) & 0xFFu),
                static_cast<unsigned>((record[0] >> 8) & 0xFFu), static_cast<unsigned long long>(record[1]),
                static_cast<unsigned long long>(record[2]));
  };
  for (const auto& record : events_with(mix.run.events, {kEventTrack, 0x03, 0x04, 0x05, 0x06, 0x10, 0x11, 0x16})) {
    line("seen", record.data());
  }
  for (const auto& record : model.track->events) line("model", record.data());
}

// The first dump after a state load applied at a sample ends at the next multiple of the
// given length after the loaded chip, counted on across the code boundary.
void check_first_dump(Harness& h, const MixRun& mix, unsigned channel, unsigned satellite, uint64_t apply,
                      uint64_t dump, unsigned length, const std::string& what) {
  const double period = chip_period(mix.scene.satellites.at(satellite).config);
  const double begin = unwrapped_chip(mix, satellite, apply);
  const double start = std::fmod(begin, period);
  const double expected = (std::floor(start / length) + 1) * length - start;
  const double seen = unwrapped_chip(mix, satellite, dump + 1) - begin;
  std::printf("channel %u: first dump after the load at %llu ends %.2f chips on, %.2f for %u-chip dumps\n", channel,
              static_cast<unsigned long long>(dump), seen, expected, length);
  h.expect(std::fabs(seen - expected) < 0.5, "channel " + std::to_string(channel) + ": " + what);
}

// CHANGES WITH A START OR A STOP IN THE SAME DUMP
// Each channel gets another set, with another DUMP_CHIPS, profile and arms, committed in the
// sample of one of its TRACK dumps, and a command inside the same integration, placed against
// the boundary at which the set applies:
// - channel 0: a start whose load is still posted at the boundary, so the engine drops that dump;
// - channel 1: a start whose load applies in the sample after the boundary;
// - channel 7: a start whose load applies in the boundary's own sample;
// - channel 6: a stop whose IDLE status applies after the boundary, and a start later.
// A set that applies at a boundary before the load's apply sample holds the load's first dump
// to the new length.
struct CommandProbe {
  unsigned channel = 0;
  unsigned stamp_chip = 0;
  unsigned to = 0;
  bool stop = false;
  int64_t from_boundary = 0;  // samples from the boundary to the command
};

void run_commands(Harness& h, const std::vector<MixChannel>& channels, const std::vector<CommandProbe>& probes,
                  const std::function<void(Harness&, uint64_t)>& after_access = nullptr) {
  MixPlan plan;
  plan.scene = "dump_change";
  plan.loop = set_probe_loop(100);
  plan.length = 10500;
  plan.snap_period = 1000;
  plan.channels = channels;
  plan.after_access = after_access;
  const uint32_t delay = plan.loop.update_delay;
  std::vector<uint64_t> stamps(probes.size(), 0);
  std::vector<uint64_t> loads(probes.size(), 0);  // apply sample of each probe's start

  plan.schedule = [&](Harness& harness, const MixPlan& mix_plan, MixRun& mix) {
    uint64_t first = UINT64_MAX;
    for (unsigned c = 0; c < mix_plan.channels.size(); c++) first = std::min(first, mix.run.stamps[c]);
    uint64_t after = harness.read_time() + 300;
    for (size_t k = 0; k < probes.size(); k++) {
      const CommandProbe& probe = probes[k];
      const unsigned c = probe.channel;
      const unsigned satellite = mix_plan.channels[c].satellite;
      const mls::Scenario& scenario = mix.scene.satellites.at(satellite);
      const uint64_t gap_end = mix.scene.gap_end[scenario.config.band];
      const std::unique_ptr<mls::TrackModel> preview = preview_mix(harness, mix_plan, mix, first + plan.length);
      const auto dumps = dumps_of(*preview, c);
      uint64_t stamp = 0;
      for (const auto& [sample, state] : dumps) {
        if (sample > after && state == kStateTrack && chip_of_dump(mix, satellite, sample) == probe.stamp_chip) {
          stamp = sample;
          break;
        }
      }
      harness.expect(stamp != 0, "a TRACK dump at the stamp chip of channel " + std::to_string(c));
      const uint64_t boundary = first_dump_after(dumps, stamp);
      const uint64_t command = static_cast<uint64_t>(static_cast<int64_t>(boundary) + probe.from_boundary);
      harness.expect(command > stamp + 20 && command + 20 < boundary, "the command lies inside the integration");
      mix.commits.push_back(MixCommit{c, stamp, changed_set(mix.configs[c], probe.to), kOtherProfile});
      uint64_t start = command;
      if (probe.stop) {
        mix.commands.push_back(MixCommand{c, command, false, {}});
        start = stamp + 1200;
      }
      mls::TrackStart state = truth_start(scenario, gap_end, start + delay, 0, 0);
      mix.commands.push_back(MixCommand{c, start, true, state});
      stamps[k] = stamp;
      loads[k] = start + delay;
      after = start + 20;
      std::printf("channel %u: set with DUMP_CHIPS %u stamped at %llu, boundary %llu, %s at %llu, start applies at %llu\n", c,
                  probe.to, static_cast<unsigned long long>(stamp), static_cast<unsigned long long>(boundary),
                  probe.stop ? "stop" : "start", static_cast<unsigned long long>(command),
                  static_cast<unsigned long long>(start + delay));
    }
  };
  const MixRun mix = run_mix_design(h, plan);
  const EpisodeModel model = run_mix_model(h, plan, mix);
  print_loop_events(mix, model);
  compare_mix(h, plan, mix, model);

  // DUMPS AFTER EACH LOAD
  for (size_t k = 0; k < probes.size(); k++) {
    const unsigned c = probes[k].channel;
    const unsigned satellite = plan.channels[c].satellite;
    const auto dumps = dumps_of(*model.track, c);
    const uint64_t applied = first_dump_after(dumps, stamps[k]);
    unsigned after_load = 0;
    for (const auto& record : mix.run.corr) after_load += record_channel(record) == c && record[1] >= loads[k];
    h.expect(after_load >= 6, "channel " + std::to_string(c) + " dumps after its start");
    const unsigned checked = check_dump_ends(h, mix, c, satellite, mix.configs[c].dump_chips, {{applied, probes[k].to}});
    h.expect(checked >= 4, "TRACK dumps of channel " + std::to_string(c) + " checked");
    h.expect_eq(h.lite_read_ok(channel_register(c, kCommit)), 0, "COMMIT of channel " + std::to_string(c) + " reads 0");
    h.expect_eq(model.track->state(c), kStateTrack, "channel " + std::to_string(c) + " in TRACK at the end");
  }

  // A set applied at a boundary before the load holds the load's first dump to its length
  for (size_t k = 0; k < probes.size(); k++) {
    if (probes[k].stop || probes[k].from_boundary + static_cast<int64_t>(delay) <= 0) continue;
    const unsigned c = probes[k].channel;
    const uint64_t first = first_dump_after(dumps_of(*model.track, c), loads[k]);
    check_first_dump(h, mix, c, plan.channels[c].satellite, loads[k], first, probes[k].to,
                     "the first dump after the load ends on the new length");
  }
  h.expect(events_with(mix.run.events, {kEventChanError}).empty(), "no EV_CHAN_ERROR");
}

void test_dump_length_commands(Harness& h) {
  const MixChannel idle = length_channel(0, 33, false);
  run_commands(h,
               {length_channel(0, 33), length_channel(0, 33), idle, idle, idle, idle, length_channel(1, 99),
                length_channel(0, 33), idle, idle, idle, idle},
               {{0, 33, 99, false, -82}, {1, 33, 99, false, -99}, {7, 33, 99, false, -100}, {6, 0, 66, true, -60}});
}

// A stop whose IDLE status applies before the boundary of a committed set, on both lanes. The
// channels start again some 900 samples after the stop. COMMIT and STATE of both channels are
// read after every access, for the log.
void test_commit_stop_idle(Harness& h) {
  const MixChannel idle = length_channel(0, 33, false);
  auto read_back = [](Harness& harness, uint64_t time) {
    for (unsigned c : {2u, 8u}) {
      std::printf("channel %u: COMMIT %u, STATE %u after the access at %llu\n", c,
                  harness.lite_read_ok(channel_register(c, kCommit)), harness.lite_read_ok(channel_register(c, kChannelState)),
                  static_cast<unsigned long long>(time));
    }
  };
  run_commands(h,
               {idle, idle, length_channel(1, 99), idle, idle, idle, idle, idle, length_channel(1, 99), idle, idle, idle},
               {{2, 0, 66, true, -296}, {8, 0, 66, true, -250}}, read_back);
}

// COMMITS AROUND THE FIRST DUMP AFTER A START
// Channels start on 99-chip dumps of a 198-chip L1C code, and each gets a set with 66-chip
// dumps, profile 3 and other arms, stamped at a chosen place around its start's apply sample
// A. A set stamped before A finds the channel IDLE and applies at once, so the first dump
// already ends on 66 chips. A set stamped after A applies at the first boundary after its
// stamp.
struct FirstDumpProbe {
  unsigned channel = 0;
  int64_t from_apply = 0;
  bool at_first_dump = false;  // the stamp is the sample of the first dump instead
  unsigned to = 66;            // DUMP_CHIPS of the set
};

void run_first_dump(Harness& h, const std::vector<FirstDumpProbe>& probes) {
  MixPlan plan;
  plan.scene = "dump_change";
  plan.loop = set_probe_loop(200);
  plan.length = 10000;
  plan.snap_period = 1000;
  const MixChannel later = length_channel(1, 99, false);
  plan.channels = std::vector<MixChannel>(h.build.channels, later);
  plan.channels[3] = length_channel(1, 99);
  const uint32_t delay = plan.loop.update_delay;
  std::vector<uint64_t> applies(probes.size(), 0);
  std::vector<uint64_t> stamps(probes.size(), 0);

  plan.schedule = [&](Harness& harness, const MixPlan& mix_plan, MixRun& mix) {
    const mls::Scenario& scenario = mix.scene.satellites.at(1);
    const uint64_t gap_end = mix.scene.gap_end[scenario.config.band];
    uint64_t after = harness.read_time() + 300;
    for (size_t k = 0; k < probes.size(); k++) {
      const FirstDumpProbe& probe = probes[k];
      const unsigned c = probe.channel;

      // A start whose load lands 20 to 60 chips into a 99-chip interval
      uint64_t start = after;
      auto into = [&](uint64_t time) { return std::fmod(truth_chip(mix, 1, time + delay), 99.0); };
      while (into(start) < 20.0 || into(start) > 60.0) start++;
      const uint64_t apply = start + delay;
      mix.commands.push_back(MixCommand{c, start, true, truth_start(scenario, gap_end, apply, 0, 0)});
      uint64_t stamp = static_cast<uint64_t>(static_cast<int64_t>(apply) + probe.from_apply);
      if (probe.at_first_dump) {
        const std::unique_ptr<mls::TrackModel> preview = preview_mix(harness, mix_plan, mix, apply + 1000);
        stamp = first_dump_after(dumps_of(*preview, c), apply);
      }
      mix.commits.push_back(MixCommit{c, stamp, changed_set(mix.configs[c], probe.to), kOtherProfile});
      applies[k] = apply;
      stamps[k] = stamp;
      after = std::max(stamp, apply) + 20;
      std::printf("channel %u: started at %llu, load at %llu, set stamped at %llu\n", c, static_cast<unsigned long long>(start),
                  static_cast<unsigned long long>(apply), static_cast<unsigned long long>(stamp));
    }
  };
  const MixRun mix = run_mix_design(h, plan);
  const EpisodeModel model = run_mix_model(h, plan, mix);
  print_loop_events(mix, model);
  compare_mix(h, plan, mix, model);

  for (size_t k = 0; k < probes.size(); k++) {
    const unsigned c = probes[k].channel;
    const auto dumps = dumps_of(*model.track, c);
    const uint64_t first = first_dump_after(dumps, applies[k]);
    const bool at_once = stamps[k] < applies[k];
    const uint64_t applied = at_once ? stamps[k] : first_dump_after(dumps, stamps[k]);
    if (stamps[k] != applies[k]) {
      check_first_dump(h, mix, c, 1, applies[k], first, at_once ? probes[k].to : 99,
                       at_once ? "a set stamped before the load's apply sample holds the first dump"
                               : "the first dump after the load keeps the old length");
    }
    const unsigned checked = check_dump_ends(h, mix, c, 1, 99, {{applied, probes[k].to}});
    h.expect(checked >= 4, "TRACK dumps of channel " + std::to_string(c) + " checked");
    h.expect_eq(h.lite_read_ok(channel_register(c, kCommit)), 0, "COMMIT of channel " + std::to_string(c) + " reads 0");
    h.expect_eq(model.track->state(c), kStateTrack, "channel " + std::to_string(c) + " in TRACK at the end");
  }
}

// Sets stamped half way from the start command to A, at A + 1, 20 samples after A and in the
// sample of the first dump, on both lanes
void test_commit_first_dump(Harness& h) { run_first_dump(h, {{0, -100}, {7, 1}, {1, 20}, {6, 0, true}}); }

// Sets stamped in the last samples before A, and in A itself, while the load is pending, on
// both lanes. The set of channel 10 keeps the old DUMP_CHIPS.
void test_commit_near_load(Harness& h) {
  run_first_dump(h, {{0, -20}, {1, -12}, {2, -5}, {9, -4}, {4, -3}, {6, -2}, {5, -1}, {7, -1}, {10, -1, false, 99}, {8, 0}});
}

// Sets stamped before the start command and from A - 20 to A - 2, which the channel window
// allows, on both lanes. The set of channel 10 keeps the old DUMP_CHIPS.
void test_commit_before_load(Harness& h) {
  run_first_dump(h, {{5, -230}, {0, -20}, {1, -12}, {2, -5}, {9, -4}, {4, -3}, {6, -2}, {7, -2}, {10, -2, false, 99},
                     {8, -215}});
}

// COMMITS BESIDE A STOP THAT THE LANE HAS NOT APPLIED YET
// The loop engine holds a stopped channel IDLE from the service of the stop, while the lane
// runs it until the stop's apply sample. A set with a new DUMP_CHIPS applies in that window,
// at once and in any frame cycle. The channel is started again after the stop has applied in
// the lane, and its dumps must then end on the new length.

// Frame cycle of the slot's state read, the first of its pass
unsigned pass_first_cycle(const Harness& h, unsigned channel) {
  const unsigned half = h.build.channels / 2;
  return channel % half + channel / half;
}

unsigned frame_cycle_of(const Harness& h, uint64_t edge, uint64_t stamp) {
  return static_cast<unsigned>(edge - h.frame_zero() - 22 * stamp);
}

bool has_dump_record(const MixRun& mix, unsigned channel, uint64_t sample) {
  return std::any_of(mix.run.corr.begin(), mix.run.corr.end(), [&](const std::vector<uint64_t>& record) {
    return record_channel(record) == channel && record[1] == sample;
  });
}

void check_restart(Harness& h, const MixPlan& plan, const MixRun& mix, const EpisodeModel& model, unsigned channel,
                   uint64_t changed, const MixCommand& start, unsigned to) {
  const unsigned satellite = plan.channels[channel].satellite;
  const uint64_t apply = start.stamp + plan.loop.update_delay;
  unsigned after_load = 0;
  for (const auto& record : mix.run.corr) after_load += record_channel(record) == channel && record[1] >= apply;
  h.expect(after_load >= 6, "channel " + std::to_string(channel) + " dumps after its restart");
  check_first_dump(h, mix, channel, satellite, apply, first_dump_after(dumps_of(*model.track, channel), apply), to,
                   "the first dump after the restart ends on the new length");
  const unsigned checked = check_dump_ends(h, mix, channel, satellite, mix.configs[channel].dump_chips, {{changed, to}});
  h.expect(checked >= 4, "TRACK dumps of channel " + std::to_string(channel) + " checked");
  h.expect_eq(h.lite_read_ok(channel_register(channel, kCommit)), 0, "COMMIT of channel " + std::to_string(channel) + " reads 0");
  h.expect_eq(model.track->state(channel), kStateTrack, "channel " + std::to_string(channel) + " in TRACK at the end");
  h.expect(events_with(mix.run.events, {kEventChanError}).empty(), "no EV_CHAN_ERROR");
}

// Channel 2 (lane 0, slot 2) tracks satellite 0. Its stop is stamped half UPDATE_DELAY before
// one of its dumps, where the loop engine is free and serves it at once. The lane still dumps
// the channel in that sample, and at frame cycle 12, after the channel's pass, COMMIT finds
// STATE IDLE.
void test_commit_idle_stopping(Harness& h) {
  const unsigned channel = 2;
  const int stop_cycle = 11;
  const int commit_cycle = 12;
  MixPlan plan;
  plan.scene = "dump_change";
  plan.loop = set_probe_loop(120);
  plan.length = 10500;
  plan.snap_period = 1000;
  plan.channels = std::vector<MixChannel>(h.build.channels, length_channel(0, 33, false));
  plan.channels[channel] = length_channel(0, 99);
  const uint32_t delay = plan.loop.update_delay;
  uint64_t dump = 0;
  std::map<uint64_t, std::pair<uint32_t, uint32_t>> reads;  // STATE and COMMIT after the access of a sample

  plan.after_access = [&](Harness& harness, uint64_t time) {
    reads[time] = {harness.lite_read_ok(channel_register(channel, kChannelState)),
                   harness.lite_read_ok(channel_register(channel, kCommit))};
  };
  plan.schedule = [&](Harness& harness, const MixPlan& mix_plan, MixRun& mix) {
    const std::unique_ptr<mls::TrackModel> preview = preview_mix(harness, mix_plan, mix, mix.run.stamps[channel] + 6000);
    const auto dumps = dumps_of(*preview, channel);
    const uint64_t after = harness.read_time() + 300;
    for (size_t k = 1; k < dumps.size() && dump == 0; k++) {
      if (dumps[k - 1].first > after && dumps[k - 1].second == kStateTrack) dump = dumps[k].first;
    }
    harness.expect(dump != 0, "a dump of channel 2 after a TRACK dump");
    const uint64_t stop = dump - delay / 2;
    const uint64_t restart = stop + delay + 150;
    mls::ChannelConfig set = mix.configs[channel];
    set.dump_chips = 33;
    const mls::Scenario& scenario = mix.scene.satellites.at(0);
    mix.commands.push_back(MixCommand{channel, stop, false, {}, stop_cycle});
    mix.commits.push_back(MixCommit{channel, dump, set, -1, true, commit_cycle});
    mix.commands.push_back(MixCommand{channel, restart, true,
                                      truth_start(scenario, mix.scene.gap_end[scenario.config.band], restart + delay, 0, 0)});
    std::printf("channel %u: stop at %llu, lane dump and COMMIT at %llu, stop applies at %llu, restart at %llu\n", channel,
                static_cast<unsigned long long>(stop), static_cast<unsigned long long>(dump),
                static_cast<unsigned long long>(stop + delay), static_cast<unsigned long long>(restart));
  };
  const MixRun mix = run_mix_design(h, plan);
  const EpisodeModel model = run_mix_model(h, plan, mix);
  print_loop_events(mix, model);
  compare_mix(h, plan, mix, model);

  // TIMING OF THE SEQUENCE
  const MixCommand& stop = mix.commands.at(0);
  const MixCommit& commit = mix.commits.at(0);
  const unsigned pass = pass_first_cycle(h, channel);
  std::printf("channel %u: stop written at sample %llu frame cycle %u, COMMIT at sample %llu frame cycle %u, pass in frame "
              "cycles %u to %u of the dump at %llu\n",
              channel, static_cast<unsigned long long>(stop.stamp), frame_cycle_of(h, stop.edge, stop.stamp),
              static_cast<unsigned long long>(commit.stamp), frame_cycle_of(h, commit.edge, commit.stamp), pass, pass + 5,
              static_cast<unsigned long long>(dump));
  h.expect(stop.stamp < dump && dump < stop.stamp + delay,
           "the stop is stamped before the dump and applies in the lane after it");
  h.expect_eq(reads.at(stop.stamp).first, kStateIdle, "STATE reads IDLE after the stop, which the loop engine served at once");
  h.expect_eq(commit.stamp, dump, "COMMIT stamped in the sample of the lane dump");
  h.expect(frame_cycle_of(h, commit.edge, commit.stamp) > pass + 7,
           "COMMIT written after the pass and the apply cycle of a boundary");
  h.expect_eq(reads.at(commit.stamp).first, kStateIdle, "STATE reads IDLE after the COMMIT");
  h.expect_eq(reads.at(commit.stamp).second, 0, "COMMIT reads 0 after the write, so the set applied at once");
  h.expect(!has_dump_record(mix, channel, dump), "the loop engine drops the dump of the COMMIT's sample");
  check_restart(h, plan, mix, model, channel, dump, mix.commands.at(1), 33);
}

// Channels 0 and 3 (lane 0, slots 0 and 3) track two satellites with 99-chip codes, the
// second half a chip behind, so channel 3 dumps two samples after channel 0. In the sample of
// a dump of channel 3, COMMIT starts at frame cycle 2, before the channel's pass, and the stop
// at cycle 7. The boundary of the stamp's own sample does not apply the set, and the loop
// engine serves the stop only when the program of channel 0's dump ends, after the pass.
void test_commit_stop_in_dump(Harness& h) {
  const unsigned leading = 0;
  const unsigned channel = 3;
  const int commit_cycle = 2;
  const int stop_cycle = 7;
  MixPlan plan;
  plan.scene = "commit_stop_pair";
  plan.loop = set_probe_loop(120);
  plan.length = 10500;
  plan.snap_period = 1000;
  plan.channels = std::vector<MixChannel>(h.build.channels, length_channel(0, 33, false));
  plan.channels[leading] = length_channel(0, 99);
  plan.channels[channel] = length_channel(1, 99);
  const uint32_t delay = plan.loop.update_delay;
  uint64_t dump = 0;
  std::map<uint64_t, std::pair<uint32_t, uint32_t>> reads;

  // The stop waits for the loop engine, so the reads come one sample later
  plan.after_access = [&](Harness& harness, uint64_t time) {
    harness.cycles(22);
    reads[time] = {harness.lite_read_ok(channel_register(channel, kChannelState)),
                   harness.lite_read_ok(channel_register(channel, kCommit))};
  };
  plan.schedule = [&](Harness& harness, const MixPlan& mix_plan, MixRun& mix) {
    const uint64_t first = std::min(mix.run.stamps[leading], mix.run.stamps[channel]);
    const std::unique_ptr<mls::TrackModel> preview = preview_mix(harness, mix_plan, mix, first + 6000);
    const auto ahead = dumps_of(*preview, leading);
    const auto dumps = dumps_of(*preview, channel);
    const uint64_t after = harness.read_time() + 300;
    for (size_t k = 1; k < dumps.size() && dump == 0; k++) {
      if (dumps[k - 1].first <= after || dumps[k - 1].second != kStateTrack || dumps[k].second != kStateTrack) continue;
      for (const auto& [sample, state] : ahead) {
        if (sample + 2 == dumps[k].first && state == kStateTrack) dump = dumps[k].first;
      }
    }
    harness.expect(dump != 0, "a TRACK dump of channel 3 two samples after one of channel 0");
    const uint64_t restart = dump + delay + 150;
    mls::ChannelConfig set = mix.configs[channel];
    set.dump_chips = 33;
    const mls::Scenario& scenario = mix.scene.satellites.at(1);
    mix.commits.push_back(MixCommit{channel, dump, set, -1, true, commit_cycle});
    mix.commands.push_back(MixCommand{channel, dump, false, {}, stop_cycle});
    mix.commands.push_back(MixCommand{channel, restart, true,
                                      truth_start(scenario, mix.scene.gap_end[scenario.config.band], restart + delay, 0, 0)});
    std::printf("channel %u: COMMIT and stop at %llu, channel %u dumps at %llu, restart at %llu\n", channel,
                static_cast<unsigned long long>(dump), leading, static_cast<unsigned long long>(dump - 2),
                static_cast<unsigned long long>(restart));
  };
  const MixRun mix = run_mix_design(h, plan);
  const EpisodeModel model = run_mix_model(h, plan, mix);
  print_loop_events(mix, model);
  compare_mix(h, plan, mix, model);

  // TIMING OF THE SEQUENCE
  // The dump of channel 0 reaches its FIFO head in frame cycle 6, and a kept dump holds the
  // sequencer for 56 cycles, so the stop cannot be served before frame cycle 18 of the
  // sample two later.
  const MixCommit& commit = mix.commits.at(0);
  const MixCommand& stop = mix.commands.at(0);
  const unsigned pass = pass_first_cycle(h, channel);
  const unsigned busy_until = pass_first_cycle(h, leading) + 6 + 56 - 44;
  std::printf("channel %u: COMMIT written at sample %llu frame cycle %u, stop at sample %llu frame cycle %u, pass in frame "
              "cycles %u to %u, loop engine busy with channel %u to frame cycle %u at least\n",
              channel, static_cast<unsigned long long>(commit.stamp), frame_cycle_of(h, commit.edge, commit.stamp),
              static_cast<unsigned long long>(stop.stamp), frame_cycle_of(h, stop.edge, stop.stamp), pass, pass + 5, leading,
              busy_until);
  h.expect(commit.stamp == dump && stop.stamp == dump, "COMMIT and stop stamped in the sample of the dump of channel 3");
  h.expect(frame_cycle_of(h, commit.edge, commit.stamp) < pass, "COMMIT written before the pass");
  h.expect(frame_cycle_of(h, stop.edge, stop.stamp) < busy_until && busy_until > pass + 5,
           "the stop is written while the loop engine runs the program of channel 0, which ends after the pass");
  h.expect(has_dump_record(mix, leading, dump - 2), "channel 0 keeps its dump two samples before");
  h.expect(!has_dump_record(mix, channel, dump), "the stop is served before the dump of channel 3");
  h.expect_eq(reads.at(stop.stamp).first, kStateIdle, "STATE reads IDLE after the stop");
  h.expect_eq(reads.at(stop.stamp).second, 0, "COMMIT reads 0 after the stop, so the frozen set applied");
  check_restart(h, plan, mix, model, channel, dump, mix.commands.at(1), 33);
}

// SEVERAL COMMITS IN ONE DUMP
// Channels 0 and 1 (lane 0) and 6 and 7 (lane 1) track one satellite from starts inside one
// integration, so they share every boundary, and the boundary pulses of channels 1 and 6 fall
// in one frame cycle. In each of two rounds all four commit within one 33-chip dump of
// channel 1 and their sets apply at the same boundary, the first round at chip 66 and the
// second at chip 0. Channel 1 writes COMMIT a second time in the same dump, and a
// CFG write to the frozen set of channel 6 answers SLVERR.
void test_commit_twice(Harness& h) {
  MixPlan plan;
  plan.scene = "dump_change";
  plan.loop = set_probe_loop(80);
  plan.length = 9000;
  plan.snap_period = 1000;
  plan.starts_in_one_dump = true;
  const MixChannel idle = length_channel(0, 33, false);
  plan.channels = {length_channel(0, 33), length_channel(0, 33), idle, idle, idle, idle,
                   length_channel(0, 33), length_channel(0, 33), idle, idle, idle, idle};
  const std::vector<unsigned> channels = {0, 1, 6, 7};
  std::vector<uint64_t> boundaries;

  plan.schedule = [&](Harness& harness, const MixPlan& mix_plan, MixRun& mix) {
    uint64_t first = UINT64_MAX;
    for (unsigned c = 0; c < mix_plan.channels.size(); c++) first = std::min(first, mix.run.stamps[c]);
    uint64_t after = harness.read_time() + 300;
    for (unsigned round = 0; round < 2; round++) {
      const std::unique_ptr<mls::TrackModel> preview = preview_mix(harness, mix_plan, mix, first + plan.length);
      const auto dumps = dumps_of(*preview, 1);
      uint64_t begin = 0;
      for (const auto& [sample, state] : dumps) {
        if (sample > after && state == kStateTrack && chip_of_dump(mix, 0, sample) == (round == 0 ? 33u : 66u)) {
          begin = sample;
          break;
        }
      }
      harness.expect(begin != 0, "a shared TRACK dump for round " + std::to_string(round));
      const uint64_t boundary = first_dump_after(dumps, begin);
      for (unsigned c : channels) {
        harness.expect_eq(first_dump_after(dumps_of(*preview, c), begin), boundary,
                          "channel " + std::to_string(c) + " shares the boundary");
      }
      for (unsigned k = 0; k < channels.size(); k++) {
        const unsigned c = channels[k];
        const mls::ChannelConfig set = round == 0 ? changed_set(mix.configs[c], c == 0 || c == 6 ? 99 : 33) : mix.configs[c];
        mix.commits.push_back(MixCommit{c, begin + 10 + 10 * k, set, round == 0 ? kOtherProfile : static_cast<int>(kProfileL1c)});
      }
      const MixCommit second = mix.commits[mix.commits.size() - 3];
      mix.commits.push_back(MixCommit{1, begin + 55, second.config, second.profile, false});
      const MixCommit& frozen = mix.commits[mix.commits.size() - 3];
      mix.writes.push_back(MixWrite{begin + 70, channel_register(6, 0x00), cfg_word(mix.configs[6]) ^ (1u << 2), mix_plan.loop,
                                    false, true, cfg_word(frozen.config, frozen.profile)});
      harness.expect(begin + 90 < boundary, "every access of the round inside the dump");
      boundaries.push_back(boundary);
      after = boundary + 400;
      std::printf("round %u: commits from %llu, shared boundary %llu\n", round, static_cast<unsigned long long>(begin),
                  static_cast<unsigned long long>(boundary));
    }
  };
  const MixRun mix = run_mix_design(h, plan);
  const EpisodeModel model = run_mix_model(h, plan, mix);
  compare_mix(h, plan, mix, model);

  for (unsigned c : channels) {
    const unsigned length = c == 0 || c == 6 ? 99 : 33;
    const unsigned checked = check_dump_ends(h, mix, c, 0, 33, {{boundaries[0], length}, {boundaries[1], 33}});
    h.expect(checked >= 8, "TRACK dumps of channel " + std::to_string(c) + " checked");
    h.expect_eq(h.lite_read_ok(channel_register(c, kCommit)), 0, "COMMIT of channel " + std::to_string(c) + " reads 0");
    h.expect_eq(model.track->state(c), kStateTrack, "channel " + std::to_string(c) + " in TRACK at the end");
  }
}

// SLIP MARKS AGAINST SNAPSHOTS AND BAD SAMPLES
// SLIP_THR is 1 for a run of consecutive TRACK dumps, so that each of their updates carries a
// slip. A measurement reports bit 27 when a slip update applied after the previous snapshot
// and up to its own sample. Bit 25 is set by those slips and also by a bad sample from the
// previous snapshot's sample up to the sample before its own. With a gap in the scene the slip
// dumps are the last ones whose updates apply before it.
struct SlipPlan {
  std::string scene;
  unsigned dump_chips = 93;
  unsigned slips = 1;
  uint32_t snap_period = 500;
  int64_t snap_from_apply = 0;  // a snapshot of the grid against the first slip's apply sample
  uint64_t gap_first = 0;       // stream index of the first bad sample of the scene's gap, 0 for none
  uint64_t gap_length = 0;
  uint64_t length = 24 * 372;
};

void run_slip_probe(Harness& h, const SlipPlan& slip) {
  MixPlan plan;
  plan.scene = slip.scene;
  plan.loop = mix_loop(4.0 * slip.dump_chips, 4.0 * slip.dump_chips);
  plan.loop.update_delay = 200;
  plan.snap_period = slip.snap_period;
  plan.channels.push_back(length_channel(0, slip.dump_chips));
  plan.length = slip.length;
  std::vector<uint64_t> slip_dumps;
  uint64_t after_slips = 0;
  uint64_t gap_at = 0;

  plan.schedule = [&](Harness& harness, const MixPlan& mix_plan, MixRun& mix) {
    const std::unique_ptr<mls::TrackModel> preview = preview_mix(harness, mix_plan, mix, mix.run.stamps[0] + slip.length);
    const auto dumps = dumps_of(*preview, 0);
    gap_at = slip.gap_length == 0 ? 0 : mix.scene.gap_end[0] + slip.gap_first;
    size_t k = 1;
    if (gap_at != 0) {
      size_t last = 0;
      for (size_t j = 1; j + slip.slips < dumps.size(); j++) {
        const uint64_t apply = dumps[j + slip.slips - 1].first + mix_plan.loop.update_delay;
        if (dumps[j - 1].second == kStateTrack && dumps[j - 1].first > harness.read_time() + 400 && apply + 10 < gap_at) last = j;
      }
      k = last;
    } else {
      while (k + slip.slips < dumps.size() &&
             (dumps[k - 1].second != kStateTrack || dumps[k - 1].first < harness.read_time() + 400)) {
        k++;
      }
    }
    harness.expect(k >= 1 && k + slip.slips < dumps.size(), "TRACK dumps to flag");
    for (unsigned j = 0; j < slip.slips; j++) slip_dumps.push_back(dumps[k + j].first);
    after_slips = dumps[k + slip.slips].first;
    mls::LoopSettings flagged = mix_plan.loop;
    flagged.slip_thr = 1;
    mix.writes.push_back(MixWrite{(dumps[k - 1].first + slip_dumps.front()) / 2, kSlipThr, 1, flagged});
    mix.writes.push_back(MixWrite{(slip_dumps.back() + after_slips) / 2, kSlipThr, 0, mix_plan.loop});
    const uint64_t anchor = static_cast<uint64_t>(static_cast<int64_t>(slip_dumps.front() + mix_plan.loop.update_delay) +
                                                  slip.snap_from_apply);
    const uint64_t phase = anchor % mix_plan.snap_period;
    uint64_t snap = harness.read_time() + 100;
    snap += (phase + mix_plan.snap_period - snap % mix_plan.snap_period) % mix_plan.snap_period;
    mix.snap_at = snap;
    std::printf("slip dumps from %llu to %llu, next dump at %llu, snapshots from %llu every %u, gap at %llu\n",
                static_cast<unsigned long long>(slip_dumps.front()), static_cast<unsigned long long>(slip_dumps.back()),
                static_cast<unsigned long long>(after_slips), static_cast<unsigned long long>(snap), mix_plan.snap_period,
                static_cast<unsigned long long>(gap_at));
  };
  const MixRun mix = run_mix_design(h, plan);
  const EpisodeModel model = run_mix_model(h, plan, mix);
  print_loop_events(mix, model);
  compare_mix(h, plan, mix, model);

  // SLIP EVENTS AND MEASUREMENTS
  const auto events = events_with(mix.run.events, {kEventCycleSlip});
  h.expect_eq(events.size(), slip.slips, "one EV_CYCLE_SLIP per flagged dump");
  for (size_t j = 0; j < events.size() && j < slip_dumps.size(); j++) {
    h.expect_eq(events[j][1], slip_dumps[j], "EV_CYCLE_SLIP at flagged dump " + std::to_string(j));
  }
  std::vector<uint64_t> applies;
  for (uint64_t dump : slip_dumps) applies.push_back(dump + plan.loop.update_delay);
  const uint64_t stream_end = mix.scene.gap_end[0] + mix.scene.satellites.at(0).samples.size();
  std::vector<std::vector<uint64_t>> meas;
  for (const auto& record : mix.run.meas) {
    if (record_channel(record) == 0 && record[1] < stream_end) meas.push_back(record);
  }
  unsigned marked = 0;
  unsigned gap_marks = 0;
  uint64_t previous = 0;
  for (size_t m = 0; m < meas.size(); m++) {
    const uint64_t time = meas[m][1];
    bool expected = false;
    for (uint64_t apply : applies) expected = expected || (m > 0 && previous < apply && apply <= time);
    const bool bad = gap_at != 0 && m > 0 && gap_at + slip.gap_length > previous && gap_at < time;
    const bool slipped = (meas[m][0] >> 27) & 1u;
    const bool discontinuous = (meas[m][0] >> 25) & 1u;
    std::printf("measurement at %llu: slip %d, discontinuous %d, valid %d; expected slip %d, bad sample %d\n",
                static_cast<unsigned long long>(time), slipped, discontinuous, static_cast<int>(record_valid(meas[m])), expected,
                bad);
    h.expect_eq(slipped, expected, "bit 27 of the measurement at " + std::to_string(time));
    if (m >= 2) h.expect_eq(discontinuous, expected || bad, "bit 25 of the measurement at " + std::to_string(time));
    if (bad) h.expect(!record_valid(meas[m]), "the measurement after the bad samples is invalid");
    h.expect_eq((meas[m][0] >> 26) & 1u, 0, "no secondary sync");
    marked += slipped;
    gap_marks += bad;
    previous = time;
  }
  unsigned intervals = 0;
  for (size_t m = 1; m < meas.size(); m++) {
    bool holds = false;
    for (uint64_t apply : applies) holds = holds || (meas[m - 1][1] < apply && apply <= meas[m][1]);
    intervals += holds;
  }
  h.expect_eq(marked, intervals, "one marked measurement per snapshot interval that holds a slip");
  h.expect(marked >= 1, "a measurement reports a slip");
  if (gap_at != 0) h.expect_eq(gap_marks, 1, "one measurement follows the bad samples");
  h.expect(!meas.empty() && meas.back()[1] > after_slips + plan.loop.update_delay + slip.snap_period,
           "measurements past the last slip");
}

// Two slip updates 372 samples apart between two snapshots 1,000 samples apart
void test_slip_mark_pair(Harness& h) {
  SlipPlan slip;
  slip.scene = "slip_mark_short";
  slip.slips = 2;
  slip.snap_period = 1000;
  slip.snap_from_apply = -100;
  run_slip_probe(h, slip);
}

// A slip update that applies in the sample of a snapshot
void test_slip_mark_snap(Harness& h) {
  SlipPlan slip;
  slip.scene = "slip_mark_short";
  slip.snap_from_apply = 0;
  run_slip_probe(h, slip);
}

// A slip update that applies in the sample after a snapshot
void test_slip_mark_after_snap(Harness& h) {
  SlipPlan slip;
  slip.scene = "slip_mark_short";
  slip.snap_from_apply = -1;
  run_slip_probe(h, slip);
}

// A slip update, then four bad samples before the next snapshot, which takes the channel
// back through PULL_IN
void test_slip_mark_gap(Harness& h) {
  SlipPlan slip;
  slip.scene = "slip_mark_gap";
  slip.gap_first = 7000;
  slip.gap_length = 4;
  slip.snap_from_apply = -5;
  slip.length = 11500;
  run_slip_probe(h, slip);
}

const TestRegistrar kDumpLengthChange("dump_length_change", test_dump_length_change);
const TestRegistrar kDumpLengthSteps("dump_length_steps", test_dump_length_steps);
const TestRegistrar kDumpLengthL2c("dump_length_l2c", test_dump_length_l2c);
const TestRegistrar kDumpLengthOdd("dump_length_odd", test_dump_length_odd);
const TestRegistrar kDumpLengthCommands("dump_length_commands", test_dump_length_commands);
const TestRegistrar kCommitStopIdle("commit_stop_idle", test_commit_stop_idle);
const TestRegistrar kCommitFirstDump("commit_first_dump", test_commit_first_dump);
const TestRegistrar kCommitNearLoad("commit_near_load", test_commit_near_load);
const TestRegistrar kCommitBeforeLoad("commit_before_load", test_commit_before_load);
const TestRegistrar kCommitIdleStopping("commit_idle_stopping", test_commit_idle_stopping);
const TestRegistrar kCommitStopInDump("commit_stop_in_dump", test_commit_stop_in_dump);
const TestRegistrar kCommitTwice("commit_twice", test_commit_twice);
const TestRegistrar kDumpLengthE1("dump_length_e1", test_dump_length_e1);
const TestRegistrar kSlipMark("slip_mark", test_slip_mark);
const TestRegistrar kSlipMarkShort("slip_mark_short", test_slip_mark_short);
const TestRegistrar kSlipMarkPair("slip_mark_pair", test_slip_mark_pair);
const TestRegistrar kSlipMarkSnap("slip_mark_snap", test_slip_mark_snap);
const TestRegistrar kSlipMarkAfterSnap("slip_mark_after_snap", test_slip_mark_after_snap);
const TestRegistrar kSlipMarkGap("slip_mark_gap", test_slip_mark_gap);

}  // namespace

}  // namespace tb
