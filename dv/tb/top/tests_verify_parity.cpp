#include <algorithm>
#include <cmath>
#include <cstdio>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "tests_common.h"
#include "tests_episode.h"

namespace tb {

namespace {

// REGISTERS, STATES AND EVENTS
constexpr uint16_t kUpdateDelay = 0x030;
constexpr uint16_t kCoastCtrl = 0x4A0;
constexpr uint16_t kPullinLimit = 0x4A4;
constexpr uint16_t kLoopReacqCtrl = 0x4A8;
constexpr uint16_t kConfirmed = 0x510;
constexpr uint16_t kRejected = 0x514;
constexpr uint16_t kBadDwells = 0x518;
constexpr uint16_t kReacqFailed = 0x53C;
constexpr unsigned kStateTrack = 2;
constexpr unsigned kStateReacq = 4;
constexpr unsigned kEventParity = 0x0A;
constexpr uint32_t kStartLead = 16;
constexpr uint64_t kTmbocMask = 0x20000051u;
constexpr uint64_t kShortImage = kImageBase + 0x20000;

unsigned code_of(const std::vector<uint64_t>& record) { return (record[0] >> 16) & 0xFFu; }
unsigned flags_of(const std::vector<uint64_t>& record) { return (record[0] >> 32) & 0xFFu; }
uint32_t arg0_of(const std::vector<uint64_t>& record) { return static_cast<uint32_t>(record[2]); }

std::string text(uint64_t value) { return std::to_string(value); }

// Load of the whole code with a parity error in one word. A stuck word then gets a short
// clean load of the words below it, which becomes the channel's last load, so no reload
// rewrites it. Returns the address of the last beat that a reload reads.
uint64_t load_bad_word(Harness& h, const mls::Scenario& scenario, unsigned word, unsigned short_words) {
  write_image(h, kImageBase, scenario.code);
  uint32_t status = start_load(h, kImageBase, primary_words(h), 0 | 1u << 8 | word << 16);
  h.expect_eq(status & 0x1Fu, 0x2u, "load with a parity error in word " + text(word) + " completes");
  if (short_words == 0) return kImageBase + 8 * (primary_words(h) + 32 - 1);
  for (unsigned j = 0; j < short_words + 32; j++) {
    const unsigned from = j < short_words ? j : primary_words(h) + j - short_words;
    h.memory.write64(kShortImage + 8 * j, h.memory.read64(kImageBase + 8 * from), 0xFF);
  }
  status = start_load(h, kShortImage, short_words, 0);
  h.expect_eq(status & 0x1Fu, 0x2u, "short load of " + text(short_words) + " words completes");
  return kShortImage + 8 * (short_words + 32 - 1);
}

// Successful reloads raise no event, so each report's sample is taken from the last beat of
// its read burst, one sample after that beat.
std::vector<uint64_t> reload_reports(const Harness& h, size_t first_beat, uint64_t last_beat) {
  std::vector<uint64_t> reports;
  for (size_t k = first_beat; k < h.read_beats.size(); k++) {
    if (h.read_beats[k].first == last_beat) reports.push_back(h.time_of_edge(h.read_beats[k].second) + 1);
  }
  return reports;
}

std::vector<std::vector<uint64_t>> parity_events(const std::vector<std::vector<uint64_t>>& events, uint32_t source) {
  std::vector<std::vector<uint64_t>> chosen;
  for (const auto& record : events) {
    if (code_of(record) == kEventParity && arg0_of(record) == source) chosen.push_back(record);
  }
  return chosen;
}

// The design's EV_PARITY of a verification read, with its sample inside the samples in
// which the attempt must read the word.
void check_verify_parity(Harness& h, const std::vector<uint64_t>& seen, unsigned word, uint64_t earliest,
                         uint64_t latest, std::vector<mls::EventRecord>& expected, const std::string& what) {
  const uint64_t sample = seen[1];
  std::printf("%s: EV_PARITY at %llu, allowed %llu to %llu\n", what.c_str(), static_cast<unsigned long long>(sample),
              static_cast<unsigned long long>(earliest), static_cast<unsigned long long>(latest));
  h.expect(sample >= earliest && sample <= latest, what + " reads the word inside its attempt");
  expected.push_back(mls::verify_parity_event(0, sample, word));
}

}  // namespace

// PILOT CONFIRMATION THAT READS A BAD WORD
// The pilot job of acq_confirm_track, with word 16 of the code loaded with a parity error. The
// first attempt at rank 0 reads it in its first dwell, so the attempt ends with EV_PARITY and
// the channel's code is reloaded. The reload cures the word and the second attempt tests the
// candidate from its own T_0. For the stuck case, word 28 lies above a short last load of 26
// words, so the second attempt reads it again and the task ends with a code fault and no load.
void run_confirm_parity(Harness& h, bool cured) {
  const mls::Scenario scenario = mls::load_scenario(case_folder("track_l1c"));
  const unsigned band = scenario.config.band;
  const unsigned format = static_cast<unsigned>(scenario.value("format"));
  const unsigned points = h.build.fft_points;
  const unsigned word = cured ? 16 : 28;
  h.expect(points >= 4096, "the pilot search needs at least 4,096 points");

  // FRONT END, RINGS, LOOP AND CHANNEL
  const uint64_t lead_in = 300 + h.random() % 64;
  h.fe[band].load_file(case_folder("track_l1c") + "/samples.bin");
  h.fe[band].set_lead_in(lead_in);
  h.lite_write_ok(kCtrl, (1u << band) | (format << (2 + band)));
  h.cycles(22 * (lead_in + 100));
  const uint64_t gap_end = uint64_t{h.lite_read_ok(fe_register(band, 0x14))} << 32 | h.lite_read_ok(fe_register(band, 0x10));
  Ring events;
  Ring corr;
  ring_program(h, events, 2, kEventRingBase, 6);
  ring_program(h, corr, 1, kCorrRingBase, 8);
  const mls::LoopSettings settings = track_settings();
  program_loop(h, settings);
  program_channel(h, 0, scenario.config);
  const uint64_t last_beat = load_bad_word(h, scenario, word, cured ? 0 : 26);
  std::vector<std::vector<uint64_t>> seen_events = ring_drain(h, events);
  const size_t first_beat = h.read_beats.size();

  // JOB WITH CONFIRMATION
  mls::AcqJob job;
  job.id = 0x3E;
  job.channel = 0;
  job.band = band;
  job.signal = 0;
  job.confirm = true;
  job.cap_shift = 2;
  job.carr_word = static_cast<uint32_t>(std::llround((scenario.value("doppler_cycles_per_sample") + 60.0 / 16.368e6) * 4294967296.0));
  job.code_rate = 0x40000000u;
  job.dwell = 4 * scenario.config.code_len;
  job.step = mls::grid_step(points, job.dwell);
  job.bin_first = -1;
  job.bin_count = 3;
  job.thr_floor = 0x0800;
  job.thr_second = 0x0180;
  job.window = 2 * points / scenario.config.code_len + 1;
  job.confirm_m = 1;
  job.confirm_n = 2;
  job.confirm_thr = 0x60;
  h.expect_eq(push_job(h, job), 0, "job push");

  // EVENTS UNTIL THE TASK ENDS
  // The task ends with a confirmed candidate, a code fault or the event of its last candidate.
  std::vector<std::vector<uint64_t>> seen_corr;
  auto drain = [&]() {
    for (auto& record : ring_drain(h, corr)) seen_corr.push_back(record);
    for (auto& record : ring_drain(h, events)) {
      std::printf("event 0x%02x flags 0x%02x at %llu arguments 0x%016llx\n", code_of(record), flags_of(record),
                  static_cast<unsigned long long>(record[1]), static_cast<unsigned long long>(record[2]));
      seen_events.push_back(record);
    }
  };
  auto task_over = [&]() {
    const auto results = events_with(seen_events, {kEventAcqResult});
    if (results.empty()) return false;
    const unsigned candidates = (results[0][3] >> 12) & 0xFu;
    for (const auto& record : events_with(seen_events, {kEventConfirm})) {
      if ((flags_of(record) & 1u) || (arg0_of(record) >> 15 & 1u) || ((flags_of(record) >> 4) & 7u) + 1 >= candidates) {
        return true;
      }
    }
    return false;
  };
  const uint64_t deadline = h.now() + 22ull * 200000;
  while (!task_over() && h.now() < deadline) {
    h.cycles(22 * 500);
    drain();
  }
  const auto results = events_with(seen_events, {kEventAcqResult});
  h.expect(!results.empty(), "the job ends");
  h.expect((results[0][3] >> 10) & 1u, "acquisition passes the floor test");
  h.expect(task_over(), "the confirmation task ends");
  const std::vector<uint64_t>& result = results[0];
  const unsigned candidates = (result[3] >> 12) & 0xFu;
  auto point_of = [&](unsigned rank) { return static_cast<unsigned>((result.at(4 + rank) >> 32) & 0xFFFFu); };
  auto bin_of = [&](unsigned rank) { return static_cast<int>(static_cast<int8_t>((result.at(4 + rank) >> 24) & 0xFFu)); };
  auto setup_of = [&](unsigned rank, uint64_t start) {
    mls::PilotStageSetup setup = mls::confirm_setup(job, scenario.config, points, result[1], point_of(rank), bin_of(rank));
    setup.start = start;
    setup.update_delay = settings.update_delay;
    return setup;
  };

  // READ OF THE BAD WORD IN THE FIRST ATTEMPT
  // The task starts after the capture, and its first attempt may miss one start.
  const uint32_t dwells = 3 * job.confirm_n * job.dwell;
  const uint64_t period = 4 * scenario.config.code_len;
  const auto seen_parity = parity_events(seen_events, 1);
  h.expect(!seen_parity.empty(), "the confirmation's read of word " + text(word) + " raises EV_PARITY with argument 0 = 1");
  const uint64_t capture_end = result[1] + job.dwell;
  const mls::PilotStageSetup first = setup_of(0, mls::period_start(setup_of(0, 0), capture_end + kStartLead));
  const uint64_t missed = mls::period_start(first, first.start + 1);
  const mls::WordRead latest_read = mls::first_read(setup_of(0, missed), missed, missed + dwells, word);
  h.expect(mls::first_read(first, first.start, first.start + dwells, word).read && latest_read.read,
           "the model's first attempt reads the word");
  std::vector<mls::EventRecord> expected_parity;
  check_verify_parity(h, seen_parity[0], word, capture_end, latest_read.latest + 1, expected_parity, "first attempt");

  // RELOAD AND SECOND ATTEMPT
  const std::vector<uint64_t> reports = reload_reports(h, first_beat, last_beat);
  h.expect_eq(reports.size(), 1, "one reload of the channel's last load");
  const uint64_t report = reports[0];
  h.expect(report > seen_parity[0][1], "the reload follows the read");
  const auto confirms = events_with(seen_events, {kEventConfirm});
  h.expect(!confirms.empty(), "the candidate's EV_CONFIRM");
  const uint64_t second_start = confirms[0][1];
  const mls::PilotStageSetup second = setup_of(0, second_start);
  std::printf("reload reported near %llu, second attempt from %llu\n", static_cast<unsigned long long>(report),
              static_cast<unsigned long long>(second_start));
  std::vector<mls::EventRecord> expected_confirms;
  std::unique_ptr<mls::TrackModel> model;
  uint64_t apply = 0;
  const StreamSource source(scenario, gap_end);
  auto sample_at = [&](uint64_t time) { return source.at(time); };
  if (cured) {
    h.expect(mls::period_start(second, second_start) == second_start, "the second attempt starts a code period");
    h.expect(second_start + 1 >= report + kStartLead && second_start < report + 2 * period + 2 * kStartLead + 64,
             "the second attempt takes T_m after the reload report");

    // EVERY CANDIDATE FROM ITS OWN T_0
    for (const auto& confirm : confirms) {
      const unsigned rank = (flags_of(confirm) >> 4) & 7u;
      const mls::PilotStageResult outcome = mls::pilot_stage(setup_of(rank, confirm[1]), scenario.code, kTmbocMask, sample_at);
      std::printf("model: rank %u from %llu, %s after %u rounds, cell %u, bin step %d\n", rank,
                  static_cast<unsigned long long>(confirm[1]), outcome.confirmed ? "confirmed" : "rejected", outcome.rounds,
                  outcome.cell, outcome.bin_step);
      expected_confirms.push_back(mls::confirm_event(job, rank, point_of(rank), outcome, confirm[1]));
      if (outcome.confirmed && !model) {
        apply = outcome.apply;
        model = std::make_unique<mls::TrackModel>(h.build, kTmbocMask, settings);
        model->add_channel(0, scenario.config, scenario.code, 0);
        model->load(0, apply, outcome.load);
      }
      if (outcome.confirmed) break;
    }
  } else {
    // SECOND READ AND CODE FAULT
    const mls::WordRead second_read = mls::first_read(second, second_start, second_start + dwells, word);
    h.expect(second_read.read, "the model's second attempt reads the word");
    h.expect_eq(seen_parity.size(), 2, "EV_PARITY of each attempt");
    if (seen_parity.size() >= 2) {
      check_verify_parity(h, seen_parity[1], word, report - 1, second_read.latest + 1, expected_parity, "second attempt");
    }
    // An attempt that read the word before its T_0 ran no dwell and reports T_c
    if (!second_read.start_word) {
      h.expect(mls::period_start(second, second_start) == second_start, "the second attempt starts a code period");
      h.expect(second_start + 1 >= report + kStartLead, "the second attempt takes T_m after the reload report");
      h.expect(seen_parity.size() < 2 || seen_parity[1][1] >= second_start, "the second attempt reads the word in a dwell");
    }
    expected_confirms.push_back(
        mls::code_fault_confirm(job, 0, point_of(0), second_read.start_word ? result[1] : second_start));
  }
  std::printf("%u candidates, %zu EV_CONFIRM seen, %zu expected\n", candidates, confirms.size(), expected_confirms.size());
  compare_records(h, parity_events(seen_events, 1), expected_parity, "verification EV_PARITY");
  h.expect_eq(parity_events(seen_events, 1).size(), expected_parity.size(), "verification EV_PARITY events");
  compare_records(h, confirms, expected_confirms, "EV_CONFIRM");
  h.expect_eq(confirms.size(), expected_confirms.size(), "EV_CONFIRM events");
  h.expect_eq((h.lite_read_ok(kErrStatus) >> 3) & 1u, 1, "ERR_STATUS bit 3 set by the verification EV_PARITY");

  // COUNTERS
  // A code fault counts as neither confirmed nor rejected, and discarded dwells add nothing.
  unsigned confirmed = 0;
  unsigned rejected = 0;
  unsigned bad_rounds = 0;
  for (const auto& record : expected_confirms) {
    const bool fault = (record[2] >> 15) & 1u;
    confirmed += !fault && (record[0] >> 32 & 1u);
    rejected += !fault && !(record[0] >> 32 & 1u);
    bad_rounds += (record[2] >> 8) & 0xFu;
  }
  h.expect_eq(h.lite_read_ok(kConfirmed), confirmed, "CONFIRMED");
  h.expect_eq(h.lite_read_ok(kRejected), rejected, "REJECTED");
  h.expect_eq(h.lite_read_ok(kBadDwells), bad_rounds, "BAD_DWELLS");

  // NO LOAD AFTER A CODE FAULT
  if (!cured) {
    const uint64_t quiet_end = h.read_time() + 2 * period;
    while (h.read_time() < quiet_end) {
      h.cycles(22 * 500);
      drain();
    }
    h.expect_eq(events_with(seen_events, {kEventConfirm}).size(), 1, "no further candidate after the code fault");
    h.expect(seen_corr.empty(), "no dump, so no load");
    h.expect(parity_events(seen_events, 0).empty(), "no EV_PARITY from the loop engine");
    h.expect_eq(h.lite_read_ok(channel_register(0, kChannelState)), 0, "channel stays IDLE");
    h.expect_eq(reload_reports(h, first_beat, last_beat).size(), 1, "still one reload");
    const uint32_t status = start_load(h, kImageBase, primary_words(h), 0);
    h.expect_eq(status & 0x1Fu, 0x2u, "the channel's code is free again for a host load");
    return;
  }

  // TRACKING FROM THE MODEL'S LOAD
  h.expect(model != nullptr, "the model confirms a candidate");
  const uint64_t stream_end = gap_end + scenario.samples.size();
  const uint64_t end_time = std::min<uint64_t>(stream_end - 100, apply + 6 * period);
  h.expect(apply + 4 * period < stream_end, "the stream outlasts the load by four code periods");
  while (h.read_time() < end_time) {
    h.cycles(22 * 1000);
    drain();
  }
  h.cycles(22 * 100);
  drain();
  const uint64_t last_time = h.read_time();
  for (uint64_t time = apply - 1; time <= last_time; time++) {
    const mls::Sample sample = source.at(time);
    model->step(band == 0 ? sample : mls::Sample{}, band == 1 ? sample : mls::Sample{}, time);
  }
  size_t expected = 0;
  for (const auto& record : model->corr_records) expected += record[1] + 50 < last_time;
  std::printf("correlator records: %zu seen, %zu expected\n", seen_corr.size(), expected);
  h.expect(seen_corr.size() >= expected && expected >= 4, "every dump of the model has a correlator record");
  compare_records(h, seen_corr, model->corr_records, "correlator record");
  const auto loop_events = events_with(seen_events, {kEventTrack, 0x03, 0x04, 0x05, 0x06, 0x11, 0x16});
  compare_records(h, loop_events, model->events, "loop-engine event");
  h.expect_eq(loop_events.size(), model->events.size(), "loop-engine events");
  h.expect(parity_events(seen_events, 0).empty(), "no EV_PARITY from the loop engine, the word is cured");
  h.expect_eq(h.lite_read_ok(channel_register(0, kChannelState)), model->state(0), "STATE equals the model's state");
}

void test_confirm_parity_cured(Harness& h) { run_confirm_parity(h, true); }
void test_confirm_parity_stuck(Harness& h) { run_confirm_parity(h, false); }

// REACQUISITION THAT READS A BAD WORD
// Word 1 of the code has a parity error and the channel starts near chip 100, so the lane has
// not read it yet. Once the channel tracks, PROMPT_MIN is raised so that the third dump after
// it loses lock and the one after that asks for a reacquisition. Its task takes T_0 at the next chip 0,
// thousands of samples before the lane reads word 1 there, and reads word 1 as a start word.
// The reload cures the word and the second attempt finds the signal, or, with a short last
// load of one word, reads it again and ends with a code fault. The stuck case ends before the
// lane reaches word 1.
void run_reacq_parity(Harness& h, bool cured) {
  const mls::Scenario scenario = mls::load_scenario(case_folder("track_l1c"));
  const unsigned band = scenario.config.band;
  const unsigned format = static_cast<unsigned>(scenario.value("format"));
  constexpr unsigned kWord = 1;
  constexpr unsigned kDumpChips = 93;
  mls::ChannelConfig config = scenario.config;
  config.dump_chips = kDumpChips;

  // FRONT END, RINGS AND LOOP
  const uint64_t lead_in = 300 + h.random() % 64;
  h.fe[band].load_file(case_folder("track_l1c") + "/samples.bin");
  h.fe[band].set_lead_in(lead_in);
  h.lite_write_ok(kCtrl, (1u << band) | (format << (2 + band)));
  h.cycles(22 * (lead_in + 100));
  const uint64_t gap_end = uint64_t{h.lite_read_ok(fe_register(band, 0x14))} << 32 | h.lite_read_ok(fe_register(band, 0x10));
  Ring events;
  Ring corr;
  ring_program(h, events, 2, kEventRingBase, 8);
  ring_program(h, corr, 1, kCorrRingBase, 8);
  mls::LoopSettings loop = track_settings();
  loop.lock_dumps = 1;
  loop.loss_dumps = 3;
  loop.coast_window = 1;
  loop.return_dumps = 2;
  loop.pullin_limit = 20;
  loop.reacq_timeout = 100;
  loop.reacq_attempts = 1;
  loop.update_delay = 200;
  program_loop(h, loop);
  h.lite_write_ok(kUpdateDelay, loop.update_delay);
  h.lite_write_ok(kCoastCtrl, loop.coast_window | loop.return_dumps << 16);
  h.lite_write_ok(kPullinLimit, loop.pullin_limit);
  h.lite_write_ok(kLoopReacqCtrl, loop.reacq_timeout | loop.reacq_attempts << 16);
  mls::ReacqSettings reacq;
  reacq.dwell = 4 * config.code_len;
  reacq.m = 1;
  reacq.n = 2;
  reacq.update_delay = loop.update_delay;
  reacq.start_lead = kStartLead;
  h.lite_write_ok(kReacqDwell, reacq.dwell);
  h.lite_write_ok(kReacqStep, reacq.step);
  h.lite_write_ok(kReacqTask, reacq.m | reacq.n << 4 | reacq.threshold << 8);
  program_channel(h, 0, config);
  h.lite_write_ok(channel_register(0, 0x08), kDumpChips);
  h.lite_write_ok(channel_register(0, kCommit), 1);
  const uint64_t last_beat = load_bad_word(h, scenario, kWord, cured ? 0 : 1);
  const size_t first_beat = h.read_beats.size();

  // START NEAR CHIP 100
  const double chip0 = scenario.value("chip_at_sample0");
  const double rate = scenario.value("code_rate");
  auto chip_at = [&](uint64_t time) {
    return std::fmod(chip0 + rate * (static_cast<double>(time) - static_cast<double>(gap_end)), 1023.0);
  };
  FrameClock clock;
  calibrate(h, clock);
  for (double chip = chip_at(h.read_time() + 12 + loop.update_delay); chip < 100.0 || chip > 130.0;
       chip = chip_at(h.read_time() + 12 + loop.update_delay)) {
    h.cycles(22 * 8);
  }
  mls::TrackStart start;
  const uint64_t stamp = start_channel(h, clock, scenario, gap_end, 0, start);

  // RUN WITH A LOSS FORCED IN TRACK
  std::vector<std::vector<uint64_t>> seen_corr;
  std::vector<std::vector<uint64_t>> seen_events;
  auto drain = [&]() {
    for (auto& record : ring_drain(h, corr)) seen_corr.push_back(record);
    for (auto& record : ring_drain(h, events)) {
      std::printf("event 0x%02x flags 0x%02x at %llu arguments 0x%016llx\n", code_of(record), flags_of(record),
                  static_cast<unsigned long long>(record[1]), static_cast<unsigned long long>(record[2]));
      seen_events.push_back(record);
    }
  };
  auto state = [&]() { return h.lite_read_ok(channel_register(0, kChannelState)); };
  auto mid_dump = [&]() {
    for (double into = std::fmod(chip_at(h.read_time()), kDumpChips); into < 40.0 || into > 50.0;
         into = std::fmod(chip_at(h.read_time()), kDumpChips)) {
      h.cycles(22 * 8);
    }
  };
  const uint64_t give_up = stamp + 6000;
  while (state() != kStateTrack && h.read_time() < give_up) h.cycles(22 * 50);
  drain();
  h.expect_eq(state(), kStateTrack, "the channel tracks");
  mid_dump();
  mls::LoopSettings lossy = loop;
  lossy.prompt_min = 0x7FFFFFFF;
  h.lite_write_ok(kPromptMin, lossy.prompt_min);
  const uint64_t raised_at = h.read_time();
  while (state() != kStateReacq && h.read_time() < raised_at + 3000) h.cycles(22 * 50);
  h.expect_eq(state(), kStateReacq, "the channel asks for a reacquisition");
  mid_dump();
  h.lite_write_ok(kPromptMin, loop.prompt_min);
  const uint64_t restored_at = h.read_time();
  drain();

  // The lane reads word 1 when its prompt reaches chip 0
  uint64_t lane_read = restored_at;
  while (chip_at(lane_read + 1) > chip_at(lane_read)) lane_read++;
  std::printf("start at %llu, PROMPT_MIN raised at %llu and restored at %llu, lane reaches chip 0 near %llu\n",
              static_cast<unsigned long long>(stamp), static_cast<unsigned long long>(raised_at),
              static_cast<unsigned long long>(restored_at), static_cast<unsigned long long>(lane_read));
  const uint64_t stream_end = gap_end + scenario.samples.size();
  uint64_t end_time =
      cured ? std::min<uint64_t>(stream_end - 100, lane_read + 9 * reacq.dwell + loop.update_delay + 4000) : lane_read - 60;
  for (uint64_t now = h.read_time(); now < end_time; now = h.read_time()) {
    h.cycles(22 * std::min<uint64_t>(500, end_time - now));
    drain();
    // A found task ends the run 16 dumps after its load applies, which leaves time for the pull-in
    const auto found = events_with(seen_events, {kEventReacqDone});
    if (cured && !found.empty()) {
      const uint64_t rounds = found[0][2] & 0xFu;
      end_time = std::min(end_time, found[0][1] + (3 * rounds + 2) * reacq.dwell + loop.update_delay + 16 * 4 * kDumpChips);
    }
  }
  h.cycles(22 * 20);
  drain();
  const uint64_t last_time = h.read_time();

  // VERIFICATION EVENTS AND RELOADS OF THE DESIGN
  const auto seen_parity = parity_events(seen_events, 1);
  const auto done = events_with(seen_events, {kEventReacqDone});
  const std::vector<uint64_t> reports = reload_reports(h, first_beat, last_beat);
  h.expect(!seen_parity.empty(), "the reacquisition's read of word 1 raises EV_PARITY with argument 0 = 1");
  h.expect_eq(reports.size(), 1, "one reload of the channel's last load");
  h.expect(!done.empty(), "the reacquisition task ends");
  const uint64_t first_parity = seen_parity[0][1];
  const uint64_t report = reports[0];
  h.expect(report > first_parity, "the reload follows the read");

  // MODEL
  mls::TrackModel model(h.build, kTmbocMask, loop);
  model.add_channel(0, config, scenario.code, 0);
  model.start(0, stamp, start);
  const StreamSource source(scenario, gap_end);
  std::vector<mls::EventRecord> expected_parity;
  std::vector<mls::EventRecord> expected_done;
  std::multimap<uint64_t, mls::ReacqOutcome> loads;
  size_t requests = 0;
  for (uint64_t time = stamp; time <= last_time; time++) {
    if (time == raised_at) model.set_settings(lossy);
    if (time == restored_at) model.set_settings(loop);
    if (time == first_parity + 1) model.reload_requested(0);
    if (time == report + 1) model.reload_done(0, report);
    for (auto entry = loads.find(time); entry != loads.end() && entry->first == time; ++entry) {
      model.load(0, entry->second.apply, entry->second.load, mls::LoadKind::kReacq);
    }
    const mls::Sample sample = source.at(time);
    model.step(band == 0 ? sample : mls::Sample{}, band == 1 ? sample : mls::Sample{}, time);

    // TASKS OF THE MODEL'S REQUESTS
    for (; requests < model.request_log.size(); requests++) {
      const mls::ReacqRequest& request = model.request_log[requests];
      h.expect_eq(requests, 0, "one reacquisition request");
      mls::PilotStageSetup setup = mls::reacq_setup(request, reacq, config);
      setup.start = mls::period_start(setup, request.sample + kStartLead);
      const mls::WordRead read = mls::first_read(setup, setup.start, setup.start, kWord);
      std::printf("model: request at %llu, first T_0 %llu\n", static_cast<unsigned long long>(request.sample),
                  static_cast<unsigned long long>(setup.start));
      h.expect(read.read && read.start_word, "word 1 is a start word of the model's first attempt");
      h.expect(setup.start <= lane_read + 2, "the first attempt starts before the lane reads word 1");
      check_verify_parity(h, seen_parity[0], kWord, request.sample, setup.start - 1, expected_parity, "first attempt");
      if (!cured) {
        h.expect_eq(seen_parity.size(), 2, "EV_PARITY of each attempt");
        if (seen_parity.size() >= 2) {
          check_verify_parity(h, seen_parity[1], kWord, report - 1, setup.start - 1, expected_parity, "second attempt");
        }
        expected_done.push_back(mls::code_fault_reacq(0, read.start_word ? request.sample : setup.start));
        continue;
      }
      const uint64_t second_start = done[0][1];
      h.expect(mls::period_start(setup, second_start) == second_start, "the second attempt starts a code period");
      h.expect(second_start + 1 >= report + kStartLead && second_start < report + 2 * reacq.dwell + 2 * kStartLead + 64,
               "the second attempt takes T_m after the reload report");
      const mls::ReacqOutcome outcome =
          mls::run_reacq(request, reacq, config, scenario.code, kTmbocMask, second_start, source);
      std::printf("model: second attempt from %llu, %s, fine dwell from %llu, load at %llu\n",
                  static_cast<unsigned long long>(second_start), outcome.found ? "found" : "not found",
                  static_cast<unsigned long long>(outcome.fine_start), static_cast<unsigned long long>(outcome.apply));
      expected_done.push_back(outcome.event);
      if (outcome.found) loads.emplace(outcome.end + 2, outcome);
    }
  }

  // RECORDS AGAINST THE MODEL
  std::string seen_states;
  std::string expected_states;
  for (const auto& record : seen_corr) seen_states += static_cast<char>('0' + ((record[0] >> 16) & 7u));
  for (const auto& record : model.corr_records) expected_states += static_cast<char>('0' + ((record[0] >> 16) & 7u));
  std::printf("states: seen %s\n        expected %s\n", seen_states.c_str(), expected_states.c_str());
  compare_records(h, seen_parity, expected_parity, "verification EV_PARITY");
  h.expect_eq(seen_parity.size(), expected_parity.size(), "verification EV_PARITY events");
  compare_records(h, done, expected_done, "EV_REACQ_DONE");
  h.expect_eq(done.size(), expected_done.size(), "EV_REACQ_DONE events");
  compare_records(h, seen_corr, model.corr_records, "correlator record");
  size_t expected_count = 0;
  for (const auto& record : model.corr_records) expected_count += record[1] + 50 < last_time;
  // The stuck run ends before the lane reaches the word, so it holds fewer dumps.
  h.expect(seen_corr.size() >= expected_count && expected_count >= (cured ? 10u : 8u),
           "every dump of the model has a correlator record");
  std::vector<mls::EventRecord> loop_parity;
  for (const auto& record : model.events) {
    if (((record[0] >> 16) & 0xFFu) == kEventParity) loop_parity.push_back(record);
  }
  compare_records(h, parity_events(seen_events, 0), loop_parity, "loop-engine EV_PARITY");
  h.expect_eq(parity_events(seen_events, 0).size(), loop_parity.size(), "loop-engine EV_PARITY events");
  std::vector<mls::EventRecord> loop_expected;
  for (const auto& record : model.events) {
    if (((record[0] >> 16) & 0xFFu) != kEventParity) loop_expected.push_back(record);
  }
  const auto loop_events = events_with(seen_events, {kEventTrack, 0x03, 0x04, 0x05, 0x06, 0x10, 0x11, 0x16});
  compare_records(h, loop_events, loop_expected, "loop-engine event");
  h.expect_eq(loop_events.size(), loop_expected.size(), "loop-engine events");
  h.expect_eq((h.lite_read_ok(kErrStatus) >> 3) & 1u, 1, "ERR_STATUS bit 3 set by the verification EV_PARITY");
  h.expect_eq(state(), model.state(0), "STATE equals the model's state");
  if (cured) {
    h.expect_eq(model.state(0), kStateTrack, "the reacquisition's load takes the channel back to TRACK");
  } else {
    h.expect_eq(h.lite_read_ok(kReacqFailed), 1, "REACQ_FAILED counts the task that ended with a code fault");
    h.expect_eq(h.lite_read_ok(kBadDwells), 0, "the discarded dwells add nothing to BAD_DWELLS");
  }
}

void test_reacq_parity_cured(Harness& h) { run_reacq_parity(h, true); }
void test_reacq_parity_stuck(Harness& h) { run_reacq_parity(h, false); }

namespace {
const TestRegistrar kConfirmParityCured("confirm_parity_cured", test_confirm_parity_cured);
const TestRegistrar kConfirmParityStuck("confirm_parity_stuck", test_confirm_parity_stuck);
const TestRegistrar kReacqParityCured("reacq_parity_cured", test_reacq_parity_cured);
const TestRegistrar kReacqParityStuck("reacq_parity_stuck", test_reacq_parity_stuck);
}  // namespace

}  // namespace tb
