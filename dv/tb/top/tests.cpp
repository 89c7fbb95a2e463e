#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <map>

#include "harness.h"
#include "rings.h"
#include "scenario_io.h"

namespace tb {

namespace {

// REGISTER OFFSETS
constexpr uint16_t kId = 0x000;
constexpr uint16_t kCtrl = 0x010;
constexpr uint16_t kStatus = 0x014;
constexpr uint16_t kJobWord = 0x200;
constexpr uint16_t kJobPush = 0x220;
constexpr uint16_t kJobStatus = 0x224;
constexpr uint16_t kJobCtrl = 0x228;
constexpr uint16_t kChannel = 0x1000;
constexpr uint16_t kCommit = 0x30;
constexpr unsigned kEventAcqResult = 0x01;
constexpr uint64_t kEventRingBase = 0x0000'0012'3400'0000ull;

uint16_t fe_register(unsigned band, uint16_t offset) { return static_cast<uint16_t>(0x100 + 0x40 * band + offset); }
uint16_t channel_register(unsigned channel, uint16_t offset) {
  return static_cast<uint16_t>(kChannel + 0x80 * channel + offset);
}

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof(text), "0x%04x", value);
  return text;
}

// Every mapped register of the model, in address order.
std::vector<uint16_t> mapped_registers(const Harness& h) {
  std::vector<uint16_t> addresses;
  for (uint32_t address = 0; address < 0x2000; address += 4) {
    if (h.regs.mapped(static_cast<uint16_t>(address))) addresses.push_back(static_cast<uint16_t>(address));
  }
  return addresses;
}

// Reads every mapped register and lists all mismatches before failing.
void check_reads_against_model(Harness& h) {
  std::string mismatches;
  unsigned count = 0;
  for (uint16_t address : mapped_registers(h)) {
    const mls::RegResult expected = h.regs.read(address);
    const LiteResult seen = h.lite_read(address);
    const bool bad_resp = seen.resp != (expected.error ? 2u : 0u);
    const bool bad_data = expected.known && seen.data != expected.data;
    if (bad_resp || bad_data) {
      char text[96];
      std::snprintf(text, sizeof(text), " %s:%x/%x%s", hex(address).c_str(), seen.data, expected.data,
                    bad_resp ? "(resp)" : "");
      if (count < 24) mismatches += text;
      count++;
    }
  }
  h.expect(count == 0, std::to_string(count) + " registers differ from the model (seen/expected):" + mismatches);
}

// TESTS
void test_reset_values(Harness& h) {
  h.expect_eq(h.lite_read_ok(kId), 0x4D4C5331u, "ID");
  check_reads_against_model(h);

  const uint64_t first = h.read_time();
  const uint64_t cycle = h.now();
  h.cycles(22 * 500);
  const uint64_t second = h.read_time();
  const uint64_t ticks = (h.now() - cycle) / 22;
  h.expect(second > first && second - first + 2 >= ticks && second - first <= ticks + 2, "TIME advances once per frame");
}

void test_register_rw(Harness& h) {
  std::vector<uint16_t> addresses = mapped_registers(h);
  for (int round = 0; round < 2; round++) {
    for (uint16_t address : addresses) {
      const bool data_register = h.regs.rw_.count(address) != 0 || (address >= kJobWord && address < kJobPush);
      if (!data_register || address == kCtrl) continue;  // keep the bands disabled
      const uint32_t data = static_cast<uint32_t>(h.random());
      const unsigned strobe = round == 0 ? 0xF : 1u + h.random() % 15;
      const mls::RegResult expected = h.regs.write(address, data, strobe);
      h.expect_eq(h.lite_write(address, data, strobe), expected.error ? 2 : 0, "write response of " + hex(address));
    }
    check_reads_against_model(h);
  }
  h.expect_eq(h.lite_write(kId, 0x12345678u), 0, "write to a read-only register is OKAY");
  h.expect_eq(h.lite_read_ok(kId), 0x4D4C5331u, "read-only register unchanged");
}

