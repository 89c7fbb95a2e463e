#include <algorithm>
#include <cmath>
#include <cstdio>
#include <memory>

#include "tests_common.h"

namespace tb {

namespace {

constexpr uint16_t kHalfBinWord = 0x03C;
constexpr uint16_t kHalfBinE1 = 0x05C;
constexpr uint32_t kHalfBinReset = 13120;
constexpr uint32_t kHalfBinE1Reset = 16400;
constexpr uint64_t kTmbocMask = 0x20000051u;
constexpr uint32_t kQuarterChip = 0x40000000u;  // code rate of every case, 4 samples per chip
constexpr unsigned kStateTrack = 2;

// E1 SCENARIO STREAM
struct E1Stream {
  mls::Scenario scenario;
  uint64_t gap_end = 0;
  unsigned width = 4;
  unsigned format = 0;

  double period() const { return scenario.config.code_len; }

  double chips_at(uint64_t time) const {
    return scenario.value("chip_at_sample0") + scenario.value("code_rate") * static_cast<double>(time - gap_end);
  }

  double phase_at(uint64_t time) const { return std::fmod(chips_at(time), period()); }

  uint64_t epoch_at(uint64_t time) const {
    return static_cast<uint64_t>(std::floor(chips_at(time) / period())) +
           static_cast<uint64_t>(scenario.value("epoch_at_sample0"));
  }

  mls::Sample at(uint64_t time) const {
    if (time < gap_end || time >= gap_end + scenario.samples.size()) return mls::Sample{0, 0, true};
    return mls::to_level(scenario.samples[time - gap_end], width, format);
  }

  std::vector<mls::Sample> dwell(uint64_t start, uint32_t length) const {
    std::vector<mls::Sample> samples;
    for (uint32_t n = 0; n < length; n++) samples.push_back(at(start + n));
    return samples;
  }

