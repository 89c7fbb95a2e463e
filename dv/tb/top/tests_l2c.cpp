#include <cmath>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>

#include "tests_common.h"

namespace tb {

namespace {

// EVENT CODES AND REGISTERS
constexpr unsigned kEventLossOfLock = 0x03;
constexpr unsigned kEventLost = 0x04;
constexpr unsigned kEventLoadLate = 0x05;
constexpr unsigned kEventUpdateLate = 0x06;
constexpr unsigned kEventHandoverAbort = 0x07;
constexpr unsigned kEventHandoverDone = 0x08;
constexpr unsigned kEventSync = 0x10;
constexpr unsigned kEventCycleSlip = 0x11;
constexpr unsigned kEventClDone = 0x1A;
constexpr unsigned kEventHandoverCm = 0x1B;
constexpr uint16_t kUpdateDelay = 0x030;
constexpr uint16_t kCmdDrops = 0x49C;
constexpr uint16_t kCoastCtrl = 0x4A0;
constexpr uint16_t kBumpCtrl = 0x4B0;
constexpr uint16_t kHandoverRetryReg = 0x4B8;
constexpr uint16_t kReacqStep = 0x530;
constexpr uint16_t kReacqCtrl = 0x534;
constexpr uint16_t kReacqDwellL2 = 0x540;
constexpr uint16_t kHandoverIfL1 = 0x544;
constexpr uint16_t kHandoverIfL2 = 0x548;
constexpr uint16_t kStartCl = 0x58;
constexpr uint16_t kJobWord8 = 0x234;
constexpr uint32_t kTmboc = 0x20000051u;
constexpr uint64_t kRecordLag = 200;  // samples for a 32-channel burst of records to leave
constexpr uint16_t kStartLead = 0x500;
constexpr uint32_t kL2Ratio = 3346727763u;  // 60/77 x 2^32
constexpr unsigned kL1Profile = 0;
constexpr unsigned kL2Profile = 1;

unsigned code_of(const std::vector<uint64_t>& record) { return (record[0] >> 16) & 0xFFu; }
unsigned channel_of(const std::vector<uint64_t>& record) { return (record[0] >> 8) & 0xFFu; }
unsigned flags_of(const std::vector<uint64_t>& record) { return (record[0] >> 32) & 0xFFu; }
uint32_t arg(const std::vector<uint64_t>& record, unsigned index) {
  return static_cast<uint32_t>(record[2 + index / 2] >> (32 * (index % 2)));
}
int bin_step_of(unsigned flags) { return (flags >> 3) & 1u ? -1 : ((flags >> 7) & 1u ? 1 : 0); }

bool loop_event(unsigned code) {
  return code == kEventTrack || code == kEventLossOfLock || code == kEventLost || code == kEventLoadLate ||
         code == kEventUpdateLate || code == kEventCycleSlip || code == kEventSync;
}

// Loop settings of both bands. Dumps are 4,092 samples on either band, so one carrier loop
// serves both, with the code aiding of each band.
mls::LoopSettings l2c_settings() {
  mls::LoopSettings settings = track_settings();
  settings.profiles[kL2Profile] = mls::LoopProfile{283400, 37800, 0, 100000, 20000, 20, 3579139, false};
  return settings;
}

// Writes the shadow set of a channel with its profile and handover fields and commits it.
void program_any(Harness& h, unsigned channel, const mls::ChannelConfig& config, unsigned profile) {
  const uint32_t cfg = config.signal | config.band << 1 | config.arm_s1 << 2 | config.arm_s2 << 6 | profile << 11 |
                       uint32_t{config.auto_handover} << 13 | config.paired << 14;
  const uint32_t words[] = {cfg,           config.code_len, config.dump_chips, config.sec_len, config.cm_taps,
                            config.cm_init, config.cl_taps,  config.cl_init,    config.cl_len};
  for (unsigned k = 0; k < 9; k++) h.lite_write_ok(channel_register(channel, static_cast<uint16_t>(4 * k)), words[k]);
  h.lite_write_ok(channel_register(channel, kCommit), 1);
  h.expect_eq(h.lite_read_ok(channel_register(channel, kCommit)), 0, "commit of an idle channel applies at once");
}

// CL position of the signal at a sample, from the scenario truth.
uint64_t true_cl_count(const mls::Scenario& scenario, uint64_t gap_end, uint64_t time) {
  const double start = scenario.value("chip_at_sample0");
  const double chips = start + scenario.value("code_rate") * (static_cast<double>(time) - static_cast<double>(gap_end));
  const uint64_t moved = static_cast<uint64_t>(std::floor(chips / 2)) - static_cast<uint64_t>(std::floor(start / 2));
  return (static_cast<uint64_t>(scenario.value("cl_count_at_sample0")) + moved) % scenario.config.cl_len;
}

// BENCH
struct Stream {
  bool used = false;
  mls::Scenario scenario;
  uint64_t gap_end = 0;
  unsigned width = 4;
  unsigned format = 0;
};

class Bench {
 public:
  explicit Bench(Harness& harness) : h(harness) {}

  // Drives the given case folders on L1 and L2 (an empty name leaves the band off).
  void streams(const std::string& l1, const std::string& l2) {
    const std::string folders[2] = {l1, l2};
    const uint64_t lead_in = 300 + h.random() % 64;
    uint32_t ctrl = 0;
    for (unsigned b = 0; b < 2; b++) {
      if (folders[b].empty()) continue;
      Stream& s = band[b];
      s.used = true;
      s.scenario = mls::load_scenario(case_folder(folders[b]));
      s.width = static_cast<unsigned>(s.scenario.value("width"));
      s.format = static_cast<unsigned>(s.scenario.value("format"));
      h.expect_eq(s.width, h.build.sample_width, "scenario sample width matches the build");
      h.expect_eq(s.scenario.config.band, b, "scenario band");
      h.fe[b].load_file(case_folder(folders[b]) + "/samples.bin");
      h.fe[b].set_lead_in(lead_in);
      ctrl |= (1u << b) | (s.format << (2 + b));
    }
    h.lite_write_ok(kCtrl, ctrl);
    h.cycles(22 * (lead_in + 100));
    for (unsigned b = 0; b < 2; b++) {
      if (!band[b].used) continue;
      band[b].gap_end = uint64_t{h.lite_read_ok(fe_register(b, 0x14))} << 32 | h.lite_read_ok(fe_register(b, 0x10));
      h.expect(band[b].gap_end != 0, "GAP_END reports the first stream sample");
    }
  }

  void rings_and_loop(const mls::LoopSettings& loop) {
    settings = loop;
    ring_program(h, events, 2, kEventRingBase, 8);
    ring_program(h, corr, 1, kCorrRingBase, 9);
    ring_program(h, meas, 0, kMeasRingBase, 9);
    program_loop(h, settings);
    h.lite_write_ok(kBumpCtrl, settings.bump_limit);
    h.lite_write_ok(kCoastCtrl, settings.coast_window | settings.return_dumps << 16);
    h.expect_eq(h.lite_read_ok(kUpdateDelay), settings.update_delay, "UPDATE_DELAY");
    calibrate(h, clock);
  }

  void snapshots(uint64_t epoch, uint32_t period) {
    snap_epoch = epoch;
    snap_period = period;
    h.lite_write_ok(kSnapEpochLo, static_cast<uint32_t>(epoch));
    h.lite_write_ok(kSnapEpochHi, static_cast<uint32_t>(epoch >> 32));
    h.lite_write_ok(kSnapPeriod, period);
    h.lite_write_ok(kSnapCtrl, 1);
  }

  mls::Sample sample(unsigned b, uint64_t time) const {
    const Stream& s = band[b];
    if (!s.used || time < s.gap_end || time >= s.gap_end + s.scenario.samples.size()) return mls::Sample{0, 0, true};
    return mls::to_level(s.scenario.samples[time - s.gap_end], s.width, s.format);
  }

  uint64_t stream_end() const {
    uint64_t end = UINT64_MAX;
    for (const Stream& s : band) {
      if (s.used) end = std::min<uint64_t>(end, s.gap_end + s.scenario.samples.size());
    }
    return end;
  }

  void drain() {
    for (auto& record : ring_drain(h, corr)) seen.corr.push_back(record);
    for (auto& record : ring_drain(h, meas)) seen.meas.push_back(record);
    const size_t first_new = seen.events.size();
    for (auto& record : ring_drain(h, events)) {
      std::printf("event 0x%02x channel %u flags 0x%02x arg0 0x%08x at T %llu\n", code_of(record), channel_of(record),
                  flags_of(record), arg(record, 0), static_cast<unsigned long long>(record[1]));
      seen.events.push_back(record);
    }
    if (on_poll) on_poll(first_new);
  }

  void run_until(uint64_t time) {
    h.expect(time + 100 < stream_end(), "the stream outlasts the run");
    while (h.read_time() < time) {
      h.cycles(22 * 1000);
      drain();
    }
  }

  // Next event of the code (and channel, unless 0xFF) after the cursor, failing at the limit.
  std::vector<uint64_t> wait_event(unsigned code, unsigned channel, uint64_t limit, size_t& cursor) {
    for (;;) {
      for (; cursor < seen.events.size(); cursor++) {
        const auto& record = seen.events[cursor];
        if (code_of(record) == code && (channel == 0xFF || channel_of(record) == channel)) return seen.events[cursor++];
      }
      char text[96];
      std::snprintf(text, sizeof(text), "event 0x%02x of channel %u before sample %llu", code, channel,
                    static_cast<unsigned long long>(limit));
      h.expect(h.read_time() < limit && h.read_time() + 100 < stream_end(), text);
      h.cycles(22 * 500);
      drain();
    }
  }

  // Actions of the verification unit and the host, each taken before the step of its sample.
  using Actions = std::multimap<uint64_t, std::function<void(mls::TrackModel&)>>;

  void model_run(mls::TrackModel& model, uint64_t first, uint64_t last, const Actions& actions = {}) const {
    for (uint64_t time = first; time <= last; time++) {
      for (auto entry = actions.lower_bound(time); entry != actions.end() && entry->first == time; ++entry) {
        entry->second(model);
      }
      model.step(sample(0, time), sample(1, time), time);
    }
  }

  std::unique_ptr<mls::TrackModel> model() const {
    auto built = std::make_unique<mls::TrackModel>(h.build, kTmboc, settings);
    if (snap_period != 0) built->set_snapshots(snap_epoch, snap_period);
    return built;
  }

