#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <functional>
#include <limits>
#include <map>
#include <memory>

#include "harness.h"
#include "rings.h"
#include "scenario_io.h"
#include "tests_common.h"

namespace tb {


// REGISTER OFFSETS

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
  const uint16_t edges[] = {0x00C, 0x02C, 0x058, 0x180, 0x1FC, 0x238, 0x374, 0x3FC, 0x1024, 0x105C};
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
  const uint32_t cfg = (config.signal & 1u) | config.band << 1 | config.arm_s1 << 2 | config.arm_s2 << 6 |
                       (config.signal >> 1) << 19;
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

// A job naming a channel past CHANNELS is refused like a push into a full queue, and the
// register model gives the outcome of every push.
void test_job_channel_range(Harness& h) {
  mls::ChannelConfig config;
  config.signal = 1;
  config.code_len = 1023;
  config.cm_taps = 0x0494953Cu;
  config.cm_init = 0x00000001u;
  program_channel(h, 0, config);

  // A first job runs for a whole dwell, so the later pushes meet a queue that only they change.
  std::vector<unsigned> channels = {0, h.build.channels - 1, h.build.channels, 31};
  for (unsigned k = 0; k < 4; k++) channels.push_back(static_cast<unsigned>(h.random() % 32));
  unsigned id = 0;
  for (unsigned channel : channels) {
    mls::AcqJob job = idle_job(id++, h.build.fft_points);
    job.channel = channel;
    const auto words = job.words();
    for (unsigned k = 0; k < 8; k++) {
      const uint16_t address = static_cast<uint16_t>(kJobWord + 4 * k);
      h.lite_write_ok(address, words[k]);
      h.regs.write(address, words[k], 0xF);
    }
    const mls::RegResult expected = h.regs.write(kJobPush, 1, 0xF);
    const unsigned resp = h.lite_write(kJobPush, 1);
    h.expect_eq(resp, expected.error ? 2 : 0, "push of a job for channel " + std::to_string(channel));
    if (id == 1) {
      uint64_t waited = 0;
      while ((h.lite_read_ok(kJobStatus) & 0x100u) == 0) {
        h.cycles(100);
        waited += 100;
        h.expect(waited < 100000, "first job starts");
      }
      h.regs.job_taken();
    }
    h.expect_eq(h.lite_read_ok(kJobStatus) & 0xFu, h.regs.queued(), "jobs queued after channel " + std::to_string(channel));
    if (channel >= h.build.channels) h.expect(expected.error, "model refuses channel " + std::to_string(channel));
  }
  h.lite_write_ok(kJobCtrl, 1);
  h.regs.write(kJobCtrl, 1, 0xF);
  h.expect_eq(h.lite_read_ok(kJobStatus) & 0xFu, 0, "flush empties the queue");
  h.lite_write_ok(kJobCtrl, 2);
  h.cycles(2000);
  h.expect_eq(h.lite_read_ok(kJobStatus), 0, "abort ends the running job");
}

// CODE LOADS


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

// The DMA raises reload done 44 cycles after the handshake of the reload's last R beat, so
// two samples after that beat's sample.
std::vector<uint64_t> reload_reports(const Harness& h, uint64_t image, unsigned words, uint64_t after) {
  const uint64_t last_beat = image + 8 * (words + 32 - 1);
  std::vector<uint64_t> reports;
  for (const auto& [address, cycle] : h.read_beats) {
    const uint64_t time = h.time_of_edge(cycle);
    if (address == last_beat && time > after) reports.push_back(time + 2);
  }
  return reports;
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
  job.dwell = 4 * config.code_len;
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


void test_acq_l1c_pilot(Harness& h) { run_acquisition(h, AcqSettings{case_folder("acq_l1c_pilot"), 2, -3, 7, false}); }

void test_acq_l2c_cm(Harness& h) {
  const unsigned shift = h.build.fft_points >= 4092 ? 2 : 3;
  run_acquisition(h, AcqSettings{case_folder("acq_l2c_cm"), shift, -3, 7, false});
}

void test_acq_l2c_cm_2bit(Harness& h) {
  run_acquisition(h, AcqSettings{case_folder("acq_l2c_cm_2bit"), 3, -3, 7, false});
}

// The same search on 2-bit sign-magnitude codes, with CTRL's format bit set for L2
void test_acq_l2c_cm_2bit_sm(Harness& h) {
  run_acquisition(h, AcqSettings{case_folder("acq_l2c_cm_2bit_sm"), 3, -3, 7, false});
  h.expect_eq((h.lite_read_ok(kCtrl) >> 3) & 1u, 1, "CTRL format bit of L2");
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

// A stop of 20 sample clocks outlasts the 8 entries in the FIFO. The band stays primed and fills
// the stop with bad samples from the stall watch's count, with one slip at the tick of the first
// missing sample.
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

  // An underflow would clear the primed bit until the band had 8 entries again.
  h.cycles(22 * (gap_end + first_stopped - 4 - h.read_time()));
  unsigned reads = 0;
  while (h.read_time() < gap_end + first_stopped + 40) {
    h.expect_eq(h.lite_read_ok(kStatus) >> band & 1u, 1, "band primed through the stop");
    reads++;
  }
  std::printf("STATUS read %u times from T %llu to %llu\n", reads,
              static_cast<unsigned long long>(gap_end + first_stopped - 4),
              static_cast<unsigned long long>(gap_end + first_stopped + 40));

  const auto record = ring_wait_event(h, events, 0x0E, h.now() + 22 * (first_stopped + 400));
  h.expect_eq(record[2] & 0xFFFFFFFFu, band, "EV_FE_SLIP argument 0 is the band");
  h.expect_eq(record[2] >> 32, 0, "EV_FE_SLIP argument 1 is 0, a stall");
  h.expect_eq(h.lite_read_ok(fe_register(band, 0x0C)), 1, "SLIPS counts one slip");
  h.expect((h.lite_read_ok(fe_register(band, 0x18)) >> 1) & 1u, "FAULT slip flag");
  h.expect((h.lite_read_ok(0x028) >> 6) & 1u, "ERR_STATUS front-end slip");
  h.expect_eq(record[1], gap_end + first_stopped, "EV_FE_SLIP at the tick of the first missing sample");
}

// TRACKING CHAIN

// Loop settings shared by the block and the model: a second-order carrier loop near 18 Hz
// with a strong FLL and a slow code loop, for 4,092-sample dumps.
mls::LoopSettings track_settings() {
  mls::LoopSettings settings;
  settings.profiles[0] = mls::LoopProfile{283400, 37800, 0, 100000, 200000, 200, 2788867, false};
  settings.lock_dumps = 4;
  settings.loss_dumps = 20;
  settings.cn0_window = 2;
  settings.cn0_offset = 8451;
  return settings;
}

void program_loop(Harness& h, const mls::LoopSettings& settings) {
  for (unsigned p = 0; p < 4; p++) {
    const mls::LoopProfile& profile = settings.profiles[p];
    const uint32_t words[] = {static_cast<uint32_t>(profile.pll_k0), static_cast<uint32_t>(profile.pll_k1),
                              static_cast<uint32_t>(profile.pll_k2), static_cast<uint32_t>(profile.fll_k),
                              static_cast<uint32_t>(profile.dll_k0), static_cast<uint32_t>(profile.dll_k1),
                              static_cast<uint32_t>(profile.aid_ratio), profile.third_order ? 1u : 0u};
    for (unsigned k = 0; k < 8; k++) h.lite_write_ok(static_cast<uint16_t>(kLoopProfile + 0x20 * p + 4 * k), words[k]);
  }
  h.lite_write_ok(kLockPli, static_cast<uint32_t>(settings.lock_pli) & 0xFFFFu);
  h.lite_write_ok(kLockCounts, settings.lock_dumps | settings.loss_dumps << 8);
  h.lite_write_ok(kPromptMin, settings.prompt_min);
  h.lite_write_ok(kCn0Ctrl, settings.cn0_window | static_cast<uint32_t>(settings.cn0_offset) << 16);
  h.expect_eq(h.lite_read_ok(kLockCounts), settings.lock_dumps | settings.loss_dumps << 8, "LOCK_COUNTS read back");
  h.expect_eq(h.lite_read_ok(kUpdateLatency), 0, "UPDATE_LATENCY is 0 before any dump");
}


void calibrate(Harness& h, FrameClock& clock) {
  // Reads go on past the first 48 while the bound is wider than 2 cycles, because a start
  // command must land inside one sample.
  for (unsigned k = 0; k < 48 || (k < 512 && clock.high - clock.low > 2); k++) {
    const int64_t before = static_cast<int64_t>(h.now());
    const int64_t time = h.lite_read_ok(kTimeLo);
    const int64_t after = static_cast<int64_t>(h.now());
    clock.low = std::max(clock.low, before - 22 * time - 21);
    clock.high = std::min(clock.high, after - 22 * time);
    h.cycles(h.random() % 22);
  }
  h.expect(clock.low <= clock.high, "TIME_LO advances once every 22 cycles");
  const int64_t zero = static_cast<int64_t>(h.frame_zero());
  h.expect(clock.low <= zero && zero <= clock.high, "frame 0 starts in the first cycle after the core reset");
  std::printf("frame clock: frame 0 starts between cycles %lld and %lld\n", static_cast<long long>(clock.low),
              static_cast<long long>(clock.high));
}

// Writes a register in sample T = time by the access timing of the register map. False when the
// slave took the write late and stamped a later sample.
bool write_in_sample(Harness& h, const FrameClock& clock, uint64_t time, uint16_t address, uint32_t data) {
  h.expect(clock.low <= clock.high, "frame clock calibrated");
  return h.write_at_time(time, address, data) == time;
}

// Start state of the scenario signal at sample A of the block.
mls::TrackStart truth_at(const mls::Scenario& scenario, uint64_t gap_end, uint64_t apply) {
  const double elapsed = static_cast<double>(apply) - static_cast<double>(gap_end);
  const double chips = scenario.value("chip_at_sample0") + scenario.value("code_rate") * elapsed;
  const double cycles = scenario.value("doppler_cycles_per_sample") * elapsed;
  mls::TrackStart start;
  start.chip = static_cast<uint32_t>(std::floor(chips)) % scenario.config.code_len;
  start.epoch = static_cast<uint32_t>(std::floor(chips / scenario.config.code_len)) & 0xFFFFu;
  start.code_frac = static_cast<uint32_t>((chips - std::floor(chips)) * 4294967296.0);
  start.carr_frac = static_cast<uint32_t>((cycles - std::floor(cycles)) * 4294967296.0);
  start.code_rate = static_cast<uint32_t>(std::llround(scenario.value("code_rate") * 4294967296.0));
  start.carr_rate = static_cast<uint32_t>(std::llround(scenario.value("doppler_cycles_per_sample") * 4294967296.0));
  return start;
}

// Writes the start registers for a stamp a few samples ahead and sends CMD start in that sample.
uint64_t start_channel(Harness& h, const FrameClock& clock, const mls::Scenario& scenario, uint64_t gap_end,
                       unsigned channel, mls::TrackStart& start) {
  const uint32_t delay = h.lite_read_ok(0x030);
  const uint64_t stamp = h.read_time() + 12;
  start = truth_at(scenario, gap_end, stamp + delay);
  const uint32_t words[] = {start.carr_rate, start.code_rate, start.chip, start.code_frac, start.epoch, start.carr_frac};
  for (unsigned k = 0; k < 6; k++) {
    h.lite_write_ok(channel_register(channel, static_cast<uint16_t>(kStartCarrRate + 4 * k)), words[k]);
  }
  // The write is sent once. It starts within a few cycles of the sample's first edge, but the
  // channel window answers later, so a late response does not mean a missed sample. Sending
  // it again would replace a start that is still pending in the lane.
  if (!write_in_sample(h, clock, stamp, channel_register(channel, kChannelCmd), 2)) {
    std::printf("start command of channel %u answered after sample %llu\n", channel, static_cast<unsigned long long>(stamp));
  }
  // The start takes effect when the lane applies it, UPDATE_DELAY samples after the stamp
  h.expect_eq(h.lite_read_ok(channel_register(channel, kChannelState)), 0, "STATE reads IDLE until the start applies");
  return stamp;
}

std::string beats_text(const std::vector<uint64_t>& seen, const uint64_t* expected, unsigned beats) {
  std::string text;
  char line[64];
  for (unsigned b = 0; b < beats; b++) {
    std::snprintf(line, sizeof(line), "\n  beat %2u %016llx %016llx%s", b, static_cast<unsigned long long>(seen[b]),
                  static_cast<unsigned long long>(expected[b]), seen[b] == expected[b] ? "" : " <");
    text += line;
  }
  return text;
}





void run_tracking(Harness& h, unsigned channels, const CommitPlan& plan, const TrackPlan& track) {
  const mls::Scenario scenario = mls::load_scenario(case_folder(track.scenario));
  const unsigned band = scenario.config.band;
  const unsigned width = static_cast<unsigned>(scenario.value("width"));
  const unsigned format = static_cast<unsigned>(scenario.value("format"));
  h.expect_eq(width, h.build.sample_width, "scenario sample width matches the build");

  // FRONT END
  const uint64_t lead_in = 300 + h.random() % 64;
  h.fe[band].load_file(case_folder(track.scenario) + "/samples.bin");
  h.fe[band].set_lead_in(lead_in);
  h.lite_write_ok(kCtrl, (1u << band) | (format << (2 + band)));
  h.cycles(22 * (lead_in + 100));
  const uint64_t gap_end = uint64_t{h.lite_read_ok(fe_register(band, 0x14))} << 32 | h.lite_read_ok(fe_register(band, 0x10));
  h.expect(gap_end != 0, "GAP_END reports the first stream sample");

  // RINGS, LOOP, CHANNELS AND CODES
  Ring events;
  Ring corr;
  Ring meas;
  ring_program(h, events, 2, kEventRingBase, 6);
  ring_program(h, corr, 1, kCorrRingBase, 8);
  ring_program(h, meas, 0, kMeasRingBase, 8);
  mls::LoopSettings settings = track_settings();
  settings.prompt_min = track.prompt_min;
  settings.loss_dumps = track.loss_dumps;
  program_loop(h, settings);
  for (unsigned c = 0; c < channels; c++) {
    program_channel(h, c, scenario.config);
    load_code(h, events, c, scenario.code);
  }

  // STARTS
  FrameClock clock;
  calibrate(h, clock);
  std::vector<uint64_t> stamps(channels);
  std::vector<mls::TrackStart> starts(channels);
  for (unsigned c = 0; c < channels; c++) {
    mls::TrackStart& start = starts[c];
    stamps[c] = start_channel(h, clock, scenario, gap_end, c, start);
    std::printf("channel %u started at stamp %llu: chip %u epoch %u\n", c, static_cast<unsigned long long>(stamps[c]),
                start.chip, start.epoch);
  }
  const uint64_t first_stamp = stamps.front();

  // SNAPSHOTS
  const uint64_t snap_epoch = h.read_time() + 1500;
  const uint32_t snap_period = 2046;
  h.lite_write_ok(kSnapEpochLo, static_cast<uint32_t>(snap_epoch));
  h.lite_write_ok(kSnapEpochHi, static_cast<uint32_t>(snap_epoch >> 32));
  h.lite_write_ok(kSnapPeriod, snap_period);
  h.lite_write_ok(kSnapCtrl, 1);
  auto make_model = [&]() {
    auto built = std::make_unique<mls::TrackModel>(h.build, 0x20000051u, settings);
    for (unsigned c = 0; c < channels; c++) {
      built->add_channel(c, scenario.config, scenario.code, 0);
      built->start(c, stamps[c], starts[c]);
    }
    built->set_snapshots(snap_epoch, snap_period);
    return built;
  };
  std::unique_ptr<mls::TrackModel> model_owner = make_model();
  mls::TrackModel& model = *model_owner;

  // MODEL OVER THE WHOLE STREAM
  const uint64_t stream_end = gap_end + scenario.samples.size();
  auto sample_at = [&](uint64_t time) {
    if (time < gap_end || time >= stream_end) return mls::Sample{0, 0, true};
    if (track.delivered) return track.delivered->at(time - gap_end);
    return mls::to_level(scenario.samples[time - gap_end], width, format);
  };
  auto run_model = [&](mls::TrackModel& target, uint64_t end) {
    for (uint64_t time = first_stamp; time < end; time++) {
      const mls::Sample sample = sample_at(time);
      target.step(band == 0 ? sample : mls::Sample{}, band == 1 ? sample : mls::Sample{}, time);
    }
  };

  // COMMIT IN THE SAMPLE OF A DUMP
  uint64_t commit_stamp = 0;
  if (plan.enabled) {
    std::unique_ptr<mls::TrackModel> preview = make_model();
    run_model(*preview, stream_end);
    std::vector<uint64_t> samples;
    for (const auto& record : preview->corr_records) {
      if (((record[0] >> 8) & 0xFF) == plan.channel) samples.push_back(record[1]);
    }
    h.expect(samples.size() > plan.dump_index + 2, "enough dumps for the commit");
    commit_stamp = samples[plan.dump_index];
    std::printf("commit stamped at the dump of sample %llu\n", static_cast<unsigned long long>(commit_stamp));
    const mls::ChannelConfig& config = plan.config;
    h.cycles(22 * (commit_stamp - 40 - h.read_time()));
    const uint32_t cfg = config.signal | config.band << 1 | config.arm_s1 << 2 | config.arm_s2 << 6;
    h.lite_write_ok(channel_register(plan.channel, 0x00), cfg);
    h.expect(write_in_sample(h, clock, commit_stamp, channel_register(plan.channel, kCommit), 1),
             "COMMIT placed inside the dump sample");
    h.expect_eq(h.lite_read_ok(channel_register(plan.channel, kCommit)), 1, "COMMIT reads 1 until the set applies");
    h.expect_eq(h.lite_write(channel_register(plan.channel, 0x00), cfg), 2, "a frozen set refuses writes");
    model.commit(plan.channel, commit_stamp, config);
  }

  // RUN AND COLLECT
  TrackRun seen;
  const uint64_t end_time = std::min<uint64_t>(stream_end - 100, first_stamp + track.length);
  while (h.read_time() < end_time) {
    h.cycles(22 * 1000);
    for (auto& record : ring_drain(h, corr)) seen.corr.push_back(record);
    for (auto& record : ring_drain(h, meas)) seen.meas.push_back(record);
    for (auto& record : ring_drain(h, events)) seen.events.push_back(record);
    if (plan.enabled && h.read_time() > commit_stamp + 4092 + 500) {
      h.expect_eq(h.lite_read_ok(channel_register(plan.channel, kCommit)), 0, "COMMIT reads 0 after the set applied");
    }
  }
  h.cycles(22 * 100);
  for (auto& record : ring_drain(h, corr)) seen.corr.push_back(record);
  for (auto& record : ring_drain(h, meas)) seen.meas.push_back(record);
  for (auto& record : ring_drain(h, events)) seen.events.push_back(record);
  const uint64_t last_time = h.read_time();
  run_model(model, last_time + 1);

  // CORRELATOR RECORDS
  std::vector<mls::CorrRecord> expected_corr;
  for (const auto& record : model.corr_records) {
    if (record[1] + 50 < last_time) expected_corr.push_back(record);
  }
  std::printf("correlator records: %zu seen, %zu expected\n", seen.corr.size(), expected_corr.size());
  h.expect(seen.corr.size() >= expected_corr.size(), "every dump of the model has a correlator record");
  for (unsigned c = 0; c < channels; c++) {
    std::string seen_states;
    std::string expected_states;
    for (const auto& record : seen.corr) {
      if (((record[0] >> 8) & 0xFF) == c) seen_states += static_cast<char>('0' + ((record[0] >> 16) & 7));
    }
    for (const auto& record : expected_corr) {
      if (((record[0] >> 8) & 0xFF) == c) expected_states += static_cast<char>('0' + ((record[0] >> 16) & 7));
    }
    std::printf("channel %u states after each dump: seen %s, expected %s\n", c, seen_states.c_str(),
                expected_states.c_str());
  }
  compare_records(h, seen.corr, model.corr_records, "correlator record");

  // EVENTS OF THE LOOP ENGINE
  std::vector<std::vector<uint64_t>> loop_events;
  for (const auto& record : seen.events) {
    const unsigned code = (record[0] >> 16) & 0xFF;
    if (code == kEventTrack || code == 0x03 || code == 0x04 || code == 0x05 || code == 0x06 || code == 0x11) {
      loop_events.push_back(record);
    }
  }
  std::vector<mls::EventRecord> expected_events;
  for (const auto& record : model.events) {
    if (record[1] + 50 < last_time) expected_events.push_back(record);
  }
  unsigned tracked = 0;
  for (const auto& record : expected_events) tracked += ((record[0] >> 16) & 0xFF) == kEventTrack;
  std::printf("loop-engine events: %zu seen, %zu expected, %u EV_TRACK\n", loop_events.size(), expected_events.size(),
              tracked);
  h.expect(tracked >= channels, "the model takes every channel to TRACK");
  h.expect_eq(loop_events.size(), expected_events.size(), "loop-engine events");
  compare_records(h, loop_events, expected_events, "loop-engine event");
  for (unsigned c = 0; c < channels; c++) {
    h.expect_eq(h.lite_read_ok(channel_register(c, kChannelState)), model.state(c),
                "channel " + std::to_string(c) + " state equal to the model's");
  }

  // MEASUREMENT RECORDS
  std::printf("measurement records: %zu seen, %zu expected\n", seen.meas.size(), model.meas_records.size());
  h.expect(seen.meas.size() + channels >= model.meas_records.size() && !seen.meas.empty(), "measurement records written");
  compare_records(h, seen.meas, model.meas_records, "measurement record");
  unsigned valid = 0;
  for (const auto& record : seen.meas) valid += (record[0] >> 24) & 1u;
  h.expect(valid > 0, "some measurements are valid");

  // WORST UPDATE LATENCY
  bool together = true;
  for (size_t k = 0; k + channels <= expected_corr.size(); k += channels) {
    for (unsigned c = 1; c < channels; c++) together = together && expected_corr[k + c][1] == expected_corr[k][1];
  }
  const uint32_t latency = h.lite_read_ok(kUpdateLatency);
  std::printf("UPDATE_LATENCY %u cycles with %u channels dumping %s, target %u cycles\n", latency, channels,
              together ? "on the same sample" : "on different samples", kLatencyTarget);
  h.expect(latency > 0 && latency <= kLatencyTarget, "worst update latency within the target");
  if (plan.enabled) {
    // The check must tell the two readings apart: a set applied at the dump of the stamp's
    // own sample gives different accumulators.
    std::unique_ptr<mls::TrackModel> early = make_model();
    early->commit(plan.channel, commit_stamp - 1, plan.config);
    run_model(*early, last_time + 1);
    bool differs = false;
    for (size_t k = 0; k < seen.corr.size() && k < early->corr_records.size(); k++) {
      differs = differs || !std::equal(early->corr_records[k].begin(), early->corr_records[k].end(), seen.corr[k].begin());
    }
    h.expect(differs, "records tell a set applied at the stamp's own dump from one applied at the next");
    std::printf("commit: %zu records of channel %u checked across the stamp\n", seen.corr.size(), plan.channel);
  } else if (track.same_sample) {
    h.expect(together, "every channel dumps on the same sample");
  }
}

void test_track_l1c(Harness& h) { run_tracking(h, h.build.channels, CommitPlan{}); }

// A blockage drops every channel from TRACK into COAST. The signal returns, the channels
// go back to PULL_IN and reach TRACK again.
void test_track_blockage(Harness& h) {
  TrackPlan track;
  track.scenario = "track_block";
  track.length = 110000;
  track.prompt_min = 20000;
  track.loss_dumps = 2;
  track.same_sample = false;
  run_tracking(h, h.build.channels, CommitPlan{}, track);
}

void test_commit_on_dump(Harness& h) {
  const mls::Scenario scenario = mls::load_scenario(case_folder("track_l1c"));
  CommitPlan plan;
  plan.enabled = true;
  plan.channel = 0;
  plan.dump_index = 6;
  plan.config = scenario.config;
  plan.config.arm_s1 = 2;
  plan.config.arm_s2 = 6;
  run_tracking(h, 1, plan);
}

// ACQUISITION, CONFIRMATION, STATE LOAD AND TRACK

// State load of a confirmed candidate, formed from the job and the two events.
mls::ChannelState confirmed_load(const mls::AcqJob& job, const mls::ChannelConfig& config, unsigned points,
                                 const std::vector<uint64_t>& result, const std::vector<uint64_t>& confirm,
                                 uint64_t apply) {
  const uint64_t capture_start = result.at(1);
  const unsigned flags = (confirm[0] >> 32) & 0xFFu;
  const unsigned rank = (flags >> 4) & 7u;
  const int bin_step = (flags >> 3) & 1u ? -1 : ((flags >> 7) & 1u ? 1 : 0);
  const unsigned cell = (confirm[2] >> 12) & 7u;
  const uint64_t point = (confirm[2] >> 16) & 0xFFFFu;
  const int bin = static_cast<int8_t>((result.at(4 + rank) >> 24) & 0xFFu);
  const uint64_t chips = config.code_len;

  // Carrier rate of the bin step and the code phase at the capture start
  const __int128 product = static_cast<__int128>(bin + bin_step) * static_cast<__int128>(job.step);
  const __int128 shift = product >> __builtin_ctz(points);
  const uint32_t rate = static_cast<uint32_t>(job.carr_word + (job.half_bin ? 13120u : 0u) + static_cast<uint32_t>(shift));
  const unsigned __int128 phase_start = (static_cast<unsigned __int128>(point) * chips << 32) / points;

  // Phase at the apply sample with the offset of the strongest cell
  const int64_t offset = static_cast<int64_t>(cell) - 4;
  const uint64_t elapsed = apply - capture_start;
  const __int128 q = static_cast<__int128>(phase_start) + static_cast<__int128>(job.code_rate) * elapsed +
                     static_cast<__int128>(offset) * (int64_t{1} << 28);
  const unsigned __int128 total = static_cast<unsigned __int128>(q) >> 32;
  mls::ChannelState phase;
  phase.code_frac = static_cast<uint32_t>(q);
  phase.chip = static_cast<uint32_t>(total % chips);
  phase.epoch = static_cast<uint32_t>((total / chips) & 0xFFFFu);
  const int64_t carrier = static_cast<int64_t>(static_cast<int32_t>(rate)) * static_cast<int64_t>(elapsed);
  phase.carr_cycles = static_cast<int32_t>(static_cast<uint64_t>(carrier) >> 32);
  phase.carr_frac = static_cast<uint32_t>(carrier);
  phase.carr_rate = rate;
  phase.code_rate = job.code_rate;
  std::printf("confirmed rank %u point %llu bin %d step %d cell %u: load at %llu chip %u epoch %u rate %d\n", rank,
              static_cast<unsigned long long>(point), bin, bin_step, cell, static_cast<unsigned long long>(apply),
              phase.chip, phase.epoch, static_cast<int32_t>(rate));
  return phase;
}

void test_acq_confirm_track(Harness& h) {
  const mls::Scenario scenario = mls::load_scenario(case_folder("track_l1c"));
  const unsigned band = scenario.config.band;
  const unsigned width = static_cast<unsigned>(scenario.value("width"));
  const unsigned format = static_cast<unsigned>(scenario.value("format"));
  const unsigned points = h.build.fft_points;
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
  load_code(h, events, 0, scenario.code);

  // JOB WITH CONFIRMATION
  // The centre frequency is offset from the truth by 60 Hz, as an aided search would set it.
  mls::AcqJob job;
  job.id = 0x3C;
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
  const std::vector<uint64_t> result = ring_wait_event(h, events, kEventAcqResult, h.now() + 40'000'000);
  h.expect((result[3] >> 10) & 1u, "acquisition passes the floor test");
  std::vector<uint64_t> confirm;
  for (;;) {
    confirm = ring_wait_event(h, events, kEventConfirm, h.now() + 22 * 40000);
    std::printf("EV_CONFIRM flags 0x%02x arg0 0x%08x\n", static_cast<unsigned>((confirm[0] >> 32) & 0xFF),
                static_cast<unsigned>(confirm[2]));
    if ((confirm[0] >> 32) & 1u) break;
    h.expect(((confirm[0] >> 36) & 7u) + 1 < ((result[3] >> 12) & 0xFu), "a candidate is confirmed");
  }

  // MODEL FROM THE STATE LOAD
  const uint64_t rounds = confirm[2] & 0xFu;
  const uint64_t apply = confirm[1] + 3 * rounds * job.dwell - 1 + settings.update_delay;
  const mls::ChannelState phase = confirmed_load(job, scenario.config, points, result, confirm, apply);
  mls::TrackModel model(h.build, 0x20000051u, settings);
  model.add_channel(0, scenario.config, scenario.code, 0);
  model.load(0, apply, phase);

  // RUN AND COLLECT
  std::vector<std::vector<uint64_t>> seen_corr;
  std::vector<std::vector<uint64_t>> seen_events;
  const uint64_t stream_end = gap_end + scenario.samples.size();
  const uint64_t end_time = std::min<uint64_t>(stream_end - 100, apply + 60000);
  h.expect(apply + 20000 < stream_end, "the stream outlasts the load by 20,000 samples");
  while (h.read_time() < end_time) {
    h.cycles(22 * 1000);
    for (auto& record : ring_drain(h, corr)) seen_corr.push_back(record);
    for (auto& record : ring_drain(h, events)) seen_events.push_back(record);
  }
  h.cycles(22 * 100);
  for (auto& record : ring_drain(h, corr)) seen_corr.push_back(record);
  for (auto& record : ring_drain(h, events)) seen_events.push_back(record);
  const uint64_t last_time = h.read_time();
  for (uint64_t time = apply - 1; time <= last_time; time++) {
    const mls::Sample sample = time >= gap_end && time < stream_end
                                   ? mls::to_level(scenario.samples[time - gap_end], width, format)
                                   : mls::Sample{0, 0, true};
    model.step(band == 0 ? sample : mls::Sample{}, band == 1 ? sample : mls::Sample{}, time);
  }

  // RECORDS AND EVENTS
  size_t expected = 0;
  for (const auto& record : model.corr_records) expected += record[1] + 50 < last_time;
  std::printf("correlator records: %zu seen, %zu expected\n", seen_corr.size(), expected);
  h.expect(seen_corr.size() >= expected && expected >= 4, "every dump of the model has a correlator record");
  compare_records(h, seen_corr, model.corr_records, "correlator record");
  std::vector<std::vector<uint64_t>> loop_events;
  for (const auto& record : seen_events) {
    const unsigned code = (record[0] >> 16) & 0xFF;
    if (code == kEventTrack || code == 0x03 || code == 0x04 || code == 0x05 || code == 0x06 || code == 0x11) {
      loop_events.push_back(record);
    }
  }
  h.expect(!model.events.empty() && ((model.events[0][0] >> 16) & 0xFF) == kEventTrack, "the model reaches TRACK");
  compare_records(h, loop_events, model.events, "loop-engine event");
  h.expect_eq(loop_events.size(), model.events.size(), "loop-engine events");
  h.expect_eq(h.lite_read_ok(channel_register(0, kChannelState)), 2, "channel in TRACK");
}


std::map<std::string, std::function<void(Harness&)>>& test_table_mutable() {
  static std::map<std::string, std::function<void(Harness&)>> table = {
      {"reset_values", test_reset_values},
      {"register_rw", test_register_rw},
      {"unmapped_slverr", test_unmapped_slverr},
      {"job_queue_full", test_job_queue_full},
      {"job_channel_range", test_job_channel_range},
      {"code_load", test_code_load},
      {"acq_l1c_pilot", test_acq_l1c_pilot},
      {"acq_l2c_cm", test_acq_l2c_cm},
      {"acq_l2c_cm_2bit", test_acq_l2c_cm_2bit},
      {"acq_l2c_cm_2bit_sm", test_acq_l2c_cm_2bit_sm},
      {"gap_in_dwell", test_gap_in_dwell},
      {"core_reset_midstream", test_core_reset_midstream},
      {"fe_reset_alone", test_fe_reset_alone},
      {"fe_stopped_clock", test_fe_stopped_clock},
      {"track_l1c", test_track_l1c},
      {"commit_on_dump", test_commit_on_dump},
      {"track_blockage", test_track_blockage},
      {"acq_confirm_track", test_acq_confirm_track},
  };
  return table;
}

const std::map<std::string, std::function<void(Harness&)>>& test_table() { return test_table_mutable(); }

TestRegistrar::TestRegistrar(const char* name, std::function<void(Harness&)> test) {
  test_table_mutable().emplace(name, std::move(test));
}

}  // namespace tb
