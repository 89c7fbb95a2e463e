#include <array>
#include <cmath>
#include <cstdio>
#include <fstream>
#include <sstream>

#include "tests_common.h"

namespace tb {

namespace {

constexpr uint16_t kHalfBinWord = 0x03C;
constexpr uint16_t kJobWord8 = 0x234;
constexpr uint32_t kHalfBinReset = 13120;
constexpr uint64_t kTmbocMask = 0x20000051u;
constexpr uint64_t kOtherImageBase = 0x0000'0000'9000'0000ull;

// SCENARIO STREAM
struct Stream {
  mls::Scenario scenario;
  std::string folder;
  unsigned band = 0;
  unsigned width = 4;
  unsigned format = 0;
  uint64_t gap_end = 0;
  uint32_t half_bin_word = kHalfBinReset;

  // Code period in the chips of the replica (composite chips for L2C).
  double period() const { return (scenario.config.signal == 1 ? 2.0 : 1.0) * scenario.config.code_len; }

  double phase_at(uint64_t time) const {
    const double chips = scenario.value("chip_at_sample0") +
                         scenario.value("code_rate") * static_cast<double>(time - gap_end);
    return std::fmod(chips, period());
  }

  uint64_t epoch_at(uint64_t time) const {
    const double chips = scenario.value("chip_at_sample0") +
                         scenario.value("code_rate") * static_cast<double>(time - gap_end);
    return static_cast<uint64_t>(std::floor(chips / period())) + static_cast<uint64_t>(scenario.value("epoch_at_sample0"));
  }