void test_unmapped_slverr(Harness& h) {
  std::vector<uint16_t> holes;
  for (uint32_t address = 0; address < 0x10000; address += 4) {
    const bool unit_window = address >= 0x400 && address < 0x600;
    if (!unit_window && !h.regs.mapped(static_cast<uint16_t>(address))) holes.push_back(static_cast<uint16_t>(address));
  }
  for (int k = 0; k < 64; k++) {
    const uint16_t address = holes[h.random() % holes.size()];
    h.expect_eq(h.lite_read(address).resp, 2, "read SLVERR at " + hex(address));
    h.expect_eq(h.lite_write(address, 0xFFFFFFFFu), 2, "write SLVERR at " + hex(address));
  }
  const uint16_t edges[] = {0x00C, 0x02C, 0x058, 0x11C, 0x180, 0x234, 0x374, 0x3FC, 0x1024, 0x1058};
  for (uint16_t address : edges) h.expect_eq(h.lite_read(address).resp, 2, "read SLVERR at " + hex(address));
  check_reads_against_model(h);
}

mls::AcqJob idle_job(unsigned id, unsigned points) {
  mls::AcqJob job;
  job.id = id;
  job.signal = 1;
  job.code_rate = 0x80000000u;
  job.dwell = 4092;
  job.step = mls::grid_step(points, job.dwell);
  job.bin_count = 1;
  job.window = 4;
  return job;
}

void program_channel(Harness& h, unsigned channel, const mls::ChannelConfig& config) {
  const uint32_t cfg = config.signal | config.band << 1 | config.arm_s1 << 2 | config.arm_s2 << 6;
  h.lite_write_ok(channel_register(channel, 0x00), cfg);
  h.lite_write_ok(channel_register(channel, 0x04), config.code_len);
  h.lite_write_ok(channel_register(channel, 0x08), config.code_len);
  h.lite_write_ok(channel_register(channel, 0x0C), config.sec_len);
  h.lite_write_ok(channel_register(channel, 0x10), config.cm_taps);
  h.lite_write_ok(channel_register(channel, 0x14), config.cm_init);
  h.lite_write_ok(channel_register(channel, 0x18), config.cl_taps);
  h.lite_write_ok(channel_register(channel, 0x1C), config.cl_init);
  h.lite_write_ok(channel_register(channel, 0x20), config.cl_len);
  h.lite_write_ok(channel_register(channel, kCommit), 1);
  h.expect_eq(h.lite_read_ok(channel_register(channel, kCommit)), 0, "commit of an idle channel applies at once");
}

unsigned push_job(Harness& h, const mls::AcqJob& job) {
  const auto words = job.words();
  for (unsigned k = 0; k < 8; k++) h.lite_write_ok(static_cast<uint16_t>(kJobWord + 4 * k), words[k]);
  return h.lite_write(kJobPush, 1);
}

void test_job_queue_full(Harness& h) {
  mls::ChannelConfig config;
  config.signal = 1;
  config.code_len = 1023;
  config.cm_taps = 0x0494953Cu;
  config.cm_init = 0x00000001u;
  program_channel(h, 0, config);

  unsigned accepted = 0;
  unsigned queued = 0;
  for (unsigned id = 0; id < 9 && queued < 8; id++) {
    h.expect_eq(push_job(h, idle_job(id, h.build.fft_points)), 0, "push into a queue with room");
    accepted++;
    queued = h.lite_read_ok(kJobStatus) & 0xFu;
  }
  h.expect_eq(queued, 8, "queue reports eight jobs");
  h.expect(accepted >= 8, "eight or nine pushes accepted");
  h.expect_eq(push_job(h, idle_job(99, h.build.fft_points)), 2, "push into a full queue is SLVERR");
  const uint32_t status = h.lite_read_ok(kJobStatus);
  h.expect_eq(status & 0xFu, 8, "the refused push enqueued nothing");
  h.expect_eq((h.lite_read_ok(kStatus) >> 8) & 0xFu, 8, "STATUS jobs queued");

  h.lite_write_ok(kJobCtrl, 1);
  h.expect_eq(h.lite_read_ok(kJobStatus) & 0xFu, 0, "flush empties the queue");
  h.lite_write_ok(kJobCtrl, 2);
  h.cycles(2000);
  h.expect_eq(h.lite_read_ok(kJobStatus), 0, "abort ends the running job");
}