  // Every correlator record, loop-engine event and measurement record against the model. With a
  // channel list only the correlator records of those channels are compared.
  void compare(const mls::TrackModel& model, uint64_t last_time, bool measurements,
               const std::vector<unsigned>& only = {}) {
    auto chosen = [&](unsigned channel) { return only.empty() || std::find(only.begin(), only.end(), channel) != only.end(); };
    std::vector<std::vector<uint64_t>> seen_corr;
    std::vector<mls::CorrRecord> model_corr;
    for (const auto& record : seen.corr) {
      if (chosen(channel_of(record))) seen_corr.push_back(record);
    }
    size_t expected = 0;
    for (const auto& record : model.corr_records) {
      if (!chosen((record[0] >> 8) & 0xFFu)) continue;
      model_corr.push_back(record);
      expected += record[1] + kRecordLag < last_time;
    }
    std::printf("correlator records: %zu seen, %zu expected\n", seen_corr.size(), expected);
    h.expect(seen_corr.size() >= expected, "every dump of the model has a correlator record");
    compare_records(h, seen_corr, model_corr, "correlator record");
    if (!only.empty()) return;

    std::vector<std::vector<uint64_t>> loop_events;
    for (const auto& record : seen.events) {
      if (loop_event(code_of(record))) loop_events.push_back(record);
    }
    std::vector<mls::EventRecord> expected_events;
    for (const auto& record : model.events) {
      if (record[1] + kRecordLag < last_time) expected_events.push_back(record);
    }
    std::printf("loop-engine events: %zu seen, %zu expected\n", loop_events.size(), expected_events.size());
    for (const auto& record : expected_events) {
      std::printf("model event 0x%02x channel %u at %llu\n", static_cast<unsigned>((record[0] >> 16) & 0xFFu),
                  static_cast<unsigned>((record[0] >> 8) & 0xFFu), static_cast<unsigned long long>(record[1]));
    }
    h.expect_eq(loop_events.size(), expected_events.size(), "loop-engine events");
    compare_records(h, loop_events, expected_events, "loop-engine event");

    if (!measurements) return;
    std::printf("measurement records: %zu seen, %zu expected\n", seen.meas.size(), model.meas_records.size());
    h.expect(!seen.meas.empty() && seen.meas.size() + h.build.channels >= model.meas_records.size(),
             "measurement records written");
    compare_records(h, seen.meas, model.meas_records, "measurement record");
  }

  // States of a channel after each of its dumps, seen and expected.
  void print_states(const mls::TrackModel& model, unsigned channel) const {
    std::string seen_states;
    std::string expected_states;
    for (const auto& record : seen.corr) {
      if (channel_of(record) == channel) seen_states += static_cast<char>('0' + ((record[0] >> 16) & 7));
    }
    for (const auto& record : model.corr_records) {
      if (((record[0] >> 8) & 0xFF) == channel) expected_states += static_cast<char>('0' + ((record[0] >> 16) & 7));
    }
    std::printf("channel %u states: seen %s, expected %s\n", channel, seen_states.c_str(), expected_states.c_str());
  }

