#include <cstdio>
#include <filesystem>
#include <fstream>

#include "model_frontend.h"
#include "tests_common.h"

namespace tb {

namespace {

constexpr uint16_t kIrqStatus = 0x020;
constexpr uint16_t kIrqEnable = 0x024;
constexpr uint16_t kFeSamples = 0x00;
constexpr uint16_t kFeFault = 0x18;
constexpr uint16_t kFeBlanked = 0x1C;
constexpr uint16_t kHistLen = 0x20;
constexpr uint16_t kHistStatus = 0x24;
constexpr uint16_t kHistSel = 0x28;
constexpr uint16_t kHistData = 0x2C;
constexpr uint16_t kHistStartLo = 0x30;
constexpr uint16_t kHistStartHi = 0x34;
constexpr uint16_t kBlankCtrl = 0x38;
constexpr uint16_t kBlankHold = 0x3C;
constexpr unsigned kEventFeDown = 0x0F;

// PULSED SCENARIOS

// Copies a generated scenario and overwrites short bursts of samples with full-scale pulses.
std::string pulsed_copy(Harness& h, const std::string& name, unsigned spacing) {
  namespace fs = std::filesystem;
  const std::string source = case_folder(name);
  const std::string target = case_folder(name + "_pulsed");
  fs::create_directories(target);
  for (const char* file : {"codes.txt", "truth.json", "truth.txt"}) {
    fs::copy_file(source + "/" + file, target + "/" + file, fs::copy_options::overwrite_existing);
  }
  const mls::Scenario scenario = mls::load_scenario(source);
  const unsigned mask = (1u << h.build.sample_width) - 1;
  const unsigned format = static_cast<unsigned>(scenario.value("format"));
  const unsigned positive = format == 0 ? mask : mask >> 1;
  const unsigned negative = format == 0 ? 0 : mask;

  std::vector<mls::RawSample> samples = scenario.samples;
  unsigned pulses = 0;
  for (size_t at = spacing / 2 + h.random() % spacing; at + 4 < samples.size(); at += spacing / 2 + h.random() % spacing) {
    const unsigned length = 1 + h.random() % 3;
    const unsigned arms = 1 + h.random() % 3;  // bit 0 I, bit 1 Q
    for (unsigned k = 0; k < length; k++) {
      mls::RawSample& sample = samples[at + k];
      if (arms & 1u) sample.i = (h.random() & 1u) ? positive : negative;
      if (arms & 2u) sample.q = (h.random() & 1u) ? positive : negative;
    }
    pulses++;
  }
  std::printf("%u pulses written into %s\n", pulses, target.c_str());

  std::ofstream out(target + "/samples.bin", std::ios::binary);
  for (const mls::RawSample& sample : samples) {
    const char bytes[2] = {static_cast<char>((sample.i & 0xFu) | (sample.q & 0xFu) << 4),
                           static_cast<char>((sample.valid ? 1 : 0) | (sample.stopped ? 2 : 0))};
    out.write(bytes, 2);
  }
  return target;
}

// Loads a scenario into its band, enables the band and returns GAP_END.
uint64_t start_stream(Harness& h, const std::string& folder, const mls::Scenario& scenario) {
  const unsigned band = scenario.config.band;
  const unsigned format = static_cast<unsigned>(scenario.value("format"));
  h.expect_eq(static_cast<unsigned>(scenario.value("width")), h.build.sample_width, "scenario sample width matches the build");
  const uint64_t lead_in = 300 + h.random() % 64;
  h.fe[band].load_file(folder + "/samples.bin");
  h.fe[band].set_lead_in(lead_in);
  h.lite_write_ok(kCtrl, (1u << band) | (format << (2 + band)));
  h.cycles(22 * (lead_in + 100));
  h.expect((h.lite_read_ok(kStatus) >> band) & 1u, "band primed");
  const uint64_t gap_end = uint64_t{h.lite_read_ok(fe_register(band, 0x14))} << 32 | h.lite_read_ok(fe_register(band, 0x10));
  h.expect(gap_end != 0, "GAP_END reports the first stream sample");
  return gap_end;
}

// Raw level of the scenario stream at sample T.
mls::Sample stream_sample(const mls::Scenario& scenario, uint64_t gap_end, uint64_t time) {
  if (time < gap_end || time - gap_end >= scenario.samples.size()) return mls::Sample{0, 0, true};
  const unsigned width = static_cast<unsigned>(scenario.value("width"));
  const unsigned format = static_cast<unsigned>(scenario.value("format"));
  return mls::to_level(scenario.samples[time - gap_end], width, format);
}

void wait_until(Harness& h, uint64_t time) {
  const uint64_t now = h.read_time();
  if (now < time) h.cycles(22 * (time - now));
}

// Writes a conditioning register with a chosen stamp, retrying at later stamps when a write may have
// missed its sample. Returns the stamp.
uint64_t stamped_write(Harness& h, const FrameClock& clock, uint64_t time, uint16_t address, uint32_t data) {
  for (unsigned attempt = 0; attempt < 4; attempt++) {
    if (write_in_sample(h, clock, time + attempt * 4, address, data)) return time + attempt * 4;
  }
  h.expect(false, "write placed inside its sample");
  return 0;
}

// Compares HIST_STATUS, HIST_START and every selection of HIST_DATA with the model.
void check_histogram(Harness& h, unsigned band, const mls::Conditioner& model, const std::string& when) {
  const std::string what = "band " + std::to_string(band) + " " + when + ": ";
  h.expect_eq(h.lite_read_ok(fe_register(band, kHistStatus)), model.hist_status(), what + "HIST_STATUS");
  if (model.loads() != 0) {
    const uint64_t start = uint64_t{h.lite_read_ok(fe_register(band, kHistStartHi))} << 32 |
                           h.lite_read_ok(fe_register(band, kHistStartLo));
    h.expect_eq(start, model.held().start, what + "HIST_START");
  }
  std::string mismatches;
  for (unsigned select = 0; select < 64; select++) {
    h.lite_write_ok(fe_register(band, kHistSel), select);
    const uint32_t seen = h.lite_read_ok(fe_register(band, kHistData));
    if (seen != model.hist_data(select)) {
      mismatches += " " + std::to_string(select) + ":" + std::to_string(seen) + "/" + std::to_string(model.hist_data(select));
    }
  }
  h.expect(mismatches.empty(), what + "HIST_DATA differs (select:seen/expected)" + mismatches);
  std::printf("%sheld set from T %llu checked, status 0x%x\n", what.c_str(),
              static_cast<unsigned long long>(model.held().start), model.hist_status());
}

}  // namespace

// HISTOGRAM WINDOWS AND THE HELD SET
void test_hist_windows(Harness& h) {
  const std::string name = h.build.sample_width == 2 ? "acq_l2c_cm_2bit" : "acq_l2c_cm";
  const mls::Scenario scenario = mls::load_scenario(case_folder(name));
  const unsigned band = scenario.config.band;
  const unsigned other = 1 - band;
  const uint64_t gap_end = start_stream(h, case_folder(name), scenario);
  FrameClock clock;
  calibrate(h, clock);

  std::vector<mls::Conditioner> models(2, mls::Conditioner(h.build.sample_width));
  uint64_t modelled = 0;
  auto advance = [&]() {
    const uint64_t now = h.read_time();
    for (; modelled <= now; modelled++) {
      models[band].step(stream_sample(scenario, gap_end, modelled), modelled);
      models[other].step(mls::Sample{0, 0, true}, modelled);
    }
  };
  // The windows of the disabled band stay one sample behind those of the stream band until the restart,
  // so both are read in the middle of a window only up to then.
  bool aligned = true;
  auto check_both = [&](const std::string& when) {
    advance();
    check_histogram(h, band, models[band], when);
    if (aligned) check_histogram(h, other, models[other], when);
  };

  // Window 0 on the stream band, and the disabled band one sample later
  const uint32_t length = 400 + static_cast<uint32_t>(h.random() % 300);
  advance();
  const uint64_t first = stamped_write(h, clock, h.read_time() + 6, fe_register(band, kHistLen), length);
  models[band].write_hist_len(first, length);
  const uint64_t first_other = stamped_write(h, clock, first + 1, fe_register(other, kHistLen), length);
  models[other].write_hist_len(first_other, length);
  std::printf("HIST_LEN %u stamped at %llu\n", length, static_cast<unsigned long long>(first));
  auto window_end = [&](unsigned k) { return first + (k + 1) * uint64_t{length}; };

  wait_until(h, first + length / 2);
  check_both("inside window 0");
  wait_until(h, window_end(0) + length / 2);
  check_both("after window 0");
  wait_until(h, window_end(2) + length / 2);
  check_both("two windows missed");

  // Releases on either side of a window end
  advance();
  const uint64_t early = stamped_write(h, clock, window_end(3) - 1, fe_register(band, kHistStatus), 1);
  models[band].release(early);
  h.expect_eq(early, window_end(3) - 1, "release stamped one sample before the end of window 3");
  wait_until(h, window_end(3) + length / 2);
  check_both("release one sample before a window end");
  h.expect_eq(models[band].held().start, window_end(2) + 1, "model loads window 3 after the early release");

  advance();
  const uint64_t late = stamped_write(h, clock, window_end(4), fe_register(band, kHistStatus), 1);
  models[band].release(late);
  h.expect_eq(late, window_end(4), "release stamped in the last sample of window 4");
  wait_until(h, window_end(5) + length / 2);
  check_both("release in the last sample of a window");
  h.expect_eq(models[band].held().start, window_end(4) + 1, "model skips window 4 after the late release");

  // A new length restarts the windows and clears the missed count
  const uint32_t second_length = 300 + static_cast<uint32_t>(h.random() % 200);
  advance();
  const uint64_t restart = stamped_write(h, clock, h.read_time() + 6, fe_register(band, kHistLen), second_length);
  models[band].write_hist_len(restart, second_length);
  aligned = false;
  wait_until(h, restart + second_length / 2);
  check_both("after a new HIST_LEN");
  advance();
  const uint64_t release = stamped_write(h, clock, h.read_time() + 4, fe_register(band, kHistStatus), 1);
  models[band].release(release);
  wait_until(h, restart + 2 * uint64_t{second_length} + second_length / 2);
  check_both("window 1 of the new length");

  // Stopped histogram
  advance();
  const uint64_t stop = stamped_write(h, clock, h.read_time() + 4, fe_register(band, kHistLen), 0);
  models[band].write_hist_len(stop, 0);
  const uint64_t last_release = stamped_write(h, clock, stop + 1, fe_register(band, kHistStatus), 1);
  models[band].release(last_release);
  wait_until(h, stop + 3 * uint64_t{second_length});
  check_both("stopped");
  h.expect(models[band].loads() >= 4 && models[other].loads() == 1, "the model loaded several windows");
}

// PULSE BLANKING

namespace {

struct BlankSetup {
  unsigned level = 0;
  unsigned hold = 0;
};

BlankSetup program_blanking(Harness& h, unsigned band) {
  BlankSetup setup;
  const unsigned largest = (1u << h.build.sample_width) - 1;
  setup.level = largest == 3 ? 3 : largest - 2 * (h.random() % 2);
  setup.hold = h.random() % 24;
  h.lite_write_ok(fe_register(band, kBlankHold), setup.hold);
  h.lite_write_ok(fe_register(band, kBlankCtrl), 1u | setup.level << 8);
  std::printf("blanking level %u, hold %u samples\n", setup.level, setup.hold);
  return setup;
}

// Delivered stream of a band whose blanking was set before the stream started.
std::vector<mls::Sample> blanked_stream(const mls::Scenario& scenario, const BlankSetup& setup, unsigned width,
                                        uint32_t& blanked) {
  mls::Conditioner model(width);
  model.write_blank_hold(0, setup.hold);
  model.write_blank_ctrl(0, 1u | setup.level << 8);
  model.step(mls::Sample{0, 0, true}, 1);
  std::vector<mls::Sample> delivered;
  const unsigned format = static_cast<unsigned>(scenario.value("format"));
  for (size_t k = 0; k < scenario.samples.size(); k++) {
    delivered.push_back(model.step(mls::to_level(scenario.samples[k], width, format), 2 + k));
  }
  blanked = model.blanked();
  return delivered;
}

}  // namespace

// Pulses inside an acquisition dwell: the result equals the model's on the blanked samples.
void test_blank_acq(Harness& h) {
  const std::string name = h.build.sample_width == 2 ? "acq_l2c_cm_2bit" : "acq_l2c_cm";
  const std::string folder = pulsed_copy(h, name, 300);
  const mls::Scenario scenario = mls::load_scenario(folder);
  const unsigned band = scenario.config.band;
  const unsigned width = h.build.sample_width;
  const unsigned points = h.build.fft_points;

  const BlankSetup setup = program_blanking(h, band);
  uint32_t blanked_total = 0;
  const std::vector<mls::Sample> delivered = blanked_stream(scenario, setup, width, blanked_total);
  const uint64_t gap_end = start_stream(h, folder, scenario);
  const uint64_t stream_end = gap_end + scenario.samples.size();

  // Histogram over raw levels
  FrameClock clock;
  calibrate(h, clock);
  mls::Conditioner histogram(width);
  const uint32_t length = 1500 + static_cast<uint32_t>(h.random() % 500);
  const uint64_t stamp = stamped_write(h, clock, h.read_time() + 6, fe_register(band, kHistLen), length);
  histogram.write_hist_len(stamp, length);

  // Channel and job
  mls::ChannelConfig config = scenario.config;
  program_channel(h, 0, config);
  Ring events;
  ring_program(h, events, 2, kEventRingBase, 6);
  mls::AcqJob job;
  job.id = 0x4B;
  job.band = band;
  job.signal = 1;
  job.cap_shift = points >= 4092 ? 2 : 3;
  job.code_rate = 0x80000000u;
  job.dwell = 4 * config.code_len;
  job.step = mls::grid_step(points, job.dwell);
  job.bin_first = -3;
  job.bin_count = 7;
  job.thr_floor = 0x0800;
  job.thr_second = 0x0180;
  job.window = 2 * points / config.code_len + 1;
  h.expect_eq(push_job(h, job), 0, "job push");
  const std::vector<uint64_t> record = ring_wait_event(h, events, kEventAcqResult, h.now() + 40'000'000);

  // Model of the job on the blanked dwell
  const uint64_t start = record.at(1);
  h.expect(start >= gap_end, "capture starts inside the stream");
  std::vector<mls::Sample> dwell;
  unsigned zeroed = 0;
  for (uint32_t n = 0; n < job.dwell; n++) {
    const uint64_t index = start - gap_end + n;
    if (index >= delivered.size()) {
      dwell.push_back(mls::Sample{0, 0, true});
      continue;
    }
    dwell.push_back(delivered[index]);
    const mls::Sample raw = stream_sample(scenario, gap_end, start + n);
    zeroed += delivered[index].i != raw.i || delivered[index].q != raw.q;
  }
  std::printf("%u samples of the dwell changed by blanking\n", zeroed);
  h.expect(zeroed > 0, "pulses fall inside the dwell");
  mls::AcqRun run = mls::run_job(dwell, nullptr, job, config, scenario.code, 0x20000051u, 13120, points, start);
  const auto expected = run.result.record();
  for (unsigned beat = 0; beat < 16; beat++) {
    if (record.at(beat) != expected[beat]) {
      std::array<uint64_t, 16> seen{};
      std::copy(record.begin(), record.begin() + 16, seen.begin());
      std::printf("seen record:\n%s", mls::describe_record(seen).c_str());
      std::printf("expected record:\n%s", mls::describe_record(expected).c_str());
      h.expect_eq(record.at(beat), expected[beat], "EV_ACQ_RESULT beat " + std::to_string(beat));
    }
  }

  // Raw histogram of the held window, read in the middle of a later window
  const uint64_t after = h.read_time();
  wait_until(h, stamp + length * ((after - stamp) / length + 1) + length / 2);
  const uint64_t now = h.read_time();
  for (uint64_t time = 0; time <= now; time++) histogram.step(stream_sample(scenario, gap_end, time), time);
  h.expect(histogram.loads() >= 1 && histogram.held().counts[32] > 0, "window 0 held with saturated samples");
  check_histogram(h, band, histogram, "raw levels under blanking");

  // Blanked samples over the whole stream
  wait_until(h, stream_end + 20);
  std::printf("BLANKED: model %u over the stream\n", blanked_total);
  h.expect(blanked_total > 0, "the model blanks some samples");
  h.expect_eq(h.lite_read_ok(fe_register(band, kFeBlanked)), blanked_total, "BLANKED");
}

// Pulses inside a tracked channel's dumps: correlator records equal the model's on the blanked stream.
void test_blank_track(Harness& h) {
  const std::string folder = pulsed_copy(h, "track_l1c", 1500);
  const mls::Scenario scenario = mls::load_scenario(folder);
  const unsigned band = scenario.config.band;
  const BlankSetup setup = program_blanking(h, band);
  uint32_t blanked_total = 0;
  const std::vector<mls::Sample> delivered = blanked_stream(scenario, setup, h.build.sample_width, blanked_total);

  TrackPlan plan;
  plan.scenario = "track_l1c_pulsed";
  plan.delivered = &delivered;
  run_tracking(h, h.build.channels, CommitPlan{}, plan);

  const uint32_t status = h.lite_read_ok(kIrqStatus);
  h.expect((status >> 1) & 1u, "IRQ_STATUS measurement record written");
  h.expect((status >> 2) & 1u, "IRQ_STATUS correlator record written");
  h.expect((status >> 13) & 1u, "IRQ_STATUS channel tracking");

  const uint64_t gap_end = uint64_t{h.lite_read_ok(fe_register(band, 0x14))} << 32 | h.lite_read_ok(fe_register(band, 0x10));
  wait_until(h, gap_end + scenario.samples.size() + 20);
  std::printf("BLANKED: model %u over the stream\n", blanked_total);
  h.expect(blanked_total > 0, "the model blanks some samples");
  h.expect_eq(h.lite_read_ok(fe_register(band, kFeBlanked)), blanked_total, "BLANKED");
}

// CODE LOAD WHILE CHANNELS TRACK
void test_load_while_tracking(Harness& h) {
  const unsigned tracking = h.build.channels - 1;
  run_tracking(h, tracking, CommitPlan{});

  Ring events;
  events.index = 2;
  events.base = kEventRingBase;
  events.log2_records = 6;
  events.beats = 16;
  events.read = h.lite_read_ok(ring_register(2, kRingWriteIndex));
  h.lite_write_ok(ring_register(2, kRingReadIndex), events.read);
  h.lite_write_ok(kErrStatus, 0xFF);

  const unsigned busy = static_cast<unsigned>(h.random() % tracking);
  h.expect_eq(h.lite_read_ok(channel_register(busy, kChannelState)), 2, "channel in TRACK before the load");
  mls::ChannelCode code;
  for (unsigned k = 0; k < h.build.code_chips; k++) {
    code.pilot.push_back(h.random() & 1u);
    code.data.push_back(h.random() & 1u);
  }
  write_image(h, kImageBase, code);
  const uint32_t status = start_load(h, kImageBase, primary_words(h), busy);
  h.expect_eq(status & 0xEu, 0x8u, "LOAD_STATUS refused for a tracking channel");
  const auto record = ring_wait_event(h, events, kEventLoadRefused, h.now() + 200000);
  h.expect_eq((record[0] >> 8) & 0xFF, busy, "EV_LOAD_REFUSED channel");
  h.expect_eq(record[2] & 0xFFFFFFFFu, 1, "EV_LOAD_REFUSED argument 0 for a channel that is not IDLE");
  h.expect((h.lite_read_ok(kErrStatus) >> 2) & 1u, "ERR_STATUS load refused");

  load_code(h, events, tracking, code);
  for (unsigned c = 0; c < tracking; c++) {
    h.expect_eq(h.lite_read_ok(channel_register(c, kChannelState)), 2, "channel " + std::to_string(c) + " still in TRACK");
  }
}

// INTERRUPT SOURCES
void test_irq_sources(Harness& h) {
  Ring events;
  ring_program(h, events, 2, kEventRingBase, 6);
  mls::ChannelCode code;
  for (unsigned k = 0; k < h.build.code_chips; k++) {
    code.pilot.push_back(h.random() & 1u);
    code.data.push_back(h.random() & 1u);
  }
  write_image(h, kImageBase, code);

  auto settle = [&]() { h.cycles(3); };
  auto check_source = [&](unsigned bit, uint32_t companions, const std::string& name, const std::function<void()>& fire) {
    const uint32_t own = 1u << bit;
    h.lite_write_ok(kIrqEnable, 0);
    h.lite_write_ok(kIrqStatus, 0xFFFF);
    h.expect_eq(h.lite_read_ok(kIrqStatus), 0, name + ": IRQ_STATUS clear before the source fires");
    fire();
    const uint32_t status = h.lite_read_ok(kIrqStatus);
    std::printf("%s: IRQ_STATUS 0x%04x\n", name.c_str(), status);
    h.expect(status & own, name + ": IRQ_STATUS bit " + std::to_string(bit) + " set");
    h.expect_eq(status & ~(own | companions), 0, name + ": no other IRQ_STATUS bit set");
    settle();
    h.expect(!h.irq(), name + ": o_irq low with IRQ_ENABLE 0");

    h.lite_write_ok(kIrqEnable, 0xFFFFu & ~status);
    settle();
    h.expect(!h.irq(), name + ": o_irq low with the bit masked");
    h.lite_write_ok(kIrqEnable, own);
    settle();
    h.expect(h.irq(), name + ": o_irq high with the bit enabled");

    h.lite_write_ok(kIrqStatus, 0xFFFFu & ~own);
    settle();
    h.expect(h.lite_read_ok(kIrqStatus) & own, name + ": writing 0 keeps the bit");
    h.expect(h.irq(), name + ": o_irq stays high");
    h.lite_write_ok(kIrqStatus, own);
    settle();
    h.expect(!(h.lite_read_ok(kIrqStatus) & own), name + ": writing 1 clears the bit");
    h.expect(!h.irq(), name + ": o_irq low after the clear");
  };
  auto load = [&](unsigned channel, unsigned code) {
    start_load(h, kImageBase, primary_words(h), channel);
    ring_wait_event(h, events, code, h.now() + 200000);
  };

  // DMA sources
  check_source(0, 1u << 5, "event record written", [&]() { load(1, kEventLoadDone); });
  check_source(5, 1u << 0, "code load done", [&]() { load(1, kEventLoadDone); });
  check_source(6, 1u << 0, "code load refused", [&]() { load(h.build.channels + 1, kEventLoadRefused); });
  check_source(3, 1u << 5, "ring drop", [&]() {
    h.lite_write_ok(ring_register(2, kRingCtrl), 6u << 8);
    start_load(h, kImageBase, primary_words(h), 1);
    h.cycles(200);
    h.expect_eq(h.lite_read_ok(ring_register(2, kRingDrops)), 1, "DROPS counts the record of a disabled ring");
  });
  ring_program(h, events, 2, kEventRingBase, 6);
  check_source(4, 1u << 5, "ring stopped", [&]() {
    for (unsigned beat = 0; beat < 16; beat++) h.memory.error_beats.insert(kEventRingBase + 8 * beat);
    start_load(h, kImageBase, primary_words(h), 1);
    h.cycles(400);
    h.expect(h.lite_read_ok(ring_register(2, kRingStatus)) & 1u, "ring STATUS stopped");
    h.expect(h.lite_read_ok(kErrStatus) & 1u, "ERR_STATUS record write error");
  });
  h.memory.error_beats.clear();
  h.lite_write_ok(ring_register(2, kRingCtrl), 6u << 8);
  h.cycles(100);
  ring_program(h, events, 2, kEventRingBase, 6);

  // Histogram of each band, on bad samples of a disabled band
  for (unsigned band = 0; band < 2; band++) {
    check_source(10 + band, 0, "histogram ready of band " + std::to_string(band), [&]() {
      h.lite_write_ok(fe_register(band, kHistLen), 100);
      h.cycles(22 * 150);
      h.lite_write_ok(fe_register(band, kHistLen), 0);
      h.expect(h.lite_read_ok(fe_register(band, kHistStatus)) & 1u, "HIST_STATUS ready");
      h.lite_write_ok(fe_register(band, kHistStatus), 1);
    });
  }

  // Snapshots on every sample outrun the measurement ring
  Ring meas;
  ring_program(h, meas, 0, kMeasRingBase, 4);
  check_source(9, 1u << 0 | 1u << 1 | 1u << 3, "snapshot dropped", [&]() {
    const uint64_t epoch = h.read_time() + 8;
    h.lite_write_ok(kSnapEpochLo, static_cast<uint32_t>(epoch));
    h.lite_write_ok(kSnapEpochHi, static_cast<uint32_t>(epoch >> 32));
    h.lite_write_ok(kSnapPeriod, 1);
    h.write_at_time(epoch - 1, kSnapCtrl, 1);
    h.cycles(22 * 100);
    h.lite_write_ok(kSnapCtrl, 0);
    h.cycles(22 * 20);
    h.expect(h.lite_read_ok(0x050) > 0, "SNAP_DROPS counts");
  });
  h.lite_write_ok(ring_register(0, kRingCtrl), 4u << 8);

  // Acquisition job done
  mls::ChannelConfig config;
  config.signal = 1;
  config.code_len = 1023;
  config.cm_taps = 0x0494953Cu;
  config.cm_init = 1;
  program_channel(h, 0, config);
  check_source(12, 1u << 0, "acquisition job done", [&]() {
    h.expect_eq(push_job(h, idle_job(0x21, h.build.fft_points)), 0, "job push");
    ring_wait_event(h, events, kEventAcqResult, h.now() + 40'000'000);
  });

  // Front-end fault from a band going down
  h.fe[0].set_random(true, h.build.sample_width);
  h.lite_write_ok(kCtrl, 0x1);
  h.cycles(22 * 200);
  h.expect(h.lite_read_ok(kStatus) & 1u, "L1 primed");
  h.lite_write_ok(fe_register(0, kFeFault), 0x7);
  h.lite_write_ok(kErrStatus, 0xFF);
  check_source(8, 1u << 0, "front-end fault", [&]() {
    h.set_fe_reset(0, true);
    h.cycles(22 * 40);
    ring_wait_event(h, events, kEventFeDown, h.now() + 22 * 200);
    h.expect((h.lite_read_ok(kErrStatus) >> 7) & 1u, "ERR_STATUS band down");
  });
  h.set_fe_reset(0, false);
  h.lite_write_ok(kCtrl, 0);
  h.expect(h.lite_read_ok(fe_register(0, kFeSamples)) > 0, "L1 delivered samples before the fault");
}

// RESETS IN MID-TRAFFIC

// A reset of one sample domain while both bands stream, histograms count and the event ring is live.
void test_fe_reset_each_band(Harness& h) {
  Ring events;
  ring_program(h, events, 2, kEventRingBase, 6);
  h.fe[0].set_random(true, h.build.sample_width);
  h.fe[1].set_random(true, h.build.sample_width);
  h.lite_write_ok(kCtrl, 0x3);
  h.cycles(22 * 300);
  h.expect_eq(h.lite_read_ok(kStatus) & 0x3u, 0x3, "both bands primed");
  for (unsigned band = 0; band < 2; band++) {
    h.lite_write_ok(fe_register(band, kHistLen), 200);
    h.lite_write_ok(fe_register(band, kFeFault), 0x7);
  }
  h.lite_write_ok(kErrStatus, 0xFF);
  h.lite_write_ok(kIrqStatus, 0xFFFF);

  for (unsigned band = 0; band < 2; band++) {
    const unsigned other = 1 - band;
    const std::string name = band == 0 ? "L1" : "L2";
    for (unsigned b = 0; b < 2; b++) h.lite_write_ok(fe_register(b, kHistStatus), 1);
    const uint32_t other_before = h.lite_read_ok(fe_register(other, kFeSamples));
    const uint64_t time_before = h.read_time();

    h.set_fe_reset(band, true);
    h.cycles(22 * 64 + h.random() % 22);
    const uint32_t status = h.lite_read_ok(kStatus);
    h.expect((status >> (2 + band)) & 1u, name + " down during its reset");
    h.expect(!((status >> (2 + other)) & 1u), "the other band not down");
    h.expect((status >> other) & 1u, "the other band still primed");
    h.expect_eq(h.lite_read_ok(fe_register(other, kFeFault)), 0, "the other band's FAULT clean");
    h.expect((h.lite_read_ok(kIrqStatus) >> 8) & 1u, "IRQ_STATUS front-end fault");
    h.expect((h.lite_read_ok(kErrStatus) >> 7) & 1u, "ERR_STATUS band down");
    const auto record = ring_wait_event(h, events, kEventFeDown, h.now() + 22 * 200);
    h.expect_eq(record[2] & 0xFFFFFFFFu, band, "EV_FE_DOWN argument 0 is the band");

    // First access after the release
    h.set_fe_reset(band, false);
    const LiteResult fault = h.lite_read(fe_register(band, kFeFault));
    h.expect_eq(fault.resp, 0, "access right after the " + name + " reset is OKAY");
    h.expect((fault.data >> 2) & 1u, name + " FAULT band down");

    h.cycles(22 * 200);
    h.expect_eq(h.lite_read_ok(kStatus) & 0xFu, 0x3, name + " primed again and no band down");
    const uint64_t ticks = h.read_time() - time_before;
    const uint64_t delivered = h.lite_read_ok(fe_register(other, kFeSamples)) - other_before;
    h.expect(delivered + 4 >= ticks && delivered <= ticks + 4, "the other band delivered a good sample on every tick");
    for (unsigned b = 0; b < 2; b++) {
      h.expect(h.lite_read_ok(fe_register(b, kHistStatus)) & 1u, "histogram of band " + std::to_string(b) + " loaded");
    }
    h.expect_eq(h.lite_read_ok(fe_register(other, kFeFault)), 0, "the other band's FAULT still clean");
    h.lite_write_ok(fe_register(band, kFeFault), 0x7);
    h.lite_write_ok(kErrStatus, 0xFF);
    h.lite_write_ok(kIrqStatus, 0xFFFF);
  }
}

// Core resets with record writes and a code load in flight, each followed by an access in the
// first cycle after the reset.
void test_core_reset_bursts(Harness& h) {
  mls::ChannelCode code;
  for (unsigned k = 0; k < h.build.code_chips; k++) {
    code.pilot.push_back(h.random() & 1u);
    code.data.push_back(h.random() & 1u);
  }
  write_image(h, kImageBase, code);
  const std::vector<uint16_t> addresses = mapped_registers(h);

  for (unsigned round = 0; round < 3; round++) {
    // Measurement records on every few samples and a load of channel 1
    Ring meas;
    Ring events;
    ring_program(h, meas, 0, kMeasRingBase, 4);
    ring_program(h, events, 2, kEventRingBase, 6);
    const uint64_t epoch = h.read_time() + 8;
    h.lite_write_ok(kSnapEpochLo, static_cast<uint32_t>(epoch));
    h.lite_write_ok(kSnapEpochHi, static_cast<uint32_t>(epoch >> 32));
    h.lite_write_ok(kSnapPeriod, 2 + static_cast<uint32_t>(h.random() % 3));
    h.write_at_time(epoch - 1, kSnapCtrl, 1);
    h.lite_write_ok(kLoadAddrLo, static_cast<uint32_t>(kImageBase));
    h.lite_write_ok(kLoadAddrHi, static_cast<uint32_t>(kImageBase >> 32) & 0xFFu);
    h.lite_write_ok(kLoadWords, primary_words(h));
    h.lite_write_ok(kLoadCmd, 1);

    unsigned waited = 0;
    const unsigned skip = static_cast<unsigned>(h.random() % 4);
    unsigned seen_both = 0;
    while (seen_both <= skip) {
      h.cycle();
      h.expect(++waited < 20000, "reads and writes in flight together");
      if (h.outstanding_reads() > 0 && h.outstanding_writes() > 0) seen_both++;
    }
    std::printf("round %u: reset with %u writes and %u reads in flight after %u cycles\n", round,
                h.outstanding_writes(), h.outstanding_reads(), waited);

    const uint16_t address = addresses[h.random() % addresses.size()];
    const LiteResult first = h.core_reset_then_read(4 + static_cast<unsigned>(h.random() % 12), address);
    const mls::RegResult expected = h.regs.read(address);
    h.expect_eq(first.resp, expected.error ? 2 : 0, "response of the first access after reset at " + hex(address));
    if (expected.known) h.expect_eq(first.data, expected.data, "first access after reset at " + hex(address));
    check_reads_against_model(h);

    // The fabric carries on from a clean state
    ring_program(h, meas, 0, kMeasRingBase, 4);
    ring_program(h, events, 2, kEventRingBase, 6);
    load_code(h, events, 1, code);
    const uint64_t again = h.read_time() + 8;
    h.lite_write_ok(kSnapEpochLo, static_cast<uint32_t>(again));
    h.lite_write_ok(kSnapEpochHi, static_cast<uint32_t>(again >> 32));
    h.lite_write_ok(kSnapPeriod, 0);
    h.write_at_time(again - 1, kSnapCtrl, 1);
    h.cycles(22 * 40);
    const auto records = ring_drain(h, meas);
    h.expect_eq(records.size(), h.build.channels, "one measurement record per channel after the reset");
    for (size_t k = 0; k < records.size(); k++) {
      h.expect_eq((records[k][0] >> 8) & 0xFF, k, "measurement record channel");
      h.expect_eq(records[k][0] >> 32, 0, "snapshot number restarts from 0");
      h.expect_eq(records[k][1], again, "snapshot sample");
    }
    h.lite_write_ok(kSnapCtrl, 0);
    h.expect_eq(h.lite_read_ok(ring_register(0, kRingDrops)), 0, "no measurement record dropped");
    h.lite_write_ok(ring_register(0, kRingCtrl), 4u << 8);
    h.lite_write_ok(ring_register(2, kRingCtrl), 6u << 8);
    h.cycles(200);
  }
}

namespace {

const TestRegistrar kHistWindows("hist_windows", test_hist_windows);
const TestRegistrar kBlankAcq("blank_acq", test_blank_acq);
const TestRegistrar kBlankTrack("blank_track", test_blank_track);
const TestRegistrar kLoadWhileTracking("load_while_tracking", test_load_while_tracking);
const TestRegistrar kIrqSources("irq_sources", test_irq_sources);
const TestRegistrar kFeResetEachBand("fe_reset_each_band", test_fe_reset_each_band);
const TestRegistrar kCoreResetBursts("core_reset_bursts", test_core_reset_bursts);

}  // namespace

}  // namespace tb