// CODE LOADS
constexpr uint16_t kLoadAddrLo = 0x360;
constexpr uint16_t kLoadAddrHi = 0x364;
constexpr uint16_t kLoadWords = 0x368;
constexpr uint16_t kLoadCmd = 0x36C;
constexpr uint16_t kLoadStatus = 0x370;
constexpr uint16_t kErrStatus = 0x028;
constexpr unsigned kEventLoadDone = 0x0C;
constexpr unsigned kEventLoadError = 0x0D;
constexpr unsigned kEventLoadRefused = 0x15;
constexpr uint64_t kImageBase = 0x0000'0000'8000'0000ull;

unsigned primary_words(const Harness& h) { return (h.build.code_chips + 31) / 32; }

// Code image: primary words (pilot high, data low), then 32 secondary words.
void write_image(Harness& h, uint64_t base, const mls::ChannelCode& code) {
  const unsigned words = primary_words(h);
  for (unsigned w = 0; w < words + 32; w++) {
    uint64_t value = 0;
    for (unsigned b = 0; b < 32 && w < words; b++) {
      const unsigned chip = 32 * w + b;
      if (chip < code.pilot.size() && code.pilot[chip]) value |= uint64_t{1} << (32 + b);
      if (chip < code.data.size() && code.data[chip]) value |= uint64_t{1} << b;
    }
    for (unsigned b = 0; b < 64 && w >= words; b++) {
      const unsigned bit = 64 * (w - words) + b;
      if (bit < code.secondary.size() && code.secondary[bit]) value |= uint64_t{1} << b;
    }
    h.memory.write64(base + 8 * w, value, 0xFF);
  }
}

uint32_t start_load(Harness& h, uint64_t base, unsigned words, uint32_t command) {
  h.lite_write_ok(kLoadAddrLo, static_cast<uint32_t>(base));
  h.lite_write_ok(kLoadAddrHi, static_cast<uint32_t>(base >> 32) & 0xFFu);
  h.lite_write_ok(kLoadWords, words);
  h.lite_write_ok(kLoadCmd, command);
  uint32_t status = 1;
  for (int poll = 0; poll < 200 && (status & 1u); poll++) {
    h.cycles(200);
    status = h.lite_read_ok(kLoadStatus);
  }
  h.expect(!(status & 1u), "code load finishes");
  return status;
}

void load_code(Harness& h, Ring& events, unsigned channel, const mls::ChannelCode& code) {
  write_image(h, kImageBase, code);
  const uint32_t status = start_load(h, kImageBase, primary_words(h), channel);
  h.expect_eq(status & 0x1Fu, 0x2u, "LOAD_STATUS done without error");
  h.expect_eq((status >> 8) & 0x1Fu, channel, "LOAD_STATUS channel");
  const auto record = ring_wait_event(h, events, kEventLoadDone, h.now() + 200000);
  h.expect_eq((record[0] >> 8) & 0xFF, channel, "EV_LOAD_DONE channel");
  h.expect_eq(record[2] & 0xFFFFFFFFu, primary_words(h), "EV_LOAD_DONE argument 0");
}