  uint64_t time_of_phase(uint64_t from, double phase) const {
    const double ahead = std::fmod(phase - phase_at(from) + 2 * period(), period());
    return from + static_cast<uint64_t>(std::llround(ahead / scenario.value("code_rate")));
  }
};

// Plays the folder's samples on its band. Further scenarios of a mixed scene share the stream.
E1Stream play_stream(Harness& h, const std::string& name) {
  E1Stream stream;
  const std::string folder = case_folder(name);
  stream.scenario = mls::load_scenario(folder);
  stream.width = static_cast<unsigned>(stream.scenario.value("width"));
  stream.format = static_cast<unsigned>(stream.scenario.value("format"));
  const unsigned band = stream.scenario.config.band;
  h.expect_eq(stream.width, h.build.sample_width, "scenario sample width matches the build");
  h.expect(stream.scenario.config.code_len <= h.build.code_chips, "the build holds the scenario's code");

  const uint64_t lead_in = 300 + h.random() % 64;
  h.fe[band].load_file(folder + "/samples.bin");
  h.fe[band].set_lead_in(lead_in);
  h.lite_write_ok(kCtrl, (1u << band) | (stream.format << (2 + band)));
  h.cycles(22 * (lead_in + 200));
  h.expect((h.lite_read_ok(kStatus) >> band) & 1u, "band primed");
  stream.gap_end = uint64_t{h.lite_read_ok(fe_register(band, 0x14))} << 32 | h.lite_read_ok(fe_register(band, 0x10));
  h.expect(stream.gap_end != 0, "GAP_END reports the first stream sample");
  return stream;
}

E1Stream share_stream(const E1Stream& played, const std::string& name) {
  E1Stream stream = played;
  stream.scenario = mls::load_scenario(case_folder(name));
  return stream;
}

// CFG bit 19 carries bit 1 of the channel signal.
void program_signal_channel(Harness& h, unsigned channel, const mls::ChannelConfig& config) {
  const uint32_t cfg = (config.signal & 1u) | config.band << 1 | config.arm_s1 << 2 | config.arm_s2 << 6 |
                       (config.signal >> 1) << 19;
  h.lite_write_ok(channel_register(channel, 0x00), cfg);
  h.lite_write_ok(channel_register(channel, 0x04), config.code_len);
  h.lite_write_ok(channel_register(channel, 0x08), config.code_len);
  h.lite_write_ok(channel_register(channel, 0x0C), config.sec_len);
  h.lite_write_ok(channel_register(channel, kCommit), 1);
  h.expect_eq(h.lite_read_ok(channel_register(channel, kCommit)), 0, "commit of an idle channel applies at once");
}

// JOBS
// Two periods at a quarter chip per sample, the signal `offset` bins above bin `true_bin`.
mls::AcqJob e1c_job(const Harness& h, const E1Stream& stream, unsigned id, unsigned channel, int true_bin,
                    double offset) {
  const unsigned points = h.build.fft_points;
  mls::AcqJob job;
  job.id = id;
  job.channel = channel;
  job.band = 0;
  job.signal = mls::kJobE1c;
  job.cap_shift = 2;
  job.dwell = 8 * stream.scenario.config.code_len;
  job.code_rate = kQuarterChip;
  job.step = mls::grid_step(points, job.dwell);
  const double centre = stream.scenario.value("doppler_cycles_per_sample") - (true_bin + offset) / job.dwell;
  job.carr_word = static_cast<uint32_t>(static_cast<int64_t>(std::llround(centre * 4294967296.0)));
  job.bin_first = true_bin - 1;
  job.bin_count = 3;
  job.thr_floor = 0x0800;
  job.thr_second = 0x0100;
  job.window = 2 * points / (2 * stream.scenario.config.code_len) + 1;
  job.confirm_m = 1;
  job.confirm_n = 2;
  job.confirm_thr = 0x60;
  return job;
}

void stage_job(Harness& h, const mls::AcqJob& job) {
  const auto words = job.words();
  for (unsigned k = 0; k < 8; k++) h.lite_write_ok(static_cast<uint16_t>(kJobWord + 4 * k), words[k]);
}

void push_near(Harness& h, uint64_t start) {
  h.expect(h.read_time() + 2 < start, "push target still ahead");
  while (h.read_time() + 2 < start) h.cycles(start - h.read_time() > 40 ? 22 * 20 : 5);
  h.expect_eq(h.lite_write(kJobPush, 1), 0, "job push");
}

std::vector<uint64_t> wait_result(Harness& h, Ring& events, const mls::AcqJob& job) {
  const uint64_t budget = 22ull * job.dwell + (job.bin_count + 4) * 160'000ull + 200'000;
  return ring_wait_event(h, events, kEventAcqResult, h.now() + budget);
}

unsigned point_of(const std::vector<uint64_t>& record, unsigned rank) {
  return static_cast<unsigned>((record.at(4 + rank) >> 32) & 0xFFFFu);
}

int bin_of(const std::vector<uint64_t>& record, unsigned rank) {
  return static_cast<int8_t>((record.at(4 + rank) >> 24) & 0xFFu);
}

unsigned candidates_of(const std::vector<uint64_t>& record) { return (record.at(3) >> 12) & 0xFu; }

double point_chips(const Harness& h, const E1Stream& stream, unsigned point) {
  return std::ldexp(static_cast<double>(mls::code_point_phase(mls::kJobE1c, point, stream.scenario.config.code_len,
                                                              h.build.fft_points)),
                    -32);
}

double circular(double a, double b, double period) {
  const double distance = std::fabs(std::fmod(a - b + 2 * period, period));
  return std::min(distance, period - distance);
}

// Result against the model and the signal. Returns the model's run.
mls::AcqRun check_result(Harness& h, const E1Stream& stream, const mls::AcqJob& job, const std::vector<uint64_t>& record,
                         uint32_t half_bin_word, const std::string& what) {
  const uint64_t start = record.at(1);
  const mls::AcqRun run = mls::run_job(stream.dwell(start, job.dwell), nullptr, job, stream.scenario.config,
                                       stream.scenario.code, kTmbocMask, half_bin_word, h.build.fft_points, start);
  const auto expected = run.result.record();
  bool same = record.size() >= 16;
  for (unsigned beat = 0; same && beat < 16; beat++) same = record[beat] == expected[beat];
  if (!same) {
    std::array<uint64_t, 16> seen{};
    std::copy(record.begin(), record.begin() + std::min<size_t>(16, record.size()), seen.begin());
    std::printf("%s seen:\n%s", what.c_str(), mls::describe_record(seen).c_str());
    std::printf("%s expected:\n%s", what.c_str(), mls::describe_record(expected).c_str());
  }
  h.expect(same, what + ": EV_ACQ_RESULT equals the model's");

  const double phase = stream.phase_at(start);
  const unsigned half = h.build.fft_points / 2;
  const unsigned lag = run.result.candidates.empty() ? 0 : run.result.candidates[0].lag;
  std::printf("%s: capture start %llu, code phase %.3f chips, peak lag %u point %u (%.3f chips) bin %d, %u candidates\n",
              what.c_str(), static_cast<unsigned long long>(start), phase, lag, point_of(record, 0),
              point_chips(h, stream, point_of(record, 0)), bin_of(record, 0), candidates_of(record));
  h.expect((record[3] >> 10) & 1u, what + ": floor test passes");
  h.expect((record[3] >> 11) & 1u, what + ": second-peak test passes");
  h.expect(circular(point_chips(h, stream, point_of(record, 0)), phase, stream.period()) < 0.5,
           what + ": peak within half a chip of the true code phase");
  for (const mls::Entry& entry : run.result.candidates) h.expect(entry.lag < half, what + ": every lag below N/2");
  return run;
}

struct Confirmed {
  bool found = false;
  mls::PilotStageResult outcome;
  uint64_t start = 0;
};

// Waits for the job's EV_CONFIRM events, each against the model from its own T_0.
Confirmed check_confirms(Harness& h, Ring& events, const E1Stream& stream, const mls::AcqJob& job,
                         const std::vector<uint64_t>& record, uint32_t half_bin_word,
                         const mls::LoopSettings& settings, const std::string& what) {
  Confirmed confirmed;
  const unsigned candidates = candidates_of(record);
  const unsigned points = h.build.fft_points;
  auto sample_at = [&](uint64_t time) { return stream.at(time); };
  for (unsigned seen = 0; seen < candidates; seen++) {
    const std::vector<uint64_t> confirm = ring_wait_event(h, events, kEventConfirm, h.now() + 22ull * 4 * job.dwell);
    const unsigned rank = (confirm[0] >> 36) & 7u;
    mls::PilotStageSetup setup = mls::confirm_setup(job, stream.scenario.config, points, record[1], point_of(record, rank),
                                                    bin_of(record, rank), half_bin_word);
    setup.start = confirm[1];
    setup.update_delay = settings.update_delay;
    const mls::PilotStageResult outcome = mls::pilot_stage(setup, stream.scenario.code, kTmbocMask, sample_at);
    const mls::EventRecord expected = mls::confirm_event(job, rank, point_of(record, rank), outcome, confirm[1]);
    bool same = true;
    for (unsigned beat = 0; beat < 4; beat++) same = same && confirm.at(beat) == expected[beat];
    std::printf("%s: EV_CONFIRM rank %u from %llu, flags 0x%02x arg0 0x%08x, model %s cell %u step %d\n", what.c_str(),
                rank, static_cast<unsigned long long>(confirm[1]), static_cast<unsigned>((confirm[0] >> 32) & 0xFF),
                static_cast<unsigned>(confirm[2]), outcome.confirmed ? "confirmed" : "rejected", outcome.cell,
                outcome.bin_step);
    if (!same) std::printf("%s", beats_text(confirm, expected.data(), 4).c_str());
    h.expect(same, what + ": EV_CONFIRM equals the model's");
    h.expect(confirm[1] >= record[1] + job.dwell, what + ": confirmation starts after the capture");
    h.expect_eq(mls::period_start(setup, confirm[1]), confirm[1], what + ": dwells start on an E1C epoch");
    if ((confirm[0] >> 32) & 1u) {
      confirmed.found = true;
      confirmed.outcome = outcome;
      confirmed.start = confirm[1];
      break;
    }
  }
  h.expect(confirmed.found, what + ": a candidate is confirmed");
  if (!confirmed.found) return confirmed;

  // LOAD AGAINST THE SIGNAL
  const mls::ChannelState& load = confirmed.outcome.load;
  const double loaded = load.chip + std::ldexp(static_cast<double>(load.code_frac), -32);
  const double truth = stream.phase_at(confirmed.outcome.apply);
  std::printf("%s: load at %llu chip %.4f, signal %.4f, best cell %u\n", what.c_str(),
              static_cast<unsigned long long>(confirmed.outcome.apply), loaded, truth, confirmed.outcome.cell);
  h.expect(circular(loaded, truth, stream.period()) < 0.125, what + ": loaded chip within 1/8 chip of the signal");
  return confirmed;
}

// Polls every 1,000 samples, so a run ends once every channel is in TRACK.
void expect_track(Harness& h, unsigned channels, uint64_t until) {
  auto all_track = [&]() {
    for (unsigned channel = 0; channel < channels; channel++) {
      if (h.lite_read_ok(channel_register(channel, kChannelState)) != kStateTrack) return false;
    }
    return true;
  };
  while (h.read_time() < until && !all_track()) h.cycles(22 * 1000);
  std::printf("channel states read at %llu\n", static_cast<unsigned long long>(h.read_time()));
  for (unsigned channel = 0; channel < channels; channel++) {
    h.expect_eq(h.lite_read_ok(channel_register(channel, kChannelState)), kStateTrack,
                "channel " + std::to_string(channel) + " in TRACK");
  }
}

void setup_common(Harness& h, Ring& events, const mls::LoopSettings& settings) {
  ring_program(h, events, 2, kEventRingBase, 6);
  program_loop(h, settings);
}

// TESTS

// Four jobs whose peaks lie near lag 0, near N/4, at N/2 - 1 and between lag 0 and N/2 - 1,
// each on its own channel, confirmed and loaded.
void test_e1_acq_lags(Harness& h) {
  E1Stream stream = play_stream(h, "e1_acq");
  Ring events;
  const mls::LoopSettings settings = track_settings();
  setup_common(h, events, settings);
  const unsigned points = h.build.fft_points;
  const double chips = stream.period();
  const double width = 2 * chips / points;
  const unsigned half = points / 2;
  const double targets[4] = {chips - 1.3, chips / 2 + 0.3, width, width / 2};
  const unsigned lags[4] = {static_cast<unsigned>(std::lround(1.3 / width)), points / 4 - 1, half - 1, 0};
  const char* names[4] = {"near lag 0", "near N/4", "at N/2 - 1", "split across 0 and N/2 - 1"};
  const unsigned channels = std::min(4u, h.build.channels);
  for (unsigned k = 0; k < channels; k++) {
    program_signal_channel(h, k, stream.scenario.config);
    load_code(h, events, k, stream.scenario.code);
  }
  uint64_t last_apply = 0;
  for (unsigned k = 0; k < channels; k++) {
    mls::AcqJob job = e1c_job(h, stream, 0x50 + k, k, 0, 0.0);
    job.confirm = true;
    stage_job(h, job);
    push_near(h, stream.time_of_phase(h.read_time() + 300, targets[k]));
    const std::vector<uint64_t> record = wait_result(h, events, job);
    const mls::AcqRun run = check_result(h, stream, job, record, kHalfBinE1Reset, names[k]);
    if (!run.result.candidates.empty()) {
      const unsigned lag = run.result.candidates[0].lag;
      const unsigned distance = std::min((lag + half - lags[k]) % half, (lags[k] + half - lag) % half);
      h.expect(distance <= 4, std::string(names[k]) + ": peak lag within 4 of " + std::to_string(lags[k]));
      for (size_t rank = 1; rank < run.result.candidates.size(); rank++) {
        const unsigned other = run.result.candidates[rank].lag;
        const unsigned apart = std::min((other + half - lag) % half, (lag + half - other) % half);
        h.expect(apart >= job.window, std::string(names[k]) + ": no other candidate within the window modulo N/2");
      }
    }
    const Confirmed confirmed = check_confirms(h, events, stream, job, record, kHalfBinE1Reset, settings, names[k]);
    last_apply = std::max(last_apply, confirmed.outcome.apply);
  }
  expect_track(h, channels, last_apply + 20 * 4 * static_cast<uint64_t>(chips));
}

// The capture starts half a period into an epoch whose secondary chip differs from both
// neighbours, so the signal flips twice inside the dwell, once between its two periods.
void test_e1_acq_flip(Harness& h) {
  E1Stream stream = play_stream(h, "e1_acq");
  Ring events;
  const mls::LoopSettings settings = track_settings();
  setup_common(h, events, settings);
  program_signal_channel(h, 0, stream.scenario.config);
  load_code(h, events, 0, stream.scenario.code);
  const std::vector<uint8_t>& secondary = stream.scenario.code.secondary;
  const size_t length = secondary.size();
  h.expect_eq(length, 25, "E1C secondary code of 25 chips");

  mls::AcqJob job = e1c_job(h, stream, 0x60, 0, 0, 0.0);
  job.confirm = true;
  const uint64_t period = 4 * static_cast<uint64_t>(stream.period());
  uint64_t start = stream.time_of_phase(h.read_time() + 300, stream.period() / 2);
  for (unsigned k = 0; k < 2 * length; k++, start += period) {
    const uint64_t epoch = stream.epoch_at(start);
    if (secondary[epoch % length] != secondary[(epoch + 1) % length] &&
        secondary[(epoch + 1) % length] != secondary[(epoch + 2) % length]) {
      break;
    }
  }
  stage_job(h, job);
  push_near(h, start);
  const std::vector<uint64_t> record = wait_result(h, events, job);
  const uint64_t first = stream.epoch_at(record[1]);
  const uint64_t middle = stream.epoch_at(record[1] + job.dwell / 2);
  const uint64_t last = stream.epoch_at(record[1] + job.dwell - 1);
  std::printf("secondary chips in the capture: %u %u %u\n", secondary[first % length], secondary[(first + 1) % length],
              secondary[last % length]);
  h.expect(middle == first + 1 && secondary[first % length] != secondary[middle % length],
           "a secondary flip between the two periods of the capture");
  check_result(h, stream, job, record, kHalfBinE1Reset, "flip");
  check_confirms(h, events, stream, job, record, kHalfBinE1Reset, settings, "flip");
}

// One job at the build's size. The default build runs a 4,092-chip code on the signal's bin
// alone, to keep the run short, and the reduced builds codes short enough for about four
// points per chip.
void test_e1_acq_size(Harness& h) {
  const char* name = "e1_acq";
  switch (h.build.fft_points) {
    case 1024: name = "e1_acq_1k"; break;
    case 2048: name = "e1_acq_2bit"; break;
    case 16384: name = "e1_acq_16k"; break;
    case 65536: name = "e1_acq_default"; break;
    default: break;
  }
  E1Stream stream = play_stream(h, name);
  Ring events;
  ring_program(h, events, 2, kEventRingBase, 6);
  program_signal_channel(h, 0, stream.scenario.config);
  load_code(h, events, 0, stream.scenario.code);
  mls::AcqJob job = e1c_job(h, stream, 0x70, 0, 0, 0.0);
  if (h.build.fft_points == 65536) {
    job.bin_first = 0;
    job.bin_count = 1;
  }
  stage_job(h, job);
  push_near(h, h.read_time() + 200);
  const std::vector<uint64_t> record = wait_result(h, events, job);
  check_result(h, stream, job, record, kHalfBinE1Reset, std::string(name) + " at " + std::to_string(h.build.fft_points));
  std::printf("%llu cycles\n", static_cast<unsigned long long>(h.now()));
}

// An L1C and an E1C half-bin job with confirmation queued back to back. Each half-bin register
// is rewritten after the push that takes it, so a capture or confirmation that read a register
// late would run off the job's frequency.
void test_e1_half_bin_queue(Harness& h) {
  E1Stream pilot = play_stream(h, "e1_mix/sat0");
  E1Stream galileo = share_stream(pilot, "e1_mix/sat1");
  Ring events;
  const mls::LoopSettings settings = track_settings();
  setup_common(h, events, settings);
  h.expect_eq(h.lite_read_ok(kHalfBinWord), kHalfBinReset, "HALF_BIN_WORD reset value");
  h.expect_eq(h.lite_read_ok(kHalfBinE1), kHalfBinE1Reset, "HALF_BIN_E1 reset value");
  program_signal_channel(h, 0, pilot.scenario.config);
  load_code(h, events, 0, pilot.scenario.code);
  program_signal_channel(h, 1, galileo.scenario.config);
  load_code(h, events, 1, galileo.scenario.code);

  // L1C job, one period, the signal half a bin above bin 0
  mls::AcqJob l1c;
  l1c.id = 0x71;
  l1c.channel = 0;
  l1c.signal = 0;
  l1c.half_bin = true;
  l1c.confirm = true;
  l1c.cap_shift = 2;
  l1c.dwell = 4 * pilot.scenario.config.code_len;
  l1c.code_rate = kQuarterChip;
  l1c.step = mls::grid_step(h.build.fft_points, l1c.dwell);
  l1c.carr_word = static_cast<uint32_t>(static_cast<int64_t>(
      std::llround((pilot.scenario.value("doppler_cycles_per_sample") - 0.5 / l1c.dwell) * 4294967296.0)));
  l1c.bin_first = -1;
  l1c.bin_count = 3;
  l1c.thr_floor = 0x0800;
  l1c.thr_second = 0x0100;
  l1c.window = 2 * h.build.fft_points / pilot.scenario.config.code_len + 1;
  l1c.confirm_m = 1;
  l1c.confirm_n = 2;
  l1c.confirm_thr = 0x60;
  mls::AcqJob e1c = e1c_job(h, galileo, 0x72, 1, 0, 0.5);
  e1c.half_bin = true;
  e1c.confirm = true;

  // PUSHES WITH REGISTER WRITES BETWEEN
  const uint32_t l1c_word = static_cast<uint32_t>(std::llround(4294967296.0 / (2.0 * l1c.dwell)));
  const uint32_t e1c_word = static_cast<uint32_t>(std::llround(4294967296.0 / (2.0 * e1c.dwell)));
  h.lite_write_ok(kHalfBinWord, l1c_word);
  h.lite_write_ok(kHalfBinE1, l1c_word / 3);
  stage_job(h, l1c);
  h.expect_eq(h.lite_write(kJobPush, 1), 0, "L1C job push");
  h.lite_write_ok(kHalfBinWord, e1c_word / 3);
  h.lite_write_ok(kHalfBinE1, e1c_word);
  stage_job(h, e1c);
  h.expect_eq(h.lite_write(kJobPush, 1), 0, "E1C job push");
  h.lite_write_ok(kHalfBinE1, 0);
  h.lite_write_ok(kHalfBinWord, 0);

  // RESULTS, THEN EACH CONFIRMATION
  std::vector<std::vector<uint64_t>> results;
  const uint64_t deadline = h.now() + 22ull * (l1c.dwell + e1c.dwell) + 20 * 160'000ull + 400'000;
  std::vector<std::vector<uint64_t>> confirms;
  while (results.size() < 2 && h.now() < deadline) {
    h.cycles(22 * 200);
    for (auto& record : ring_drain(h, events)) {
      const unsigned code = (record[0] >> 16) & 0xFFu;
      if (code == kEventAcqResult) results.push_back(record);
      if (code == kEventConfirm) confirms.push_back(record);
    }
  }
  h.expect_eq(results.size(), 2, "two EV_ACQ_RESULT events");
  if (results.size() < 2) return;
  h.expect_eq((results[0][0] >> 24) & 0xFFu, l1c.id, "the L1C job ends first");
  const mls::AcqRun l1c_run = mls::run_job(pilot.dwell(results[0][1], l1c.dwell), nullptr, l1c, pilot.scenario.config,
                                           pilot.scenario.code, kTmbocMask, l1c_word, h.build.fft_points, results[0][1]);
  const auto expected = l1c_run.result.record();
  bool same = true;
  for (unsigned beat = 0; beat < 16; beat++) same = same && results[0][beat] == expected[beat];
  if (!same) std::printf("L1C result:\n%s", beats_text(results[0], expected.data(), 16).c_str());
  h.expect(same, "L1C EV_ACQ_RESULT equals the model's with the word of its push");
  h.expect_eq(bin_of(results[0], 0), 0, "L1C half-bin pass peaks on bin 0");
  check_result(h, galileo, e1c, results[1], e1c_word, "E1C half-bin job");
  h.expect_eq(bin_of(results[1], 0), 0, "E1C half-bin pass peaks on bin 0");

  // CONFIRMATIONS
  auto sample_at = [&](uint64_t time) { return pilot.at(time); };
  bool l1c_done = false;
  bool e1c_done = false;
  const uint64_t confirm_deadline = h.now() + 22ull * 12 * (l1c.dwell + e1c.dwell) * 3;
  while (!(l1c_done && e1c_done) && h.now() < confirm_deadline) {
    if (confirms.empty()) {
      h.cycles(22 * 200);
      for (auto& record : ring_drain(h, events)) {
        if (((record[0] >> 16) & 0xFFu) == kEventConfirm) confirms.push_back(record);
      }
      continue;
    }
    const std::vector<uint64_t> confirm = confirms.front();
    confirms.erase(confirms.begin());
    const bool is_l1c = ((confirm[0] >> 24) & 0xFFu) == l1c.id;
    const mls::AcqJob& job = is_l1c ? l1c : e1c;
    const E1Stream& stream = is_l1c ? pilot : galileo;
    const std::vector<uint64_t>& record = is_l1c ? results[0] : results[1];
    const unsigned rank = (confirm[0] >> 36) & 7u;
    mls::PilotStageSetup setup = mls::confirm_setup(job, stream.scenario.config, h.build.fft_points, record[1],
                                                    point_of(record, rank), bin_of(record, rank),
                                                    is_l1c ? l1c_word : e1c_word);
    setup.start = confirm[1];
    setup.update_delay = settings.update_delay;
    const mls::PilotStageResult outcome = mls::pilot_stage(setup, stream.scenario.code, kTmbocMask, sample_at);
    const mls::EventRecord model = mls::confirm_event(job, rank, point_of(record, rank), outcome, confirm[1]);
    bool equal = true;
    for (unsigned beat = 0; beat < 4; beat++) equal = equal && confirm[beat] == model[beat];
    std::printf("%s EV_CONFIRM rank %u from %llu: flags 0x%02x, model %s\n", is_l1c ? "L1C" : "E1C", rank,
                static_cast<unsigned long long>(confirm[1]), static_cast<unsigned>((confirm[0] >> 32) & 0xFF),
                outcome.confirmed ? "confirmed" : "rejected");
    if (!equal) std::printf("%s", beats_text(confirm, model.data(), 4).c_str());
    h.expect(equal, std::string(is_l1c ? "L1C" : "E1C") + " EV_CONFIRM equals the model's with the word of its push");
    const bool over = ((confirm[0] >> 32) & 1u) || rank + 1 >= candidates_of(record);
    if (is_l1c) l1c_done = l1c_done || over;
    if (!is_l1c) e1c_done = e1c_done || over;
    if ((confirm[0] >> 32) & 1u) h.expect_eq(outcome.bin_step, 0, "confirmed on the job's bin");
  }
  h.expect(l1c_done && e1c_done, "both confirmations end");
}

// An E1C job on the L2 band is refused and queues nothing. The same job on L1 is taken.
void test_e1_l2_refused(Harness& h) {
  mls::ChannelConfig config;
  config.signal = mls::kSignalE1;
  config.code_len = std::min(1023u, h.build.code_chips);
  program_signal_channel(h, 0, config);
  mls::AcqJob job;
  job.id = 0x7A;
  job.signal = mls::kJobE1c;
  job.band = 1;
  job.code_rate = kQuarterChip;
  job.dwell = 8 * config.code_len;
  job.step = mls::grid_step(h.build.fft_points, job.dwell);
  job.bin_count = 1;
  job.window = 4;
  h.lite_write_ok(kJobCtrl, 1);
  const uint32_t before = h.lite_read_ok(kJobStatus) & 0xFu;
  h.expect_eq(push_job(h, job), 2, "E1C push on L2 is SLVERR");
  h.expect_eq(h.lite_read_ok(kJobStatus) & 0xFu, before, "the refused push queues nothing");
  h.expect_eq((h.lite_read_ok(kStatus) >> 8) & 0xFu, before, "STATUS jobs queued unchanged");
  check_reads_against_model(h);

  job.band = 0;
  h.expect_eq(push_job(h, job), 0, "the same job on L1 is taken");
  h.lite_write_ok(kJobCtrl, 1);
  h.lite_write_ok(kJobCtrl, 2);
  h.cycles(2000);
  h.expect_eq(h.lite_read_ok(kJobStatus), 0, "abort ends the job");
}

TestRegistrar lags("e1_acq_lags", test_e1_acq_lags);
TestRegistrar flip("e1_acq_flip", test_e1_acq_flip);
TestRegistrar size("e1_acq_size", test_e1_acq_size);
TestRegistrar half_bin_queue("e1_half_bin_queue", test_e1_half_bin_queue);
TestRegistrar l2_refused("e1_l2_refused", test_e1_l2_refused);

}  // namespace

}  // namespace tb