  std::vector<mls::Sample> dwell(uint64_t start, uint32_t length) const {
    std::vector<mls::Sample> samples;
    for (uint32_t n = 0; n < length; n++) {
      const uint64_t index = start - gap_end + n;
      samples.push_back(index < scenario.samples.size() ? mls::to_level(scenario.samples[index], width, format)
                                                        : mls::Sample{0, 0, true});
    }
    return samples;
  }
};

Stream start_stream(Harness& h, const std::string& name) {
  Stream stream;
  stream.folder = case_folder(name);
  stream.scenario = mls::load_scenario(stream.folder);
  stream.band = stream.scenario.config.band;
  stream.width = static_cast<unsigned>(stream.scenario.value("width"));
  stream.format = static_cast<unsigned>(stream.scenario.value("format"));
  h.expect_eq(stream.width, h.build.sample_width, "scenario sample width matches the build");
  h.expect_eq(stream.scenario.config.code_len, h.build.code_chips, "scenario code length matches the build");

  const uint64_t lead_in = 300 + h.random() % 64;
  h.fe[stream.band].load_file(stream.folder + "/samples.bin");
  h.fe[stream.band].set_lead_in(lead_in);
  h.lite_write_ok(kCtrl, (1u << stream.band) | (stream.format << (2 + stream.band)));
  h.cycles(22 * (lead_in + 200));
  h.expect((h.lite_read_ok(kStatus) >> stream.band) & 1u, "band primed");
  stream.gap_end = uint64_t{h.lite_read_ok(fe_register(stream.band, 0x14))} << 32 |
                   h.lite_read_ok(fe_register(stream.band, 0x10));
  h.expect(stream.gap_end != 0, "GAP_END reports the first stream sample");
  return stream;
}

std::vector<uint8_t> data_bits(const Stream& stream) {
  std::ifstream codes(stream.folder + "/codes.txt");
  std::string line;
  while (std::getline(codes, line)) {
    std::istringstream fields(line);
    std::string name;
    std::string text;
    fields >> name >> text;
    if (name == "data_bits") {
      std::vector<uint8_t> bits;
      for (char c : text) bits.push_back(c == '1');
      return bits;
    }
  }
  throw Failure("scenario has no data bits");
}

// Job on the scenario's signal, centred so that the signal sits `offset` bins above bin `true_bin`.
mls::AcqJob scenario_job(const Harness& h, const Stream& stream, unsigned id, int true_bin, double offset) {
  const mls::ChannelConfig& config = stream.scenario.config;
  mls::AcqJob job;
  job.id = id;
  job.channel = 0;
  job.band = stream.band;
  job.signal = config.signal == 1 ? 1 : 0;
  job.cap_shift = 2;
  job.dwell = 4 * config.code_len;
  if (config.code_len > 1023) job.dwell = 16 * config.code_len;
  job.code_rate = static_cast<uint32_t>(std::llround(stream.period() / job.dwell * 4294967296.0));
  job.step = mls::grid_step(h.build.fft_points, job.dwell);
  const double centre = stream.scenario.value("doppler_cycles_per_sample") - (true_bin + offset) / job.dwell;
  job.carr_word = static_cast<uint32_t>(static_cast<int64_t>(std::llround(centre * 4294967296.0)));
  job.bin_first = true_bin - 2;
  job.bin_count = 5;
  job.thr_floor = 0x0800;
  job.thr_second = 0x0180;
  job.window = static_cast<unsigned>(2 * h.build.fft_points / stream.period()) + 1;
  return job;
}

void stage_job(Harness& h, const mls::AcqJob& job) {
  const auto words = job.words();
  for (unsigned k = 0; k < 8; k++) h.lite_write_ok(static_cast<uint16_t>(kJobWord + 4 * k), words[k]);
}

// Pushes a staged job so that its capture starts close to `start`. The capture starts on the
// first tick after the engine takes the job, so the push goes out one sample ahead.
void push_near(Harness& h, uint64_t start) {
  h.expect(h.read_time() + 2 < start, "push target still ahead");
  while (h.read_time() + 2 < start) h.cycles(start - h.read_time() > 40 ? 22 * 20 : 5);
  h.expect_eq(h.lite_write(kJobPush, 1), 0, "job push");
}

// First sample after `from` at which the scenario's code phase is `phase` chips.
uint64_t time_of_phase(const Stream& stream, uint64_t from, double phase) {
  const double rate = stream.scenario.value("code_rate");
  const double ahead = std::fmod(phase - stream.phase_at(from) + 2 * stream.period(), stream.period());
  return from + static_cast<uint64_t>(std::llround(ahead / rate));
}

mls::AcqRun model_job(const Harness& h, const Stream& stream, const mls::AcqJob& job, uint64_t start,
                      const mls::ChannelCode& code, const mls::Buffer* previous = nullptr) {
  return mls::run_job(stream.dwell(start, job.dwell), previous, job, stream.scenario.config, code, kTmbocMask,
                      stream.half_bin_word, h.build.fft_points, start);
}

void expect_record(Harness& h, const std::vector<uint64_t>& record, const mls::AcqResult& result,
                   const std::string& what) {
  const auto expected = result.record();
  bool same = record.size() >= 16;
  for (unsigned beat = 0; same && beat < 16; beat++) same = record[beat] == expected[beat];
  if (!same) {
    std::array<uint64_t, 16> seen{};
    std::copy(record.begin(), record.begin() + std::min<size_t>(16, record.size()), seen.begin());
    std::printf("%s seen:\n%s", what.c_str(), mls::describe_record(seen).c_str());
    std::printf("%s expected:\n%s", what.c_str(), mls::describe_record(expected).c_str());
  }
  h.expect(same, what + " equals the model's EV_ACQ_RESULT");
}

// Circular distance in chips between a code point and a code phase.
double point_error(const Harness& h, const Stream& stream, unsigned point, double phase) {
  const double chips = point * stream.period() / h.build.fft_points;
  const double distance = std::fabs(chips - phase);
  return std::min(distance, stream.period() - distance);
}

unsigned candidate_point(const std::vector<uint64_t>& record, unsigned rank) {
  return static_cast<unsigned>((record.at(4 + rank) >> 32) & 0xFFFFu);
}

int candidate_bin(const std::vector<uint64_t>& record, unsigned rank) {
  return static_cast<int8_t>((record.at(4 + rank) >> 24) & 0xFFu);
}

uint64_t candidate_power(const std::vector<uint64_t>& record, unsigned rank) {
  const uint64_t power = record.at(4 + rank) & 0xFFFFu;
  return power << ((record.at(4 + rank) >> 16) & 0xFFu);
}

void setup_channel(Harness& h, Ring& events, const Stream& stream) {
  program_channel(h, 0, stream.scenario.config);
  ring_program(h, events, 2, kEventRingBase, 6);
  if (stream.scenario.config.signal == 0) load_code(h, events, 0, stream.scenario.code);
}

std::vector<uint64_t> wait_result(Harness& h, Ring& events, const mls::AcqJob& job) {
  const uint64_t bins = std::max(1u, job.bin_count);
  const uint64_t budget = 22ull * job.dwell + (bins + 4) * 160'000ull + 200'000;
  return ring_wait_event(h, events, kEventAcqResult, h.now() + budget);
}

// TESTS

// The capture starts within half a chip of code phase zero, once on each side, so the
// correlation peak and its exclusion window straddle the circular boundary.
void test_acq_code_wrap(Harness& h) {
  Stream stream = start_stream(h, "acq_wrap");
  Ring events;
  setup_channel(h, events, stream);
  const double targets[2] = {0.4, stream.period() - 0.4};
  for (unsigned pass = 0; pass < 2; pass++) {
    mls::AcqJob job = scenario_job(h, stream, 0x20 + pass, 1, 0.0);
    stage_job(h, job);
    push_near(h, time_of_phase(stream, h.read_time() + 200, targets[pass]));
    const std::vector<uint64_t> record = wait_result(h, events, job);
    const uint64_t start = record.at(1);
    const double phase = stream.phase_at(start);
    std::printf("pass %u: capture start %llu, true code phase %.3f chips, peak at point %u bin %d\n", pass,
                static_cast<unsigned long long>(start), phase, candidate_point(record, 0), candidate_bin(record, 0));
    h.expect(std::min(phase, stream.period() - phase) < 1.0, "true code phase within one chip of zero");

    const mls::AcqRun run = model_job(h, stream, job, start, stream.scenario.code);
    expect_record(h, record, run.result, "wrap pass " + std::to_string(pass));
    h.expect(point_error(h, stream, candidate_point(record, 0), phase) < 0.5, "peak at the true code phase");
    h.expect(candidate_bin(record, 0) == 1, "peak at the true bin");
    for (unsigned rank = 1; rank < ((record[3] >> 12) & 0xFu); rank++) {
      h.expect(point_error(h, stream, candidate_point(record, rank), phase) > 1.0,
               "no other candidate inside the window around the peak");
    }
  }
}

// The signal lies half a bin between two bins. A half-bin pass moves it onto a bin, and the
// normal pass sees it 3.9 dB down at either neighbour. The reset value of HALF_BIN_WORD is half
// the 100 Hz bin of a 10 ms dwell, so the test sets it to half the bin of its own dwell.
void test_acq_half_bin(Harness& h) {
  Stream stream = start_stream(h, "acq_half_bin");
  Ring events;
  setup_channel(h, events, stream);
  mls::AcqJob job = scenario_job(h, stream, 0x31, 0, 0.5);
  job.half_bin = true;
  h.expect_eq(h.lite_read_ok(kHalfBinWord), kHalfBinReset, "HALF_BIN_WORD reset value");
  stream.half_bin_word = static_cast<uint32_t>(std::llround(4294967296.0 / (2.0 * job.dwell)));
  h.lite_write_ok(kHalfBinWord, stream.half_bin_word);
  stage_job(h, job);
  const uint64_t pushed = h.read_time();
  h.expect_eq(h.lite_write(kJobPush, 1), 0, "half-bin job push");
  const std::vector<uint64_t> record = wait_result(h, events, job);
  const uint64_t start = record.at(1);
  std::printf("half-bin pass: pushed at %llu, capture start %llu, %llu cycles\n",
              static_cast<unsigned long long>(pushed), static_cast<unsigned long long>(start),
              static_cast<unsigned long long>(h.now()));
  const mls::AcqRun run = model_job(h, stream, job, start, stream.scenario.code);
  expect_record(h, record, run.result, "half-bin pass");
  h.expect(candidate_bin(record, 0) == 0, "half-bin pass peaks on the bin");
  h.expect(point_error(h, stream, candidate_point(record, 0), stream.phase_at(start)) < 0.5,
           "half-bin pass peaks at the true code phase");

  // Same signal without the half bin, on a new capture
  mls::AcqJob plain = job;
  plain.id = 0x32;
  plain.half_bin = false;
  plain.bin_first = -2;
  plain.bin_count = 4;
  h.expect_eq(push_job(h, plain), 0, "plain job push");
  const std::vector<uint64_t> second = wait_result(h, events, plain);
  const mls::AcqRun plain_run = model_job(h, stream, plain, second.at(1), stream.scenario.code);
  expect_record(h, second, plain_run.result, "plain pass");
  const int bin = candidate_bin(second, 0);
  h.expect(bin == 0 || bin == 1, "plain pass peaks at a neighbour of the signal");
  const double gain = 10 * std::log10(static_cast<double>(candidate_power(record, 0)) /
                                      static_cast<double>(candidate_power(second, 0)));
  std::printf("half-bin pass gain over the plain pass: %.2f dB\n", gain);
  h.expect(gain > 2.0, "half-bin pass gains at least 2 dB on a signal between bins");
}

// CM with the data bit changing in the middle of the dwell: the true bin cancels, the peak
// moves to a neighbour, and confirmation, whose dwells start code periods, finds the truth.
void test_acq_cm_flip_confirm(Harness& h) {
  Stream stream = start_stream(h, "acq_cm_flip");
  Ring events;
  setup_channel(h, events, stream);
  const std::vector<uint8_t> bits = data_bits(stream);
  mls::AcqJob job = scenario_job(h, stream, 0x41, 0, 0.0);
  job.confirm = true;
  job.confirm_m = 1;
  job.confirm_n = 2;
  job.confirm_thr = 0x60;

  // Next period boundary with a data flip, placed in the middle of the dwell
  const uint64_t period_samples = job.dwell;
  uint64_t boundary = time_of_phase(stream, h.read_time() + period_samples, 0.0);
  for (unsigned k = 0; k < 16; k++) {
    const uint64_t epoch = stream.epoch_at(boundary + 2);
    if (bits[epoch % bits.size()] != bits[(epoch - 1) % bits.size()]) break;
    boundary += period_samples;
  }
  stage_job(h, job);
  push_near(h, boundary - period_samples / 2);
  const std::vector<uint64_t> record = wait_result(h, events, job);
  const uint64_t start = record.at(1);
  const uint64_t first = stream.epoch_at(start);
  const uint64_t last = stream.epoch_at(start + job.dwell - 1);
  const double flip_at = (time_of_phase(stream, start, 0.0) - start) / static_cast<double>(job.dwell);
  std::printf("capture start %llu, data %u then %u, flip at %.3f of the dwell\n", static_cast<unsigned long long>(start),
              bits[first % bits.size()], bits[last % bits.size()], flip_at);
  h.expect(bits[first % bits.size()] != bits[last % bits.size()], "a data flip inside the dwell");
  h.expect(flip_at > 0.4 && flip_at < 0.6, "the flip lies near the middle of the dwell");

  const mls::AcqRun run = model_job(h, stream, job, start, stream.scenario.code);
  expect_record(h, record, run.result, "CM job");
  const int bin = candidate_bin(record, 0);
  h.expect(bin == -1 || bin == 1, "peak in a bin next to the signal");
  h.expect(point_error(h, stream, candidate_point(record, 0), stream.phase_at(start)) < 1.0,
           "peak at the true code phase");

  const std::vector<uint64_t> confirm = ring_wait_event(h, events, kEventConfirm, h.now() + 22ull * 8 * job.dwell);
  const unsigned flags = (confirm[0] >> 32) & 0xFFu;
  std::printf("EV_CONFIRM flags 0x%02x arg0 0x%08x\n", flags, static_cast<unsigned>(confirm[2]));
  h.expect_eq((flags >> 4) & 7u, 0, "rank 0 tested first");
  h.expect(flags & 1u, "candidate confirmed");
  h.expect_eq((confirm[2] >> 16) & 0xFFFFu, candidate_point(record, 0), "confirmed code point");
  const unsigned toward = bin == 1 ? 3 : 7;
  h.expect((flags >> toward) & 1u, "strongest dwell at the signal's bin");
}

// Host loads aimed at the job's channel during its capture, its search and its confirmation
// are refused, and the result is that of the code loaded before the job.
void test_acq_load_refused(Harness& h) {
  Stream stream = start_stream(h, "track_l1c");
  Ring events;
  setup_channel(h, events, stream);
  mls::ChannelCode other = stream.scenario.code;
  for (auto& bit : other.pilot) bit = h.random() & 1u;
  write_image(h, kOtherImageBase, other);

  mls::AcqJob job = scenario_job(h, stream, 0x51, 0, 0.0);
  job.bin_first = -10;
  job.bin_count = 21;
  job.confirm = true;
  job.confirm_m = 2;
  job.confirm_n = 2;
  job.confirm_thr = 0x60;
  stage_job(h, job);
  const uint64_t pushed = h.read_time();
  h.expect_eq(h.lite_write(kJobPush, 1), 0, "job push");

  std::vector<std::vector<uint64_t>> seen;
  unsigned refused = 0;
  auto refuse = [&](const std::string& phase) {
    h.lite_write_ok(kErrStatus, 0x4);
    const uint32_t status = start_load(h, kOtherImageBase, primary_words(h), 0);
    h.expect_eq(status & 0xEu, 0x8u, "LOAD_STATUS refused during the " + phase);
    h.expect((h.lite_read_ok(kErrStatus) >> 2) & 1u, "ERR_STATUS load refused during the " + phase);
    refused++;
    for (;;) {
      bool found = false;
      for (auto& record : ring_drain(h, events)) {
        const unsigned code = (record[0] >> 16) & 0xFFu;
        if (code == kEventLoadRefused) {
          h.expect_eq(record[2] & 0xFFFFFFFFu, 2, "EV_LOAD_REFUSED argument 0: code in use");
          found = true;
        } else {
          h.expect(code != kEventLoadDone, "no load completes during the " + phase);
          seen.push_back(record);
        }
      }
      if (found) break;
      h.expect(h.now() < 50'000'000, "EV_LOAD_REFUSED arrives");
      h.cycles(500);
    }
    std::printf("load refused during the %s at T %llu\n", phase.c_str(), static_cast<unsigned long long>(h.read_time()));
  };

  // Capture
  while (h.read_time() < pushed + job.dwell / 3) h.cycles(22 * 100);
  refuse("capture");

  // Search, once the capture has ended
  while (h.read_time() < pushed + job.dwell + 200) h.cycles(22 * 50);
  h.expect((h.lite_read_ok(kStatus) >> 4) & 1u, "FFT busy during the search");
  refuse("search");

  // Confirmation, after the result
  auto has = [&](unsigned code) {
    return std::any_of(seen.begin(), seen.end(), [&](const auto& r) { return ((r[0] >> 16) & 0xFFu) == code; });
  };
  while (!has(kEventAcqResult)) {
    for (auto& record : ring_drain(h, events)) seen.push_back(record);
    h.expect(h.now() < 50'000'000, "EV_ACQ_RESULT arrives");
    h.cycles(2000);
  }
  h.expect(!has(kEventConfirm), "confirmation still running");
  refuse("confirmation");
  while (!has(kEventConfirm)) {
    for (auto& record : ring_drain(h, events)) seen.push_back(record);
    h.expect(h.now() < 80'000'000, "EV_CONFIRM arrives");
    h.cycles(2000);
  }
  h.expect_eq(refused, 3, "three loads refused");

  const auto result = *std::find_if(seen.begin(), seen.end(), [](const auto& r) {
    return ((r[0] >> 16) & 0xFFu) == kEventAcqResult;
  });
  const mls::AcqRun run = model_job(h, stream, job, result.at(1), stream.scenario.code);
  expect_record(h, result, run.result, "job with refused loads");

  // Released after the confirmation. A confirmed candidate starts the channel, so it is
  // stopped once its state load has applied.
  h.cycles(22 * 2000);
  h.lite_write_ok(channel_register(0, kChannelCmd), 1);
  h.cycles(22 * 10);
  const uint32_t status = start_load(h, kOtherImageBase, primary_words(h), 0);
  h.expect_eq(status & 0xEu, 0x2u, "a load after the confirmation is accepted");
}

// The host stops reading the event ring. Two jobs and a job with confirmation finish while the
// ring is full, then the ring moves and every result arrives once, equal to the model's.
void test_acq_ring_held(Harness& h) {
  Stream stream = start_stream(h, "track_l1c");
  Ring events;
  program_channel(h, 0, stream.scenario.config);
  ring_program(h, events, 2, kEventRingBase, 2);
  load_code(h, events, 0, stream.scenario.code);

  // Fill the ring with refused loads and hold the read index
  unsigned filler = 0;
  while (h.lite_read_ok(ring_register(2, kRingWriteIndex)) - events.read < (1u << events.log2_records)) {
    start_load(h, kImageBase, primary_words(h), h.build.channels + 1);
    filler++;
  }
  const uint32_t drops_before = h.lite_read_ok(ring_register(2, kRingDrops));
  std::printf("ring of %u records full after %u refused loads\n", 1u << events.log2_records, filler);

  std::vector<mls::AcqJob> jobs;
  for (unsigned k = 0; k < 3; k++) {
    mls::AcqJob job = scenario_job(h, stream, 0x61 + k, 0, 0.0);
    job.bin_first = -1;
    job.bin_count = 3;
    if (k == 2) {
      job.confirm = true;
      job.confirm_m = 1;
      job.confirm_n = 1;
      job.confirm_thr = 0x60;
    }
    h.expect_eq(push_job(h, job), 0, "job push");
    jobs.push_back(job);
  }

  // Long enough for every job and the confirmation to end
  const uint64_t search = (h.build.fft_points / 4 + 40) * 8ull * 5;
  const uint64_t hold = 22ull * 7 * jobs[0].dwell + 3 * search + 100'000;
  h.cycles(hold);
  h.expect_eq(h.lite_read_ok(ring_register(2, kRingWriteIndex)) - events.read, 1u << events.log2_records,
              "ring still full");

  // Move the ring and collect
  std::vector<std::vector<uint64_t>> results;
  std::vector<std::vector<uint64_t>> confirms;
  const uint64_t deadline = h.now() + hold;
  while (h.now() < deadline && (results.size() < 3 || confirms.empty())) {
    for (auto& record : ring_drain(h, events)) {
      const unsigned code = (record[0] >> 16) & 0xFFu;
      if (code == kEventAcqResult) results.push_back(record);
      if (code == kEventConfirm) confirms.push_back(record);
    }
    h.cycles(2000);
  }
  h.cycles(22 * 2000);
  for (auto& record : ring_drain(h, events)) {
    const unsigned code = (record[0] >> 16) & 0xFFu;
    if (code == kEventAcqResult) results.push_back(record);
    if (code == kEventConfirm) confirms.push_back(record);
  }
  std::printf("%zu results and %zu confirmations after the ring moved, drops %u\n", results.size(), confirms.size(),
              h.lite_read_ok(ring_register(2, kRingDrops)) - drops_before);
  h.expect_eq(results.size(), 3, "every result arrives exactly once");
  h.expect_eq(confirms.size(), 1, "one confirmation event");
  h.expect_eq(h.lite_read_ok(ring_register(2, kRingDrops)) - drops_before, 0, "no event dropped");

  for (unsigned k = 0; k < 3; k++) {
    h.expect_eq((results[k][0] >> 24) & 0xFFu, jobs[k].id, "results in job order");
    const mls::AcqRun run = model_job(h, stream, jobs[k], results[k].at(1), stream.scenario.code);
    expect_record(h, results[k], run.result, "held result " + std::to_string(k));
  }
  h.expect(results[0][1] + jobs[0].dwell <= results[1][1] && results[1][1] + jobs[1].dwell <= results[2][1],
           "captures do not overlap");
}

// A CL job searches a zero-padded segment from cl_chip c0, which covers the capture-start CL
// positions from c0 - D/2 to c0. Four jobs put the true position at the start, the middle and the
// end of that window and just past its end.
void test_acq_cl_window(Harness& h) {
  Stream stream = start_stream(h, "acq_cl");
  Ring events;
  setup_channel(h, events, stream);
  const unsigned points = h.build.fft_points;
  const double cl_len = stream.scenario.config.cl_len;
  auto position = [&](uint64_t time) {
    const double composite = stream.scenario.value("epoch_at_sample0") * stream.period() +
                             stream.scenario.value("chip_at_sample0") +
                             stream.scenario.value("code_rate") * static_cast<double>(time - stream.gap_end);
    return std::fmod(composite / 2, cl_len);
  };

  struct Placement {
    const char* name;
    double ahead;  // c0 minus the true position, in CL chips
    bool inside;
  };
  mls::AcqJob job = scenario_job(h, stream, 0x70, 0, 0.0);
  job.signal = 2;
  const double chips = static_cast<double>(job.dwell) * job.code_rate / 8589934592.0;
  const Placement placements[] = {{"start", chips / 2 - 3, true},
                                  {"middle", chips / 4, true},
                                  {"end", 3, true},
                                  {"outside", -6, false}};
  for (const Placement& placement : placements) {
    const uint64_t target = h.read_time() + 400;
    job.id++;
    job.cl_chip = static_cast<uint32_t>(std::llround(std::fmod(position(target) + placement.ahead + cl_len, cl_len)));
    stage_job(h, job);
    h.lite_write_ok(kJobWord8, job.cl_chip);
    push_near(h, target);
    const std::vector<uint64_t> record = wait_result(h, events, job);
    const uint64_t start = record.at(1);
    const double truth = position(start);
    const unsigned point = candidate_point(record, 0);
    const unsigned lag = (points - point) % points;
    const double found = std::fmod(job.cl_chip - lag * chips / points + cl_len, cl_len);
    std::printf("%s: c0 %u, true CL position %.2f, peak at point %u bin %d, position %.2f\n", placement.name,
                job.cl_chip, truth, point, candidate_bin(record, 0), found);

    const mls::AcqRun run = model_job(h, stream, job, start, stream.scenario.code);
    expect_record(h, record, run.result, std::string("CL job, ") + placement.name);
    const double ahead = std::fmod(job.cl_chip - truth + cl_len, cl_len);
    if (placement.inside) {
      h.expect(ahead <= chips / 2, "true position inside the window");
      h.expect(lag <= points / 2, "peak in the linear lags");
      h.expect(std::fabs(found - truth) < 1.0, "peak at the true CL position");
      h.expect(candidate_bin(record, 0) == 0, "peak at the true bin");
    } else {
      h.expect(ahead > chips / 2, "true position outside the window");
      h.expect(point >= 1 && point < points / 2, "peak in the lags that the host discards");
    }
  }
}

// One short job on the default build: a 0.25 ms dwell holds 256 chips of the 10,230-chip code,
// so the capture is placed where the signal is 20 chips past the replica's chip 0.
void test_acq_default_short(Harness& h) {
  Stream stream = start_stream(h, "acq_default");
  Ring events;
  setup_channel(h, events, stream);
  mls::AcqJob job = scenario_job(h, stream, 0x7E, 0, 0.0);
  job.dwell = 4092;
  job.step = mls::grid_step(h.build.fft_points, job.dwell);
  const double centre = stream.scenario.value("doppler_cycles_per_sample");
  job.carr_word = static_cast<uint32_t>(static_cast<int64_t>(std::llround(centre * 4294967296.0)));
  job.bin_first = -1;
  job.bin_count = 3;
  job.window = 33;
  stage_job(h, job);
  push_near(h, time_of_phase(stream, h.read_time() + 100, 20.0));
  const std::vector<uint64_t> record = wait_result(h, events, job);
  const uint64_t start = record.at(1);
  const double phase = stream.phase_at(start);
  const double lag = phase / stream.scenario.value("code_rate") * h.build.fft_points / job.dwell;
  std::printf("capture start %llu, code phase %.2f chips (%.1f points), peak at point %u bin %d, %llu cycles\n",
              static_cast<unsigned long long>(start), phase, lag, candidate_point(record, 0),
              candidate_bin(record, 0), static_cast<unsigned long long>(h.now()));
  h.expect(phase > 10 && phase < 30, "capture starts 10 to 30 chips into the code");

  const mls::AcqRun run = model_job(h, stream, job, start, stream.scenario.code);
  expect_record(h, record, run.result, "default-build job");
  h.expect(candidate_bin(record, 0) == 0, "peak at the true bin");
  h.expect(std::fabs(candidate_point(record, 0) - lag) < 16, "peak within one sample of the true code phase");
}

TestRegistrar code_wrap("acq_code_wrap", test_acq_code_wrap);
TestRegistrar half_bin("acq_half_bin", test_acq_half_bin);
TestRegistrar cm_flip("acq_cm_flip_confirm", test_acq_cm_flip_confirm);
TestRegistrar load_refused("acq_load_refused", test_acq_load_refused);
TestRegistrar ring_held("acq_ring_held", test_acq_ring_held);
TestRegistrar default_short("acq_default_short", test_acq_default_short);
TestRegistrar cl_window("acq_cl_window", test_acq_cl_window);

}  // namespace

}  // namespace tb