void test_code_load(Harness& h) {
  Ring events;
  ring_program(h, events, 2, kEventRingBase, 6);
  mls::ChannelCode code;
  for (unsigned k = 0; k < h.build.code_chips; k++) {
    code.pilot.push_back(h.random() & 1u);
    code.data.push_back(h.random() & 1u);
  }
  load_code(h, events, 1, code);

  // Refused: channel beyond the build
  uint32_t status = start_load(h, kImageBase, primary_words(h), h.build.channels + 1);
  h.expect_eq(status & 0xEu, 0x8u, "LOAD_STATUS refused");
  auto record = ring_wait_event(h, events, kEventLoadRefused, h.now() + 200000);
  h.expect_eq(record[2] & 0xFFFFFFFFu, 3, "EV_LOAD_REFUSED argument 0 for a bad channel");
  h.expect((h.lite_read_ok(kErrStatus) >> 2) & 1u, "ERR_STATUS load refused");

  // Error response on one beat of the image
  h.memory.error_beats.insert(kImageBase + 8 * (h.random() % primary_words(h)));
  status = start_load(h, kImageBase, primary_words(h), 2);
  h.expect_eq(status & 0xEu, 0x4u, "LOAD_STATUS AXI error");
  record = ring_wait_event(h, events, kEventLoadError, h.now() + 200000);
  h.expect_eq((record[0] >> 8) & 0xFF, 2, "EV_LOAD_ERROR channel");
  h.expect((h.lite_read_ok(kErrStatus) >> 1) & 1u, "ERR_STATUS code read error");
  h.memory.error_beats.clear();
}

// ACQUISITION ON A GENERATED SCENARIO
struct AcqSettings {
  std::string scenario;
  unsigned cap_shift = 2;
  int bin_first = -3;
  unsigned bin_count = 7;
  bool expect_bad = false;
};

void run_acquisition(Harness& h, const AcqSettings& settings) {
  const mls::Scenario scenario = mls::load_scenario(settings.scenario);
  const unsigned band = scenario.config.band;
  const unsigned width = static_cast<unsigned>(scenario.value("width"));
  const unsigned format = static_cast<unsigned>(scenario.value("format"));
  const unsigned points = h.build.fft_points;
  h.expect_eq(width, h.build.sample_width, "scenario sample width matches the build");

  // Front end and the T of the first stream sample
  const uint64_t lead_in = 300 + h.random() % 64;
  h.fe[band].load_file(settings.scenario + "/samples.bin");
  h.fe[band].set_lead_in(lead_in);
  h.lite_write_ok(kCtrl, (1u << band) | (format << (2 + band)));
  h.cycles(22 * (lead_in + 200));
  h.expect((h.lite_read_ok(kStatus) >> band) & 1u, "band primed");
  const uint64_t gap_end = uint64_t{h.lite_read_ok(fe_register(band, 0x14))} << 32 | h.lite_read_ok(fe_register(band, 0x10));
  h.expect(gap_end != 0, "GAP_END reports the first stream sample");

  // Channel, ring and code
  mls::ChannelConfig config = scenario.config;
  program_channel(h, 0, config);
  Ring events;
  ring_program(h, events, 2, kEventRingBase, 6);
  if (config.signal == 0) load_code(h, events, 0, scenario.code);

  // Job
  mls::AcqJob job;
  job.id = 0x5A;
  job.channel = 0;
  job.band = band;
  job.signal = config.signal == 1 ? 1 : 0;
  job.cap_shift = settings.cap_shift;
  job.code_rate = config.signal == 1 ? 0x80000000u : 0x40000000u;
  // The step word holds S below 2^32 only when the dwell exceeds N (see the open questions).
  job.dwell = std::max(4 * config.code_len, points + 1);
  job.step = mls::grid_step(points, job.dwell);
  job.bin_first = settings.bin_first;
  job.bin_count = settings.bin_count;
  job.thr_floor = 0x0800;
  job.thr_second = 0x0180;
  job.window = 2 * points / config.code_len + 1;
  h.expect_eq(push_job(h, job), 0, "job push");

  const std::vector<uint64_t> record = ring_wait_event(h, events, kEventAcqResult, h.now() + 40'000'000);

  // Model of the same job from the reported capture start
  const uint64_t start = record.at(1);
  h.expect(start >= gap_end, "capture starts inside the stream");
  std::vector<mls::Sample> dwell;
  for (uint32_t n = 0; n < job.dwell; n++) {
    const uint64_t index = start - gap_end + n;
    dwell.push_back(index < scenario.samples.size() ? mls::to_level(scenario.samples[index], width, format)
                                                    : mls::Sample{0, 0, true});
  }
  mls::AcqRun run = mls::run_job(dwell, nullptr, job, config, scenario.code, 0x20000051u, 13120, points, start);
  const auto expected = run.result.record();
  h.expect_eq(run.result.capture_bad, settings.expect_bad, "model capture-bad flag of the scenario");
  for (unsigned beat = 0; beat < 16; beat++) {
    if (record.at(beat) != expected[beat]) {
      std::array<uint64_t, 16> seen{};
      std::copy(record.begin(), record.begin() + 16, seen.begin());
      std::printf("seen record:\n%s", mls::describe_record(seen).c_str());
      std::printf("expected record:\n%s", mls::describe_record(expected).c_str());
      h.expect_eq(record.at(beat), expected[beat], "EV_ACQ_RESULT beat " + std::to_string(beat));
    }
  }
}

