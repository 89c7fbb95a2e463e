#include <algorithm>
#include <cmath>
#include <cstdio>
#include <functional>
#include <limits>
#include <memory>
#include <string>
#include <vector>

#include "tests_common.h"
#include "tests_episode.h"

namespace tb {

namespace {

// REGISTERS AND CODES
constexpr uint16_t kIrqStatus = 0x020;
constexpr uint16_t kIrqEnable = 0x024;
constexpr uint16_t kSlipThr = 0x494;
constexpr uint16_t kCoastCtrl = 0x4A0;
constexpr uint16_t kFeSamples = 0x00;
constexpr uint16_t kFeGaps = 0x08;
constexpr uint16_t kFeSlips = 0x0C;
constexpr uint16_t kFeGapEndLo = 0x10;
constexpr uint16_t kFeGapEndHi = 0x14;
constexpr uint16_t kFeFault = 0x18;
constexpr unsigned kEventLossOfLock = 0x03;
constexpr unsigned kEventLost = 0x04;
constexpr unsigned kEventFeSlip = 0x0E;
constexpr unsigned kEventFeDown = 0x0F;
constexpr unsigned kEventSync = 0x10;
constexpr unsigned kEventCycleSlip = 0x11;
constexpr unsigned kStatePullIn = 1;
constexpr unsigned kStateTrack = 2;

unsigned record_channel(const std::vector<uint64_t>& record) { return (record[0] >> 8) & 0xFFu; }
unsigned record_state(const std::vector<uint64_t>& record) { return (record[0] >> 16) & 7u; }
unsigned event_code(const std::vector<uint64_t>& record) { return (record[0] >> 16) & 0xFFu; }
bool record_valid(const std::vector<uint64_t>& record) { return (record[0] >> 24) & 1u; }

uint64_t read_gap_end(Harness& h, unsigned band) {
  return uint64_t{h.lite_read_ok(fe_register(band, kFeGapEndHi))} << 32 | h.lite_read_ok(fe_register(band, kFeGapEndLo));
}

void program_track_channel(Harness& h, unsigned channel, const mls::ChannelConfig& config) {
  const uint32_t cfg = config.signal | config.band << 1 | config.arm_s1 << 2 | config.arm_s2 << 6;
  h.lite_write_ok(channel_register(channel, 0x00), cfg);
  h.lite_write_ok(channel_register(channel, 0x04), config.code_len);
  h.lite_write_ok(channel_register(channel, 0x08), config.dump_chips);
  h.lite_write_ok(channel_register(channel, 0x0C), config.sec_len);
  h.lite_write_ok(channel_register(channel, kCommit), 1);
  h.expect_eq(h.lite_read_ok(channel_register(channel, kCommit)), 0, "commit of an idle channel applies at once");
}

}  // namespace

TrackResult run_case(Harness& h, const TrackCase& plan, TrackHooks& hooks) {
  const mls::Scenario scenario = mls::load_scenario(case_folder(plan.scenario));
  const unsigned band = scenario.config.band;
  const unsigned width = static_cast<unsigned>(scenario.value("width"));
  const unsigned format = static_cast<unsigned>(scenario.value("format"));
  h.expect_eq(width, h.build.sample_width, "scenario sample width matches the build");
  h.expect_eq(scenario.config.code_len, h.build.code_chips, "scenario code length matches the build");
  mls::ChannelConfig config = scenario.config;
  if (plan.dump_chips != 0) config.dump_chips = plan.dump_chips;
  mls::ChannelCode code = scenario.code;
  if (plan.invert_secondary) {
    for (auto& bit : code.secondary) bit ^= 1u;
  }
  TrackResult result;

  // FRONT END
  const uint64_t lead_in = 300 + h.random() % 64;
  h.fe[band].load_file(case_folder(plan.scenario) + "/samples.bin");
  h.fe[band].set_lead_in(lead_in);
  h.lite_write_ok(kCtrl, (1u << band) | (format << (2 + band)));
  h.cycles(22 * (lead_in + 100));
  result.gap_end = read_gap_end(h, band);
  h.expect(result.gap_end != 0, "GAP_END reports the first stream sample");
  hooks.delivery.segments.insert(hooks.delivery.segments.begin(), mls::Delivery::Segment{result.gap_end, result.gap_end});

  // RINGS, LOOP, CHANNELS AND CODES
  Ring events;
  Ring corr;
  Ring meas;
  ring_program(h, events, 2, kEventRingBase, 8);
  ring_program(h, corr, 1, kCorrRingBase, 8);
  ring_program(h, meas, 0, kMeasRingBase, 8);
  program_loop(h, plan.loop);
  h.lite_write_ok(kCoastCtrl, plan.loop.coast_window | plan.loop.return_dumps << 16);
  if (plan.loop.slip_thr != 0) h.lite_write_ok(kSlipThr, plan.loop.slip_thr);
  for (unsigned c = 0; c < plan.channels; c++) {
    program_track_channel(h, c, config);
    load_code(h, events, c, code);
  }
  h.lite_write_ok(kIrqEnable, plan.irq_enable);

  // STARTS
  FrameClock clock;
  calibrate(h, clock);
  std::vector<uint64_t> stamps(plan.channels);
  std::vector<mls::TrackStart> starts(plan.channels);
  for (unsigned c = 0; c < plan.channels; c++) {
    stamps[c] = start_channel(h, clock, scenario, result.gap_end, c, starts[c]);
    std::printf("channel %u started at stamp %llu: chip %u epoch %u\n", c, static_cast<unsigned long long>(stamps[c]),
                starts[c].chip, starts[c].epoch);
  }
  result.first_stamp = stamps.front();

  // SNAPSHOTS
  uint64_t snap_epoch = h.read_time() + 1500;
  if (plan.snap_avoid >= 0) {
    const uint64_t avoid = result.gap_end + static_cast<uint64_t>(plan.snap_avoid);
    const uint64_t half = plan.snap_period / 2;
    while ((avoid + plan.snap_period - half - snap_epoch % plan.snap_period) % plan.snap_period != 0) snap_epoch++;
  }
  h.lite_write_ok(kSnapEpochLo, static_cast<uint32_t>(snap_epoch));
  h.lite_write_ok(kSnapEpochHi, static_cast<uint32_t>(snap_epoch >> 32));
  h.lite_write_ok(kSnapPeriod, plan.snap_period);
  h.lite_write_ok(kSnapCtrl, 1);
  std::printf("GAP_END %llu, snapshots from %llu every %u samples\n", static_cast<unsigned long long>(result.gap_end),
              static_cast<unsigned long long>(snap_epoch), plan.snap_period);

  // RUN AND COLLECT
  const uint64_t stream_end = result.gap_end + scenario.samples.size();
  const uint64_t end_time = std::min<uint64_t>(stream_end - 100, result.first_stamp + plan.length);
  TrackRun& seen = result.seen;
  auto drain = [&]() {
    for (auto& record : ring_drain(h, corr)) seen.corr.push_back(record);
    for (auto& record : ring_drain(h, meas)) seen.meas.push_back(record);
    for (auto& record : ring_drain(h, events)) seen.events.push_back(record);
  };
  for (uint64_t time = h.read_time(); time < end_time; time = h.read_time()) {
    h.cycles(22 * 1000);
    drain();
    if (hooks.poll) hooks.poll(h, h.read_time(), seen);
  }
  h.cycles(22 * 100);
  drain();
  result.last_time = h.read_time();
  if (hooks.finish) hooks.finish(h, result.last_time);

  // MODEL OVER THE DELIVERED STREAM
  result.model = std::make_unique<mls::TrackModel>(h.build, 0x20000051u, plan.loop);
  mls::TrackModel& model = *result.model;
  for (unsigned c = 0; c < plan.channels; c++) {
    model.add_channel(c, config, code, 0);
    model.start(c, stamps[c], starts[c]);
  }
  model.set_snapshots(snap_epoch, plan.snap_period);
  for (uint64_t time = result.first_stamp; time <= result.last_time; time++) {
    const mls::Sample sample = hooks.delivery.at(scenario, time, width, format);
    model.step(band == 0 ? sample : mls::Sample{}, band == 1 ? sample : mls::Sample{}, time);
  }
  return result;
}

// Correlator records, loop-engine events, measurement records and final states against the model.
void compare_case(Harness& h, const TrackCase& plan, const TrackResult& result) {
  const mls::TrackModel& model = *result.model;
  const TrackRun& seen = result.seen;
  size_t expected_corr = 0;
  for (const auto& record : model.corr_records) expected_corr += record[1] + 50 < result.last_time;
  std::printf("correlator records: %zu seen, %zu expected\n", seen.corr.size(), expected_corr);
  h.expect(seen.corr.size() >= expected_corr && expected_corr > 0, "every dump of the model has a correlator record");
  for (unsigned c = 0; c < plan.channels; c++) {
    std::string seen_states;
    std::string expected_states;
    for (const auto& record : seen.corr) {
      if (record_channel(record) == c) seen_states += static_cast<char>('0' + record_state(record));
    }
    for (const auto& record : model.corr_records) {
      if (((record[0] >> 8) & 0xFF) == c && record[1] + 50 < result.last_time) {
        expected_states += static_cast<char>('0' + ((record[0] >> 16) & 7));
      }
    }
    std::printf("channel %u states after each dump: seen %s, expected %s\n", c, seen_states.c_str(),
                expected_states.c_str());
  }
  compare_records(h, seen.corr, model.corr_records, "correlator record");

  std::vector<std::vector<uint64_t>> loop_events;
  for (const auto& record : seen.events) {
    const unsigned code = event_code(record);
    if (code == kEventTrack || code == kEventLossOfLock || code == kEventLost || code == 0x05 || code == 0x06 ||
        code == 0x11 || code == kEventSync) {
      loop_events.push_back(record);
    }
  }
  size_t expected_events = 0;
  for (const auto& record : model.events) expected_events += record[1] + 50 < result.last_time;
  std::printf("loop-engine events: %zu seen, %zu expected\n", loop_events.size(), expected_events);
  h.expect_eq(loop_events.size(), expected_events, "loop-engine events");
  compare_records(h, loop_events, model.events, "loop-engine event");
  for (unsigned c = 0; c < plan.channels; c++) {
    h.expect_eq(h.lite_read_ok(channel_register(c, kChannelState)), model.state(c),
                "channel " + std::to_string(c) + " state equal to the model's");
  }

  std::printf("measurement records: %zu seen, %zu expected\n", seen.meas.size(), model.meas_records.size());
  h.expect(seen.meas.size() + plan.channels >= model.meas_records.size() && !seen.meas.empty(),
           "measurement records written");
  compare_records(h, seen.meas, model.meas_records, "measurement record");
  unsigned valid = 0;
  for (const auto& record : seen.meas) valid += record_valid(record);
  h.expect(valid > 0, "some measurements are valid");
}

namespace {

// FRONT-END FAULTS WHILE TRACKING
// A gap, then a stopped sample clock whose stall slips the band. Each fault takes every
// tracking channel back through PULL_IN, and its measurements are invalid until TRACK again.
void test_track_fe_faults(Harness& h) {
  const std::string name = "track_slip";
  const mls::Scenario scenario = mls::load_scenario(case_folder(name));
  const unsigned band = scenario.config.band;
  const uint64_t gap_first = 24000;
  const uint64_t gap_end_index = 24100;
  const uint64_t stop_first = 50000;
  const uint64_t stop_end_index = 50050;
  h.expect(!scenario.samples[gap_first].valid && scenario.samples[gap_end_index].valid, "scenario gap where expected");
  h.expect(scenario.samples[stop_first].stopped && !scenario.samples[stop_end_index].stopped,
           "scenario stop where expected");

  TrackCase plan;
  plan.scenario = name;
  plan.channels = h.build.channels;
  plan.length = 80000;
  plan.snap_avoid = static_cast<int64_t>(stop_first);
  plan.irq_enable = 1u << 8;

  TrackHooks hooks;
  unsigned phase = 0;
  uint64_t gap_end = 0;
  uint64_t slip_time = 0;
  uint64_t gaps_before = 0;
  uint64_t samples_before = 0;
  uint64_t time_before = 0;
  uint64_t resumed = 0;
  hooks.poll = [&](Harness& bench, uint64_t time, const TrackRun&) {
    if (phase == 0) {
      // The lead-in left gaps and the gap flag, which are cleared here.
      gap_end = hooks.delivery.segments.front().from;
      bench.expect_eq(bench.lite_read_ok(fe_register(band, kFeSlips)), 0, "no slip before the faults");
      bench.expect_eq(bench.lite_read_ok(kErrStatus) >> 6 & 3u, 0, "ERR_STATUS front-end bits clear before the faults");
      bench.lite_write_ok(fe_register(band, kFeFault), 0x7);
      bench.lite_write_ok(kIrqStatus, 0xFFFF);
      bench.expect_eq(bench.lite_read_ok(fe_register(band, kFeFault)), 0, "FAULT clears");
      bench.expect(!bench.irq(), "o_irq low before the faults");
      gaps_before = bench.lite_read_ok(fe_register(band, kFeGaps));
      bench.expect(time + 2000 < gap_end + gap_first, "the run reaches the gap after its first chunk");
      phase = 1;
      return;
    }
    if (phase == 1 && time >= gap_end + gap_end_index + 300) {
      bench.expect(time + 1000 < gap_end + stop_first, "gap checked before the stop");
      bench.expect_eq(read_gap_end(bench, band), gap_end + gap_end_index, "GAP_END after the gap");
      bench.expect_eq(bench.lite_read_ok(fe_register(band, kFeGaps)) - gaps_before, gap_end_index - gap_first,
                      "GAPS counts the gap");
      bench.expect_eq(bench.lite_read_ok(fe_register(band, kFeFault)), 1, "FAULT shows the gap alone");
      bench.expect_eq(bench.lite_read_ok(fe_register(band, kFeSlips)), 0, "a gap is no slip");
      bench.expect_eq(bench.lite_read_ok(kIrqStatus) >> 8 & 1u, 0, "a gap sets no IRQ_STATUS bit 8");
      bench.expect_eq(bench.lite_read_ok(kErrStatus) >> 6 & 3u, 0, "a gap sets no ERR_STATUS front-end bit");
      bench.expect(!bench.irq(), "o_irq low after the gap");
      bench.lite_write_ok(fe_register(band, kFeFault), 0x7);
      gaps_before = bench.lite_read_ok(fe_register(band, kFeGaps));
      time_before = bench.read_time();
      samples_before = bench.lite_read_ok(fe_register(band, kFeSamples));
      phase = 2;
      return;
    }
    if (phase == 2 && time >= gap_end + stop_end_index + 300) {
      // The stop of 50 outlasts the fill and is filled from the stall watch's count, with its slip
      // at the tick of the first missing sample and the first sample after it at its true T.
      slip_time = gap_end + stop_first;
      resumed = read_gap_end(bench, band);
      std::printf("slip expected at %llu, first sample after the stop delivered at %llu (%lld from the old alignment)\n",
                  static_cast<unsigned long long>(slip_time), static_cast<unsigned long long>(resumed),
                  static_cast<long long>(resumed - (gap_end + stop_end_index)));
      bench.expect_eq(resumed, gap_end + stop_end_index, "GAP_END at the true T of the first sample after the stop");
      hooks.delivery.holes.emplace_back(slip_time, resumed);
      hooks.delivery.segments.push_back(mls::Delivery::Segment{resumed, resumed - stop_end_index});

      const uint64_t samples_after = bench.lite_read_ok(fe_register(band, kFeSamples));
      const uint64_t time_after = bench.read_time();
      const int64_t counted = static_cast<int64_t>(samples_after - samples_before);
      const int64_t expected = static_cast<int64_t>(time_after - time_before) - static_cast<int64_t>(resumed - slip_time);
      std::printf("SAMPLES went up by %lld across the stop, %lld good samples delivered\n", static_cast<long long>(counted),
                  static_cast<long long>(expected));
      bench.expect(counted >= expected - 3 && counted <= expected + 3, "SAMPLES counts the good samples across the stop");
      bench.expect_eq(bench.lite_read_ok(fe_register(band, kFeGaps)) - gaps_before, 0,
                      "GAPS leaves out the bad samples of the stop");
      bench.expect_eq(bench.lite_read_ok(fe_register(band, kFeSlips)), 1, "SLIPS counts one slip");
      const uint32_t fault = bench.lite_read_ok(fe_register(band, kFeFault));
      bench.expect_eq(fault >> 1 & 3u, 1, "FAULT slip set, band down clear");
      const uint32_t status = bench.lite_read_ok(kStatus);
      bench.expect_eq(status >> band & 1u, 1, "band primed");
      bench.expect_eq(status >> (2 + band) & 1u, 0, "band not down");
      bench.expect_eq(bench.lite_read_ok(kErrStatus) >> 6 & 3u, 1, "ERR_STATUS front-end slip set, band down clear");
      bench.expect_eq(bench.lite_read_ok(kIrqStatus) >> 8 & 1u, 1, "IRQ_STATUS bit 8 set by the slip");
      bench.expect(bench.irq(), "o_irq high with bit 8 enabled");

      // Write one to clear
      bench.lite_write_ok(fe_register(band, kFeFault), 0x2);
      bench.expect_eq(bench.lite_read_ok(fe_register(band, kFeFault)) >> 1 & 1u, 0, "FAULT slip clears on a write of 1");
      bench.lite_write_ok(kIrqStatus, 1u << 8);
      bench.expect_eq(bench.lite_read_ok(kIrqStatus) >> 8 & 1u, 0, "IRQ_STATUS bit 8 clears on a write of 1");
      bench.cycles(4);
      bench.expect(!bench.irq(), "o_irq low after the clear");
      bench.lite_write_ok(kErrStatus, 1u << 6);
      bench.expect_eq(bench.lite_read_ok(kErrStatus) >> 6 & 1u, 0, "ERR_STATUS bit 6 clears on a write of 1");
      phase = 3;
      return;
    }
    if (phase == 3) bench.expect_eq(bench.lite_read_ok(fe_register(band, kFeSlips)), 1, "no further slip");
  };

  TrackResult result = run_case(h, plan, hooks);
  h.expect_eq(phase, 3, "every fault was checked during the run");
  compare_case(h, plan, result);

  // TIME-BASE EVENTS
  std::vector<std::vector<uint64_t>> slips;
  for (const auto& record : result.seen.events) {
    if (event_code(record) == kEventFeSlip) slips.push_back(record);
    h.expect(event_code(record) != kEventFeDown, "no EV_FE_DOWN");
    h.expect(event_code(record) != kEventLossOfLock, "a front-end fault raises no EV_LOSS_OF_LOCK");
  }
  h.expect_eq(slips.size(), 1, "one EV_FE_SLIP");
  if (!slips.empty()) {
    const std::vector<uint64_t>& slip = slips.front();
    h.expect_eq(slip[0], 0x03u | 0xFFu << 8 | uint64_t{kEventFeSlip} << 16, "EV_FE_SLIP beat 0: no channel, id or flags");
    h.expect_eq(slip[1], slip_time, "EV_FE_SLIP at the tick of the first missing sample");
    h.expect_eq(slip[2], band, "EV_FE_SLIP arguments 0 and 1: band, underflow");
    h.expect_eq(slip[3], 0, "EV_FE_SLIP arguments 2 and 3: no events dropped");
  }

  // MEASUREMENT VALIDITY AROUND EACH FAULT
  // From the first bad sample of a fault, measurements stay invalid until the channel has been
  // in PULL_IN, and valid ones follow once it is back in TRACK.
  const uint64_t faults[] = {gap_end + gap_first, slip_time, std::numeric_limits<uint64_t>::max()};
  for (unsigned c = 0; c < plan.channels; c++) {
    for (unsigned f = 0; f < 2; f++) {
      unsigned valid_before = 0;
      unsigned held = 0;
      unsigned valid_after = 0;
      bool pulled_in = false;
      for (const auto& record : result.seen.meas) {
        if (record_channel(record) != c || record[1] >= faults[f + 1]) continue;
        if (record[1] < faults[f]) {
          valid_before += record_valid(record);
          continue;
        }
        pulled_in = pulled_in || record_state(record) == kStatePullIn;
        if (!pulled_in) {
          held += record_state(record) == kStateTrack;
          h.expect(!record_valid(record), "channel " + std::to_string(c) + " measurement at " + std::to_string(record[1]) +
                                              " invalid after the fault");
        }
        valid_after += pulled_in && record_valid(record);
      }
      std::printf("channel %u, fault %u: %u valid measurements before, %u in TRACK held invalid, %u valid after PULL_IN\n",
                  c, f, valid_before, held, valid_after);
      h.expect(valid_before > 0 && pulled_in && valid_after > 0,
               "channel " + std::to_string(c) + " measures before the fault, passes PULL_IN and measures again");
    }
  }
}

// A stop of three sample clocks, shorter than the FIFO's priming level. The band must still
// underflow at the tick of the first missing sample rather than shift the stream silently.
void test_fe_short_stop(Harness& h) {
  const std::string folder = case_folder("fe_short_stop");
  const mls::Scenario scenario = mls::load_scenario(folder);
  const unsigned band = scenario.config.band;
  unsigned first_stopped = 0;
  while (first_stopped < scenario.samples.size() && !scenario.samples[first_stopped].stopped) first_stopped++;
  unsigned first_running = first_stopped;
  while (first_running < scenario.samples.size() && scenario.samples[first_running].stopped) first_running++;
  h.expect(first_stopped < scenario.samples.size() && first_running - first_stopped < 8, "scenario has a short stop");

  Ring events;
  ring_program(h, events, 2, kEventRingBase, 6);
  const uint64_t lead_in = 200 + h.random() % 32;
  h.fe[band].load_file(folder + "/samples.bin");
  h.fe[band].set_lead_in(lead_in);
  h.lite_write_ok(kCtrl, 1u << band);
  h.cycles(22 * (lead_in + 100));
  const uint64_t gap_end = read_gap_end(h, band);
  h.lite_write_ok(fe_register(band, kFeFault), 0x7);
  h.expect_eq(h.lite_read_ok(fe_register(band, kFeSlips)), 0, "no slip before the stop");

  h.cycles(22 * (gap_end + first_running + 300 - h.read_time()));
  const uint64_t resumed = read_gap_end(h, band);
  std::printf("stop of %u clocks at %llu: SLIPS %u, GAP_END %llu, FAULT 0x%x\n", first_running - first_stopped,
              static_cast<unsigned long long>(gap_end + first_stopped), h.lite_read_ok(fe_register(band, kFeSlips)),
              static_cast<unsigned long long>(resumed), h.lite_read_ok(fe_register(band, kFeFault)));
  h.expect_eq(h.lite_read_ok(fe_register(band, kFeSlips)), 1, "SLIPS counts the short stop");
  h.expect_eq(h.lite_read_ok(fe_register(band, kFeFault)) >> 1 & 1u, 1, "FAULT slip flag");
  h.expect(resumed > gap_end + first_stopped, "GAP_END moves past the stop");
  const auto record = ring_wait_event(h, events, kEventFeSlip, h.now() + 22 * 400);
  h.expect_eq(record[1], gap_end + first_stopped, "EV_FE_SLIP at the tick of the first missing sample");
  h.expect_eq(record[2], band, "EV_FE_SLIP arguments 0 and 1: band, underflow");
}

// CYCLE SLIPS IN THE MEASUREMENTS
// At a SLIP_THR of 1 nearly every dump in TRACK flags a slip, and about four snapshots fall in each
// dump, so most measurements in TRACK come after the one that reported the last slip.
void test_track_slip_marks(Harness& h) {
  TrackCase plan;
  plan.scenario = "track_l1c";
  plan.loop.slip_thr = 1;
  plan.snap_period = 1000;
  TrackHooks hooks;
  const TrackResult result = run_case(h, plan, hooks);
  compare_case(h, plan, result);

  unsigned slips = 0;
  unsigned flagged = 0;
  unsigned clear = 0;
  for (const auto& record : result.seen.events) slips += event_code(record) == kEventCycleSlip;
  for (const auto& record : result.seen.meas) {
    if (record_state(record) != kStateTrack) continue;
    if ((record[0] >> 27) & 1u) {
      flagged++;
    } else {
      clear++;
    }
  }
  std::printf("%u cycle slips, measurements in TRACK: %u with the slip bit, %u without\n", slips, flagged, clear);
  h.expect(slips > 0 && flagged > 0, "measurements report cycle slips");
  h.expect(clear > flagged, "a slip is not reported again by later measurements");
}

// TRACKING ON OTHER BUILDS
void test_track_2bit(Harness& h) {
  TrackCase plan;
  plan.scenario = "track_l1c_2bit";
  plan.channels = h.build.channels;
  TrackHooks hooks;
  const TrackResult result = run_case(h, plan, hooks);
  compare_case(h, plan, result);
}

// The 10,230-chip code at 16 samples per chip, with 310-chip dumps of 4,960 samples.
void test_track_l10k(Harness& h) {
  TrackCase plan;
  plan.scenario = "track_l10k";
  plan.channels = h.build.channels;
  plan.dump_chips = 310;
  plan.length = 40000;
  TrackHooks hooks;
  const TrackResult result = run_case(h, plan, hooks);
  compare_case(h, plan, result);
}

// INTERRUPTS OF THE LOOP ENGINE, THE DMA AND VERIFICATION
// The source has fired with IRQ_ENABLE 0. The bit must be sticky, gate o_irq only when enabled,
// and clear on a write of 1 alone.
void check_fired(Harness& h, unsigned bit, const std::string& name) {
  const uint32_t own = 1u << bit;
  auto settle = [&]() { h.cycles(3); };
  h.lite_write_ok(kIrqEnable, 0);
  settle();
  const uint32_t status = h.lite_read_ok(kIrqStatus);
  std::printf("%s: IRQ_STATUS 0x%04x\n", name.c_str(), status);
  h.expect(status & own, name + ": IRQ_STATUS bit " + std::to_string(bit) + " set");
  h.expect(!h.irq(), name + ": o_irq low with IRQ_ENABLE 0");
  h.lite_write_ok(kIrqEnable, 0xFFF0u & ~own & ~status);
  settle();
  h.expect(!h.irq(), name + ": o_irq low with the bit masked");
  h.lite_write_ok(kIrqEnable, own);
  settle();
  h.expect(h.irq(), name + ": o_irq high with the bit enabled");
  h.expect_eq(h.lite_read_ok(kIrqEnable), own, name + ": IRQ_ENABLE reads back");
  h.lite_write_ok(kIrqStatus, 0xFFFFu & ~own);
  settle();
  h.expect(h.lite_read_ok(kIrqStatus) & own, name + ": writing 0 keeps the bit");
  h.expect(h.irq(), name + ": o_irq stays high");
  h.lite_write_ok(kIrqStatus, own);
  settle();
  h.expect(!(h.lite_read_ok(kIrqStatus) & own), name + ": writing 1 clears the bit");
  h.expect(!h.irq(), name + ": o_irq low after the clear");
  h.lite_write_ok(kIrqEnable, 0);
}

void clear_irq(Harness& h) {
  h.lite_write_ok(kIrqEnable, 0);
  h.lite_write_ok(kIrqStatus, 0xFFFF);
  h.lite_write_ok(kErrStatus, 0xFF);
}

// Bit 13 at each EV_TRACK and bit 14 at the loss of lock of a blockage, beside a run that
// matches the model.
void test_irq_lost_lock(Harness& h) {
  TrackCase plan;
  plan.scenario = "track_return";
  plan.channels = h.build.channels;
  plan.loop.prompt_min = 20000;
  plan.loop.loss_dumps = 1;
  plan.loop.return_dumps = 2;
  plan.length = 80000;
  TrackHooks hooks;
  unsigned phase = 0;
  auto count = [](const TrackRun& seen, unsigned code) {
    size_t found = 0;
    for (const auto& record : seen.events) found += event_code(record) == code;
    return found;
  };
  hooks.poll = [&](Harness& bench, uint64_t, const TrackRun& seen) {
    const uint32_t status = bench.lite_read_ok(kIrqStatus);
    bench.expect_eq(status >> 15 & 1u, 0, "no verification task, so no IRQ_STATUS bit 15");
    if (phase == 0) {
      bench.expect_eq(count(seen, kEventTrack), 0, "no channel in TRACK at the first poll");
      clear_irq(bench);
      bench.expect_eq(bench.lite_read_ok(kIrqStatus) >> 13 & 7u, 0, "IRQ_STATUS bits 13 to 15 clear before TRACK");
      phase = 1;
    } else if (phase == 1 && count(seen, kEventTrack) >= plan.channels) {
      bench.expect_eq(status >> 14 & 1u, 0, "IRQ_STATUS bit 14 clear in TRACK");
      check_fired(bench, 13, "channel tracking");
      phase = 2;
    } else if (phase == 2 && count(seen, kEventLossOfLock) > 0) {
      check_fired(bench, 14, "channel lost lock");
      phase = 3;
    } else if (phase == 3 && count(seen, kEventTrack) >= 2 * plan.channels) {
      bench.expect_eq(status >> 13 & 1u, 1, "IRQ_STATUS bit 13 set again on the return to TRACK");
      phase = 4;
    }
  };
  const TrackResult result = run_case(h, plan, hooks);
  std::printf("interrupt checks reached phase %u of 4\n", phase);
  h.expect_eq(phase, 4, "TRACK, loss of lock and the return were all seen");
  compare_case(h, plan, result);
  size_t losses = 0;
  for (const auto& record : result.model->events) losses += ((record[0] >> 16) & 0xFF) == kEventLossOfLock;
  std::printf("model: %zu EV_LOSS_OF_LOCK\n", losses);
}

// Bit 7 at a reload that fails on an error response.
void test_irq_reload_fail(Harness& h) {
  const std::string name = "track_l1c";
  const mls::Scenario scenario = mls::load_scenario(case_folder(name));
  const unsigned band = scenario.config.band;
  const unsigned format = static_cast<unsigned>(scenario.value("format"));
  mls::ChannelConfig config = scenario.config;
  config.dump_chips = 93;

  const uint64_t lead_in = 300 + h.random() % 64;
  h.fe[band].load_file(case_folder(name) + "/samples.bin");
  h.fe[band].set_lead_in(lead_in);
  h.lite_write_ok(kCtrl, (1u << band) | (format << (2 + band)));
  h.cycles(22 * (lead_in + 100));
  const uint64_t gap_end = read_gap_end(h, band);
  Ring events;
  ring_program(h, events, 2, kEventRingBase, 8);
  mls::LoopSettings loop = track_settings();
  loop.lock_dumps = 1;
  program_loop(h, loop);
  program_track_channel(h, 0, config);

  // A load that corrupts a word about eight words ahead of the start, whose reload then fails
  const double ahead = scenario.value("chip_at_sample0") + scenario.value("code_rate") * (h.read_time() + 600 - gap_end);
  const unsigned word = (static_cast<unsigned>(ahead) / 32 + 8) % primary_words(h);
  write_image(h, kImageBase, scenario.code);
  const uint32_t status = start_load(h, kImageBase, primary_words(h), 0 | 1u << 8 | word << 16);
  h.expect_eq(status & 0x1Fu, 0x2u, "load with an injected parity error completes");
  ring_wait_event(h, events, kEventLoadDone, h.now() + 200000);
  h.memory.error_beats.insert(kImageBase + 8 * word);
  clear_irq(h);
  h.expect_eq(h.lite_read_ok(kIrqStatus) >> 7 & 1u, 0, "IRQ_STATUS bit 7 clear before the reload");

  FrameClock clock;
  calibrate(h, clock);
  mls::TrackStart start;
  const uint64_t stamp = start_channel(h, clock, scenario, gap_end, 0, start);
  std::vector<std::vector<uint64_t>> seen_events;
  std::vector<uint64_t> failure;
  const uint64_t give_up = h.now() + 22 * 40000;
  while (failure.empty() && h.now() < give_up) {
    h.cycles(22 * 100);
    for (auto& record : ring_drain(h, events)) {
      if (event_code(record) == 0x0B && failure.empty()) failure = record;
      seen_events.push_back(record);
    }
  }
  h.expect(!failure.empty(), "EV_RELOAD_FAIL raised");
  if (failure.empty()) return;
  h.expect_eq(failure[2] & 0xFFFFFFFFu, 1, "EV_RELOAD_FAIL argument 0 is an error response");
  // Two dump intervals more, so that the dump which holds the read has ended
  h.cycles(22 * 2 * 4 * config.dump_chips);
  for (auto& record : ring_drain(h, events)) seen_events.push_back(record);
  const uint64_t last_time = h.read_time();

  // EV_PARITY AGAINST THE MODEL
  // The dump that holds the read raises EV_PARITY only when it is kept, that is when it ends
  // before the failed report puts the channel in ERROR.
  uint64_t error_at = 0;
  for (const auto& record : seen_events) {
    if (event_code(record) == 0x16) error_at = record[1];
  }
  h.expect(error_at != 0, "EV_CHAN_ERROR raised");
  mls::TrackModel model(h.build, 0x20000051u, loop);
  model.add_channel(0, config, scenario.code, 0);
  model.start(0, stamp, start);
  model.corrupt_word(0, word);
  const StreamSource source(scenario, gap_end);
  for (uint64_t time = stamp; time <= last_time; time++) {
    if (error_at != 0 && time == error_at + 1) model.reload_failed(0, error_at);
    const mls::Sample sample = source.at(time);
    model.step(band == 0 ? sample : mls::Sample{}, band == 1 ? sample : mls::Sample{}, time);
  }
  const auto loop_events = events_with(seen_events, {kEventTrack, kEventLossOfLock, kEventLost, 0x0A, 0x16});
  compare_parity(h, seen_events, model.events);
  compare_records(h, loop_events, model.events, "loop-engine event");
  h.expect_eq(loop_events.size(), model.events.size(), "loop-engine events");
  const uint32_t errors = h.lite_read_ok(kErrStatus);
  h.expect_eq(errors >> 4 & 1u, 1, "ERR_STATUS bit 4 reload failed");
  h.expect_eq(errors >> 1 & 1u, 1, "ERR_STATUS bit 1 code read error");
  h.expect_eq(h.lite_read_ok(kIrqStatus) >> 14 & 1u, 0, "ERROR is no loss of lock, so no IRQ_STATUS bit 14");
  check_fired(h, 7, "reload failed");
  h.memory.error_beats.clear();
}

// Bit 15 at the EV_CONFIRM of a CM job with confirmation, and bit 12 at its result.
void test_irq_task_done(Harness& h) {
  const std::string name = "acq_l2c_cm";
  const mls::Scenario scenario = mls::load_scenario(case_folder(name));
  const unsigned band = scenario.config.band;
  const unsigned format = static_cast<unsigned>(scenario.value("format"));
  const unsigned points = h.build.fft_points;
  const uint64_t lead_in = 300 + h.random() % 64;
  h.fe[band].load_file(case_folder(name) + "/samples.bin");
  h.fe[band].set_lead_in(lead_in);
  h.lite_write_ok(kCtrl, (1u << band) | (format << (2 + band)));
  h.cycles(22 * (lead_in + 200));
  program_track_channel(h, 0, scenario.config);
  for (uint16_t offset = 0x10; offset <= 0x20; offset += 4) {
    const uint32_t values[] = {scenario.config.cm_taps, scenario.config.cm_init, scenario.config.cl_taps,
                               scenario.config.cl_init, scenario.config.cl_len};
    h.lite_write_ok(channel_register(0, offset), values[(offset - 0x10) / 4]);
  }
  h.lite_write_ok(channel_register(0, kCommit), 1);
  Ring events;
  ring_program(h, events, 2, kEventRingBase, 8);
  clear_irq(h);

  mls::AcqJob job;
  job.id = 0x4B;
  job.channel = 0;
  job.band = band;
  job.signal = 1;
  job.confirm = true;
  job.cap_shift = points >= 4092 ? 2 : 3;
  job.carr_word = static_cast<uint32_t>(std::llround(scenario.value("doppler_cycles_per_sample") * 4294967296.0));
  job.code_rate = 0x80000000u;
  job.dwell = 4 * scenario.config.code_len;
  job.step = mls::grid_step(points, job.dwell);
  job.bin_first = -1;
  job.bin_count = 3;
  job.thr_floor = 0x0800;
  job.thr_second = 0x0180;
  job.window = 2 * points / scenario.config.code_len + 1;
  job.confirm_m = 1;
  job.confirm_n = 1;
  job.confirm_thr = 0x60;
  h.expect_eq(push_job(h, job), 0, "job push");
  ring_wait_event(h, events, kEventAcqResult, h.now() + 40'000'000);
  h.cycles(10);
  h.expect_eq(h.lite_read_ok(kIrqStatus) >> 15 & 1u, 0, "IRQ_STATUS bit 15 clear before the task ends");
  check_fired(h, 12, "acquisition job done");
  const auto confirm = ring_wait_event(h, events, kEventConfirm, h.now() + 22 * 200000);
  std::printf("EV_CONFIRM flags 0x%02x\n", static_cast<unsigned>((confirm[0] >> 32) & 0xFF));
  h.cycles(10);
  check_fired(h, 15, "verification task finished");
  h.expect_eq(h.lite_read_ok(kIrqStatus) >> 13 & 3u, 0, "no loop-engine interrupt without tracking");
}

// SECONDARY-CODE SYNC AT INVERTED POLARITY
// The channel's table holds the complement of the broadcast secondary code, so the match finds
// the inverted polarity. The carrier NCO keeps its half cycle and the measurement records take
// it out. Against the table the broadcast carrier is then half a cycle away, so the reported
// phase moves by half a cycle from the scenario's carrier at the sync.
void test_sync_inverted(Harness& h) {
  TrackCase plan;
  plan.scenario = "track_sync";
  plan.channels = h.build.channels;
  plan.length = 176000;
  plan.snap_period = 4092;
  plan.invert_secondary = true;
  TrackHooks hooks;
  const TrackResult result = run_case(h, plan, hooks);
  compare_case(h, plan, result);

  std::vector<unsigned> model_syncs(plan.channels, 0);
  for (const auto& record : result.model->events) {
    if (((record[0] >> 16) & 0xFF) != kEventSync) continue;
    const unsigned c = (record[0] >> 8) & 0xFF;
    model_syncs.at(c)++;
    std::printf("model: channel %u syncs at %llu, offset %llu, polarity %llu, shift %llu\n", c,
                static_cast<unsigned long long>(record[1]), static_cast<unsigned long long>(record[2] & 0xFFFFFFFFu),
                static_cast<unsigned long long>(record[2] >> 32), static_cast<unsigned long long>(record[3] & 0xFFFFFFFFu));
    h.expect_eq(record[2] >> 32, 1, "the model finds the inverted polarity");
  }
  std::vector<unsigned> seen_syncs(plan.channels, 0);
  for (const auto& record : result.seen.events) {
    if (event_code(record) != kEventSync) continue;
    seen_syncs.at(record_channel(record))++;
    h.expect_eq(record[2] >> 32, 1, "EV_SYNC reports the inverted polarity");
  }
  unsigned synced_measurements = 0;
  for (const auto& record : result.seen.meas) synced_measurements += (record[0] >> 26) & 1u;

  // REPORTED CARRIER PHASE AGAINST THE SCENARIO
  const mls::Scenario scenario = mls::load_scenario(case_folder(plan.scenario));
  const double doppler = scenario.value("doppler_cycles_per_sample");
  unsigned before_sync = 0;
  unsigned after_sync = 0;
  unsigned off = 0;
  for (const auto& record : result.seen.meas) {
    if (!record_valid(record)) continue;
    const bool synced = (record[0] >> 26) & 1u;
    const double reported = static_cast<double>(static_cast<int32_t>(static_cast<uint32_t>(record[3] >> 16))) +
                            static_cast<double>(record[3] & 0xFFFFu) / 65536.0;
    const double truth = doppler * (static_cast<double>(record[1]) - static_cast<double>(result.gap_end));
    double difference = std::fmod(reported - truth, 1.0);
    if (difference >= 0.5) difference -= 1.0;
    if (difference < -0.5) difference += 1.0;
    const bool near = synced ? std::fabs(difference) > 0.35 : std::fabs(difference) < 0.15;
    off += !near;
    (synced ? after_sync : before_sync)++;
    if (!near) {
      std::printf("channel %u at %llu: reported carrier %.4f cycles from the scenario's, synced %d\n", record_channel(record),
                  static_cast<unsigned long long>(record[1]), difference, synced);
    }
  }
  std::printf("valid measurements: %u before the sync, %u after it, %u off the expected carrier phase\n", before_sync,
              after_sync, off);
  h.expect(before_sync > 0 && after_sync > 0, "valid measurements on both sides of the sync");
  h.expect_eq(off, 0, "reported carrier phase half a cycle from the scenario's after the sync only");
  for (unsigned c = 0; c < plan.channels; c++) {
    h.expect_eq(model_syncs[c], 1, "channel " + std::to_string(c) + " syncs once in the model");
    h.expect_eq(seen_syncs[c], 1, "channel " + std::to_string(c) + " syncs once");
  }
  h.expect(synced_measurements >= plan.channels, "measurement records after the sync");
}

const TestRegistrar kTrackFeFaults("track_fe_faults", test_track_fe_faults);
const TestRegistrar kFeShortStop("fe_short_stop", test_fe_short_stop);
const TestRegistrar kTrack2bit("track_2bit", test_track_2bit);
const TestRegistrar kTrackSlipMarks("track_slip_marks", test_track_slip_marks);
const TestRegistrar kTrackL10k("track_l10k", test_track_l10k);
const TestRegistrar kIrqLostLock("irq_lost_lock", test_irq_lost_lock);
const TestRegistrar kIrqReloadFail("irq_reload_fail", test_irq_reload_fail);
const TestRegistrar kIrqTaskDone("irq_task_done", test_irq_task_done);
const TestRegistrar kSyncInverted("sync_inverted", test_sync_inverted);

}  // namespace

}  // namespace tb
