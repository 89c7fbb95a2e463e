#include <algorithm>
#include <array>
#include <cstdio>
#include <string>
#include <vector>

#include "tests_common.h"

namespace tb {

namespace {

// REGISTERS AND CODES
constexpr uint16_t kIrqStatus = 0x020;
constexpr uint16_t kFeSamples = 0x00;
constexpr uint16_t kFeGaps = 0x08;
constexpr uint16_t kFeSlips = 0x0C;
constexpr uint16_t kFeGapEndLo = 0x10;
constexpr uint16_t kFeGapEndHi = 0x14;
constexpr uint16_t kFeFault = 0x18;
constexpr unsigned kEventFeSlip = 0x0E;
constexpr unsigned kEventFeDown = 0x0F;
constexpr unsigned kStateTrack = 2;

unsigned event_code(const std::vector<uint64_t>& record) { return (record[0] >> 16) & 0xFFu; }
unsigned record_channel(const std::vector<uint64_t>& record) { return (record[0] >> 8) & 0xFFu; }
unsigned record_state(const std::vector<uint64_t>& record) { return (record[0] >> 16) & 7u; }
bool record_valid(const std::vector<uint64_t>& record) { return (record[0] >> 24) & 1u; }

uint64_t read_gap_end(Harness& h, unsigned band) {
  return uint64_t{h.lite_read_ok(fe_register(band, kFeGapEndHi))} << 32 | h.lite_read_ok(fe_register(band, kFeGapEndLo));
}

std::vector<std::vector<uint64_t>> events_of(const std::vector<std::vector<uint64_t>>& records, unsigned code) {
  std::vector<std::vector<uint64_t>> found;
  for (const auto& record : records) {
    if (event_code(record) == code) found.push_back(record);
  }
  return found;
}

// Time-base slip events against the model's slips, in order.
void compare_slips(Harness& h, unsigned band, const std::vector<std::vector<uint64_t>>& seen,
                   const std::vector<mls::SlipRecord>& expected) {
  const auto slips = events_of(seen, kEventFeSlip);
  for (const auto& record : slips) {
    std::printf("EV_FE_SLIP at %llu, arguments 0x%016llx\n", static_cast<unsigned long long>(record[1]),
                static_cast<unsigned long long>(record[2]));
  }
  h.expect_eq(slips.size(), expected.size(), "EV_FE_SLIP count equal to the model's slips");
  for (size_t k = 0; k < slips.size(); k++) {
    const std::string what = "EV_FE_SLIP " + std::to_string(k);
    h.expect_eq(slips[k][1], expected[k].time, what + " at the model's T");
    h.expect_eq(slips[k][2], band | uint64_t{expected[k].kind} << 32, what + " arguments 0 and 1: band and kind");
  }
}

// The model's run of a band from the edges that the harness recorded, moved onto the design's
// alignment by the reported T of the first stream sample. The synchronizer latencies of the
// model are not the design's, so its alignment may differ by a sample.
struct BandModel {
  mls::FifoRun run;
  int64_t offset = 0;