std::string case_folder(const std::string& name) { return std::string(CASES_OUT) + "/" + name; }

void test_acq_l1c_pilot(Harness& h) { run_acquisition(h, AcqSettings{case_folder("acq_l1c_pilot"), 2, -3, 7, false}); }

void test_acq_l2c_cm(Harness& h) {
  const unsigned shift = h.build.fft_points >= 4092 ? 2 : 3;
  run_acquisition(h, AcqSettings{case_folder("acq_l2c_cm"), shift, -3, 7, false});
}

void test_gap_in_dwell(Harness& h) { run_acquisition(h, AcqSettings{case_folder("gap_in_dwell"), 2, -1, 3, true}); }

// RESETS IN MID-STREAM
void test_core_reset_midstream(Harness& h) {
  h.fe[0].set_random(true, h.build.sample_width);
  h.fe[1].set_random(true, h.build.sample_width);
  h.lite_write_ok(kCtrl, 0x3);
  mls::ChannelConfig config;
  config.signal = 1;
  config.code_len = 1023;
  config.cm_taps = 0x0494953Cu;
  config.cm_init = 1;
  program_channel(h, 0, config);
  h.expect_eq(push_job(h, idle_job(7, h.build.fft_points)), 0, "job push before the reset");
  h.cycles(22 * 300 + h.random() % 5000);

  const uint64_t released = h.now() + 12;
  const LiteResult first = h.core_reset_then_read(12, kId);
  h.expect_eq(first.resp, 0, "access in the first cycle after reset is OKAY");
  h.expect_eq(first.data, 0x4D4C5331u, "access in the first cycle after reset is served");
  h.expect_eq(h.lite_read_ok(kCtrl), 0, "CTRL cleared by reset");
  h.expect_eq(h.lite_read_ok(kJobStatus), 0, "job queue cleared by reset");
  h.expect_eq(h.lite_read_ok(kStatus) & 0x3u, 0, "bands not primed after reset");
  const uint64_t time = h.read_time();
  h.expect(time <= (h.now() - released) / 22 + 1, "T restarts from 0 after reset");
  check_reads_against_model(h);
}