  Harness& h;
  std::function<void(size_t)> on_poll;  // after each drain, with the index of the first new event
  Stream band[2];
  Ring events;
  Ring corr;
  Ring meas;
  TrackRun seen;
  FrameClock clock;
  mls::LoopSettings settings;
  uint64_t snap_epoch = 0;
  uint32_t snap_period = 0;
};

mls::ChannelConfig l2c_config(const mls::Scenario& scenario, unsigned dump_chips) {
  mls::ChannelConfig config = scenario.config;
  config.dump_chips = dump_chips;
  return config;
}

mls::ChannelConfig l1c_config(const mls::Scenario& scenario, unsigned dump_chips) {
  mls::ChannelConfig config = scenario.config;
  config.dump_chips = dump_chips;
  return config;
}

// Offset of every CL stage cell: a quarter chip from the strongest CM cell toward its stronger
// neighbour, which no event reports, so it comes from the model's CM stage.
int cl_offset(const mls::CmStageResult& cm) { return 8 * (static_cast<int>(cm.cell) - 4) + (cm.lean ? 4 : -4); }

// Compares an EV_CL_DONE or EV_HANDOVER_DONE with the model's CL stage.
void check_cl_event(Harness& h, const std::vector<uint64_t>& event, const mls::ClStageResult& result, unsigned rank) {
  const uint32_t arg0 = result.sweeps | result.detections << 4 | result.bad_sweeps << 8 | result.cell << 12 |
                        result.candidate << 16;
  std::printf("CL stage model: found %d after %u sweeps, cell %u, candidate %u, I %lld Q %lld\n", result.found,
              result.sweeps, result.cell, result.candidate, static_cast<long long>(result.acc_i),
              static_cast<long long>(result.acc_q));
  h.expect_eq(flags_of(event) & 1u, result.found, "CL phase found as in the model");
  h.expect_eq((flags_of(event) >> 4) & 7u, rank, "rank field of the CL event");
  h.expect_eq(arg(event, 0), arg0, "sweeps, detections, cell and candidate of the CL stage");
  h.expect_eq(arg(event, 1), result.detection_mask | result.bad_mask, "sweep masks of the CL stage");
  h.expect_eq(arg(event, 2), static_cast<uint32_t>(result.acc_i), "I of the strongest CL cell");
  h.expect_eq(arg(event, 3), static_cast<uint32_t>(result.acc_q), "Q of the strongest CL cell");
}

// Compares an EV_CONFIRM or EV_HANDOVER_CM with the model's CM stage. The high bits carry
// the rank or h in flags 6:4 and the code point in argument 0 bits 31:16.
void check_cm_event(Harness& h, const std::vector<uint64_t>& event, const mls::CmStageResult& result, unsigned rank,
                    uint32_t point) {
  const unsigned flags = uint32_t{result.confirmed} | (result.bin_step < 0 ? 8u : 0u) | rank << 4 |
                         (result.bin_step > 0 ? 0x80u : 0u);
  const uint32_t arg0 = result.rounds | result.detections << 4 | result.bad_rounds << 8 | result.cell << 12 | point << 16;
  std::printf("CM stage model: confirmed %d after %u rounds, cell %u, bin step %d, I %lld Q %lld\n", result.confirmed,
              result.rounds, result.cell, result.bin_step, static_cast<long long>(result.acc_i),
              static_cast<long long>(result.acc_q));
  h.expect_eq(flags_of(event), flags, "flags of the CM event");
  h.expect_eq(arg(event, 0), arg0, "rounds, detections, cell and point of the CM stage");
  h.expect_eq(arg(event, 1), result.detection_mask | result.bad_mask, "round masks of the CM stage");
  h.expect_eq(arg(event, 2), static_cast<uint32_t>(result.acc_i), "I of the strongest CM cell");
  h.expect_eq(arg(event, 3), static_cast<uint32_t>(result.acc_q), "Q of the strongest CM cell");
}

// Host start of a channel at a stamp a few samples ahead, with the CL position for L2C. The
// start state is formed for the apply sample of the stamp.
uint64_t start_any(Bench& bench, unsigned channel, const std::function<mls::TrackStart(uint64_t)>& state_at,
                   mls::TrackStart& start, bool l2c) {
  Harness& h = bench.h;
  const uint64_t stamp = h.read_time() + 20;
  start = state_at(stamp + bench.settings.update_delay);
  const uint32_t words[] = {start.carr_rate, start.code_rate, start.chip, start.code_frac, start.epoch, start.carr_frac};
  for (unsigned k = 0; k < 6; k++) {
    h.lite_write_ok(channel_register(channel, static_cast<uint16_t>(kStartCarrRate + 4 * k)), words[k]);
  }
  if (l2c) h.lite_write_ok(channel_register(channel, kStartCl), start.cl_count);
  // Sent once, as in start_channel, because a second start would replace the pending one
  const uint64_t before = h.now();
  if (!write_in_sample(h, bench.clock, stamp, channel_register(channel, kChannelCmd), 2)) {
    std::printf("start command of channel %u answered after sample %llu (write of %llu cycles)\n", channel,
                static_cast<unsigned long long>(stamp), static_cast<unsigned long long>(h.now() - before));
  }
  // The start takes effect when the lane applies it, UPDATE_DELAY samples after the stamp
  h.expect_eq(h.lite_read_ok(channel_register(channel, kChannelState)), 0, "STATE reads IDLE until the start applies");
  return stamp;
}

// Start state of the L2C truth at sample A, moved by an offset in composite chips.
mls::TrackStart l2c_truth(const Stream& stream, uint64_t apply, double offset) {
  const mls::Scenario& scenario = stream.scenario;
  const double elapsed = static_cast<double>(apply) - static_cast<double>(stream.gap_end);
  const double period = 2.0 * scenario.config.code_len;
  const double chips = scenario.value("chip_at_sample0") + scenario.value("code_rate") * elapsed + offset;
  const double cycles = scenario.value("doppler_cycles_per_sample") * elapsed;
  mls::TrackStart start;
  start.chip = static_cast<uint32_t>(std::fmod(std::floor(chips), period));
  start.epoch = static_cast<uint32_t>(std::floor(chips / period)) & 0xFFFFu;
  start.code_frac = static_cast<uint32_t>((chips - std::floor(chips)) * 4294967296.0);
  start.carr_frac = static_cast<uint32_t>((cycles - std::floor(cycles)) * 4294967296.0);
  start.code_rate = static_cast<uint32_t>(std::llround(scenario.value("code_rate") * 4294967296.0));
  start.carr_rate = static_cast<uint32_t>(std::llround(scenario.value("doppler_cycles_per_sample") * 4294967296.0));
  const uint64_t moved = static_cast<uint64_t>(std::floor(chips) / 2) - static_cast<uint64_t>(scenario.value("chip_at_sample0")) / 2;
  start.cl_count = static_cast<uint32_t>((static_cast<uint64_t>(scenario.value("cl_count_at_sample0")) + moved) %
                                         scenario.config.cl_len);
  return start;
}

// CM JOB, CONFIRMATION AND CL STAGE TO TRACK
// With refuse, UPDATE_DELAY is two samples until the CL stage's load is refused, and the
// rerun of the confirmation from rank 0 loads the channel.
void run_cm_confirm_cl(Harness& h, bool refuse) {
  Bench bench(h);
  bench.streams("", refuse ? "l2c_track_long" : "l2c_track");
  const Stream& l2 = bench.band[1];
  mls::LoopSettings settings = l2c_settings();
  bench.rings_and_loop(settings);
  const mls::ChannelConfig config = l2c_config(l2.scenario, 2 * l2.scenario.config.code_len);
  program_any(h, 0, config, kL2Profile);
  bench.snapshots(h.read_time() + 60000, 2046);

  // JOB
  const unsigned points = h.build.fft_points;
  mls::AcqJob job;
  job.id = 0x5C;
  job.channel = 0;
  job.band = 1;
  job.signal = 1;
  job.confirm = true;
  job.cap_shift = 2;
  job.carr_word = static_cast<uint32_t>(
      std::llround((l2.scenario.value("doppler_cycles_per_sample") + 40.0 / 16.368e6) * 4294967296.0));
  job.code_rate = 0x80000000u;
  job.dwell = 2 * 2 * l2.scenario.config.code_len;
  job.step = mls::grid_step(points, job.dwell);
  job.bin_first = -1;
  job.bin_count = 3;
  job.thr_floor = 0x0800;
  job.thr_second = 0x0180;
  job.window = 2 * points / l2.scenario.config.code_len + 1;
  job.confirm_m = 1;
  job.confirm_n = 1;
  job.confirm_thr = 0x60;
  h.expect_eq(push_job(h, job), 0, "job push");

  size_t cursor = 0;
  const uint64_t limit = h.read_time() + (refuse ? 260000 : 140000);
  const std::vector<uint64_t> result = bench.wait_event(kEventAcqResult, 0, limit, cursor);
  h.expect((result[3] >> 10) & 1u, "acquisition passes the floor test");
  auto sample_at = [&](uint64_t time) { return bench.sample(1, time); };
  auto cm_setup = [&](unsigned rank, uint64_t first_dwell) {
    const int bin = static_cast<int8_t>((result.at(4 + rank) >> 24) & 0xFFu);
    const uint64_t point = (result.at(4 + rank) >> 32) & 0xFFFFu;
    mls::CmStageSetup setup;
    setup.config = config;
    setup.reference = result.at(1);
    setup.base = (static_cast<unsigned __int128>(point) * (2 * config.code_len) << 32) / points;
    setup.code_rate = job.code_rate;
    for (int s = -1; s <= 1; s++) {
      const __int128 product = static_cast<__int128>(bin + s) * static_cast<__int128>(job.step);
      setup.rates[s + 1] = job.carr_word + static_cast<uint32_t>(product >> __builtin_ctz(points));
    }
    setup.start = first_dwell;
    setup.dwell = job.dwell;
    setup.confirm_m = job.confirm_m;
    setup.confirm_n = job.confirm_n;
    setup.threshold = job.confirm_thr;
    return setup;
  };
  constexpr uint32_t kShortDelay = 2;
  Bench::Actions actions;
  if (refuse) {
    h.lite_write_ok(kUpdateDelay, kShortDelay);
    const uint64_t at = h.read_time();
    actions.emplace(at, [](mls::TrackModel& model) { model.set_update_delay(kShortDelay); });
  }

  // CM AND CL STAGES OF ONE RUN OF THE TASK
  auto run_stages = [&](uint32_t delay) {
    std::vector<uint64_t> confirm;
    mls::CmStageResult cm;
    do {
      confirm = bench.wait_event(kEventConfirm, 0, limit, cursor);
      const unsigned tested = (flags_of(confirm) >> 4) & 7u;
      cm = mls::cm_stage(cm_setup(tested, confirm[1]), sample_at);
      check_cm_event(h, confirm, cm, tested, static_cast<uint32_t>((result.at(4 + tested) >> 32) & 0xFFFFu));
    } while (!(flags_of(confirm) & 1u));
    const std::vector<uint64_t> done = bench.wait_event(kEventClDone, 0, limit, cursor);

    const unsigned rank = (flags_of(confirm) >> 4) & 7u;
    const int bin = static_cast<int8_t>((result.at(4 + rank) >> 24) & 0xFFu);
    const uint64_t point = (arg(confirm, 0) >> 16) & 0xFFFFu;
    const int step = bin_step_of(flags_of(confirm));
    const __int128 product = static_cast<__int128>(bin + step) * static_cast<__int128>(job.step);
    mls::ClStageSetup setup;
    setup.config = config;
    setup.reference = result.at(1);
    setup.base = (static_cast<unsigned __int128>(point) * (2 * config.code_len) << 32) / points;
    setup.code_rate = job.code_rate;
    setup.offset = cl_offset(cm);
    setup.carr_rate = job.carr_word + static_cast<uint32_t>(product >> __builtin_ctz(points));
    setup.start = done[1];
    setup.dwell = job.dwell;
    setup.confirm_m = job.confirm_m;
    setup.confirm_n = job.confirm_n;
    setup.threshold = job.confirm_thr;
    setup.update_delay = delay;
    const mls::ClStageResult stage = mls::cl_stage(setup, sample_at);
    check_cl_event(h, done, stage, rank);
    h.expect(stage.found, "the model finds the CL phase");
    const uint64_t truth = true_cl_count(l2.scenario, l2.gap_end, stage.apply);
    std::printf("load at %llu: chip %u epoch %u CL position %u, truth %llu\n", static_cast<unsigned long long>(stage.apply),
                stage.load.chip, stage.load.epoch, stage.load.cl_count, static_cast<unsigned long long>(truth));
    h.expect_eq(stage.load.cl_count, truth, "the model's CL position is the signal's");
    return stage;
  };
  mls::ClStageResult stage = run_stages(refuse ? kShortDelay : settings.update_delay);
  uint64_t model_first = stage.apply;

  // REFUSED LOAD AND RERUN
  if (refuse) {
    const std::vector<uint64_t> late = bench.wait_event(kEventLoadLate, 0, limit, cursor);
    h.lite_write_ok(kUpdateDelay, settings.update_delay);
    const uint64_t at = h.read_time();
    const uint32_t restored = settings.update_delay;
    actions.emplace(at, [restored](mls::TrackModel& model) { model.set_update_delay(restored); });
    h.expect_eq(h.lite_read_ok(channel_register(0, kChannelState)), 0, "the channel stays IDLE after the refusal");
    const mls::ClStageResult refused = stage;
    const uint64_t refused_at = late[1];
    actions.emplace(refused_at, [refused, refused_at](mls::TrackModel& model) {
      model.load(0, refused.apply, refused.load, mls::LoadKind::kConfirm, refused_at);
    });
    stage = run_stages(settings.update_delay);
    h.expect(stage.apply > refused_at, "the rerun states its load after the refusal");
  }
  const mls::ClStageResult loaded = stage;
  actions.emplace(loaded.apply - 1, [loaded](mls::TrackModel& model) { model.load(0, loaded.apply, loaded.load); });

  // TRACKING AFTER THE LOAD
  bench.run_until(stage.apply + (refuse ? 90000 : 50000));
  h.cycles(22 * 100);
  bench.drain();
  const uint64_t last_time = h.read_time();
  auto model = bench.model();
  model->add_channel(0, config, l2.scenario.code, kL2Profile);
  bench.model_run(*model, std::min({model_first, bench.snap_epoch, actions.begin()->first}) - 1, last_time, actions);
  bench.print_states(*model, 0);
  bool tracked = false;
  for (const auto& event : model->events) tracked = tracked || ((event[0] >> 16) & 0xFFu) == kEventTrack;
  h.expect(tracked, "the model reaches TRACK");
  bench.compare(*model, last_time, true);
  h.expect_eq(h.lite_read_ok(channel_register(0, kChannelState)), 2, "channel in TRACK");
  if (refuse) h.expect_eq(h.lite_read_ok(kCmdDrops), 0, "no load dropped");
}

void test_l2c_cm_confirm_cl(Harness& h) { run_cm_confirm_cl(h, false); }

// REFUSED CL-STAGE LOAD
void test_load_refused_cl(Harness& h) { run_cm_confirm_cl(h, true); }

// CM job settings of the CL-stage tests on the l2c_track stream
mls::AcqJob cm_job(const Harness& h, const Stream& l2) {
  const unsigned points = h.build.fft_points;
  mls::AcqJob job;
  job.channel = 0;
  job.band = 1;
  job.signal = 1;
  job.cap_shift = 2;
  job.carr_word = static_cast<uint32_t>(
      std::llround((l2.scenario.value("doppler_cycles_per_sample") + 40.0 / 16.368e6) * 4294967296.0));
  job.code_rate = 0x80000000u;
  job.dwell = 2 * 2 * l2.scenario.config.code_len;
  job.step = mls::grid_step(points, job.dwell);
  job.bin_first = -1;
  job.bin_count = 3;
  job.thr_floor = 0x0800;
  job.thr_second = 0x0180;
  job.window = 2 * points / l2.scenario.config.code_len + 1;
  job.confirm_m = 1;
  job.confirm_n = 1;
  job.confirm_thr = 0x60;
  return job;
}

// CONFIRMATIONS REFUSED AND REJECTED
// One L2 stream and one CM channel whose CL_INIT is not the signal's. A CM job with
// confirm_m 0 ends its task with one event that ran no dwell, and an E1C job on the L2 band is
// refused at its push. A CM job whose candidate the CM stage confirms then runs a CL stage that
// cannot match the signal's CL code.
void test_acq_confirm_outcomes(Harness& h) {
  Bench bench(h);
  bench.streams("", "l2c_track");
  const Stream& l2 = bench.band[1];
  bench.rings_and_loop(l2c_settings());
  mls::ChannelConfig config = l2c_config(l2.scenario, 2 * l2.scenario.config.code_len);
  config.cl_init ^= 0x155u;
  program_any(h, 0, config, kL2Profile);
  const unsigned points = h.build.fft_points;
  size_t cursor = 0;

  const mls::AcqJob job = cm_job(h, l2);

  // Result against the model, from the samples of its own capture
  auto model_result = [&](const mls::AcqJob& pushed, const std::vector<uint64_t>& result) {
    std::vector<mls::Sample> dwell_samples;
    for (uint64_t n = 0; n < pushed.dwell; n++) dwell_samples.push_back(bench.sample(1, result[1] + n));
    const mls::AcqRun run =
        mls::run_job(dwell_samples, nullptr, pushed, config, l2.scenario.code, kTmboc, 13120, points, result[1]);
    const auto expected = run.result.record();
    std::printf("job 0x%02x result, seen and expected:%s\n", pushed.id, beats_text(result, expected.data(), 16).c_str());
    h.expect(std::equal(expected.begin(), expected.end(), result.begin()),
             "EV_ACQ_RESULT of job " + std::to_string(pushed.id) + " equals the model's");
  };
  // A task that ran no dwell: its flag, the job's channel and id, and T_c as its sample
  auto check_no_dwell = [&](const std::vector<uint64_t>& event, const std::vector<uint64_t>& result, unsigned flag,
                            const std::string& what) {
    h.expect_eq(flags_of(event) & 0x7u, flag, what + ": flags");
    h.expect_eq((event[0] >> 24) & 0xFFu, (result[0] >> 24) & 0xFFu, what + ": job id");
    h.expect_eq(channel_of(event), 0, what + ": channel");
    h.expect_eq(event[1], result[1], what + ": sample T_c");
    h.expect_eq(arg(event, 0) & 0xFFFFu, 0, what + ": no round run");
    h.expect_eq(arg(event, 1), 0, what + ": no round masks");
  };

  // BAD SETTING
  mls::AcqJob refused = job;
  refused.id = 0x71;
  refused.confirm = true;
  refused.confirm_m = 0;
  h.expect_eq(push_job(h, refused), 0, "push of the job with confirm_m 0");
  const std::vector<uint64_t> refused_result = bench.wait_event(kEventAcqResult, 0, h.read_time() + 60000, cursor);
  model_result(refused, refused_result);
  h.expect(((refused_result[3] >> 12) & 0xFu) > 0, "the job has candidates");
  const std::vector<uint64_t> bad = bench.wait_event(kEventConfirm, 0, h.read_time() + 20000, cursor);
  check_no_dwell(bad, refused_result, 0x4u, "confirmation with confirm_m 0");

  // E1C ON THE L2 BAND
  // Signal value 3 is E1C, which the queue refuses on the L2 band, so neither a result nor a
  // confirmation follows. A task of an unsupported signal can only come from a job that bypasses
  // the queue, which the verification unit bench drives.
  mls::AcqJob reserved = job;
  reserved.id = 0x72;
  reserved.signal = 3;
  reserved.confirm = true;
  h.expect_eq(push_job(h, reserved), 2, "push of an E1C job on the L2 band is refused");
  h.expect_eq(h.lite_read_ok(kJobStatus) & 0xFu, 0, "nothing queued after the refused push");

  // CL STAGE THAT REJECTS EVERY CANDIDATE
  mls::AcqJob searched = job;
  searched.id = 0x73;
  searched.confirm = true;
  h.expect_eq(push_job(h, searched), 0, "push of the CM job with confirmation");
  const std::vector<uint64_t> result = bench.wait_event(kEventAcqResult, 0, h.read_time() + 60000, cursor);
  model_result(searched, result);
  auto sample_at = [&](uint64_t time) { return bench.sample(1, time); };
  auto base_of = [&](uint64_t point) { return (static_cast<unsigned __int128>(point) * (2 * config.code_len) << 32) / points; };
  std::vector<uint64_t> confirm;
  mls::CmStageResult cm;
  do {
    confirm = bench.wait_event(kEventConfirm, 0, h.read_time() + 60000, cursor);
    const unsigned tested = (flags_of(confirm) >> 4) & 7u;
    const int bin = static_cast<int8_t>((result.at(4 + tested) >> 24) & 0xFFu);
    const uint64_t point = (result.at(4 + tested) >> 32) & 0xFFFFu;
    mls::CmStageSetup setup;
    setup.config = config;
    setup.reference = result.at(1);
    setup.base = base_of(point);
    setup.code_rate = searched.code_rate;
    for (int step = -1; step <= 1; step++) {
      const __int128 product = static_cast<__int128>(bin + step) * static_cast<__int128>(searched.step);
      setup.rates[step + 1] = searched.carr_word + static_cast<uint32_t>(product >> __builtin_ctz(points));
    }
    setup.start = confirm[1];
    setup.dwell = searched.dwell;
    setup.confirm_m = searched.confirm_m;
    setup.confirm_n = searched.confirm_n;
    setup.threshold = searched.confirm_thr;
    cm = mls::cm_stage(setup, sample_at);
    check_cm_event(h, confirm, cm, tested, static_cast<uint32_t>(point));
  } while (!(flags_of(confirm) & 1u));
  const std::vector<uint64_t> done = bench.wait_event(kEventClDone, 0, h.read_time() + 80000, cursor);
  const unsigned rank = (flags_of(confirm) >> 4) & 7u;
  const int bin = static_cast<int8_t>((result.at(4 + rank) >> 24) & 0xFFu);
  const int step = bin_step_of(flags_of(confirm));
  const __int128 product = static_cast<__int128>(bin + step) * static_cast<__int128>(searched.step);
  mls::ClStageSetup setup;
  setup.config = config;
  setup.reference = result.at(1);
  setup.base = base_of((arg(confirm, 0) >> 16) & 0xFFFFu);
  setup.code_rate = searched.code_rate;
  setup.offset = cl_offset(cm);
  setup.carr_rate = searched.carr_word + static_cast<uint32_t>(product >> __builtin_ctz(points));
  setup.start = done[1];
  setup.dwell = searched.dwell;
  setup.confirm_m = searched.confirm_m;
  setup.confirm_n = searched.confirm_n;
  setup.threshold = searched.confirm_thr;
  setup.update_delay = bench.settings.update_delay;
  const mls::ClStageResult stage = mls::cl_stage(setup, sample_at);
  check_cl_event(h, done, stage, rank);
  h.expect(!stage.found, "the model's CL stage rejects every candidate");
  bench.run_until(h.read_time() + 2000);
  h.expect_eq(h.lite_read_ok(channel_register(0, kChannelState)), 0, "the channel stays IDLE without a load");
}

// RUNNING JOB ABORTED
// A CM job is aborted a thousand samples into its capture. Its result holds the job's id and
// channel and the aborted flag, and every other field is 0. No EV_JOB_ABORTED is raised.
void test_acq_abort_running(Harness& h) {
  Bench bench(h);
  bench.streams("", "l2c_track");
  const Stream& l2 = bench.band[1];
  bench.rings_and_loop(l2c_settings());
  program_any(h, 0, l2c_config(l2.scenario, 2 * l2.scenario.config.code_len), kL2Profile);
  size_t cursor = 0;
  mls::AcqJob aborted = cm_job(h, l2);
  aborted.id = 0x70;
  h.expect_eq(push_job(h, aborted), 0, "push of the job to abort");
  for (unsigned poll = 0; poll < 200 && !((h.lite_read_ok(kJobStatus) >> 8) & 1u); poll++) h.cycles(22);
  h.expect((h.lite_read_ok(kJobStatus) >> 8) & 1u, "the job runs");
  h.cycles(22 * 1000);
  h.expect((h.lite_read_ok(kJobStatus) >> 8) & 1u, "the job still runs a thousand samples into its capture");
  h.lite_write_ok(kJobCtrl, 2);
  const std::vector<uint64_t> stopped = bench.wait_event(kEventAcqResult, 0, h.read_time() + 20000, cursor);
  const auto beats = mls::aborted_result(aborted).record();
  std::printf("aborted result, seen and expected:%s\n", beats_text(stopped, beats.data(), 16).c_str());
  h.expect(std::equal(beats.begin(), beats.end(), stopped.begin()), "the aborted result holds its id, channel and flag only");
  h.expect_eq(h.lite_read_ok(kJobStatus), 0, "no job runs after the abort");
  bench.run_until(h.read_time() + 2000);
  const auto job_aborted = std::count_if(bench.seen.events.begin(), bench.seen.events.end(),
                                         [](const std::vector<uint64_t>& record) { return code_of(record) == 0x14u; });
  h.expect_eq(job_aborted, 0, "no EV_JOB_ABORTED");
}

// CL JOBS ON ONE CAPTURE
// The first job captures with the truth near the middle of its window. The jobs that reuse
// its capture place the truth at the start and end of the window and just outside it.
void test_l2c_cl_job(Harness& h) {
  Bench bench(h);
  bench.streams("", "l2c_cl");
  const Stream& l2 = bench.band[1];
  bench.rings_and_loop(l2c_settings());
  const mls::ChannelConfig config = l2c_config(l2.scenario, 2 * l2.scenario.config.code_len);
  program_any(h, 0, config, kL2Profile);

  const unsigned points = h.build.fft_points;
  mls::AcqJob job;
  job.id = 0x60;
  job.channel = 0;
  job.band = 1;
  job.signal = 2;
  job.cap_shift = 2;
  job.carr_word = static_cast<uint32_t>(std::llround(l2.scenario.value("doppler_cycles_per_sample") * 4294967296.0));
  job.code_rate = 0x80000000u;
  job.dwell = 2 * 2 * l2.scenario.config.code_len;
  job.step = mls::grid_step(points, job.dwell);
  job.bin_first = -1;
  job.bin_count = 3;
  job.thr_floor = 0x0800;
  job.thr_second = 0x0180;
  job.window = 4;
  const double chips = static_cast<double>(job.dwell) * job.code_rate / 8589934592.0;
  const uint32_t cl_len = config.cl_len;
  auto position_at = [&](uint64_t time) {
    const double elapsed = static_cast<double>(time) - static_cast<double>(l2.gap_end);
    const double cm = (l2.scenario.value("chip_at_sample0") + l2.scenario.value("code_rate") * elapsed) / 2;
    return l2.scenario.value("cl_count_at_sample0") + cm - std::floor(l2.scenario.value("chip_at_sample0") / 2);
  };
  auto wrap = [&](double position) { return static_cast<uint32_t>(std::fmod(std::llround(position) + 4.0 * cl_len, cl_len)); };

  struct Place {
    const char* name;
    double offset;  // c0 minus the truth, in CL chips
    bool inside;
  };
  const Place places[] = {{"middle", chips / 4, true},        {"start", chips / 2 - 4, true},
                          {"end", 4, true},                   {"past the end", -12, false},
                          {"before the start", chips / 2 + 12, false}};
  size_t cursor = 0;
  double truth = 0;
  mls::Buffer capture;
  uint64_t capture_start = 0;
  std::vector<mls::Sample> dwell_samples;
  for (const Place& place : places) {
    const bool first = &place == &places[0];
    job.id++;
    job.reuse = !first;
    job.cl_chip = first ? wrap(position_at(h.read_time() + 40) + place.offset) : wrap(truth + place.offset);
    h.lite_write_ok(kJobWord8, job.cl_chip);
    h.expect_eq(push_job(h, job), 0, "job push");
    const std::vector<uint64_t> result = bench.wait_event(kEventAcqResult, 0, h.read_time() + 60000, cursor);
    if (first) {
      capture_start = result[1];
      truth = position_at(capture_start);
      for (uint64_t n = 0; n < job.dwell; n++) dwell_samples.push_back(bench.sample(1, capture_start + n));
    }
    const mls::AcqRun run = mls::run_job(dwell_samples, first ? nullptr : &capture, job, config, l2.scenario.code, kTmboc,
                                         13120, points, capture_start);
    if (first) capture = run.capture;

    // MODEL AND DESIGN
    const unsigned model_point = run.result.code_points.at(0);
    const unsigned model_lag = (points - model_point) % points;
    const double found = job.cl_chip - model_lag * chips / points;
    const bool hit = std::fabs(std::remainder(found - truth, cl_len)) < 2.0 && model_lag <= points / 2;
    const unsigned seen_point = (result[4] >> 32) & 0xFFFFu;
    const int seen_bin = static_cast<int8_t>((result[4] >> 24) & 0xFFu);
    std::printf("CL job %s: c0 %u truth %.1f, model lag %u bin %d floor %d, design point %u bin %d floor %d\n%s", place.name,
                job.cl_chip, truth, model_lag, run.result.candidates.at(0).bin, run.result.pass_floor, seen_point, seen_bin,
                static_cast<unsigned>((result[3] >> 10) & 1u), beats_text(result, run.result.record().data(), 16).c_str());
    h.expect_eq(result[1], capture_start, "capture start of the reused capture");
    h.expect_eq(hit, place.inside, std::string("the model finds the truth only inside the window (") + place.name + ")");
    h.expect_eq(seen_point, model_point, std::string("peak code point as in the model (") + place.name + ")");
    h.expect_eq(seen_bin, run.result.candidates.at(0).bin, std::string("peak bin as in the model (") + place.name + ")");
    h.expect_eq((result[3] >> 10) & 3u, uint64_t{run.result.pass_floor} | uint64_t{run.result.pass_second} << 1,
                std::string("ratio tests as in the model (") + place.name + ")");
  }
}

// HOST START OF L2C CHANNELS AND BUMP-JUMP STEPS BOTH WAYS
void test_l2c_start_steps(Harness& h) {
  Bench bench(h);
  bench.streams("", "l2c_track");
  const Stream& l2 = bench.band[1];
  mls::LoopSettings settings = l2c_settings();
  settings.bump_limit = 3;
  bench.rings_and_loop(settings);
  const mls::ChannelConfig config = l2c_config(l2.scenario, l2.scenario.config.code_len);
  const double offsets[] = {-0.6, 0.6};
  std::vector<uint64_t> stamps;
  std::vector<mls::TrackStart> starts;
  for (unsigned c = 0; c < 2; c++) program_any(h, c, config, kL2Profile);
  for (unsigned c = 0; c < 2; c++) {
    starts.emplace_back();
    stamps.push_back(start_any(bench, c, [&](uint64_t apply) { return l2c_truth(l2, apply, offsets[c]); }, starts.back(), true));
    std::printf("channel %u started at stamp %llu: chip %u CL position %u\n", c,
                static_cast<unsigned long long>(stamps.back()), starts.back().chip, starts.back().cl_count);
  }
  bench.snapshots(h.read_time() + 1500, 2046);

  auto model = bench.model();
  for (unsigned c = 0; c < 2; c++) {
    model->add_channel(c, config, l2.scenario.code, kL2Profile);
    model->start(c, stamps[c], starts[c]);
  }
  bench.run_until(stamps[0] + 95000);
  h.cycles(22 * 100);
  bench.drain();
  const uint64_t last_time = h.read_time();
  bench.model_run(*model, stamps[0], last_time);

  bool forward = false;
  bool backward = false;
  for (const auto& bump : model->bumps) {
    std::printf("model: channel %u step %+d posted by the dump of %llu\n", bump.channel, bump.step,
                static_cast<unsigned long long>(bump.sample));
    if (bump.sample + 50 >= last_time) continue;
    forward = forward || bump.step > 0;
    backward = backward || bump.step < 0;
  }
  h.expect(forward && backward, "the model steps the code both ways");
  for (unsigned c = 0; c < 2; c++) bench.print_states(*model, c);
  bench.compare(*model, last_time, true);
}

// HANDOVER FROM A TRACKED L1C CHANNEL
struct HandoverPlan {
  std::string scenario = "l1c_l2c_pair";
  unsigned l1_channel = 0;
  unsigned l2_channel = 1;
  uint64_t length = 90000;  // samples after the L1C start
  unsigned extra_l1 = 0;    // more L1C channels on the same signal, started together
  unsigned l1_dump_chips = 1023;
  uint32_t prompt_min = 20000;  // for 4,092-sample dumps
  uint32_t start_lead = 16;
  bool expect_abort = false;
  bool expect_failure = false;  // a handover whose two CM candidates are rejected
  unsigned expect_failures = 0;  // exactly this many, when not 0
  bool expect_track = true;
  bool l1_loss_while_tracking = false;
  uint32_t retry_interval = 0;  // HANDOVER_RETRY, 0 leaves its reset value
  bool refuse_load = false;     // a short UPDATE_DELAY through the first CL stage
  int expect_retries = -1;      // requests raised by retries, when not negative
  bool expect_load = true;
};

// What the model of a handover run needs from the design's events, task by task.
struct HandoverTask {
  mls::TrackModel::Handover request;
  uint64_t first = 0;  // first dwell of the task
  uint64_t end = 0;    // first sample after its last dwell
  bool failed = false;
  bool aborted = false;
  bool loaded = false;
  uint64_t refused_at = 0;
};

struct HandoverOutcome {
  bool found = false;
  uint64_t apply = 0;
  mls::ChannelState load;
  uint64_t end = 0;  // first sample after the last dwell
};

// CM stage of every candidate of a handover against its EV_HANDOVER_CM. Returns the L2 carrier
// rate of bin 0.
uint32_t check_cm_stage(Bench& bench, const mls::TrackModel::Handover& request,
                        const std::vector<std::vector<uint64_t>>& cms, const mls::ChannelConfig& config, uint32_t dwell,
                        uint32_t reacq_step, unsigned reacq_ctrl, mls::CmStageResult* last = nullptr) {
  Harness& h = bench.h;
  const mls::ChannelState& estimate = request.estimate;
  const int32_t l1_rate = static_cast<int32_t>(estimate.carr_rate);
  const int64_t scaled = (static_cast<int64_t>(l1_rate) * int64_t{kL2Ratio} + (int64_t{1} << 31)) >> 32;
  const uint32_t centre = static_cast<uint32_t>(scaled);
  auto sample_at = [&](uint64_t time) { return bench.sample(1, time); };
  for (const auto& event : cms) {
    const unsigned candidate = (flags_of(event) >> 4) & 7u;
    h.expect_eq(channel_of(event), request.target, "EV_HANDOVER_CM names the target");
    mls::CmStageSetup cm_setup;
    cm_setup.config = config;
    cm_setup.reference = request.sample;
    cm_setup.base = (static_cast<unsigned __int128>(candidate * config.code_len + estimate.chip) << 32) + estimate.code_frac;
    cm_setup.code_rate = estimate.code_rate;
    for (int s = -1; s <= 1; s++) cm_setup.rates[s + 1] = centre + static_cast<uint32_t>(s) * reacq_step;
    cm_setup.start = event[1];
    cm_setup.dwell = dwell;
    cm_setup.confirm_m = reacq_ctrl & 0xFu;
    cm_setup.confirm_n = (reacq_ctrl >> 4) & 0xFu;
    cm_setup.threshold = (reacq_ctrl >> 8) & 0xFFu;
    const mls::CmStageResult result = mls::cm_stage(cm_setup, sample_at);
    check_cm_event(h, event, result, candidate, 0);
    if (last != nullptr) *last = result;
  }
  return centre;
}

// Verification of one handover from its events: the CL stage is modelled sample by sample from
// the model's estimate and the CM decision and start samples that the events report.
HandoverOutcome model_handover(Bench& bench, const mls::TrackModel::Handover& request,
                               const std::vector<std::vector<uint64_t>>& cms, const std::vector<uint64_t>& done,
                               const mls::ChannelConfig& config, uint32_t dwell, uint32_t reacq_step, unsigned reacq_ctrl) {
  Harness& h = bench.h;
  const mls::ChannelState& estimate = request.estimate;
  const std::vector<uint64_t>& cm = cms.back();
  const unsigned h_candidate = (flags_of(cm) >> 4) & 7u;
  h.expect(flags_of(cm) & 1u, "CM candidate confirmed");
  h.expect_eq(channel_of(done), request.target, "EV_HANDOVER_DONE names the target");
  h.expect_eq((flags_of(done) >> 4) & 7u, h_candidate, "EV_HANDOVER_DONE carries h");

  mls::CmStageResult confirmed;
  const uint32_t centre = check_cm_stage(bench, request, cms, config, dwell, reacq_step, reacq_ctrl, &confirmed);
  auto sample_at = [&](uint64_t time) { return bench.sample(1, time); };

  mls::ClStageSetup setup;
  setup.config = config;
  setup.reference = request.sample;
  setup.base = (static_cast<unsigned __int128>(h_candidate * config.code_len + estimate.chip) << 32) + estimate.code_frac;
  setup.code_rate = estimate.code_rate;
  setup.offset = cl_offset(confirmed);
  setup.carr_rate = centre + static_cast<uint32_t>(bin_step_of(flags_of(cm))) * reacq_step;
  setup.start = done[1];
  setup.dwell = dwell;
  setup.confirm_m = reacq_ctrl & 0xFu;
  setup.confirm_n = (reacq_ctrl >> 4) & 0xFu;
  setup.threshold = (reacq_ctrl >> 8) & 0xFFu;
  setup.update_delay = bench.settings.update_delay;
  const mls::ClStageResult stage = mls::cl_stage(setup, sample_at);
  const Stream& l2 = bench.band[1];
  const uint64_t start_position = true_cl_count(l2.scenario, l2.gap_end, setup.start);
  // CELLS AGAINST THE SIGNAL
  {
    const double truth_chips = l2.scenario.value("chip_at_sample0") +
                               l2.scenario.value("code_rate") * (static_cast<double>(setup.start) - static_cast<double>(l2.gap_end));
    const __int128 q = static_cast<__int128>(setup.base) + static_cast<__int128>(setup.code_rate) * (setup.start - setup.reference) +
                       static_cast<__int128>(setup.offset) * (int64_t{1} << 28);
    std::printf("at T_cl the signal is at composite chip %.3f of its period and the cells at %.3f (estimate chip %u frac %u)\n",
                std::fmod(truth_chips, 2.0 * config.code_len),
                std::fmod(static_cast<double>(q) / 4294967296.0, 2.0 * config.code_len), estimate.chip, estimate.code_frac);
  }
  std::printf("CL stage from %llu: truth in CL period %llu at chip %llu, strongest powers",
              static_cast<unsigned long long>(setup.start), static_cast<unsigned long long>(start_position / config.code_len),
              static_cast<unsigned long long>(start_position % config.code_len));
  for (uint64_t power : stage.powers) std::printf(" %llu", static_cast<unsigned long long>(power));
  std::printf("\n");
  check_cl_event(h, done, stage, h_candidate);
  const uint64_t truth = true_cl_count(l2.scenario, l2.gap_end, stage.apply);
  std::printf("handover load at %llu: chip %u epoch %u CL position %u, truth %llu, carrier %d\n",
              static_cast<unsigned long long>(stage.apply), stage.load.chip, stage.load.epoch, stage.load.cl_count,
              static_cast<unsigned long long>(truth), static_cast<int32_t>(stage.load.carr_rate));
  if (stage.found) h.expect_eq(stage.load.cl_count, truth, "the model's CL position is the signal's");
  return HandoverOutcome{stage.found, stage.apply, stage.load, setup.start + uint64_t{10} * stage.sweeps * dwell};
}

void run_handover(Harness& h, const HandoverPlan& plan) {
  Bench bench(h);
  bench.streams(plan.scenario + "/l1", plan.scenario + "/l2");
  const Stream& l1 = bench.band[0];
  const Stream& l2 = bench.band[1];
  mls::LoopSettings settings = l2c_settings();
  settings.loss_dumps = 2;
  settings.prompt_min = plan.prompt_min;
  settings.return_dumps = 2;
  if (plan.retry_interval != 0) settings.handover_retry = plan.retry_interval;
  bench.rings_and_loop(settings);
  if (plan.retry_interval != 0) {
    h.lite_write_ok(kHandoverRetryReg, plan.retry_interval);
    h.expect_eq(h.lite_read_ok(kHandoverRetryReg), plan.retry_interval, "HANDOVER_RETRY read back");
  }

  // VERIFICATION SETTINGS
  const uint32_t dwell = 2046;
  const uint32_t reacq_step = 13120;
  const unsigned reacq_ctrl = 1u | 1u << 4 | 0x60u << 8;
  h.lite_write_ok(kStartLead, plan.start_lead);
  h.lite_write_ok(kReacqDwellL2, dwell);
  h.lite_write_ok(kReacqStep, reacq_step);
  h.lite_write_ok(kReacqCtrl, reacq_ctrl);
  h.lite_write_ok(kHandoverIfL1, 0);
  h.lite_write_ok(kHandoverIfL2, 0);

  // CHANNELS
  const mls::ChannelConfig l1_config = l1c_config(l1.scenario, plan.l1_dump_chips);
  mls::ChannelConfig l2_config = l2c_config(l2.scenario, l2.scenario.config.code_len);
  l2_config.auto_handover = true;
  l2_config.paired = plan.l1_channel;
  std::vector<unsigned> l1_channels = {plan.l1_channel};
  for (unsigned c = 0; l1_channels.size() < 1 + plan.extra_l1; c++) {
    if (c != plan.l1_channel && c != plan.l2_channel) l1_channels.push_back(c);
  }
  for (unsigned c : l1_channels) {
    program_any(h, c, l1_config, kL1Profile);
    load_code(h, bench.events, c, l1.scenario.code);
  }
  program_any(h, plan.l2_channel, l2_config, kL2Profile);
  if (plan.extra_l1 == 0) bench.snapshots(h.read_time() + 3000, 2046);

  // L1C STARTS
  // Channels started at the truth of their own apply sample share the code phase, so they
  // dump on the same samples.
  std::vector<mls::TrackStart> starts(l1_channels.size());
  std::vector<uint64_t> stamps(l1_channels.size());
  for (size_t k = 0; k < l1_channels.size(); k++) {
    stamps[k] = start_any(bench, l1_channels[k], [&](uint64_t apply) { return truth_at(l1.scenario, l1.gap_end, apply); },
                          starts[k], false);
  }
  const uint64_t first = stamps.front();
  std::printf("L1C channels started at stamp %llu\n", static_cast<unsigned long long>(first));

  // EVENTS OF THE HANDOVER
  // With refuse_load, UPDATE_DELAY drops below the lead that an L2C load needs once a CM
  // candidate is confirmed, and is restored after the refusal. The dump updates of the two
  // channels are posted within a few samples, so they still apply on time.
  constexpr uint32_t kShortDelay = 8;
  std::vector<std::pair<uint64_t, uint32_t>> delays;
  bool shortened = false;
  bool refused = false;
  bench.on_poll = [&](size_t first_new) {
    if (!plan.refuse_load) return;
    for (size_t k = first_new; k < bench.seen.events.size(); k++) {
      const auto& record = bench.seen.events[k];
      if (!shortened && !refused && code_of(record) == kEventHandoverCm && (flags_of(record) & 1u)) {
        h.lite_write_ok(kUpdateDelay, kShortDelay);
        delays.emplace_back(h.read_time(), kShortDelay);
        shortened = true;
      }
      if (shortened && code_of(record) == kEventLoadLate) {
        h.lite_write_ok(kUpdateDelay, settings.update_delay);
        delays.emplace_back(h.read_time(), settings.update_delay);
        shortened = false;
        refused = true;
      }
    }
  };
  bench.run_until(first + plan.length);
  h.cycles(22 * 100);
  bench.drain();
  const uint64_t last_time = h.read_time();
  for (const auto& change : delays) {
    std::printf("UPDATE_DELAY %u from %llu\n", change.second, static_cast<unsigned long long>(change.first));
  }

  // MODEL OF THE L1C CHANNELS, GIVING THE ESTIMATES
  auto build_model = [&]() {
    auto model = bench.model();
    for (size_t k = 0; k < l1_channels.size(); k++) {
      model->add_channel(l1_channels[k], l1_config, l1.scenario.code, kL1Profile);
      model->start(l1_channels[k], stamps[k], starts[k]);
    }
    model->add_channel(plan.l2_channel, l2_config, l2.scenario.code, kL2Profile);
    return model;
  };
  // Each task ends with its last event, and the verification unit reports the end then, one
  // sample after the last dwell as the model takes it. A load is served two samples after
  // the last dwell, or at the lane's refusal. The model runs again after every task, because
  // the end report and the load decide the requests that follow.
  Bench::Actions actions;
  for (const auto& change : delays) {
    const uint32_t value = change.second;
    actions.emplace(change.first, [value](mls::TrackModel& model) { model.set_update_delay(value); });
  }
  std::vector<HandoverTask> tasks;
  std::vector<HandoverOutcome> loads;
  size_t cursor = 0;
  unsigned aborts = 0;
  unsigned failures = 0;
  unsigned requests = 0;
  bool rerun = false;
  mls::TrackModel::Handover rerun_request{};
  for (;;) {
    auto preview = build_model();
    bench.model_run(*preview, first, last_time, actions);
    mls::TrackModel::Handover request{};
    bool abort_follows = false;
    if (rerun) {
      request = rerun_request;
    } else {
      size_t k = 0;
      for (unsigned seen_requests = 0; k < preview->handovers.size(); k++) {
        if (preview->handovers[k].abort) continue;
        if (seen_requests++ == requests) break;
      }
      if (k == preview->handovers.size()) break;
      request = preview->handovers[k];
      abort_follows = k + 1 < preview->handovers.size() && preview->handovers[k + 1].abort &&
                      preview->handovers[k + 1].target == request.target;
      requests++;
      std::printf("model: handover request of channel %u at %llu%s\n", request.target,
                  static_cast<unsigned long long>(request.sample), request.retry ? " (retry)" : "");
    }
    // A task ends with EV_HANDOVER_DONE, EV_HANDOVER_ABORT or a rejected candidate 1
    size_t end = cursor;
    bool failed = false;
    for (; end < bench.seen.events.size(); end++) {
      const auto& record = bench.seen.events[end];
      if (channel_of(record) != plan.l2_channel) continue;
      if (code_of(record) == kEventHandoverAbort || code_of(record) == kEventHandoverDone) break;
      failed = code_of(record) == kEventHandoverCm && (flags_of(record) & 0x71u) == 0x10;
      if (failed) break;
    }
    // A task needs up to about 60,000 samples, so a request that late may still be running
    if (end >= bench.seen.events.size() && request.sample + 60000 > last_time) {
      std::printf("handover request at %llu still running at the end of the run\n",
                  static_cast<unsigned long long>(request.sample));
      requests--;
      break;
    }
    h.expect(end < bench.seen.events.size(), "every handover request ends with an event");
    if (end >= bench.seen.events.size()) break;
    HandoverTask task;
    task.request = request;
    std::vector<std::vector<uint64_t>> cms;
    for (size_t k = cursor; k <= end; k++) {
      const auto& record = bench.seen.events[k];
      if (channel_of(record) == plan.l2_channel && code_of(record) == kEventHandoverCm) cms.push_back(record);
    }
    if (!cms.empty()) task.first = cms.front()[1];
    rerun = false;
    if (failed) {
      h.expect_eq(cms.size(), 2, "a failed handover tests both CM candidates");
      h.expect_eq(flags_of(cms[0]) & 0x71u, 0, "candidate 0 rejected first");
      mls::CmStageResult last;
      check_cm_stage(bench, request, cms, l2_config, dwell, reacq_step, reacq_ctrl, &last);
      task.failed = true;
      task.end = cms.back()[1] + uint64_t{3} * last.rounds * dwell;
      failures++;
      cursor = end + 1;
    } else if (code_of(bench.seen.events[end]) == kEventHandoverAbort) {
      const auto& event = bench.seen.events[end];
      h.expect(abort_follows, "an abort event only after an abort of the model");
      h.expect(arg(event, 0) <= 1, "abort of a pending or running handover");
      h.expect(event[1] == 0 || event[1] == request.sample, "abort sample is the estimate's");
      task.aborted = true;
      task.end = std::max(request.sample, event[1]) + 2;
      for (const auto& entry : preview->handovers) {
        if (entry.abort && entry.target == request.target && entry.sample >= request.sample) {
          task.end = entry.sample + 2;
          break;
        }
      }
      aborts++;
      cursor = end + 1;
    } else {
      std::vector<std::vector<uint64_t>> confirmed;
      do {
        confirmed.push_back(bench.wait_event(kEventHandoverCm, plan.l2_channel, last_time, cursor));
        h.expect(cursor <= end, "CM events come before the end of their handover");
      } while (!(flags_of(confirmed.back()) & 1u));
      const auto done = bench.wait_event(kEventHandoverDone, plan.l2_channel, last_time, cursor);
      const HandoverOutcome outcome = model_handover(bench, request, confirmed, done, l2_config, dwell, reacq_step, reacq_ctrl);
      task.end = outcome.end;
      task.loaded = outcome.found;
      if (outcome.found) {
        for (const auto& record : bench.seen.events) {
          if (code_of(record) == kEventLoadLate && channel_of(record) == plan.l2_channel && record[1] >= outcome.end &&
              record[1] <= outcome.end + 3000) {
            task.refused_at = record[1];
          }
        }
        if (task.refused_at != 0) {
          rerun = true;
          rerun_request = request;
        } else {
          loads.push_back(outcome);
        }
        const HandoverOutcome load = outcome;
        const uint64_t refused_at = task.refused_at;
        const unsigned target = plan.l2_channel;
        actions.emplace(refused_at != 0 ? refused_at : outcome.end + 1, [=](mls::TrackModel& model) {
          model.load(target, load.apply, load.load, mls::LoadKind::kHandover, refused_at);
        });
      }
    }
    const unsigned target = request.target;
    const bool loaded = task.loaded;
    actions.emplace(task.end + 1, [=](mls::TrackModel& model) { model.handover_end(target, loaded); });
    std::printf("handover task from %llu to %llu: %s\n", static_cast<unsigned long long>(task.first),
                static_cast<unsigned long long>(task.end),
                task.failed ? "failed" : task.aborted ? "aborted" : task.refused_at != 0 ? "load refused"
                                                      : task.loaded ? "loaded" : "no load");
    tasks.push_back(task);
  }

  // ONE HANDOVER IN FLIGHT AT A TIME, RETRIES AT THE INTERVAL
  const uint64_t l1_dump = uint64_t{4} * plan.l1_dump_chips;
  unsigned retries = 0;
  for (size_t k = 1; k < tasks.size(); k++) {
    if (tasks[k].first == 0) continue;
    h.expect(tasks[k].first > tasks[k - 1].end, "task " + std::to_string(k) + " starts after the end of the one before");
    if (!tasks[k].request.retry) continue;
    retries++;
    const uint64_t dump = tasks[k].request.sample - 1;
    const uint64_t report = tasks[k - 1].end;
    std::printf("retry from the dump of %llu, %llu samples after the failed end\n", static_cast<unsigned long long>(dump),
                static_cast<unsigned long long>(dump - report));
    h.expect(tasks[k - 1].failed || tasks[k - 1].aborted, "a retry follows a failed or aborted handover");
    h.expect(dump > report + (settings.handover_retry - 1) * l1_dump && dump <= report + settings.handover_retry * l1_dump + 8,
             "the retry comes HANDOVER_RETRY L1C dumps after the failed end");
  }
  if (plan.expect_retries >= 0) h.expect_eq(retries, static_cast<unsigned>(plan.expect_retries), "retry requests");

  auto model = build_model();
  h.expect_eq(aborts > 0, plan.expect_abort, "handover aborted as planned");
  h.expect_eq(failures > 0, plan.expect_failure, "handover failed as planned");
  if (plan.expect_failures != 0) h.expect_eq(failures, plan.expect_failures, "failed handovers");
  h.expect_eq(refused, plan.refuse_load, "handover load refused as planned");
  h.expect_eq(!loads.empty(), plan.expect_load, "the model hands over as planned");

  // Every handover ends with exactly one of these events, so a stray one means a stray task.
  unsigned handover_ends = 0;
  for (const auto& record : bench.seen.events) {
    handover_ends += code_of(record) == kEventHandoverDone || code_of(record) == kEventHandoverAbort;
  }
  h.expect_eq(handover_ends + failures, tasks.size(), "handover tasks ended");

  bench.model_run(*model, first, last_time, actions);
  // Where the last dwell of each handover ended in the burst pattern of the L1C dumps
  for (const auto& load : loads) {
    const uint64_t end = load.apply - settings.update_delay;
    uint64_t burst = 0;
    for (const auto& record : model->corr_records) {
      if (record[1] <= end && ((record[0] >> 8) & 0xFFu) == plan.l1_channel) burst = record[1];
    }
    std::printf("last dwell ends %llu samples after the L1C dumps of %llu\n", static_cast<unsigned long long>(end - burst),
                static_cast<unsigned long long>(burst));
  }

  for (unsigned c : {plan.l1_channel, plan.l2_channel}) bench.print_states(*model, c);
  // The extra L1C channels only load the loop engine. Their starts can land one sample late on
  // the 32-channel build, so only the paired channels are compared there.
  if (plan.extra_l1 == 0) {
    bench.compare(*model, last_time, true);
  } else {
    bench.compare(*model, last_time, false, {plan.l1_channel, plan.l2_channel});
  }
  h.expect_eq(h.lite_read_ok(kCmdDrops), 0, "no command or load dropped");

  // L1C LOSS WHILE L2C TRACKS
  bool l1_lost = false;
  bool l2_tracked = false;
  bool l2_left = false;
  for (const auto& record : model->corr_records) {
    const unsigned channel = (record[0] >> 8) & 0xFFu;
    const unsigned state = (record[0] >> 16) & 7u;
    if (record[1] + 50 >= last_time) continue;
    if (channel == plan.l2_channel) {
      l2_left = l2_left || (l2_tracked && state != 2);
      l2_tracked = l2_tracked || state == 2;
    }
    if (channel == plan.l1_channel && l2_tracked && state == 3) l1_lost = true;
  }
  if (plan.l1_loss_while_tracking) {
    h.expect(l1_lost, "the L1C channel loses lock while the L2C channel tracks");
    h.expect(!l2_left, "the L2C channel stays in TRACK");
  }
  if (plan.expect_track) {
    h.expect(l2_tracked, "the model takes the L2C channel to TRACK");
    h.expect_eq(h.lite_read_ok(channel_register(plan.l2_channel, kChannelState)), 2, "L2C channel in TRACK");
  }
}

void test_l2c_handover(Harness& h) { run_handover(h, HandoverPlan{}); }

// The L1C channel loses lock during the first handover, which is aborted. Its return to TRACK
// retries the handover, and the run lasts until the retry has loaded the L2C channel.
void test_l2c_handover_abort(Harness& h) {
  HandoverPlan plan;
  plan.scenario = "l1c_l2c_abort";
  plan.length = 172000;
  plan.expect_abort = true;
  plan.expect_track = false;
  run_handover(h, plan);
}

void test_l2c_l1_blockage(Harness& h) {
  HandoverPlan plan;
  plan.length = 140000;
  plan.l1_loss_while_tracking = true;
  run_handover(h, plan);
}

// The L2 signal is blocked through the first handover, so both CM candidates are rejected. A
// short L1 blockage after it takes the L1C channel through COAST back to TRACK, which retries
// the handover on the returned signal. The run ends in the L2C pull-in after the retry's load.
void test_l2c_handover_retry(Harness& h) {
  HandoverPlan plan;
  plan.scenario = "l1c_l2c_retry";
  plan.length = 190000;
  plan.expect_failure = true;
  plan.expect_track = false;
  run_handover(h, plan);
}

// CL PLACEMENT NEAR THE END OF THE CL CODE
// With START_LEAD at 228 samples a CL task never misses its start, whatever its CL position, so
// its first dwell comes within one code period of T_m. Each test puts the CL position about a
// thousand chips before the end of the CL code, where stepping a generator to it would take
// about 75,000 cycles.
constexpr uint32_t kSafeLead = 228;

// Code period of a CL task in samples, ceil(C 2^32 / R).
uint64_t cl_period_samples(const mls::ChannelConfig& config, uint32_t rate) {
  const unsigned __int128 span = static_cast<unsigned __int128>(2 * config.code_len) << 32;
  return static_cast<uint64_t>((span + rate - 1) / rate);
}

// With zero the job waits until the truth a quarter window in gives a cl_chip of 0, so the window
// and the confirmation's CL positions wrap at the end of the CL code.
void run_cl_job_confirm(Harness& h, const std::string& scenario, bool zero) {
  Bench bench(h);
  bench.streams("", scenario);
  const Stream& l2 = bench.band[1];
  mls::LoopSettings settings = l2c_settings();
  bench.rings_and_loop(settings);
  const mls::ChannelConfig config = l2c_config(l2.scenario, 2 * l2.scenario.config.code_len);
  program_any(h, 0, config, kL2Profile);
  h.lite_write_ok(kStartLead, kSafeLead);

  // CL JOB WITH CONFIRMATION, THE TRUTH A QUARTER WINDOW IN
  const unsigned points = h.build.fft_points;
  mls::AcqJob job;
  job.id = 0x70;
  job.channel = 0;
  job.band = 1;
  job.signal = 2;
  job.confirm = true;
  job.cap_shift = 2;
  job.carr_word = static_cast<uint32_t>(std::llround(l2.scenario.value("doppler_cycles_per_sample") * 4294967296.0));
  job.code_rate = 0x80000000u;
  job.dwell = 2 * 2 * l2.scenario.config.code_len;
  job.step = mls::grid_step(points, job.dwell);
  job.bin_first = -1;
  job.bin_count = 3;
  job.thr_floor = 0x0800;
  job.thr_second = 0x0180;
  job.window = 4;
  job.confirm_m = 1;
  job.confirm_n = 2;
  job.confirm_thr = 0x60;
  const double chips = static_cast<double>(job.dwell) * job.code_rate / 8589934592.0;
  const uint32_t cl_len = config.cl_len;
  const double cl_rate = l2.scenario.value("code_rate") / 2;
  auto position_at = [&](uint64_t time) {
    const double elapsed = static_cast<double>(time) - static_cast<double>(l2.gap_end);
    return l2.scenario.value("cl_count_at_sample0") - std::floor(l2.scenario.value("chip_at_sample0") / 2) +
           (l2.scenario.value("chip_at_sample0") + l2.scenario.value("code_rate") * elapsed) / 2;
  };
  if (zero) {
    const double ahead = cl_len - chips / 4 - position_at(h.read_time() + 40);
    h.expect(ahead > 0 && ahead < 8000, "the truth reaches a cl_chip of 0 within the stream");
    const uint64_t push_at = h.read_time() + static_cast<uint64_t>(ahead / cl_rate);
    while (h.read_time() < push_at) h.cycles(22 * 20);
    job.cl_chip = 0;
  } else {
    job.cl_chip = static_cast<uint32_t>(std::fmod(std::llround(position_at(h.read_time() + 40) + chips / 4) + 4.0 * cl_len, cl_len));
  }
  h.lite_write_ok(kJobWord8, job.cl_chip);
  h.expect_eq(push_job(h, job), 0, "job push");

  // RESULT AGAINST THE MODEL
  size_t cursor = 0;
  const uint64_t limit = h.read_time() + 60000;
  const std::vector<uint64_t> result = bench.wait_event(kEventAcqResult, 0, limit, cursor);
  const uint64_t result_seen = h.read_time();
  const uint64_t capture_start = result[1];
  std::vector<mls::Sample> dwell_samples;
  for (uint64_t n = 0; n < job.dwell; n++) dwell_samples.push_back(bench.sample(1, capture_start + n));
  const mls::AcqRun run = mls::run_job(dwell_samples, nullptr, job, config, l2.scenario.code, kTmboc, 13120, points,
                                       capture_start);
  const auto expected = run.result.record();
  const double truth = position_at(capture_start);
  const unsigned lag = (points - run.result.code_points.at(0)) % points;
  std::printf("CL chip %u of %u, truth at the capture start %.1f, model lag %u\n%s\n", job.cl_chip, cl_len, truth, lag,
              beats_text(result, expected.data(), 16).c_str());
  h.expect(std::equal(expected.begin(), expected.end(), result.begin()), "EV_ACQ_RESULT equals the model's");
  h.expect(std::fabs(std::remainder(job.cl_chip - lag * chips / points - truth, cl_len)) < 2.0 && lag <= points / 2,
           "the model's peak is the truth");

  // EVERY CANDIDATE TESTED AGAINST THE MODEL
  auto sample_at = [&](uint64_t time) { return bench.sample(1, time); };
  auto setup_of = [&](unsigned rank, uint64_t first_dwell) {
    const int bin = static_cast<int8_t>((result.at(4 + rank) >> 24) & 0xFFu);
    const uint32_t point = static_cast<uint32_t>((result.at(4 + rank) >> 32) & 0xFFFFu);
    mls::CmStageSetup setup;
    setup.config = config;
    setup.reference = capture_start;
    setup.base = (static_cast<unsigned __int128>(point) * (2 * config.code_len) << 32) / points;
    setup.code_rate = job.code_rate;
    for (int s = -1; s <= 1; s++) {
      const __int128 product = static_cast<__int128>(bin + s) * static_cast<__int128>(job.step);
      setup.rates[s + 1] = job.carr_word + static_cast<uint32_t>(product >> __builtin_ctz(points));
    }
    setup.start = first_dwell;
    setup.dwell = job.dwell;
    setup.confirm_m = job.confirm_m;
    setup.confirm_n = job.confirm_n;
    setup.threshold = job.confirm_thr;
    setup.signal = 2;
    setup.cl_chip = job.cl_chip;
    setup.code_point = point;
    setup.points = points;
    setup.update_delay = settings.update_delay;
    return setup;
  };
  const unsigned candidates = (result[3] >> 12) & 0xFu;
  std::vector<uint64_t> confirm;
  std::vector<uint64_t> first;
  mls::CmStageResult stage;
  do {
    confirm = bench.wait_event(kEventConfirm, 0, limit, cursor);
    if (first.empty()) first = confirm;
    const unsigned tested = (flags_of(confirm) >> 4) & 7u;
    const mls::CmStageSetup setup = setup_of(tested, confirm[1]);
    stage = mls::cm_stage(setup, sample_at);
    const unsigned __int128 centre = setup.base + static_cast<unsigned __int128>(setup.code_rate) * (confirm[1] - capture_start);
    std::printf("rank %u at T_0 %llu: CL count at T_0 %u\n", tested, static_cast<unsigned long long>(confirm[1]),
                mls::cl_job_position(setup, static_cast<uint64_t>(centre >> 33)));
    check_cm_event(h, confirm, stage, tested, setup.code_point);
  } while (!(flags_of(confirm) & 1u) && ((flags_of(confirm) >> 4) & 7u) + 1 < candidates);
  const uint64_t period = cl_period_samples(config, job.code_rate);
  std::printf("result seen at %llu, first dwell of rank 0 at %llu, code period %llu samples\n",
              static_cast<unsigned long long>(result_seen), static_cast<unsigned long long>(first[1]),
              static_cast<unsigned long long>(period));
  if (!zero) h.expect(job.cl_chip + 4000 > cl_len && job.cl_chip + 1000 < cl_len, "the CL position is near the end of the CL code");
  h.expect(first[1] < result_seen + kSafeLead + period, "the first dwell starts within one code period of T_m");
  h.expect(flags_of(confirm) & 1u, "a candidate is confirmed");
  h.expect(stage.confirmed, "the model confirms the candidate");
  const uint64_t true_count = true_cl_count(l2.scenario, l2.gap_end, stage.apply);
  const int64_t miss = std::llabs(static_cast<int64_t>(stage.load.cl_count) - static_cast<int64_t>(true_count));
  std::printf("load at %llu: chip %u epoch %u CL position %u, truth %llu\n", static_cast<unsigned long long>(stage.apply),
              stage.load.chip, stage.load.epoch, stage.load.cl_count, static_cast<unsigned long long>(true_count));
  h.expect(std::min<int64_t>(miss, cl_len - miss) <= 1, "the model's CL position at the load is the signal's");

  // LOAD AND TRACK AGAINST THE MODEL
  bench.run_until(h.read_time() + 30000);
  h.cycles(22 * 100);
  bench.drain();
  const uint64_t last_time = h.read_time();
  auto model = bench.model();
  model->add_channel(0, config, l2.scenario.code, kL2Profile);
  const mls::CmStageResult loaded = stage;
  Bench::Actions actions;
  actions.emplace(loaded.apply - 1, [loaded](mls::TrackModel& track) { track.load(0, loaded.apply, loaded.load); });
  bench.model_run(*model, loaded.apply - 2, last_time, actions);
  bench.print_states(*model, 0);
  bool tracked = false;
  for (const auto& event : model->events) tracked = tracked || ((event[0] >> 16) & 0xFFu) == kEventTrack;
  h.expect(tracked, "the model reaches TRACK");
  bench.compare(*model, last_time, false);
  h.expect_eq(h.lite_read_ok(channel_register(0, kChannelState)), 2, "the confirmed channel reaches TRACK");
}

void test_cl_job_end_of_code(Harness& h) { run_cl_job_confirm(h, "l2c_cl_end", false); }

void test_cl_job_code_start(Harness& h) { run_cl_job_confirm(h, "l2c_cl_zero", true); }

// An L2C channel tracks, a blockage takes it through COAST to REACQ, and the CL reacquisition
// starts near the end of the CL code.
void test_cl_reacq_end_of_code(Harness& h) {
  Bench bench(h);
  bench.streams("", "l2c_reacq_end");
  const Stream& l2 = bench.band[1];
  mls::LoopSettings settings = l2c_settings();
  settings.prompt_min = 20000;
  settings.loss_dumps = 2;
  settings.coast_window = 3;
  settings.return_dumps = 2;
  settings.reacq_timeout = 8;
  bench.rings_and_loop(settings);
  h.lite_write_ok(0x484, 16384);
  h.lite_write_ok(0x4A4, 10);
  h.lite_write_ok(0x4A8, settings.reacq_timeout | settings.reacq_attempts << 16);
  h.lite_write_ok(kStartLead, kSafeLead);
  h.lite_write_ok(kReacqDwellL2, 4092);
  h.lite_write_ok(kReacqCtrl, 1u | 2u << 4 | 0x80u << 8);
  const mls::ChannelConfig config = l2c_config(l2.scenario, 2 * l2.scenario.config.code_len);
  program_any(h, 0, config, kL2Profile);
  mls::TrackStart start;
  start_any(bench, 0, [&](uint64_t apply) { return l2c_truth(l2, apply, 0.0); }, start, true);

  // FIRST REQUEST AND ITS TASK
  size_t cursor = 0;
  const uint64_t limit = h.read_time() + 90000;
  const std::vector<uint64_t> task = bench.wait_event(0x09, 0, limit, cursor);
  uint64_t reacq_dump = 0;
  for (const auto& record : bench.seen.corr) {
    if (channel_of(record) == 0 && ((record[0] >> 16) & 7u) == 4 && reacq_dump == 0) reacq_dump = record[1];
  }
  const uint64_t position = true_cl_count(l2.scenario, l2.gap_end, task[1]);
  const uint64_t period = cl_period_samples(config, start.code_rate);
  std::printf("REACQ from the dump of %llu, first dwell at %llu, CL position there %llu of %u, code period %llu samples\n",
              static_cast<unsigned long long>(reacq_dump), static_cast<unsigned long long>(task[1]),
              static_cast<unsigned long long>(position), config.cl_len, static_cast<unsigned long long>(period));
  h.expect(reacq_dump != 0, "the channel reaches REACQ");
  h.expect(position + 4000 > config.cl_len, "the CL position is near the end of the CL code");
  // The request leaves one cycle after the dump's commit and the task starts within a few samples.
  h.expect(task[1] < reacq_dump + 1 + 8 + kSafeLead + period, "the first dwell starts within one code period of T_m");
}

// REFUSED HANDOVER LOAD
// The handover's load is refused as late. The target must stay IDLE with its mark, so the
// rerun's load is admitted and takes the target to TRACK.
void test_load_refused_handover(Harness& h) {
  HandoverPlan plan;
  plan.scenario = "l1c_l2c_long";
  plan.length = 150000;
  plan.refuse_load = true;
  run_handover(h, plan);
}

// HANDOVER RETRIES
// The L2 signal is blocked through the first two handovers. Each failure is retried after
// HANDOVER_RETRY dumps of the L1C channel, which tracks throughout, and the third try loads.
void test_handover_retry_twice(Harness& h) {
  HandoverPlan plan;
  plan.scenario = "l1c_l2c_retry2";
  plan.length = 185000;
  plan.retry_interval = 4;
  plan.expect_failure = true;
  plan.expect_failures = 2;
  plan.expect_retries = 2;
  run_handover(h, plan);
}

// The L1C channel loses lock while the retry of a failed handover waits. The wait is dropped,
// and the L1C channel's return to TRACK requests afresh.
void test_handover_retry_l1_leaves(Harness& h) {
  HandoverPlan plan;
  plan.scenario = "l1c_l2c_retry";
  plan.length = 190000;
  plan.retry_interval = 10;
  plan.expect_abort = true;  // the L1C channel loses lock again during the second handover
  plan.expect_failure = true;
  plan.expect_failures = 1;
  plan.expect_retries = 0;
  plan.expect_track = false;
  plan.expect_load = false;  // the third handover is still running when the run ends
  run_handover(h, plan);
}

void test_l2c_handover_burst(Harness& h) {
  HandoverPlan plan;
  plan.l1_channel = 0;
  plan.l2_channel = h.build.channels - 1;
  plan.extra_l1 = h.build.channels - 2;
  plan.l1_dump_chips = 93;
  plan.prompt_min = 0;
  plan.length = 80000;
  // The simulation repeats for a seed, and this lead moves the end of the CL stage of seed 46
  // to a few samples after a burst of L1C dumps.
  plan.start_lead = 16 + 54;
  run_handover(h, plan);
}

const TestRegistrar kCmConfirmCl("l2c_cm_confirm_cl", test_l2c_cm_confirm_cl);
const TestRegistrar kClJob("l2c_cl_job", test_l2c_cl_job);
const TestRegistrar kAcqConfirmOutcomes("acq_confirm_outcomes", test_acq_confirm_outcomes);
const TestRegistrar kAcqAbortRunning("acq_abort_running", test_acq_abort_running);
const TestRegistrar kStartSteps("l2c_start_steps", test_l2c_start_steps);
const TestRegistrar kHandover("l2c_handover", test_l2c_handover);
const TestRegistrar kHandoverAbort("l2c_handover_abort", test_l2c_handover_abort);
const TestRegistrar kL1Blockage("l2c_l1_blockage", test_l2c_l1_blockage);
const TestRegistrar kHandoverBurst("l2c_handover_burst", test_l2c_handover_burst);
const TestRegistrar kHandoverRetry("l2c_handover_retry", test_l2c_handover_retry);
const TestRegistrar kLoadRefusedHandover("load_refused_handover", test_load_refused_handover);
const TestRegistrar kLoadRefusedCl("load_refused_cl", test_load_refused_cl);
const TestRegistrar kClJobEndOfCode("cl_job_end_of_code", test_cl_job_end_of_code);
const TestRegistrar kClJobCodeStart("cl_job_code_start", test_cl_job_code_start);
const TestRegistrar kClReacqEndOfCode("cl_reacq_end_of_code", test_cl_reacq_end_of_code);
const TestRegistrar kHandoverRetryTwice("handover_retry_twice", test_handover_retry_twice);
const TestRegistrar kHandoverRetryL1Leaves("handover_retry_l1_leaves", test_handover_retry_l1_leaves);

}  // namespace

}  // namespace tb