  int64_t at(uint64_t time) const {
    const int64_t own = static_cast<int64_t>(time) - offset;
    return own < 0 || own >= static_cast<int64_t>(run.delivered.size()) ? -1 : run.delivered[own];
  }
  std::vector<mls::SlipRecord> slips() const {
    std::vector<mls::SlipRecord> moved = run.slips;
    for (auto& slip : moved) slip.time = static_cast<uint64_t>(static_cast<int64_t>(slip.time) + offset);
    return moved;
  }
};

BandModel band_model(Harness& h, unsigned band, uint64_t gap_end, uint64_t last_time, uint64_t enable_cycle = 0) {
  std::vector<mls::FifoWrite> writes;
  const int64_t lead_in = static_cast<int64_t>(h.fe[band].lead_in());
  for (const FeEdge& edge : h.fe_edges(band)) {
    if (edge.cycle > enable_cycle + 22) {
      writes.push_back(mls::FifoWrite{edge.cycle, static_cast<int64_t>(edge.offered) - lead_in});
    }
  }
  BandModel model;
  model.run = mls::fifo_run(writes, h.frame_zero(), last_time);
  const auto first = std::find(model.run.delivered.begin(), model.run.delivered.end(), 0);
  h.expect(first != model.run.delivered.end(), "the model delivers the first stream sample");
  model.offset = static_cast<int64_t>(gap_end) - (first - model.run.delivered.begin());
  std::printf("model of band %u: first stream sample %lld samples from the design's\n", band,
              static_cast<long long>(model.offset));
  h.expect(model.offset >= -1 && model.offset <= 1, "model alignment within a sample of the design's");
  return model;
}

// The rule-level model must give the outcome that the specification states for stops of whole
// sample periods: a bad sample at every missing T and every other sample at its own T.
void check_model_outcome(Harness& h, const BandModel& model, const mls::Delivery& stated, uint64_t from,
                         uint64_t to) {
  for (uint64_t time = from; time < to; time++) {
    bool hole = false;
    for (const auto& [first, end] : stated.holes) hole = hole || (time >= first && time < end);
    const int64_t expected = hole ? -1 : static_cast<int64_t>(time - stated.segments.front().shift);
    h.expect_eq(static_cast<uint64_t>(model.at(time)), static_cast<uint64_t>(expected),
                "model delivery at T " + std::to_string(time) + " equal to the stated outcome");
  }
}

// Valid measurements are seen in TRACK after the last fault, so the code phase and T that the
// record comparison checks are those of a locked channel.
void expect_valid_after(Harness& h, const TrackRun& seen, unsigned channels, uint64_t time) {
  for (unsigned c = 0; c < channels; c++) {
    unsigned valid = 0;
    for (const auto& record : seen.meas) {
      valid += record_channel(record) == c && record[1] > time && record_state(record) == kStateTrack &&
               record_valid(record);
    }
    std::printf("channel %u: %u valid measurements after T %llu\n", c, valid, static_cast<unsigned long long>(time));
    h.expect(valid > 0, "channel " + std::to_string(c) + " measures again after the last fault");
  }
}

// Lists the T of every correlator record that differs from the model's, so a failure shows
// whether the records after a fault agree again.
void list_differences(const TrackResult& result) {
  std::string text;
  unsigned differ = 0;
  const auto& expected = result.model->corr_records;
  for (size_t k = 0; k < result.seen.corr.size() && k < expected.size(); k++) {
    if (!std::equal(expected[k].begin(), expected[k].end(), result.seen.corr[k].begin())) {
      differ++;
      if (differ <= 24) text += " " + std::to_string(result.seen.corr[k][1]);
    }
  }
  std::printf("%u correlator records differ from the model's, at T%s\n", differ, differ != 0 ? text.c_str() : " (none)");
}

// STOPS WHILE TRACKING
// Stops of 1, 2, 7, 8 and 20 sample clocks, 8,000 samples apart. Each missing sample is delivered
// bad at its own T, so the model runs on the stream with holes at the stops and one alignment.
void test_fe_stall_track(Harness& h) {
  const std::array<uint64_t, 5> lengths = {1, 2, 7, 8, 20};
  TrackCase plan;
  plan.scenario = "track_l1c";
  plan.channels = h.build.channels;
  plan.length = 64000;
  plan.irq_enable = 1u << 8;

  const mls::Scenario scenario = mls::load_scenario(case_folder(plan.scenario));
  const unsigned band = scenario.config.band;
  TrackHooks hooks;
  std::vector<mls::Stop> stops;
  uint64_t gap_end = 0;
  hooks.poll = [&](Harness& bench, uint64_t time, const TrackRun&) {
    if (!stops.empty()) return;
    gap_end = hooks.delivery.segments.front().from;
    bench.expect_eq(bench.lite_read_ok(fe_register(band, kFeSlips)), 0, "no slip before the stops");
    const uint64_t first = time - gap_end + 4000;
    for (size_t k = 0; k < lengths.size(); k++) {
      stops.push_back(mls::Stop{first + 8000 * k + bench.random() % 100, lengths[k]});
      bench.fe[band].add_stop(stops.back().first, stops.back().count);
      std::printf("stop of %llu sample clocks at stream sample %llu\n", static_cast<unsigned long long>(lengths[k]),
                  static_cast<unsigned long long>(stops.back().first));
    }
    std::vector<mls::SlipRecord> slips;
    hooks.delivery.holes = mls::stall_delivery(gap_end, stops, slips).holes;
  };
  h.record_fe_edges(band, true);
  TrackResult result = run_case(h, plan, hooks);
  h.expect_eq(stops.size(), lengths.size(), "stops placed during the run");
  h.expect(result.last_time > gap_end + stops.back().first + 8000, "the run outlasts the last stop");

  const BandModel model = band_model(h, band, gap_end, result.last_time);
  check_model_outcome(h, model, hooks.delivery, gap_end, result.last_time);
  const std::vector<mls::SlipRecord> slips = model.slips();
  std::printf("SLIPS %u, GAPS %u, FAULT 0x%x\n", h.lite_read_ok(fe_register(band, kFeSlips)),
              h.lite_read_ok(fe_register(band, kFeGaps)), h.lite_read_ok(fe_register(band, kFeFault)));
  compare_slips(h, band, result.seen.events, slips);
  h.expect_eq(h.lite_read_ok(fe_register(band, kFeSlips)), slips.size(), "SLIPS counts one slip per stop");
  h.expect_eq(h.lite_read_ok(fe_register(band, kFeFault)) >> 1 & 3u, 1, "FAULT slip set, band down clear");
  h.expect_eq(h.lite_read_ok(kIrqStatus) >> 8 & 1u, 1, "IRQ_STATUS bit 8 set by the stops");
  h.expect(events_of(result.seen.events, kEventFeDown).empty(), "a stop raises no EV_FE_DOWN");
  list_differences(result);
  compare_case(h, plan, result);
  expect_valid_after(h, result.seen, plan.channels, gap_end + stops.back().first);
}

// STOPS INSIDE A DWELL
// Each stop is placed inside the capture of an L2C CM job. The capture is bad and its result is
// the model's for the dwell with bad samples at the stopped samples and every other sample at its T.
void test_fe_stall_dwell(Harness& h) {
  const std::string folder = case_folder("acq_l2c_cm");
  const mls::Scenario scenario = mls::load_scenario(folder);
  const unsigned band = scenario.config.band;
  const unsigned width = static_cast<unsigned>(scenario.value("width"));
  const unsigned format = static_cast<unsigned>(scenario.value("format"));
  const unsigned points = h.build.fft_points;
  h.expect_eq(width, h.build.sample_width, "scenario sample width matches the build");

  const uint64_t lead_in = 300 + h.random() % 64;
  h.record_fe_edges(band, true);
  h.fe[band].load_file(folder + "/samples.bin");
  h.fe[band].set_lead_in(lead_in);
  h.lite_write_ok(kCtrl, (1u << band) | (format << (2 + band)));
  h.cycles(22 * (lead_in + 200));
  const uint64_t gap_end = read_gap_end(h, band);
  h.expect(gap_end != 0, "GAP_END reports the first stream sample");
  mls::ChannelConfig config = scenario.config;
  program_channel(h, 0, config);
  Ring events;
  ring_program(h, events, 2, kEventRingBase, 6);

  mls::AcqJob job;
  job.id = 0x3C;
  job.channel = 0;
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

  // One stop of each length, 700 samples apart from a point just after the push. A capture
  // starts within a few samples of its push, so every stop is inside the 4,092-sample dwell.
  const std::array<uint64_t, 5> lengths = {1, 2, 7, 8, 20};
  const uint64_t first = h.read_time() - gap_end + 400 + h.random() % 50;
  std::vector<mls::Stop> stops;
  for (size_t k = 0; k < lengths.size(); k++) {
    stops.push_back(mls::Stop{first + 700 * k, lengths[k]});
    h.fe[band].add_stop(stops.back().first, stops.back().count);
  }
  h.expect_eq(push_job(h, job), 0, "job push");
  std::vector<std::vector<uint64_t>> seen_events;
  std::vector<uint64_t> record;
  const uint64_t deadline = h.now() + 40'000'000;
  while (record.empty()) {
    h.expect(h.now() < deadline, "EV_ACQ_RESULT before the deadline");
    h.cycles(2000);
    for (auto& event : ring_drain(h, events)) {
      if (event_code(event) == kEventAcqResult) record = event;
      seen_events.push_back(event);
    }
  }

  std::vector<mls::SlipRecord> stated;
  const mls::Delivery delivery = mls::stall_delivery(gap_end, stops, stated);
  const uint64_t start = record.at(1);
  std::printf("capture from %llu, stops from %llu\n", static_cast<unsigned long long>(start),
              static_cast<unsigned long long>(gap_end + first));
  h.expect(start < gap_end + first && gap_end + stops.back().first + 20 < start + job.dwell, "stops inside the dwell");
  std::vector<mls::Sample> dwell;
  for (uint32_t n = 0; n < job.dwell; n++) dwell.push_back(delivery.at(scenario, start + n, width, format));
  mls::AcqRun run = mls::run_job(dwell, nullptr, job, config, scenario.code, 0x20000051u, 13120, points, start);
  const auto expected = run.result.record();
  h.expect(run.result.capture_bad, "the model marks the capture bad");
  for (unsigned beat = 0; beat < 16; beat++) {
    if (record.at(beat) != expected[beat]) {
      std::array<uint64_t, 16> seen{};
      std::copy(record.begin(), record.begin() + 16, seen.begin());
      std::printf("seen record:\n%s", mls::describe_record(seen).c_str());
      std::printf("expected record:\n%s", mls::describe_record(expected).c_str());
      h.expect_eq(record.at(beat), expected[beat], "EV_ACQ_RESULT beat " + std::to_string(beat));
    }
  }

  h.cycles(22 * 200);
  const uint64_t last_time = h.read_time();
  const BandModel model = band_model(h, band, gap_end, last_time);
  check_model_outcome(h, model, delivery, gap_end, last_time);
  const std::vector<mls::SlipRecord> slips = model.slips();
  for (auto& event : ring_drain(h, events)) seen_events.push_back(event);
  compare_slips(h, band, seen_events, slips);
  h.expect_eq(h.lite_read_ok(fe_register(band, kFeSlips)), slips.size(), "SLIPS counts one slip per stop");
  h.expect_eq(read_gap_end(h, band), gap_end + stops.back().first + stops.back().count,
              "GAP_END at the true T of the first sample after the last stop");
}

// FAST SAMPLE CLOCK
// The band runs at 21 core cycles a sample for 3,000 samples, so the FIFO fills and the write side
// drops. Every slip is an overflow, the count is the model's to one slip, and the band then runs
// at 22 with no further slip.
void test_fe_overrun_21(Harness& h) {
  const unsigned band = h.random() % 2;
  const uint64_t lead_in = 100 + h.random() % 32;
  h.fe[band].set_random(true, h.build.sample_width);
  h.fe[band].set_lead_in(lead_in);
  h.record_fe_edges(band, true);
  Ring events;
  ring_program(h, events, 2, kEventRingBase, 8);
  const uint64_t fast_first = 600;
  const uint64_t fast_count = 3000;
  h.fe[band].add_period(fast_first, fast_count, 21);
  const uint64_t enabled = h.write_at_time(h.read_time() + 4, kCtrl, 1u << band);
  h.cycles(22 * (lead_in + 200));
  h.expect_eq(h.lite_read_ok(fe_register(band, kFeSlips)), 0, "no slip before the fast stretch");
  const uint64_t gap_end = read_gap_end(h, band);
  const uint64_t samples_before = h.lite_read_ok(fe_register(band, kFeSamples));
  const uint64_t gaps_before = h.lite_read_ok(fe_register(band, kFeGaps));
  const size_t edges_before = h.fe_edges(band).size();

  h.cycles(22 * (fast_first + fast_count + 2000));
  const uint64_t last_time = h.read_time();
  h.cycles(22 * 4);
  std::vector<std::vector<uint64_t>> seen;
  for (auto& event : ring_drain(h, events)) seen.push_back(event);

  const BandModel fifo = band_model(h, band, gap_end, last_time, h.frame_zero() + 22 * enabled + 11);
  const mls::FifoRun& model = fifo.run;
  const auto slips = events_of(seen, kEventFeSlip);
  unsigned overflows = 0;
  for (const auto& record : slips) {
    overflows += (record[2] >> 32) == 1;
    h.expect_eq(record[2] & 0xFFFFFFFFu, band, "EV_FE_SLIP argument 0 is the band");
  }
  const uint32_t counted = h.lite_read_ok(fe_register(band, kFeSlips));
  std::printf("band %u: %zu slips seen (%u overflows, SLIPS %u), model %zu slips, %llu dropped, %llu discarded\n", band,
              slips.size(), overflows, counted, model.slips.size(), static_cast<unsigned long long>(model.dropped),
              static_cast<unsigned long long>(model.discarded));
  for (const auto& slip : model.slips) h.expect_eq(slip.kind, 1, "the model has overflow slips only");
  h.expect_eq(overflows, slips.size(), "every slip of the fast stretch is an overflow");
  h.expect_eq(counted, slips.size(), "SLIPS counts every EV_FE_SLIP");
  h.expect(slips.size() + 1 >= model.slips.size() && slips.size() <= model.slips.size() + 1,
           "overflow slips equal to the model's to one slip");
  h.expect(!slips.empty(), "the fast stretch overflows");
  for (const auto& record : slips) h.expect(record[1] + 1500 < last_time, "no slip after the stretch");
  h.expect(events_of(seen, kEventFeDown).empty(), "no EV_FE_DOWN");

  // Only overflow drops lose entries. Every other edge is read, popped or discarded.
  const uint64_t samples_read = h.lite_read_ok(fe_register(band, kFeSamples)) - samples_before;
  const uint64_t written = h.fe_edges(band).size() - edges_before;
  std::printf("SAMPLES went up by %llu for %llu edges\n", static_cast<unsigned long long>(samples_read),
              static_cast<unsigned long long>(written));
  h.expect(samples_read + model.dropped + 24 >= written && samples_read <= written,
           "SAMPLES counts every written entry that was not dropped");
  h.expect_eq(h.lite_read_ok(fe_register(band, kFeGaps)) - gaps_before, 0, "no bad entry read, so GAPS stays");
  h.expect_eq(h.lite_read_ok(kStatus) >> band & 1u, 1, "band primed after the stretch");
}

// SAMPLE-DOMAIN RESET WHILE TRACKING
// The band's own reset is held for 1,000 sample clocks. The band goes down, which is no slip,
// and primes again from an empty FIFO, so every sample after the reset keeps its true T.
void test_fe_sample_reset_track(Harness& h) {
  TrackCase plan;
  plan.scenario = "track_l1c";
  plan.channels = h.build.channels;
  plan.length = 64000;
  const mls::Scenario scenario = mls::load_scenario(case_folder(plan.scenario));
  const unsigned band = scenario.config.band;
  const uint64_t reset_length = 1000;

  // The reset comes once the channels track, and the poll before it runs on to its middle,
  // because polls are about 1,000 samples apart.
  TrackHooks hooks;
  unsigned phase = 0;
  uint64_t gap_end = 0;
  uint64_t reset_first = 0;
  hooks.poll = [&](Harness& bench, uint64_t time, const TrackRun& seen) {
    if (phase == 0) {
      gap_end = hooks.delivery.segments.front().from;
      reset_first = time - gap_end + 28000 + h.random() % 100;
      bench.fe[band].add_reset(reset_first, reset_length);
      std::printf("sample-domain reset of %llu clocks from stream sample %llu\n",
                  static_cast<unsigned long long>(reset_length), static_cast<unsigned long long>(reset_first));
      phase = 1;
    } else if (phase == 1 && time + 1500 >= gap_end + reset_first) {
      bench.lite_write_ok(fe_register(band, kFeFault), 0x7);
      bench.cycles(22 * (gap_end + reset_first + reset_length / 2 - time));
      const uint32_t status = bench.lite_read_ok(kStatus);
      bench.expect_eq(status >> (2 + band) & 1u, 1, "STATUS band down during its reset");
      phase = 2;
    } else if (phase == 2 && time > gap_end + reset_first + reset_length + 200) {
      // The first sample written after the reset is at its true T.
      const uint64_t resumed = read_gap_end(bench, band);
      const uint64_t resumed_index = resumed - gap_end;
      std::printf("first good sample after the reset at %llu, stream sample %llu\n",
                  static_cast<unsigned long long>(resumed), static_cast<unsigned long long>(resumed_index));
      bench.expect(resumed_index >= reset_first + reset_length && resumed_index < reset_first + reset_length + 16,
                   "writes resume a few sample clocks after the reset, at their true T");
      // The entries in the FIFO are lost with the write side, so the bad samples begin at the
      // T that EV_FE_DOWN reports, some samples ahead of the reset.
      const auto downs = events_of(seen.events, kEventFeDown);
      bench.expect_eq(downs.size(), 1, "one EV_FE_DOWN by the end of the reset");
      const uint64_t down = downs.front()[1];
      std::printf("EV_FE_DOWN at %llu, %lld samples from the first sample of the reset\n",
                  static_cast<unsigned long long>(down),
                  static_cast<long long>(down) - static_cast<long long>(gap_end + reset_first));
      bench.expect(down + 12 >= gap_end + reset_first && down <= gap_end + reset_first + 2,
                   "the band is down within a FIFO fill of the reset");
      hooks.delivery.holes.emplace_back(down, resumed);
      bench.expect_eq(bench.lite_read_ok(fe_register(band, kFeSlips)), 0, "a band going down is no slip");
      const uint32_t fault = bench.lite_read_ok(fe_register(band, kFeFault));
      bench.expect_eq(fault >> 1 & 3u, 2, "FAULT band down set, slip clear");
      bench.expect_eq(bench.lite_read_ok(kStatus) >> band & 5u, 1, "band primed again and not down");
      phase = 3;
    }
  };
  TrackResult result = run_case(h, plan, hooks);
  h.expect_eq(phase, 3, "the reset was checked during the run");
  h.expect(events_of(result.seen.events, kEventFeSlip).empty(), "no EV_FE_SLIP");
  const auto downs = events_of(result.seen.events, kEventFeDown);
  h.expect_eq(downs.size(), 1, "one EV_FE_DOWN");
  list_differences(result);
  compare_case(h, plan, result);
  expect_valid_after(h, result.seen, plan.channels, hooks.delivery.holes.front().second);
}

// BAND ENABLE WHILE TRACKING
// The other band is enabled, disabled and enabled again while the tracked band runs. No enable
// raises a slip or an event on either band, and the tracked band's records stay the model's.
void test_fe_enable_no_slip(Harness& h) {
  TrackCase plan;
  plan.scenario = "track_l1c";
  plan.channels = h.build.channels;
  plan.length = 24000;
  const mls::Scenario scenario = mls::load_scenario(case_folder(plan.scenario));
  const unsigned band = scenario.config.band;
  const unsigned other = 1 - band;
  const unsigned format = static_cast<unsigned>(scenario.value("format"));
  const uint32_t own = (1u << band) | (format << (2 + band));
  h.fe[other].set_random(true, h.build.sample_width);

  TrackHooks hooks;
  unsigned phase = 0;
  hooks.poll = [&](Harness& bench, uint64_t, const TrackRun&) {
    if (phase == 0) {
      bench.lite_write_ok(kIrqStatus, 0xFFFF);
      bench.lite_write_ok(kErrStatus, 0xFF);
      bench.lite_write_ok(fe_register(band, kFeFault), 0x7);
    }
    if (phase == 0 || phase == 2) bench.lite_write_ok(kCtrl, own | 1u << other);
    if (phase == 1) bench.lite_write_ok(kCtrl, own);
    if (phase == 3) {
      bench.expect_eq(bench.lite_read_ok(kStatus) & 3u, 3, "both bands primed");
      for (unsigned b = 0; b < 2; b++) {
        bench.expect_eq(bench.lite_read_ok(fe_register(b, kFeSlips)), 0, "no slip on band " + std::to_string(b));
        bench.expect_eq(bench.lite_read_ok(fe_register(b, kFeFault)) >> 1 & 3u, 0,
                        "no slip or down flag on band " + std::to_string(b));
      }
      bench.expect_eq(bench.lite_read_ok(kIrqStatus) >> 8 & 1u, 0, "no front-end interrupt");
      bench.expect_eq(bench.lite_read_ok(kErrStatus) >> 6 & 3u, 0, "no front-end error");
    }
    phase++;
  };
  TrackResult result = run_case(h, plan, hooks);
  h.expect(phase > 4, "the enables were checked during the run");
  for (const auto& record : result.seen.events) {
    h.expect(event_code(record) != kEventFeSlip && event_code(record) != kEventFeDown, "no front-end event");
  }
  compare_case(h, plan, result);
}

const TestRegistrar kFeStallTrack("fe_stall_track", test_fe_stall_track);
const TestRegistrar kFeStallDwell("fe_stall_dwell", test_fe_stall_dwell);
const TestRegistrar kFeOverrun21("fe_overrun_21", test_fe_overrun_21);
const TestRegistrar kFeSampleResetTrack("fe_sample_reset_track", test_fe_sample_reset_track);
const TestRegistrar kFeEnableNoSlip("fe_enable_no_slip", test_fe_enable_no_slip);

}  // namespace

}  // namespace tb