void test_fe_reset_alone(Harness& h) {
  h.fe[0].set_random(true, h.build.sample_width);
  h.fe[1].set_random(true, h.build.sample_width);
  h.lite_write_ok(kCtrl, 0x3);
  h.cycles(22 * 300);
  h.expect_eq(h.lite_read_ok(kStatus) & 0x3u, 0x3, "both bands primed");
  // A band that was never reset must not read as down. The flags are checked at
  // the end so that the rest of the test still runs when they are wrong.
  uint32_t startup_fault[2];
  for (unsigned band = 0; band < 2; band++) {
    startup_fault[band] = h.lite_read_ok(fe_register(band, 0x18));
    std::printf("band %u FAULT after priming: 0x%x\n", band, startup_fault[band]);
    h.lite_write_ok(fe_register(band, 0x18), 0x7);
  }

  const uint32_t l2_before = h.lite_read_ok(fe_register(1, 0x00));
  const uint64_t time_before = h.read_time();
  h.set_fe_reset(0, true);
  h.cycles(22 * 64);
  const uint32_t status = h.lite_read_ok(kStatus);
  h.expect((status >> 2) & 1u, "L1 down during its reset");
  h.expect(!((status >> 3) & 1u), "L2 not down");
  h.expect((h.lite_read_ok(fe_register(0, 0x18)) >> 2) & 1u, "L1 FAULT band down");
  h.expect_eq(h.lite_read_ok(fe_register(1, 0x18)), 0, "L2 FAULT clean");
  h.set_fe_reset(0, false);
  h.cycles(22 * 200);
  h.expect_eq(h.lite_read_ok(kStatus) & 0x3u, 0x3, "L1 primed again after its reset");
  const uint64_t time_after = h.read_time();
  const uint32_t l2_after = h.lite_read_ok(fe_register(1, 0x00));
  const uint64_t delivered = l2_after - l2_before;
  const uint64_t ticks = time_after - time_before;
  h.expect(delivered + 4 >= ticks && delivered <= ticks + 4, "L2 delivered a good sample on every tick");
  h.expect(!((startup_fault[0] | startup_fault[1]) >> 2 & 1u), "no band reads as down after enable and priming");
}

// A stopped sample clock empties the FIFO, so the tick of the first missing sample underflows.
void test_fe_stopped_clock(Harness& h) {
  const std::string folder = case_folder("fe_stopped_clock");
  const mls::Scenario scenario = mls::load_scenario(folder);
  const unsigned band = scenario.config.band;
  unsigned first_stopped = 0;
  while (first_stopped < scenario.samples.size() && !scenario.samples[first_stopped].stopped) first_stopped++;
  h.expect(first_stopped < scenario.samples.size(), "scenario has a stopped clock");

  Ring events;
  ring_program(h, events, 2, kEventRingBase, 6);
  const uint64_t lead_in = 200 + h.random() % 32;
  h.fe[band].load_file(folder + "/samples.bin");
  h.fe[band].set_lead_in(lead_in);
  h.lite_write_ok(kCtrl, 1u << band);
  h.cycles(22 * (lead_in + 100));
  const uint64_t gap_end = uint64_t{h.lite_read_ok(fe_register(band, 0x14))} << 32 | h.lite_read_ok(fe_register(band, 0x10));
  h.lite_write_ok(fe_register(band, 0x18), 0x7);
  h.expect_eq(h.lite_read_ok(fe_register(band, 0x0C)), 0, "no slip before the stop");

  const auto record = ring_wait_event(h, events, 0x0E, h.now() + 22 * (first_stopped + 400));
  h.expect_eq(record[2] & 0xFFFFFFFFu, band, "EV_FE_SLIP argument 0 is the band");
  h.expect_eq(record[2] >> 32, 0, "EV_FE_SLIP argument 1 is underflow");
  h.expect_eq(h.lite_read_ok(fe_register(band, 0x0C)), 1, "SLIPS counts one slip");
  h.expect((h.lite_read_ok(fe_register(band, 0x18)) >> 1) & 1u, "FAULT slip flag");
  h.expect((h.lite_read_ok(0x028) >> 6) & 1u, "ERR_STATUS front-end slip");
  h.expect_eq(record[1], gap_end + first_stopped, "EV_FE_SLIP at the tick of the first missing sample");
}

}  // namespace

const std::map<std::string, std::function<void(Harness&)>>& test_table() {
  static const std::map<std::string, std::function<void(Harness&)>> table = {
      {"reset_values", test_reset_values},
      {"register_rw", test_register_rw},
      {"unmapped_slverr", test_unmapped_slverr},
      {"job_queue_full", test_job_queue_full},
      {"code_load", test_code_load},
      {"acq_l1c_pilot", test_acq_l1c_pilot},
      {"acq_l2c_cm", test_acq_l2c_cm},
      {"gap_in_dwell", test_gap_in_dwell},
      {"core_reset_midstream", test_core_reset_midstream},
      {"fe_reset_alone", test_fe_reset_alone},
      {"fe_stopped_clock", test_fe_stopped_clock},
  };
  return table;
}

}  // namespace tb
